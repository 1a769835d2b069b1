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
them runs in CI. A single design or unit can be named on the command line,
for example `bash syn/run.sh synth build/synth cll_crc64_gen`.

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
| beat buffer (`cll_rx_decode`) | 1,024 bits wide, at most 32 deep | 23 `fakeregfile_32x46` |

The fakeram7 macros are single-port without a write mask and the fakeregfile
macros have one write and one read port (the write mask is tied high). The PDK
gives them no behaviour, so `syn/models/` holds our own simulation models for
netlist simulation. They are kept out of `rtl/`. Their output changes only on a
read, and the wrappers depend on that to hold read data between reads as the
flop model does.

## Whole-design synthesis

`make synth` keeps the units of `cll_link` as modules of their own.
`config.mk` sets `SYNTH_HIERARCHICAL` for the whole design only, and Yosys
then keeps every module above the platform's keep size of 1,000 NAND2
equivalents (99 modules with the top at the default build) and flattens the
rest into them. Technology mapping calls ABC once for each kept module. Units
synthesized alone stay flat. The netlist is left in
`build/synth/cll_link/results/asap7/cll_link/base/1_2_yosys.v`, with the kept
units as modules and the RAM macros as instances of the PDK's fake macros,
which simulate with the models in `syn/models/`.

The flat run was slow because of ABC. Flattened, the whole design reaches ABC
as one network, which maps to about 708,000 cells, and the flow's speed script
runs five rounds of restructuring and mapping over it, then buffers and sizes
the gates against the timing of the whole network. That call was still
running when the run was stopped after an hour. With the units kept, the
largest network is the aligner with its deskew buffers (116,670 cells), and
the 99 calls take 1,492 s in all. We did not profile the flat call further, so we do
not know which of its steps takes the time. The next slowest step is Yosys'
memory priority pass (227 s), most of it on the aligner's deskew buffers,
where four lanes write one array.

## Timing after synthesis

The timing report after synthesis (`syn/timing.tcl`) gives the cell and macro
counts, the area from the LEF outlines, the worst setup slack at WC of each
capturing clock, and for the whole design the worst endpoint in each kept unit.
Clocks are ideal and the reset pins are not timed (see Constraints). These
figures come from `make synth` at the default build with the shortened
recovery loop, which took about 35 minutes on a shared eight-core machine (an
earlier run peaked at 3.8 GB).

| Figure | Whole design |
|---|---|
| Cells | 703,594 |
| Area | 133,453 um^2 (94,838 standard cells, 38,615 macros) |
| Macros | 127 (4 `fakeram7_256x256`, 36 `fakeregfile_128x64`, 64 `fakeregfile_64x64`, 23 `fakeregfile_32x46`) |
| Worst setup slack, `core_clk` | +538.4 ps, `u_rx_reorder` `release_q[1]` to `u_nak` `again_q[78]` |
| Worst setup slack, `lane_clk` | +2,326.4 ps, a lane FIFO word of `u_lane_adapter_tx` to `phy_tx_data_o`, under the one-period crossing bound |

The first whole-design run, before the recovery loop was shortened, missed
the core clock by 63.4 ps in the reorder engine's update of the NAK range
(nak_hi_q), through three modulo compares in series, 39 cells deep, with a
45-load net adding 627 ps. The engine now makes one compare per case against
the registered NAK front, and in the run above its worst path has 538.4 ps
of slack. The transmit lane adapter is next at 980.9 ps.

### Units

Each unit was also synthesized alone, flat, with the same configuration and
constraints (`bash syn/run.sh synth DIR UNIT`), so its ports
carry the 20% external delays. The last column is the unit's worst endpoint
in the whole-design run above. The sequencer, transmit lane adapter and
control fill were timed alone on the new transmit path (+566.0 ps, +1,378.0 ps
with 120,532 cells, and +1,218.6 ps). The reorder engine's figure alone is from
before its restructure. The netlist names the reorder engine's
nak_hi_q register after the mark_first signal that copies it, and the tables
give the register's own name. The packer (+929 ps, 137,637 cells), the decode
section (+529 ps) and the unpacker were timed alone before, and their RTL has
not changed since.

| Unit | Cells | Macros | Worst setup slack alone | Worst path alone | In the whole design |
|---|---|---|---|---|---|
| Sequencer with replay RAM and control fill (`cll_tx_seq`) | 15,744 | 4 | +949.2 ps | `cfg_i[49]` to `timer_q[13]` | +993.3 ps |
| Reorder engine (`cll_rx_reorder`) | 18,620 | 36 | +167.7 ps | `in_i[1102]` to `nak_hi_q[2]` | +538.4 ps |
| Aligner (`cll_rx_aligner`) | 123,140 | 0 | +1,082.3 ps | `word_i[656]` to `buf_wr_q[4]` | +1,447.4 ps |
| De-striper (`cll_lane_destripe`) | 10,565 | 0 | +1,420.9 ps | `col_first_i` to `beat_o[1025]` | +2,206.6 ps |
| Transmit lane adapter (`cll_lane_adapter_tx`) | not run alone | | | | +980.9 ps |
| Receive lane adapter (`cll_lane_adapter_rx`) | 46,570 | 0 | +2,035.7 ps | `flush_i` to `g_lane[1].u_fifo.r_pending_q` | +2,229.0 ps |
| Link training (`cll_ltssm`) | 2,858 | 0 | +1,226.7 ps | `rx_expected_i[3]` to `train_word_o[1016]` | +1,616.3 ps |
| Registers (`cll_regs`) | 12,289 | 0 | +1,541.6 ps | `paddr_i[2]` to `counter_q[503]` | +1,483.3 ps |
| Credit manager (`cll_credit_mgr`) | 991 | 0 | +1,831.2 ps | `sent_q[21]` to `credit_avail_o[28]` | +1,245.0 ps |

