# Synthesis and layout

We build Caddis-LL for ASAP7 with the stock OpenROAD flow (ORFS). The flow is
not part of the repository. `FLOW_HOME` must point to its `flow` folder, and
yosys and openroad must be on the path. Every run writes into `build/` only.

| Target | What it does | Pass condition |
|---|---|---|
| `make synth` | Synthesizes the default build of `cll_link` and times it at the slow corner (WC) | no negative setup slack |
| `make pnr` | Takes each unit alone, at the build or split that `run.sh` gives it, through the flow to a routed layout | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC |
| `make netlist` | Simulates two instances of the netlist of `make synth` facing each other in Icarus, with the PDK's cell models and the RAM models in `models/` | control outputs known after a reset from an unknown state, and clean traffic at x4 delivered intact |

`make synth` and `make pnr` call `syn/run.sh`, which fails when a report line
it looks for is missing, and `make netlist` calls `scripts/netlist.sh`. None of
them runs in CI. A single design or unit can be named on the command line,
for example `bash syn/run.sh synth build/synth cll_crc64_gen`.

## Configuration

`config.mk` and `constraint.sdc` serve the whole design and every unit, and
`DESIGN_NAME` selects the top. `CLL_DEFINES` and `CLL_TOP_PARAMS` select a
reduced build (for example `CLL_DEFINES="-D CLL_NUM_VC=2"`).

Synthesis reads the RTL with the slang front end and defines `CLL_RAM_MACROS`,
which makes the RAM wrappers build any array of 4,096 bits or more from PDK
macros. Smaller arrays stay in flops. The flow would still accept an array of
exactly 4,096 bits in flops, but we take macros from that size on, because the
unpacker's channel banks at MAX_LANES 8 are 4,096 bits each, and in flops
their 256 Kbit kept ABC from finishing. The wrappers pick, for each RAM, one
macro type for full columns and at most one narrower type for the remaining
bits, choosing the pair with the least footprint including the 2 um placement
halo. At the default build, and for the channel banks at MAX_LANES 8, this
gives:

| RAM | Size | Macros |
|---|---|---|
| replay buffer (`cll_tx_seq`) | 256 x 1,024 bits | 4 `fakeram7_256x256` |
| reorder buffer (`cll_rx_reorder`) | 256 x 1,101 bits | 36 `fakeregfile_128x64` (2 rows of 18) |
| receive channel banks (`cll_rx_unpacker`) | 4 channels x 8 banks of 64 x 128 bits | 2 `fakeregfile_64x64` per bank, 64 in all |
| receive channel banks (`cll_rx_unpacker`), MAX_LANES 8 | 4 channels x 16 banks of 32 x 128 bits | 3 `fakeregfile_32x46` per bank, 192 in all |
| beat buffer (`cll_rx_decode`) | 1,024 bits wide, at most 32 deep | 23 `fakeregfile_32x46` |
| deskew buffers (`cll_rx_aligner`) | 4 lanes x 32 x 257 bits, 20 rows used | 6 `fakeregfile_32x46` per lane, 24 in all |

The fakeram7 macros are single-port without a write mask and the fakeregfile
macros have one write and one read port (the write mask is tied high). The PDK
gives them no behaviour, so `syn/models/` holds our own simulation models for
netlist simulation. They are kept out of `rtl/`. Their output changes only on a
read, and the wrappers depend on that to hold read data between reads as the
flop model does. A write with an unknown enable or address makes every row it
might have reached unknown, and a read of the row being written returns
unknown data.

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
running when the run was stopped after an hour. With the units kept, and
while the aligner still held its deskew buffers in flops, the largest
network was the aligner (116,670 cells), and the 99 calls took 1,492 s in
all. The next slowest step was Yosys' memory priority pass (227 s), most of
it on those buffers, where four lanes wrote one array. The buffers are now
RAM macros, and we did not time the steps of the last run. We did not
profile the flat call further, so we do not know which of its steps takes
the time.

## Timing after synthesis

The timing report after synthesis (`syn/timing.tcl`) gives the cell and macro
counts, the area from the LEF outlines, the worst setup slack at WC of each
capturing clock, and for the whole design the worst endpoint in each kept unit.
Clocks are ideal and the reset pins are not timed (see Constraints). These
figures come from `make synth` on the previous commit's RTL at the default
build, before the reorder engine's NAK path change and the move of the
packer's grant, the decode section's own logic and the top's synchronizers
into modules of their own, and it was not run again after them,
at 2,777.777 ps with every port constrained. The run took about 21 minutes on
an eight-core machine shared with test runs. Its SDC still timed
`phy_rst_req_o` on the core clock, because the lane port pattern named the
port without its bit index. With the pattern fixed, the timing step was run
again on the same netlist (synthesis does not read the SDC), and the request
bits are now timed on the lane clock. Every figure below is from that second
timing step and equals the first.

`make netlist` then simulated that netlist, two instances facing each other.
All 32 control output samples taken in reset were known, and so was every
sample in the 200 cycles after it. All 96 messages (12 per channel on each
side) arrived intact in 317 core cycles, with no error. Icarus compiled the
netlist in 122 s at 12.3 GB and simulated it in 303 s at 4.8 GB.

| Figure | Whole design |
|---|---|
| Cells | 619,177 |
| Area | 125,070.9 um^2 (84,004.7 standard cells, 41,066.1 macros) |
| Macros | 151 (4 `fakeram7_256x256`, 36 `fakeregfile_128x64`, 64 `fakeregfile_64x64`, 47 `fakeregfile_32x46`) |
| Ports without delay, unconstrained endpoints | 0 |
| Worst setup slack, `core_clk` | +265.0 ps, `u_rx_decode` `out_o[1102]` to `slot_q[7]` of the NAK copy queue in `u_rx_reorder` |
| Worst setup slack, `lane_clk` | +2,329.4 ps, a lane FIFO word of `u_lane_adapter_tx` (lane 0) to `phy_tx_data_o[215]` in its lane part, under the one-period crossing bound |

The core clock meets. Its worst path starts at the decode section's output
register, at bit 1102, the `first` flag of the beat, which selects the seq
of the arriving flit in the reorder engine. The NAK tracker compares that
seq with its head and copy registers to withhold a NAK whose flit arrives in
the same cycle, so the flag reaches the NAK output. The control fill puts
the NAK into the outgoing flit, and its pop comes back into the shift of the
copy queue, where the path ends at 2,473.1 ps. The previous run missed by
6.5 ps through the same NAK output, control fill and copy queue, starting at
the reorder engine's release register. The NAK output then matched the write
stage's fill of the entry, and the fill waits for the class of the flit,
which depends on that register. Matching the arriving flit on its seq took
the fill out of the chain. The same start point also reaches the transmit
lane FIFO words through the control fill (+404.9 ps) and the transmit
adapter's beat buffer (+603.6 ps). The sequencer is next at +844.4 ps, from
`acked_o[4]` to `resume_pass_q`.

### Units

Each unit was also synthesized alone, flat, with the same configuration and
constraints (`bash syn/run.sh synth DIR UNIT`), so its ports carry the 20%
external delays. The last column is the unit's worst endpoint in the
whole-design run above. Most units have changed since their run alone, and
the RTL column says what each run had. The training-only mark is the flag
that the aligner, the de-striper and the decode section carry for a flit
made of training words only, which the link training counts as a retrain
cause. The control fill has no flops, so the whole-design run gives it no
endpoint of its own. Its logic lies on the worst path above.

