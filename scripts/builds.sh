# Shipped builds: name, package defines, top-level parameter overrides
BUILDS=(default lanes2 lanes8 vc2 vc8 depth32 depth256)
declare -A BUILD_DEFINES=(
  [default]=""
  [lanes2]="CLL_MAX_LANES=2"
  [lanes8]="CLL_MAX_LANES=8"
  [vc2]="CLL_NUM_VC=2"
  [vc8]="CLL_NUM_VC=8"
  [depth32]=""
  [depth256]=""
)
declare -A BUILD_PARAMS=(
  [default]=""
  [lanes2]=""
  [lanes8]=""
  [vc2]=""
  [vc8]=""
  [depth32]="REPLAY_DEPTH=32 REORDER_DEPTH=32 RX_VC_SLOTS=32"
  [depth256]="REPLAY_DEPTH=256 REORDER_DEPTH=256"
)