The units whose width grows with MAX_LANES were synthesized alone at
MAX_LANES 8, where a whole flit is one beat
(`CLL_DEFINES="-D CLL_MAX_LANES=8" bash syn/run.sh synth DIR UNIT`).

| Unit | Cells | Macros | Worst setup slack | Worst path |
|---|---|---|---|---|
| De-striper (`cll_lane_destripe`) | 36,036 | 0 | +1,351.4 ps | `col_first_i` to `beat_o[2049]` |
| Decode section with the FEC decoder (`cll_rx_decode`) | not run | | | |
| Reorder engine (`cll_rx_reorder`) | 26,008 | 34 | -141.3 ps | the NAK front update from `release_q` (-814.9 ps before the restructure) |
| Unpacker (`cll_rx_unpacker`) | stopped after 16 minutes in ABC | | | |
| CRC-64 generator (`cll_crc64_gen`) | 41,326 | 0 | +1,518.3 ps | `beat_i[1249]` to `beat_o[1857]` |
| CRC-64 checker (`cll_crc64_chk`) | 31,954 | 0 | +1,546.7 ps | `beat_i[870]` to `residue_o[30]` |
| FEC encoder (`cll_fec_enc`) | 26,312 | 0 | +1,640.4 ps | `beat_i[1606]` to `beat_o[1987]` |

At MAX_LANES 8 the reorder engine still misses timing alone, by 141.3 ps on
the NAK front update, after two attempts (814.9 ps before its restructure). The unpacker run was stopped after 16 minutes, still in
ABC, and the decode section was not run at MAX_LANES 8 for lack of time.

### Paths fixed

The figures before the change come from the same kept-unit synthesis of the
whole design.

| Path | Before | After | Change |
|---|---|---|---|
| lane word into the aligner's training check, to the deskew buffer write | -1,538.7 ps | +1,429.2 ps | training word CRC as one balanced XOR tree per bit |
| LTSSM width cap through the training word CRC into the transmit lane FIFO | -574.1 ps | +1,631.3 ps | same |

The CRC-32 of a training word (`cll_ltssm_ts_crc`) was written as the bitwise
loop over 28 bytes. Yosys kept it as a chain of 56 XOR levels, which ABC did
not rebalance. The module now works out, at elaboration, which data bits feed
each check bit, and XORs them in one tree. The loop remains as the reference
for that table and for the check value assertion.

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

Most units have far more port bits than their cells would give die edge at
40% utilization, and the pin placer then stops (PPL-0024). After synthesis
`run.sh` reads the port bits and cell area from the synthesis report and
lowers the core utilization until the die edge holds every port bit with 15%
to spare, at about one pin position per 0.099 um of edge. The link training
unit, for example, has 3,312 port bits and is laid out at about 4%
utilization. A unit timed alone also carries the port delays of the SDC on
both sides of every feed-through path, which the whole design does not.

Layout results so far (`make pnr` on the units named, each a separate run):

| Unit | Cells after synthesis | DRC violations | Unrouted nets | Setup WC | Hold WC | Setup BC | Hold BC |
|---|---|---|---|---|---|---|---|
| Registers (`cll_regs`) | 12,289 | 0 | 0 | +985.7 ps | +29.4 ps | +1,627.4 ps | +30.7 ps |
| De-striper (`cll_lane_destripe`) | 10,565 | 0 | 0 | +1,115.6 ps | +27.5 ps | +1,500.6 ps | +31.1 ps |
| Link training (`cll_ltssm`) | 2,917 | 0 | 0 | +1,059.8 ps | +21.4 ps | +1,389.2 ps | +30.9 ps |
| Credit manager (`cll_credit_mgr`) | 991 | 0 | 0 | +1,619.8 ps | +9.2 ps | +1,948.1 ps | +40.6 ps |

The first layout of the link training unit, before its training word CRC
became a balanced tree, missed setup at WC by 726.9 ps on the feed-through
from `lane_locked_i` to `train_word_o`. The other units have not been laid
out yet: the aligner, the transmit lane adapter, the receive lane adapter,
the decode section and the packer are past 40,000 cells and need a reduced
build or a split, and the sequencer, reorder engine, unpacker, CRC, FEC
encoder and control fill have not been run.