| Unit | RTL alone | Cells | Macros | Worst setup slack alone | Worst path alone | In the whole design |
|---|---|---|---|---|---|---|
| Sequencer with replay RAM (`cll_tx_seq`) | with the resend filter, before the go-back-N of a resume was left out of the replay count | 16,605 | 4 | +592.5 ps | the ack feedback to `gbn_q` | +844.4 ps |
| Reorder engine (`cll_rx_reorder`) | before the NAK output matched an arriving flit on its seq | 48,666 | 36 | +410.9 ps | `in_i[1102]` to `nak_o[10]`, through the arrival check into the NAK output | +265.0 ps |
| Aligner (`cll_rx_aligner`) | deskew buffers in RAM, before the training-only mark | 20,561 | 24 | +922.8 ps | `word_i[6]` to `g_buf[2].u_deskew.ram_count_q[1]` | +1,301.1 ps |
| De-striper (`cll_lane_destripe`) | before its lane index fix and the training-only mark | 10,565 | 0 | +1,420.9 ps | `col_first_i` to `beat_o[1025]` | +2,246.5 ps |
| Decode section (`cll_rx_decode`) | read port without `flush_i`, before the training-only mark | 86,226 | 23 | +1,348.2 ps | a syndrome register through the clean check and the 23-load read enable to a macro's `ren_in` | +1,269.3 ps |
| Packer (`cll_tx_packer`) | before the fix for words with no kept slot | 137,637 | 0 | +929 ps | not recorded | +1,242.3 ps |
| Unpacker (`cll_rx_unpacker`) | this release | 62,610 | 64 | +1,601.5 ps | not recorded | +1,688.5 ps |
| CRC-64 generator (`cll_crc64_gen`) | not run alone at the default build | | | | | +1,728.2 ps |
| FEC encoder (`cll_fec_enc`) | not run alone at the default build | | | | | +1,834.0 ps |
| Transmit lane adapter (`cll_lane_adapter_tx`) | before the lane FIFO reset changes | 120,532 | 0 | +1,378.0 ps | not recorded | +404.9 ps (lane FIFOs), +603.6 ps (core part), +2,329.4 ps (lane part) |
| Receive lane adapter (`cll_lane_adapter_rx`) | before the lane FIFO reset changes | 46,570 | 0 | +2,035.7 ps | `flush_i` to `g_lane[1].u_fifo.r_pending_q` | +2,292.3 ps |
| Link training (`cll_ltssm`) | earlier | 2,858 | 0 | +1,226.7 ps | `rx_expected_i[3]` to `train_word_o[1016]` | +1,713.4 ps |
| Registers (`cll_regs`) | earlier | 12,289 | 0 | +1,541.6 ps | `paddr_i[2]` to `counter_q[503]` | +1,367.4 ps |
| Credit manager (`cll_credit_mgr`) | this release | 991 | 0 | +1,831.2 ps | `sent_q[21]` to `credit_avail_o[28]` | +1,169.8 ps |

The units whose width grows with MAX_LANES were synthesized alone at
MAX_LANES 8, where a whole flit is one beat
(`CLL_DEFINES="-D CLL_MAX_LANES=8" bash syn/run.sh synth DIR UNIT`), each
run limited to 60 minutes. The RTL column says which RTL each row ran on.
Current means that the unit has not changed since, and for the decode section
the read port versions are described below. Only the two lane adapters have
flops on the lane clock.

| Unit | RTL | Cells | Macros | Worst setup slack, `core_clk` | Worst setup slack, `lane_clk` | Worst path |
|---|---|---|---|---|---|---|
| De-striper (`cll_lane_destripe`) | before the training-only mark | 39,261 | 0 | +1,351.3 ps | | `col_first_i` to `beat_o[2049]` |
| Decode section with the FEC decoder (`cll_rx_decode`) | before the read port change | 152,722 | 45 | -59.4 ps | | `flush_i` to `read_valid_q`, through two unbuffered nets of 47 and 46 loads |
| Decode section with the FEC decoder (`cll_rx_decode`) | read port without `flush_i`, enable from `buf_wr_q` | stopped after 60 minutes in ABC | | | | |
| Decode section with the FEC decoder (`cll_rx_decode`) | read port without `flush_i`, enable from the beat count, before the training-only mark | 153,522 | 45 | +380.3 ps | | `u_fec_dec.u_syndrome.syndrome_o[97]` to `read_valid_q` |
| Reorder engine (`cll_rx_reorder`) | earlier | 26,008 | 34 | -141.3 ps | | the NAK front update from `release_q` (-814.9 ps before the restructure) |
| Reorder engine (`cll_rx_reorder`) | once-only renewal, before the mark decode change | 26,624 | 34 | +36.6 ps | | `release_q[6]` to `u_nak.again_q[76]` |
| Reorder engine (`cll_rx_reorder`) | mark ranges decoded side by side | 27,794 | 34 | +778.9 ps | | `in_i[2126]` to `u_nak.aged_q[0]` |
| Reorder engine (`cll_rx_reorder`) | NAK copy queue and age counts | 30,742 | 34 | +194.2 ps | | `release_q[4]` (an unbuffered net of 43 loads) to `u_nak.head_seq_q[9]` |
| Reorder engine (`cll_rx_reorder`) | also the pass skid | 54,501 | 34 | +202.6 ps | | not recorded |
| Reorder engine (`cll_rx_reorder`) | NAK output withholds a number whose entry the write stage fills, copy queue drops dead entries at once | 57,879 | 34 | +298.9 ps | | `in_i[2126]` to `nak_o[9]` |
| Unpacker (`cll_rx_unpacker`) | earlier, banks in flops | stopped after 70 minutes in ABC | | | | |
| Unpacker (`cll_rx_unpacker`) | banks of 4,096 bits in macros | 113,697 | 192 | +1,561.5 ps | | `read_ptr_q` of a channel to a bank macro's `ren_in` |
| Aligner (`cll_rx_aligner`) | deskew buffers in RAM | 41,579 | 48 | +922.0 ps | | `word_i[1296]` to `g_buf[5].u_deskew.read_ptr_q[1]` |
| CRC-64 generator (`cll_crc64_gen`) | current | 41,326 | 0 | +1,518.3 ps | | `beat_i[1249]` to `beat_o[1857]` |
| CRC-64 checker (`cll_crc64_chk`) | current | 31,954 | 0 | +1,546.7 ps | | `beat_i[870]` to `residue_o[30]` |
| FEC encoder (`cll_fec_enc`) | current | 26,312 | 0 | +1,640.4 ps | | `beat_i[1606]` to `beat_o[1987]` |
| Control fill (`cll_tx_ctrl_fill`) | current | 4,377 | 0 | +1,218.6 ps | | `rx_ack_i[1]` to `beat_o[1885]` |
| Sequencer with replay RAM (`cll_tx_seq`) | before the resend filter | 18,754 | 32 | +452.5 ps | | `fb_i[24]` to `gbn_q` |
| Sequencer with replay RAM (`cll_tx_seq`) | resend filter and the count interval by width, before the go-back-N of a resume was left out of the count | 19,909 | 32 | +678.8 ps | | the ack feedback to `gbn_q` |
| Receive lane adapter (`cll_lane_adapter_rx`) | before the lane FIFO reset changes | 94,492 | 0 | +1,953.0 ps | +2,567.5 ps | `flush_i` to `g_lane[0].u_fifo.r_pending_q` (core), `r_state_q[0]` to `u_to_write_sync.meta_q[5]` of lane 0 (lane) |
| Transmit lane adapter (`cll_lane_adapter_tx`), modules kept | before the lane FIFO reset changes | 236,277 | 0 | +1,373.6 ps | +2,326.6 ps | `train_mode_i` to `room_o` (core), a lane FIFO word to `phy_tx_data_o[1000]` (lane) |
| Packer (`cll_tx_packer`) | before the fix for words with no kept slot | 137,637 | 0 | +928.6 ps | | `s_axis_tkeep_i[41]` to `events_o[6]` |

