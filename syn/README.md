# Synthesis and layout

We build Caddis-LL for ASAP7 with the stock OpenROAD flow (ORFS). The flow is
not part of the repository. `FLOW_HOME` must point to its `flow` folder, and
yosys and openroad must be on the path. Every run writes into `build/` only.

| Target | What it does | Pass condition |
|---|---|---|
| `make synth` | Synthesizes the default build of `cll_link` and times it at the slow corner (WC) | no negative setup slack |
| `make pnr` | Takes each unit alone through the flow to a routed layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC |
| `make netlist` | Simulates the netlist of `make synth` in Icarus with the PDK's cell models and the RAM models in `models/` | control outputs known after a reset from an unknown state, and clean traffic delivered intact |

`make synth` and `make pnr` call `syn/run.sh`, which fails when a report line
it looks for is missing, and `make netlist` calls `scripts/netlist.sh`. None of
them runs in CI. A single design or unit can be given by hand, for example
`bash syn/run.sh synth build/synth cll_crc64_gen`.

## Configuration

`config.mk` and `constraint.sdc` serve the whole design and every unit, and
`DESIGN_NAME` selects the top. `CLL_DEFINES` and `CLL_TOP_PARAMS` select a
reduced build (for example `CLL_DEFINES="-D CLL_NUM_VC=2"`).

Synthesis reads the RTL with the slang front end and defines `CLL_RAM_MACROS`,
which makes the RAM wrappers build any array over 4,096 bits from PDK macros.
Smaller arrays stay in flops. The wrappers pick, for each RAM, one macro type for
full columns and at most one narrower type for the remaining bits, choosing the
pair with the least footprint including the 2 um placement halo. At the default
build this gives:

| RAM | Size | Macros |
|---|---|---|
| replay buffer (`cll_tx_seq`) | 256 x 1,024 bits | 4 `fakeram7_256x256` |
| reorder buffer (`cll_rx_reorder`) | 256 x 1,101 bits | 36 `fakeregfile_128x64` (2 rows of 18) |
| receive channel banks (`cll_rx_unpacker`) | 4 channels x 8 banks of 64 x 128 bits | 2 `fakeregfile_64x64` per bank, 64 in all |

The fakeram7 macros are single-port without a write mask and the fakeregfile
macros have one write and one read port (the write mask is tied high). The PDK
gives them no behaviour, so `syn/models/` holds our own simulation models for
netlist simulation. They are kept out of `rtl/`. Their output changes only on a
read, and the wrappers depend on that to hold read data between reads as the
flop model does.

## Constraints

| Clock | Port | Period |
|---|---|---|
| `core_clk` | `clk_i` | 2,780 ps (360 MHz) |
| `lane_clk` | `lane_clk_i` | 4,000 ps (250 MHz) |

PHY ports (`phy_*`) are timed against the lane clock and every other port
against the core clock. Inputs and outputs get a maximum external delay of 20%
of the period. The minimum input delay is 2.5% of the period and the minimum
output delay is zero.

The two clocks are asynchronous. Every crossing ends in a `cll_sync` first stage
or is an async FIFO word guarded by Gray pointers, so we bound all crossing
paths to one core period without clock latency and drop hold checks between
the clocks. We do not use `set_clock_groups`, because it would override the
bound and leave the Gray pointer skew unconstrained. Paths from the reset ports
are false paths, because resets assert asynchronously and release through
`cll_rst_sync`.

The reset nets are unbuffered until placement. The timing report after
synthesis therefore sets `CLL_PRE_PLACEMENT`, which removes the checks on
asynchronous reset pins. The layout flow leaves it unset, so recovery and
removal are checked once placement has buffered the reset trees.

## Layout

The whole design is well past 40,000 cells, so `make pnr` takes the units one
at a time at the default build, each as its own top with the same
configuration and constraints. The unit list is in `run.sh`.

A unit that is itself past 40,000 cells is laid out at a reduced build, set
through the environment, for example
`CLL_DEFINES="-D CLL_NUM_VC=2" bash syn/run.sh pnr build/pnr cll_tx_packer`.
The packer needs this, because it synthesizes to 137,637 cells at the default
build (`bash syn/run.sh synth build/synth_units cll_tx_packer`).