Before the change the decode section missed by 59.4 ps on the path from `flush_i` to
`read_valid_q`. Before placement the two nets on it are unbuffered, with 47
and 46 loads, and take 777 ps and 756 ps on single gates. The net of 46 loads
is the read enable of the 45 beat buffer macros. That run took about 35
minutes.

We now keep `flush_i` out of the beat buffer read port. The port reads as if
no flush were asserted, and `read_valid_q` alone applies the flush. A read that
the flush would have stopped is dropped, and no beat is written in a flush
cycle, so nothing changes at the ports. The first version took the read
enable from a compare against `buf_wr_q`. Each bit of that pointer already
drives the write address pin of every macro, so it put a second macro net in
series on the enable path. The enable now comes from a count of the beats in
the buffer, which drives no macro pin. The full run of the first version was
stopped at the 60-minute limit. The full run of the second, with a 90-minute
limit, met by +380.3 ps in 70 minutes on a machine shared with a layout,
another synthesis and a CI run. Its worst path runs from a syndrome register
through the clean check to `read_valid_q`.

To see the decode section's own paths in a run that finishes, we also
synthesized a copy in which the FEC decoder and the two CRC checkers were
replaced by registered stand-ins that drive every output from a flop. These
figures time the section's own logic only, not the unit. With the first
version the copy missed by 285.2 ps (46,013 cells) on `buf_wr_q[2]`, through
a 50-load net of 1,489 ps and then the 45-load read enable net, to the
macros' `ren_in`. With the beat count it met with +135.4 ps (44,484 cells),
its worst path running from `flush_i` through the 48-load write enable net
to `lcw_raw_q`.

The reorder engine missed alone at MAX_LANES 8 by 141.3 ps on the NAK front
update of the earlier release. On the RTL with the once-only renewal it met
by only 36.6 ps, through the idle window compare, the choice of the range
end, the count subtraction and the 128 range compares into the due bits, with
an unbuffered 42-load net on `release_q[6]`. Each kind of marked range (front
to a flit's seq, front to the window end, the front alone) now has its own
decode from the registered front, and the late classification of the flit
only picks one vector, which gives +778.9 ps. We did not separate that gain
from a different mapping of the `release_q` net.

The unpacker was stopped twice in ABC while its channel banks, 4,096 bits
each at MAX_LANES 8, were in flops. The RAM wrappers now take macros from
4,096 bits up, and the run took about 26 minutes. At the default build the
unpacker keeps its 64 macros and meets by +1,601.5 ps (62,610 cells). The
aligner's deskew buffers are now one RAM per lane behind the wrapper, 6
`fakeregfile_32x46` each, and the aligner meets by +1,112.7 ps at MAX_LANES
2 (10,207 cells), +922.8 ps at the default build (20,561 cells) and +922.0 ps
at MAX_LANES 8.

The transmit lane adapter at MAX_LANES 8 was synthesized with its modules
kept (`SYNTH_HIERARCHICAL=1 CLL_DEFINES="-D CLL_MAX_LANES=8" bash syn/run.sh
synth DIR cll_lane_adapter_tx`), so ABC mapped its eight lane FIFOs and its
own logic as separate networks, and the timing is still that of the whole
netlist. It took 28 minutes. The packer ran flat in 34 minutes. Its RTL uses
no constant that depends on MAX_LANES (it works in whole flits of 14 slots),
and at MAX_LANES 8 it gave the same 137,637 cells as the default build and
+928.6 ps against +929 ps.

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
| `core_clk` | `clk_i` | 2,777.777 ps (360 MHz) |
| `lane_clk` | `lane_clk_i` | 4,000 ps (250 MHz) |

Every port is timed against the clock of the logic that drives or receives
it. The PHY data ports (`phy_tx_*`, `phy_rx_*`), the reset request
(`phy_rst_req_o`) and the lane reset are on the lane clock, and so is the
released lane reset (`lane_rst_no`) of the top's synchronizers laid out
alone. Lock, signal
detect and the reset acknowledge enter core synchronizers, so they are on the
core clock with every other port. A unit without `lane_clk_i` (the link
training) has every port on the core clock. The lane FIFO laid out alone (`cll_async_fifo`, see
Layout) has a write clock (`wclk_i`) and a read clock (`rclk_i`) instead.
The SDC recognises it by its `wclk_i` port and reads `CLL_WRITE_CLOCK`
(`core` or `lane`, set by `run.sh`) to map the two ports to `core_clk` and
`lane_clk`. The ports on the lane clock's side (`r*` in the transmit
adapter's FIFO) then take the place of the PHY ports. Without
`CLL_WRITE_CLOCK` the SDC stops with an error. A design with neither
`clk_i` nor `wclk_i` (the transmit adapter's lane part, `cll_lane_tx_phy`)
has every port on the lane clock. Inputs and outputs get a maximum external delay of 20%
of the period. The minimum input delay is 2.5% of the period and the minimum
output delay is zero.

Both `make synth` and the sign-off of `make pnr` run OpenSTA's `check_setup`
for input ports without an input delay, output ports without an output delay
and unconstrained endpoints (`syn/unconstrained.tcl`). `run.sh` fails a run
whose count of any of them, or of any other warning of that check, is not
zero, or whose report lacks the count.

The input delays count from the clock arrival at a reference flop of the unit,
not from the ideal clock edge. Inside `cll_link` every core input is launched
by a flop of the neighbouring unit on the same clock tree, so the launch and
the capture both carry the tree's insertion delay. A unit laid out alone with
its input delays on the ideal edge would start every port-to-flop path with a
hold deficit of the whole insertion delay (no clock sink of the reorder engine
or the unpacker is reached in less than 354 ps at WC), and its input setup
checks would be optimistic by as much. With `set_input_delay -reference_pin`,
OpenSTA adds the clock arrival at the reference flop, at each corner, to both
the minimum and the maximum input delay once the clock is propagated. Before
CTS the clocks are ideal and the reference adds nothing. The lane inputs work
the same way against a flop on the lane clock, because we assume the PHY
launches its data from the lane clock it supplies. In the sequencer, for
example, the worst input hold path at BC runs from `flit_i[1262]` to
`flit_q[1262]`. Its launch starts at 312.1 ps, the clock arrival at the
reference flop (`a_abort_q`), and its capture at 353.1 ps.

The SDC picks, for each clock, the first edge-triggered flop of that clock by
instance name (in the credit manager, `advertised_q[0]`). In the layout flow
the SDC runs once, on the netlist after synthesis, and the flow writes it back
out after every stage with the pin name in place, so the same flop serves from
floorplan to sign-off. A unit with no flop on a clock gets its input delays
from the ideal edge. Nothing in the design gates a clock, so every flop of a
clock is a leaf of one tree that CTS balances, and any of them carries the
typical insertion delay.

The model assumes that the launching flop in the neighbouring unit sees its
clock arrive exactly when the reference flop does. It leaves out the skew
between those two flops in the whole design's tree, which no run of `make
pnr` builds. The skew inside the unit, between the reference flop and each
capturing flop, is timed. OpenSTA gives no clock reconvergence credit to a
path launched from the reference pin, so the buffers shared by the reference
flop and the capturing flop count with their early delay on one side and
their late delay on the other, which is pessimistic by a few ps. The minimum
input delay of 2.5% stands for the clock-to-output time of the launching
unit, which no run checks from that unit's side, because the minimum output
delay is zero.

An earlier version of the SDC added a fixed allowance of 45 ps (core) and
100 ps (lane) to the minimum input delay in place of the reference flop, the
least sink latency measured on the small units. It covered the large units'
insertion delay only in small part. The layout tables say which SDC each run
had. The sign-off report (`signoff.log`) prints the least and greatest clock
latency at each corner and the worst hold path from an input port, whose
launch shows the reference flop's clock arrival. Synthesis does not check
hold, and its clocks are ideal, so the figures of `make synth` do not depend
on the reference flop.

The flow passes the first `clk_period` setting in the SDC to ABC as its
delay target. Until the comment above that line was reworded, the flow's
parse took the word "in" from the comment instead. The ABC speed script of
the flow does not use the delay target, so the earlier netlists do not
depend on it.

The two clocks are asynchronous. Every crossing ends in a `cll_sync` first stage
or is an async FIFO word guarded by Gray pointers, so we bound all crossing
paths to one core period without clock latency and drop hold checks between
the clocks. We do not use `set_clock_groups`, because it would override the
bound and leave the Gray pointer skew unconstrained.

Paths from the reset ports (`rst_ni` and `lane_rst_ni`, or `wrst_ni` and
`rrst_ni` of the lane FIFO laid out alone) to asynchronous reset pins are
false paths, because resets assert asynchronously and release through
`cll_rst_sync`. Any other path from a reset port is timed. The lane reset
also enters a core synchronizer as data (`u_sync.u_lane_rst_core_sync`), and that
path is timed as a crossing under the one-period bound, from the lane clock's
input delay. In the whole-design run above it has +1,947.8 ps.

The reset nets are unbuffered until placement. The timing report after
synthesis therefore sets `CLL_PRE_PLACEMENT`, which removes the checks on
asynchronous reset pins. The layout flow leaves it unset, so recovery and
removal are checked once placement has buffered the reset trees.

## Layout

The whole design is well past 40,000 cells, so `make pnr` takes the units one
at a time, each as its own top with the same configuration and constraints.
The unit list is in `run.sh`, with two tables for the units that are past
40,000 cells at the default build. `UNIT_DEFINES` lays such a unit out at a
reduced build, the smallest step down that the project tests (MAX_LANES 2 or
NUM_VC 2). Where that still leaves it past 40,000 cells, `UNIT_SPLIT` lays out
its largest submodules instead, each as a top of its own at the default build
with the parameters its parent gives it (`UNIT_PARAMS`). The log of `make pnr`
names the build or the parts of each unit. `CLL_DEFINES`, `CLL_TOP_PARAMS` or
`CLL_WRITE_CLOCK` set in the environment replaces its table for every unit
named.

| Unit | Cells at the default build | Laid out as | Reason |
|---|---|---|---|
| Receive lane adapter (`cll_lane_adapter_rx`) | 46,570 | MAX_LANES 2, 23,156 cells | four lane FIFOs of 11,086 cells |
| Unpacker (`cll_rx_unpacker`) | about 66,100 | NUM_VC 2, 36,614 cells and 32 macros | four channel buffers of 13,373 cells and 12,588 cells of its own |
| Packer (`cll_tx_packer`) | 137,637 | `cll_tx_pack_lane`, one channel lane, 34,465 cells, and `cll_tx_pack_grant`, the grant and flit selection, 14,166 cells | at NUM_VC 2 its two lanes alone are about 67,700 cells |
| Decode section (`cll_rx_decode`) | about 82,600 | `cll_fec_dec` (TAG_W 67, about 28,700 cells), `cll_crc64_chk` (16,037 cells) and `cll_rx_decode_core` (TAG_W 67), everything else, 20,341 cells and 23 macros | the four codeword decoders (21,640 cells) do not shrink with MAX_LANES |
| Transmit lane adapter (`cll_lane_adapter_tx`) | 120,532 | `cll_async_fifo`, one lane FIFO (WIDTH 257, DEPTH 16), 19,986 cells, `cll_lane_tx_core` (28,936 cells) and `cll_lane_tx_phy` (3,315 cells) | at MAX_LANES 2 it is still 72,562 cells |
| Reorder engine (`cll_rx_reorder`) | 48,666 | REORDER_DEPTH 32 (the depth32 build), 33,907 cells and 18 macros | at MAX_LANES 2 it was still 41,203 cells, with 40 macros, before this release's NAK tracker and copy queue fixes |

The counts of whole units come from synthesis alone (`bash syn/run.sh synth
DIR UNIT`, with `CLL_DEFINES` set to the build for the reduced ones), and the
receive lane adapter's reduced count from `make pnr`. The counts of
submodules, and the sums marked "about", are the kept modules of `make synth`,
and `make pnr` checks the real count of each part after its own synthesis. At
the reduced builds the unpacker meets setup at WC by 1,605.3 ps after
synthesis. The aligner, with its deskew buffers now in macros, is 20,561
cells and 24 macros at the default build and is laid out whole.

The reorder engine shrinks little at MAX_LANES 2, because its pass skid
holds BEATS_PER_FLIT + 1 beats (five of 591 bits there, three of 1,103 at
the default build) and its NAK tracker does not depend on the lane count.
It is laid out at the reorder depth of the depth32 build instead
(`UNIT_PARAMS`), which keeps the default beat width, so the skid, the write
stage and the output register are laid out as they are in the default build,
while the NAK tracker and the RAM shrink to 32 entries (18
`fakeregfile_64x64`). Synthesized alone with `CLL_TOP_PARAMS="REORDER_DEPTH
32" bash syn/run.sh synth DIR cll_rx_reorder` it meets setup at WC by 446.7 ps
(`in_i[1102]` to `nak_o[2]`, the NAK output that now withholds a number whose
flit arrives in the same cycle), 965.3 ps with 32,225 cells before the
review fixes, and at MAX_LANES 2 (with `CLL_DEFINES`) by 697.4 ps before
them. With its modules kept (`SYNTH_HIERARCHICAL=1`)
the default build has 31,304 cells of the engine's own logic, 11,688 in the
NAK tracker with its copy queue and head finder, and 2,502 in the RAM, so a
split into its submodules would leave most of the engine out.

A split unit has no logic of its own beside its parts, so its parts together
hold all of it. The packer's grant, round robin and flit selection are in
`cll_tx_pack_grant`, and the decode section's flit records, correction
check, beat buffer and output stage are in `cll_rx_decode_core`, which
leaves the decode section with its two CRC checkers, its FEC decoder and the
core. The reset synchronizers and PHY status synchronizers of `cll_link`
itself are in `cll_link_sync`, which `run.sh` lays out as a unit of its own,
so every flop of the design belongs to a unit that `make pnr` takes. The
paths between two parts are timed on each part's side only, against the
port delays of the SDC. The packer's four lanes are the same module, as are
the transmit adapter's lane FIFOs. The decode section's two CRC checkers
differ only in the seed (`SEEDED`), a constant of the first state, and only
the seeded one is laid out. Synthesized alone (`bash syn/run.sh synth DIR UNIT`, with
`CLL_TOP_PARAMS="TAG_W 67"` for the decode core), the grant meets setup at WC
by 1,337.1 ps (`head_count_i[10]` to `flit_o[785]`), the decode core by
889.4 ps (`flush_i` to `buf_count_q[3]`) and the top's synchronizers (76
cells) by 1,947.8 ps on the core clock and 2,192.2 ps on the lane clock.

The transmit lane adapter is laid out as its three parts, which together
hold all of its logic. `cll_lane_tx_core` contains the beat buffer, the lane
roles, the column mover, the room budget and the framing check, all on the
core clock. The lane FIFOs write on the core clock and read on the lane
clock, and `cll_lane_tx_phy` pops them in lockstep into the PHY output
register on the lane clock. `run.sh` sets `CLL_WRITE_CLOCK=core` for the FIFO
part, so the SDC times `wclk_i` as `core_clk` and `rclk_i` as `lane_clk` (see
Constraints). The core part gets the parameters that the adapter gives it
(`UNIT_PARAMS`), and `LOOP_WORDS` keeps its default of TX_LOOP_WORDS, as in
the adapter. Every part is below 40,000 cells at the default build, so none
needs a reduced build. Each was synthesized alone at the default build:

| Part | Cells | Worst setup slack at WC | Worst path | Command |
|---|---|---|---|---|
| Lane FIFO (`cll_async_fifo`, WIDTH 257, DEPTH 16) | 19,986 | +1,730.3 ps | a word flop to `rdata_o[247]`, on the crossing bound | `CLL_TOP_PARAMS="WIDTH 257 DEPTH 16" CLL_WRITE_CLOCK=core bash syn/run.sh synth DIR cll_async_fifo` |
| Core part (`cll_lane_tx_core`) | 28,936 | +1,258.3 ps | `link_ctrl_i[17]` (a bit of `width_log2`) to `fifo_data_o[233]`, through the column mux | `CLL_TOP_PARAMS="FIFO_DEPTH 16 FILL_THRESHOLD 6" bash syn/run.sh synth DIR cll_lane_tx_core` |
| Lane part (`cll_lane_tx_phy`) | 3,315 | +2,313.7 ps | on `lane_clk`, every port on the lane clock (see below) | `bash syn/run.sh synth DIR cll_lane_tx_phy` |

What the split still leaves untimed is the wiring between the parts. Each
part times its side of a connection against the port delays of the SDC, so
the column words from the core part into the FIFOs, the FIFO fill and ready
back to `room_o` and `train_ready_o`, and the FIFO words into the output
register are each timed in two halves that no run joins. The lane part has
no `clk_i`, so the SDC puts every one of its ports on the lane clock. Its
first synthesis ran before that rule, with its FIFO-side ports on a core
clock without a source, and gave +1,581.7 ps on `fifo_valid_i[1]` to
`fifo_ready_o` with no hold check on those ports. The figure in the table
is from a run with the rule.

Most units have far more port bits than their cells would give die edge at
40% utilization, and the pin placer then stops (PPL-0024). After synthesis
`run.sh` reads the port bits and cell area from the synthesis report and
lowers the core utilization until the die edge holds every port bit with 15%
to spare, at about one pin position per 0.099 um of edge. The link training
unit, for example, has 3,314 port bits and is laid out at 3.9% utilization.
A unit timed alone also carries the port delays of the SDC on both sides of
every feed-through path, which the whole design does not.

Where a unit did not route at the configuration's 40% cap, 0.55 placement
density and 2 um macro halo, or its hold could not be repaired, `run.sh`
gives it a lower cap, a lower density or a wider halo (`UNIT_UTILIZATION`,
`UNIT_DENSITY` and `UNIT_HALO`), each entry with the trouble that the
earlier run had. The CRC-64 units and the
FEC decoder are XOR matrices that fill every track around them. The macros
of the reorder engine and the unpacker carry all of their 208 or 210 signal
pins on one long edge, on M4 at every second or third track, and M1 to M4
are blocked over the rest of the macro. Note that a lower utilization makes the die larger, and the
detailed router then needs more time and memory.

The table gives the layouts with every check met. Each row comes from `make
pnr` on the unit named, with the command in the last column, and from its
sign-off lines (`cll:` in `signoff.log`). `DIR` is the build folder. The SDC
column names the SDC of the run (see Constraints): this release's, or an
earlier one with its input delay model, the reference flop or the ideal
edge before it. The lane FIFO mapping added since changes no
constraint of these units. The utilization is the one the port rule gives
for the unit's synthesis result, and the density is the configuration's
unless the unit has an entry in `run.sh`. No row has a negative slack, so
the total negative slack is zero at both corners throughout. The least clock
latency is that of any clock sink at BC, from `report_clock_latency` in the
sign-off report.

| Unit | Build | SDC | Cells after synthesis | Utilization | Density | DRC violations | Unrouted nets | Setup WC | Hold WC | Setup BC | Hold BC | Least clock latency | Run time | Command |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| Credit manager (`cll_credit_mgr`) | default | this release | 991 | 40% | 0.55 | 0 | 0 | +1,618.8 ps | +92.8 ps | +1,946.7 ps | +48.5 ps | 50.0 ps | 4 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_credit_mgr` |
| Registers (`cll_regs`) | default | this release | 12,492 | 40% | 0.55 | 0 | 0 | +835.0 ps | +46.3 ps | +1,513.8 ps | +36.2 ps | 84.0 ps | 32 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_regs` |
| De-striper (`cll_lane_destripe`) | default | this release | 12,283 | 40% | 0.55 | 0 | 0 | +1,105.6 ps | +68.9 ps | +1,411.8 ps | +41.0 ps | 82.6 ps | 21 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_lane_destripe` |
| Link training (`cll_ltssm` with `cll_ltssm_select`, `cll_ltssm_causes` and `cll_ltssm_phy_reset`) | default | this release | 3,205 | 4.1% | 0.55 | 0 | 0 | +923.1 ps | +84.0 ps | +1,308.0 ps | +38.0 ps | 60.9 ps | 9 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_ltssm` |
| Control fill (`cll_tx_ctrl_fill`) | default | this release (no clocked sink, so no reference flop) | 3,353 | 5.7% | 0.55 | 0 | 0 | +868.6 ps | +69.4 ps | +1,301.3 ps | +69.4 ps | no clocked sink | 9 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_tx_ctrl_fill` |
| Receive lane adapter (`cll_lane_adapter_rx`) | MAX_LANES 2 | this release | 24,192 | 40% | 0.55 | 0 | 0 | +1,609.3 ps | +59.9 ps | +2,045.9 ps | +25.4 ps | core 82.8 ps, lane 102.3 ps | 31 min | `NUM_CORES=8 bash syn/run.sh pnr DIR cll_lane_adapter_rx` |
| FEC encoder (`cll_fec_enc`) | default | this release | 14,746 | 40% | 0.55 | 0 | 0 | +1,285.2 ps | +84.1 ps | +1,737.2 ps | +38.3 ps | 83.2 ps | 27 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_fec_enc` |
| CRC-64 generator (`cll_crc64_gen`) | default | this release | 20,745 | 25% | 0.40 | 0 | 0 | +1,050.2 ps | +86.1 ps | +1,611.0 ps | +39.0 ps | 108.8 ps | 55 min | `NUM_CORES=8 bash syn/run.sh pnr DIR cll_crc64_gen` |
| Transmit adapter lane FIFO (`cll_async_fifo`, WIDTH 257, DEPTH 16, write clock core) | default | this release | 19,872 | 40% | 0.55 | 0 | 0 | +1,306.4 ps | +54.8 ps | +1,781.2 ps | +25.4 ps | core 102.0 ps, lane 36.6 ps | 36 min | `NUM_CORES=8 bash syn/run.sh pnr DIR cll_async_fifo` |
| Transmit adapter lane part (`cll_lane_tx_phy`) | default | this release, every port on the lane clock | 3,315 | 19.3% | 0.55 | 0 | 0 | +2,084.1 ps | +104.4 ps | +2,242.8 ps | +51.7 ps | lane 79.3 ps | 9 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_lane_tx_phy` |
| FEC decoder (`cll_fec_dec`, the decode section's split part) | TAG_W 67 | this release | 30,122 | 25% | 0.40 | 0 | 0 | +1,413.5 ps | +79.0 ps | +1,817.3 ps | +35.9 ps | 121.5 ps | 24 min | `NUM_CORES=8 bash syn/run.sh pnr DIR cll_fec_dec` |
| CRC-64 checker (`cll_crc64_chk`, the decode section's split part) | default | this release | 15,992 | 25% | 0.40 | 0 | 0 | +1,103.5 ps | +103.8 ps | +1,681.2 ps | +47.8 ps | 43.8 ps | 19 min | `NUM_CORES=8 bash syn/run.sh pnr DIR cll_crc64_chk` |
| Packer channel lane (`cll_tx_pack_lane`, the packer's split part) | default | this release | 34,465 | 40% | 0.55 | 0 | 0 | +633.4 ps | +80.6 ps | +1,178.3 ps | +36.2 ps | 122.0 ps | 142 min | `NUM_CORES=4 bash syn/run.sh pnr DIR cll_tx_pack_lane` |
| Top-level synchronizers (`cll_link_sync`) | default | this release | 76 | 40% | 0.55 | 0 | 0 | +1,878.2 ps | +46.0 ps | +1,928.0 ps | +30.7 ps | core 30.8 ps, lane 25.5 ps | 4 min | `NUM_CORES=1 bash syn/run.sh pnr DIR cll_link_sync` |
| Aligner (`cll_rx_aligner`) | default | this release | 20,804 | 40% | 0.55, 4 um macro halos, M5 straps at 2.7 um | 0 | 0 | +422.8 ps | +76.9 ps | +1,373.9 ps | +13.5 ps | 110.6 ps, at a deskew macro | 171 min | `NUM_CORES=3 bash syn/run.sh pnr DIR cll_rx_aligner` |

The rows marked "this release" ran on this release's RTL with its SDC: the
core clock at 2,777.777 ps, every port on the clock of its logic with its
delays, input delays from a reference flop, and a sign-off that fails on
any port without a delay or an unconstrained endpoint (none in any of these
runs). They ran on an eight-core machine shared with test runs, and the
earlier ones also with a whole-design synthesis and one other layout. Every
unit that passed under the earlier SDC at 2,780 ps passes again here. The link
training row is from its new retrain cause, the
de-striper's from its training-only mark, and the lane FIFO's and the
receive lane adapter's from the FIFO's pointer reset through a reset
synchronizer. Those two ran alone on the machine beside test runs, with
eight router threads, at peaks of 8.3 GB and 9.7 GB.

The aligner passed on its third attempt, the first with its M5 straps at
2.7 um, in 171 minutes at a peak of 14.2 GB with three router threads,
beside another layout and a CI run. Its detailed router went from 6,892
violations after the first pass to 1,367, 978, 38, 4, 4 and 0, and the
final report found every cell connected to both supply nets. Its hold at
BC of +13.5 ps is the least margin of any unit that passed.

The packer's channel lane passed on its first attempt, at a peak of 12.7 GB
with four router threads, beside the aligner's layout. Its detailed router
went from 16,308 violations after the first pass to 3,690, 2,814, 141, 14
and 0.

On this release's SDC the CRC-64 generator passed again in 55 minutes with
eight router threads, its detailed router going from 3,909 violations after
the first pass to 833, 493, 1 and 0, at a peak of 12.8 GB. Before that it
passed on its third attempt, the first with its entry in
the placement table. Its two attempts at 40% and 0.55 had been stopped in
detail routing, with 3,773 violations at 80% of the router's first pass and
with 5,138 after it. At 25% the first pass left 4,788, and the router brought
them down to 877, 504, 6 and 0 in four more passes. Detail routing took
2 h 3 min and 11.0 GB at its peak, on a die 1.6 times as large (the run at
40% had reached 8.6 GB when it was stopped). In that run its worst setup path at WC ended at `beat_o[858]`, and its worst input
hold path at BC ran from `beat_i[446]` to `beat_o[446]` with +77.8 ps.

On this release's SDC the FEC decoder passed in 24 minutes with eight
router threads, its detailed router going from 5,563 violations after the
first pass to 713, 342, 9, 4, 4 and 0, at a peak of 13.1 GB. It had first
passed on its second attempt, the first with its entry in the placement
table (25% and 0.40, like the CRC-64 units), after its first attempt at 40%
was stopped in detail routing to keep two layouts under 16 GB.

The transmit adapter's lane FIFO and lane part passed on their first
attempts. On this release's RTL the FIFO's detailed router went from 3,434
violations after its first pass to 227, 61 and 0, and the receive lane
adapter's from 5,149 to 484, 163 and 0. The core part
has not been laid out. It changed after the split (the send bit of a
disabled lane), and its 28,936 cells at 40% come after the link training and
the aligner in the queue.

The other units are not laid out, or missed a check. These figures come from
the same runs of `make pnr`, read from the flow's logs (the CTS log for the
hold repair) where the run stopped early. The timing figures of a run that
stopped come from the last database it wrote, with placement parasitics and
propagated clocks. A run that failed global routing wrote its database before
the repair that follows global routing, so its figures are those after CTS.

| Unit | Build | Result | Figures |
|---|---|---|---|
| Reorder engine (`cll_rx_reorder`) | default | first attempt, release RTL with the allowance, stopped at CTS | 23,066 cells and 36 macros. The hold repair reached the buffer limit (RSZ-0060) after 6,219 buffers on 5,139 failing endpoints, with the worst hold at WC moved from -348.4 ps to -275.8 ps. The worst endpoints were bits of `out_o`, the output register that takes the incoming beat from the ports on the pass-through path |
| Reorder engine (`cll_rx_reorder`) | default | second attempt, reference flop, hold met at CTS, stopped in global routing with congestion (GRT-0116) after 81 min 47 s | 23,066 cells and 36 macros. The hold repair fixed all 1,996 failing endpoints (worst -138.6 ps, at RAM macro write data) with 5,885 buffers. After 30 congestion iterations global routing still had a total overflow of 245, in 227 congested regions of which 141 were vertical. After CTS: setup WC +185.2 ps, hold WC +54.6 ps, setup BC +1,226.2 ps, hold BC -15.8 ps. The worst input hold path (`in_i[110]` to `out_o[110]`) had +40.8 ps at BC, with the reference flop's clock at 313.7 ps. Least clock latency 258.2 ps at BC (354.1 ps at WC), at a macro |
| Reorder engine (`cll_rx_reorder`) | REORDER_DEPTH 32 | third attempt, the RTL before the NAK path change and this release's SDC, 20%, 0.45 and 6 um halos, `NUM_CORES=6`, finished in 46 min at a peak of 20.1 GB and failed only setup at WC | 33,827 cells. Every net routed with no DRC violation, the detailed router going from 8,811 violations after its first pass to 1,030, 501, 2, 1, 1 and 0. Setup WC -109.1 ps (total -1,071.7 ps), hold WC +81.3 ps, setup BC +763.8 ps, hold BC +17.5 ps (at a macro's write data). The failing endpoints are `nak_o` bits, on the feed-through from `in_i[1102]` (the arriving beat's first flag) through the NAK output's arrival match, which starts 955.0 ps into the cycle (the reference flop's clock at 399.4 ps plus the 555.6 ps input delay) and must leave 555.6 ps of output delay. Least clock latency 142.0 ps at BC, at a macro |
| Unpacker (`cll_rx_unpacker`) | NUM_VC 2 | first attempt, release RTL with the allowance, stopped at CTS | 36,614 cells and 32 macros. The hold repair reached the buffer limit after 8,557 buffers, with the worst hold at WC moved from -346.7 ps to -158.6 ps. Every worst endpoint was a bit of `extract_slot_q`, which takes the slots of the incoming beat from the ports |
| Unpacker (`cll_rx_unpacker`) | NUM_VC 2 | second attempt, reference flop, hold met at CTS, stopped in global routing with congestion (GRT-0116) after 76 min 36 s | 36,614 cells and 32 macros. The hold repair fixed all 685 failing endpoints (worst -159.4 ps, at RAM macro write data) with 3,043 buffers. After 30 congestion iterations global routing still had a total overflow of 65, in 59 congested regions of which 47 were vertical. After CTS: setup WC +938.4 ps, hold WC +23.6 ps, setup BC +1,204.7 ps, hold BC -0.2 ps. The worst input hold path (`in_i[928]` to `extract_slot_q[928]`) had +10.2 ps at BC. Least clock latency 262.2 ps at BC (354.5 ps at WC), at a macro |
| Sequencer (`cll_tx_seq`) | default | first attempt stopped at CTS | 15,529 cells. The hold repair reached the resizer's buffer limit after 4,060 buffers, with the worst hold at WC moved from -381.2 ps to -320.0 ps. Every worst endpoint was a bit of `flit_q`, the input flit register that the ports feed directly |
| Sequencer (`cll_tx_seq`) | default | second attempt, release RTL with the allowance, stopped at CTS | 15,557 cells. The hold repair reached the buffer limit after 4,101 buffers on 2,251 failing endpoints, with the worst hold at WC moved from -317.8 ps to -275.2 ps, again on `flit_q` |
| Sequencer (`cll_tx_seq`) | default | third attempt, reference flop, hold met at CTS, stopped in detail routing after 27 min 8 s, to free memory for a netlist simulation and because it could not finish in the time left | 15,557 cells. The hold repair at CTS fixed all 287 failing endpoints (worst -30.4 ps, at RAM macro write data) with 543 buffers, and the one after global routing added 1,407. Global routing left no overflow. The detailed router had reached 40% of its first iteration with 986 violations, at 8.3 GB. After global routing: setup WC +111.9 ps, hold WC +53.4 ps, setup BC +1,057.1 ps, hold BC +6.2 ps. The worst input hold path (`flit_i[1262]` to `flit_q[1262]`) had +54.6 ps at BC, with the reference flop's clock at 312.1 ps. Least clock latency 273.1 ps at BC (371.1 ps at WC) |
| Sequencer (`cll_tx_seq`) | default | fourth attempt, current RTL and SDC, 30%, 0.45 and 4 um halos, `NUM_CORES=4`, stopped in detail routing in its second pass, with the session that ran it | 15,557 cells. The hold repair at CTS fixed its one failing endpoint with one buffer, and the one after global routing fixed 321 with 458 buffers. Global routing left no overflow. The detailed router ended its first pass with 4,427 violations after about 21 minutes and had started the second, at 12.6 GB. After global routing: setup WC +169.0 ps (at `gbn_q`), hold WC +67.2 ps, setup BC +1,107.0 ps, hold BC +22.1 ps (at replay macro write data), no negative slack. Least clock latency 239.8 ps at BC (343.7 ps at WC) |
| Sequencer (`cll_tx_seq`) | default | fifth attempt, RTL with the resend filter and current SDC, 30%, 0.45 and 4 um halos, `NUM_CORES=4`, finished in 81 min at a peak of 14.1 GB and failed only hold at BC | 16,605 cells. Every net routed with no DRC violation. Setup WC +179.0 ps, hold WC +66.8 ps, setup BC +1,273.2 ps, hold BC -18.8 ps (total -821.8 ps), at the address and write data inputs of one replay macro (`g_col[1]`), whose clock pin the tree reaches at 249.6 ps at WC against 366.4 ps for the latest flop, 116.7 ps of skew. Least clock latency 169.9 ps at BC, at a macro |
| Packer grant (`cll_tx_pack_grant`) | default | not run | |
| Decode core (`cll_rx_decode_core`) | TAG_W 67 | not run | |
| Transmit lane adapter (`cll_lane_adapter_tx`) | core part | not run | 28,936 cells after synthesis (see above). The lane FIFO and the lane part pass (table above) |
| Sequencer (`cll_tx_seq`) | default | sixth attempt, this release's RTL, 30%, 0.45, 4 um halos and a hold repair margin of 50 ps, `NUM_CORES=4`, stopped at 70% of the detailed router's first pass with 2,000 violations, to free memory for a CI run | 16,878 cells. No figure after routing |
| Aligner (`cll_rx_aligner`) | default | second attempt, 4 um halos, `NUM_CORES=4`, routed with every net and no DRC violation in 80 minutes at a peak of 10.0 GB, and failed the flow's final report on power connectivity | 20,804 cells and 24 macros. The detailed router went from its first pass to 0 violations. The final report stopped with PSM-0069 (VSS connectivity) after listing 600 cells in row segments between x = 55.4 um and 59.3 um, a 3.9 um gap between deskew macros that no M5 strap crosses at the platform's 5.4 um pitch. `run.sh` now gives the aligner M5 straps at a 2.7 um pitch (`UNIT_M5_PITCH`), and the third attempt with it passed (table above) |
| Aligner (`cll_rx_aligner`) | default | first attempt, release RTL and current SDC, 40%, 0.55, 2 um halos, `NUM_CORES=4`, still in detail routing at the release, with 6,010 violations after the router's first pass and 982 after its second | 20,561 cells and 24 macros. The hold repair at CTS fixed 43 failing endpoints with 61 buffers. Global routing left no overflow (27% of the routing resources used). The hold repair after global routing found 186 failing endpoints and stopped with 83 buffers and "unable to repair all hold violations" (RSZ-0066), leaving -71.3 ps and a total of -1,266.9 ps, all at the write data of lane 2's deskew macros. The global route report then gives hold BC -61.7 ps, from `word_i[695]` through seven buffers to a macro's `wdata_in`: the macro's clock pin is reached at 414.7 ps through a leaf buffer that drives four macro clock pins with a 628 ps slew and 264 ps of wire. No setup violation at either repair |

The reorder engine and the unpacker missed after two attempts. With the fixed
allowance they and the sequencer failed a hold check between their ports and a
wide input register, against the insertion delay of the unit's own clock tree,
which the allowance covered only in small part. With the reference flop the
hold repair of all three finished at CTS, and the worst hold before repair
moved to the RAM macros' write data, whose clock arrives up to about 200 ps
after the flops' (the macros have a tree of their own). The reorder engine
and the unpacker then failed global routing on local congestion, with about
30% of the routing resources used overall. The placement table now gives
both a 20% cap, a density of 0.45 and 6 um macro halos. With them, the
reorder engine's third attempt, at the reorder depth of the depth32 build,
routed cleanly and met hold, but missed setup at WC by 109.1 ps on the path
from `in_i` through the NAK output's arrival match to `nak_o`. Alone, that
path is a feed-through that carries both port delays and the reference
flop's latency, and in the whole design it runs from the decode section's
output register to the copy queue and meets by +265.0 ps before placement.
Since that attempt the NAK tracker compares the arriving seq from the
beat and from the copy held since the flit's first beat side by side, and
the first flag only picks one of the results. The copy's renewal check now
takes the copy's offset from E, which is ready from registers, in place of
an offset from the range start that the renewal itself selects, so the
beat's seq reaches the NAK output through one subtraction and one compare
instead of two of each. The reorder unit tests (the review, probe and
unit entries of `make test`) pass on this RTL. Synthesized alone at
REORDER_DEPTH 32 it now meets setup at WC by 616.3 ps (34,544 cells,
`in_i[1038]` to `nak_o[10]`) against 446.7 ps before. Its fourth layout attempt, on this
RTL with the same settings and `NUM_CORES=6`, found no setup or hold
violation to repair after global routing and was still in detailed routing
(9,114 violations after the router's first pass) when these notes were
written, so the reorder engine stays a listed miss with the third attempt as
its best figure. The unpacker at NUM_VC 2 has not been laid out
here with the new settings. A full `make pnr` of the previous commit on
eight cores was reported to pass it, in 75 minutes at a peak of
27.8 GB, which is more memory than a 24 GiB machine has.

The sequencer's fifth attempt failed only hold at BC, by 18.8 ps at one
replay macro's inputs, where the repair after global routing had left
about +22 ps in the fourth. Nothing repairs hold after detailed routing, so
`run.sh` now has the repairs at CTS and after global routing aim for 50 ps
of hold slack (`UNIT_HOLD_MARGIN`, the flow's `HOLD_SLACK_MARGIN`). That
tightens the repair target only and leaves every check of the sign-off as
it was. The sixth attempt with it was stopped in detailed routing (table
above), so the margin has not yet been seen to close the hold. Its fourth attempt
was stopped in the router's second pass, so after four attempts the
sequencer is listed as a miss, with the figures of that attempt as its
best. Like the CRC-64 generator and the FEC decoder, whose routers went
from 4,788 and 5,230 violations to 0 in four more passes at 25%, it may well
route if left to finish, which takes about two hours. None of the runs with the reference flop shows a setup failure,
so we have no path to send back to the RTL. The only negative hold figures left (-15.8 ps in the reorder engine
and -0.2 ps in the unpacker, at BC) were measured after CTS, before the hold
repair that follows global routing, which those two runs never reached.

The aligner's first attempt shows the same kind of hold failure at the RAM
macros' write data, but here the repair could not close it, because one
leaf of the clock tree feeds four macro clock pins with a slew of 628 ps.
The flow repairs no hold after global routing, so unless detail routing
changes the figure, the sign-off of this attempt will fail hold, and it then
counts as the aligner's first miss.

The cause was the macro placement. At 2 um the deskew macros were placed in
rows with gaps of about 4 um, and the platform removes placement rows within
2 um of a macro, so no cell could sit between two macros. Some clock pins
faced such a gap, so their leaf buffers had to sit outside the macro block,
with long wires to the pins. The aligner now has a 4 um halo in `run.sh`,
which leaves rows beside every macro. We took the aligner alone through the
flow up to global routing only (the `cts` and `grt` targets of the flow's
Makefile, called as `run.sh` calls it, with `NUM_CORES=2`, 40% and 0.55),
four times, and read the clock and the hold at the 24 macros with
`syn/macro_clock.tcl` through the flow's `make run` (`CLL_STAGE=4_cts` or
`CLL_STAGE=5_1_grt`). It uses placement parasitics after CTS and global
route parasitics after global routing. Arrivals are the least over the
corners (BC), and slews the worst. The clustering runs give the clock tree
`-macro_clustering_size 2 -macro_clustering_max_diameter 10` through
`CTS_ARGS`, one leaf per macro in place of the tool's four clock pins within
50 um.

| Halo | Macro clustering | Macro clock after CTS | Flop clock after CTS | Macro clock after global routing | Flop clock after global routing | Hold repair after global routing |
|---|---|---|---|---|---|---|
| 2 um | default, 12 leaves | 214 to 299 ps, slew up to 262 ps | 207 to 232 ps | 168 to 414 ps, slew up to 660 ps | 166 to 187 ps | 186 failing endpoints (worst -156.7 ps), stopped with RSZ-0066 after 83 buffers at -71.3 ps (total -1,266.9 ps) |
| 2 um | one macro per leaf, 23 leaves | 174 to 287 ps, slew up to 312 ps | 212 to 238 ps | 145 to 331 ps, slew up to 497 ps | 168 to 189 ps | 228 failing endpoints (worst -111.9 ps, lane 1), stopped with RSZ-0066 after 36 buffers at -35.8 ps (total -746.4 ps) |
| 4 um | one macro per leaf | 171 to 286 ps, slew up to 301 ps | 211 to 231 ps | 134 to 214 ps, slew up to 240 ps | 169 to 184 ps | no hold violation |
| 4 um (committed) | default, 13 leaves | 209 to 249 ps, slew up to 93 ps | 205 to 225 ps | 158 to 190 ps, slew up to 93 ps | 167 to 181 ps | no hold violation |

The first row repeats the first attempt's repairs exactly (43 endpoints
fixed with 61 buffers at CTS, then the figures above). One leaf per macro
alone halved the hold deficit but left the macros in the gaps late. In both
runs with one leaf per macro, one macro's clock pins hung directly on a
branch buffer of the tree, on a net of 15 or 16 pins. With the 4 um halo the
default clustering did better than one leaf per macro, so we kept the
default. In the committed setting the SDC's reference flop is reached at
175.6 ps, the hold repair at CTS fixed 28 endpoints with 35 buffers, and
after global routing, which left no overflow (26.5% of the routing resources
used), setup was +453.6 ps at WC and +1,336.6 ps at BC and hold +54.4 ps at
WC and +15.9 ps at BC, with +23.7 ps at the macros' write data. Floorplan
and placement took 11 minutes and the global routing step 15 minutes, 11 of
them in pin access. These are global route figures only. The full layout with the 4 um
halo has not run, and only its sign-off can say whether the aligner passes,
because detail routing changes the parasitics and no hold repair follows it.
The full attempt is `NUM_CORES=4 bash syn/run.sh pnr DIR cll_rx_aligner`.

The first layout of the link training unit, before
its training word CRC became a balanced tree, missed setup at WC by 726.9 ps
on the feed-through from `lane_locked_i` to `train_word_o`.
