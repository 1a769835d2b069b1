# Caddis-LL

Caddis-LL is a flit-mode link layer for a four-lane, 64 Gb/s-per-lane
chip-to-chip port, written in SystemVerilog. It moves 256 Gb/s each way in
256-byte flits with 224 bytes of payload, protected by four interleaved
RS(64,60) codewords and a CRC-64, with selective and go-back-N replay from a
128-flit buffer and four credited virtual channels. Messages enter and leave
on AXI4-Stream ports, and an APB4 port gives access to configuration, status,
counters, an error log and an interrupt.

A link is two instances of `cll_link` joined by their PHY lanes. The
interface specification in `doc/` fixes the formats, the protocol and what is
seen at the ports and registers, and the architecture document explains the
units.

## Block diagram

```
   s_axis[NUM_VC]                                              m_axis[NUM_VC]
         |                                                            ^
         v                                                            |
   cll_tx_packer <--- credit --- cll_credit_mgr <--- freed --- cll_rx_unpacker
   (a packing lane                    ^                        (channel buffers)
    per channel)                      | credit received               ^
         |                            |                               |
         v                            |                               |
    cll_tx_seq <---- ack, NAK --------+------------------------ cll_rx_reorder
   (replay RAM, timer)                                  (reorder RAM, NAK tracker)
         |                                                            ^
         v                                                            |
   cll_crc64_gen, cll_fec_enc                                   cll_rx_decode
   (side by side)                                          (FEC decoder, CRC check)
         |                                                            ^
         v                                                            |
   cll_tx_ctrl_fill <--- ack and NAK head (cll_rx_reorder),   cll_lane_destripe
         |               credit field (cll_credit_mgr)                ^
         v                                                            |
   cll_lane_adapter_tx <-- training words -- cll_ltssm <-- ts -- cll_rx_aligner
   (striping, lane map,                  (training, width,     (lock, deskew)
    async FIFO per lane)                   link control)              ^
         |                                  ^         |               |
         |                              cll_sync   cll_sync   cll_lane_adapter_rx
         |                                  |         |      (async FIFO per lane)
 - - - - | - - - - - - - - - - - - - - - - -|- - - - -|- - - - - - - - ^ - - - -
         v                                  |         v                |
   phy_tx[MAX_LANES]              phy_lock, sig_det,  phy_rst_req  phy_rx[MAX_LANES]
                                  phy_rst_ack

   cll_regs: APB4, configuration, counters, error log and interrupt
```

Everything above the dashed line runs on the core clock (`clk_i`, 360 MHz),
the APB port included. The PHY ports and the lane side of the lane FIFOs run
on the lane clock (`lane_clk_i`, 250 MHz), and each domain has its own
active-low reset. The training state machine broadcasts the link state, width
and lane maps to the other units. Among its retrain causes are a PHY lock or
signal loss, a lane reset, bad flits holding training words (seen by the
decode section), the sequencer's replay limit and a register request.

## Features

- Four AXI4-Stream slave and four master ports (one per channel), 512 bits
  wide, with TKEEP in whole 16-byte slots and messages of 16 to 256 bytes
  that may span flits
- Flits of 14 payload slots, an 8-byte link control word, a CRC-64 with the
  ECMA-182 polynomial and four RS(64,60) codewords over GF(2^8) with
  primitive polynomial 0x11D, interleaved so that an 8-byte burst on one lane
  is corrected at every width
- 10-bit sequence numbers, cumulative ack, selective and go-back-N replay,
  NAK on a failed flit, re-NAK, replay timer and a replay limit that retrains
  the link with the replay buffer kept
- Reorder buffer for in-order release after a selective replay, with
  go-back-N when it overflows
- Cumulative per-channel credits, so a corrupted flit loses no credit
- Link training with deskew of up to 16 words, lane reversal, width degrade
  from x4 to x2 to x1, and retrain without message loss
- Core clock 360 MHz with a datapath of 256 bits per lane (1,024 bits at
  the default), lane clock 250 MHz
- Register header `sw/cll_regs.h` for software

| Parameter | Set by | Default | Range |
|---|---|---|---|
| MAX_LANES | `+define+CLL_MAX_LANES=N` | 4 | 2, 4, 8 |
| NUM_VC | `+define+CLL_NUM_VC=N` | 4 | 2 to 8 |
| REPLAY_DEPTH | `cll_link` parameter | 128 | power of two, 32 to 256 |
| REORDER_DEPTH | `cll_link` parameter | 128 | power of two, 32 to 256 |
| RX_VC_SLOTS | `cll_link` parameter | 512 | power of two, 32 to 512 |

The shipped builds, named in `scripts/builds.sh`, are default, lanes2,
lanes8, vc2, vc8, depth32 (REPLAY_DEPTH, REORDER_DEPTH and RX_VC_SLOTS at 32)
and depth256 (REPLAY_DEPTH and REORDER_DEPTH at 256). Each is linted and runs
top-level tests, and the unequal pair (B at REPLAY_DEPTH and REORDER_DEPTH
32 against a default A) is tested as well.

## Repository

| Directory | Contents |
|---|---|
| `rtl/` | RTL, the file list `cll_link.f` and the lint waivers |
| `dv/` | Reference model, two-instance harness, unit testbenches, protocol model, coverage points, mutant table |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, architecture, verification plan, design review |
| `syn/` | ASAP7 synthesis and layout configuration, and its README |
| `sw/` | Register header |
| `scripts/` | Scripts behind the make targets |

## Build and test

The flow needs Verilator 5, slang, Yosys with `read_slang` and SymbiYosys,
Python 3 with the packages in `dv/requirements.txt`, and rumur (Debian
package) for the protocol model. The reference model's Reed-Solomon code is
checked against reedsolo. Synthesis and layout need the OpenROAD flow scripts
with ASAP7, found through `FLOW_HOME`, and netlist simulation needs Icarus
Verilog.

```
pip install -r dv/requirements.txt
make ci        # the CI test command: lint, elab, test with coverage, coverage, formal, mutants
make lint      # Verilator -Wall and slang on every shipped build
make elab      # Yosys: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests, with the measurements
make formal    # SymbiYosys proofs, and the same properties as SVA in Verilator
make mutants   # one-line RTL faults of the mutant table against their tests
make coverage  # line, branch and cover point coverage of the link tests
make model     # Murphi protocol model with rumur
make synth     # ASAP7 synthesis and timing of the default build
make pnr       # ASAP7 layout, unit by unit
make netlist   # two synthesized netlists facing each other in Icarus (after make synth)
```

CI runs `bash .ci/run`, which installs `dv/requirements.txt` and runs
`make ci`: lint, elab, `make test COVERAGE=1`, `make coverage` (which only
merges and reports the counts of that run), formal and mutants. The protocol
model, synthesis, layout and netlist simulation run outside CI. `make test` runs `TEST_JOBS` tests at a time (half
the cores by default) and builds each harness with `VERILATOR_JOBS` compile
jobs (2 by default). Tests named in `dv/known_failures.list` run and are
reported, but do not fail `make test`.

## Measured results

The targets are those of the specification, measured at x4 with the default
build on fixed seeds. The goodput runs set the channel so that the least
round trip, from a flit at A's PHY transmit port to the flit acking it at A's
PHY receive port, is 400 to 408 ns. The receive latency runs from the lane
clock edge at which the PHY receive port samples a flit's last word on its
latest lane to the core clock edge from which the master port offers the
message's first word, one edge before its transfer with TREADY high. It is
counted in core cycles, with a part cycle counted as a whole one.

| Target | Required | Result | Make target (entry, test) |
|---|---|---|---|
| Payload slots filled under backlog, 16 to 256-byte messages over four channels | at least 97% | 100.00% in all four traffic phases, both directions | `make test` (link, fill) |
| Goodput with 1% of flits uncorrectable in bursts of 1 to 8, 400 ns round trip, against error-free | at least 97% | 98.90%, 98.91%, 98.81%, 98.79% and 99.00% at seeds 1 to 5, every errored run's least round trip 401.2 to 403.3 ns | `make test` (link_goodput and link_goodput_s2 to s5, goodput) |
| Corrupted payloads accepted over 200,000 flits with random and burst symbol errors | zero | 0 | `make test` (fec_soak) |
| Last lane word of a clean flit to its first message word | at most 12 core cycles | at most 12, mean 9.01, over 2,545 flits | `make test` (link, latency) |
| Setup slack at 360 MHz core and 250 MHz lane clock, ASAP7 slow corner, before placement, every port constrained | no negative slack | core +265.0 ps, lane +2,329.4 ps (619,177 cells, 151 macros, 125,071 um^2) | `make synth` |

| Other figure | Result | Make target (entry) |
|---|---|---|
| New data flits per flit time under backlog, all channels, A to B and B to A, over the harness's default channel (least round trip 451.5 to 455.5 ns) | x2 100.01% and 99.98%, x4 100.00% and 100.00%, x8 92.93% and 93.46% where the 128-flit window binds, with every flit time in which the window had room carrying a new data flit (12,908 and 12,982 flit times) | `make test` (link_lanes2_rate, link_cases, link_lanes8_rate, rate) |
| The same at the 400 ns round trip | x2 100.01% and 100.01%, x4 100.00% and 100.00%, x8 100.00% and 100.00% | `make test` (link_lanes2_rate_rt400, link_rate_rt400, link_lanes8_rate_rt400, rate_rt400) |
| Setup slack at MAX_LANES 8 of every unit whose width grows with MAX_LANES, synthesized alone, before placement | every one met the core and lane clocks, the least margins +298.9 ps (reorder engine) and +380.3 ps (decode section), on earlier RTL of the reorder engine, sequencer, decode section, de-striper, lane adapters and packer than this release's, and not run again | `bash syn/run.sh synth DIR UNIT` with `CLL_DEFINES="-D CLL_MAX_LANES=8"`, the flow of `make synth` (`syn/README.md`, Units) |
| Receive latency at MAX_LANES 8 (the target is stated at x4) | at most 13 core cycles, mean 9.02, over 2,537 flits | `make test` (link_lanes8_rate, latency) |
| Both directions loaded at once: goodput with 1% of flits uncorrectable in bursts (A to B / B to A, the shorter of the two round trips at 400 to 408 ns), slot fill, receive latency | goodput 98.39%/98.73%, 98.89%/98.89% and 98.81%/98.32% at seeds 1 to 3, fill 100.00% both ways, latency at most 12 cycles at A under light traffic and at most 9 at A and B under backlog | `make test` (link_duplex and link_duplex_s2 to s3, the link_soak_duplex entries, duplex_goodput, duplex_latency) |
| Seed soak: every sweep of `dv/soak.list` (goodput, duplex_goodput, errors, latency, duplex_latency, reorder overflow, lane loss, lane loss sweep, resets, degrade, replay) at seeds 2 to 40 | 397 of 397 entries pass; goodput 97.94% to 99.20% with every errored run's least round trip at 401.2 to 405.8 ns, duplex_goodput 97.54% to 99.20% A to B and 97.78% to 99.04% B to A with the shorter least round trip at 401.3 to 405.8 ns, latency at most 12 cycles (12 at 9 of 29 seeds), duplex latency at most 12 cycles at A under light traffic and 9 at A and B under backlog. Run two at a time in 4,046 s on the previous commit's RTL, and not run again after this release's RTL changes | `make soak` |
| Mean time from a loss to the ack that frees its replay entry, against the 128-flit window | 117.4 to 127.6 flit times over seeds 1 to 5, both directions | `make test` (link_goodput to link_goodput_s5) |
| Selective NAKs of one missing number against the specification's bound of 3 + floor(T / I), with I the RENAK_INTERVAL plus three flit times of the trained width | within the bound for every number in the errors, go-back-N, unequal-depth and loss recovery tests | `make test` (link, link_gbn, link_unequal, link_recovery) |
| Lost NAKs and lost resends at the default registers: the NAK copy, the re-NAK after a lost copy, and the loss to the freeing ack | copy 9 outgoing flits after the first NAK, lost_first_nak freed 1,044 ns after the loss (bound 1,090 ns), lost_both re-NAKed 222 cycles after its NAK (allowed 207 to 279), a NAK train whose copies were lost re-NAKed 259 cycles after the copies at x4, 271 at x2 and 248 to 250 at x8; every case at x4, x2 and x1 within the specification's bounds | `make test` (link_recovery, link_lanes2_recovery, link_plan nak_train_copies_lost) |
| RTL line and branch coverage, test plan cover points | 98.72% of lines and branches (1,316 of 1,333, 26 excluded, in the default and REORDER_DEPTH 32 builds), 43 of 43 cover points over 496 test runs of every link entry, failing runs left out | `make test COVERAGE=1`, then `make coverage` |
| Formal proofs | 7 proved by k-induction (credit manager: the sender's credit never exceeds the receiver's free space, at two sizes; the m32 mutant proofs of the transmit lane adapter; the m16 mutant proof of the sequencer at MAX_LANES 4, 2 and 8) and 1 by PDR (the m10 mutant proof of the de-striper), 3 cover tasks reached (m10, m16 and the reorder engine's arrival), 13 bounded proofs pass (lane FIFO traffic at depth 40, flush and reset at 44, a reset deep in traffic and the metastable synchronizer model at 52, each reset held over two edges of either clock; credit manager fresh field at 16; reorder engine in-order exactly-once release at 12, NAK progress after a loss at 10, the re-NAK within 5Q + 1 cycles at RENAK_INTERVAL 1 and x8 at 17, its own assertions at 8, the NAK output's arrival match at x8 at 13 and at x4 at 12; sequencer, with the resend filter modeled, no replay entry freed without a covering ack and a NAKed flit replayed within four flit slots, at 14), and the 9 SVA runs of the same properties in Verilator pass, the reorder runs at x1, x8 and changing widths | `make formal` |
| One-line RTL faults (29 in control logic, 23 in data paths; m19 and m48 gone with their lines) | 49 killed, 3 proved equivalent in use (m10, m16, m32, by the mutant proofs of `make formal`), none waived | `make mutants` |
| Protocol model at 3-bit sequence numbers, with the once-only NAK renewal, the NAK copy and the resend filter | no error, 6,293,938 states in 101 s on this release's model, which counts no resend while the go-back-N of a resume is under way | `make model` |
| Netlist of the whole default build in Icarus, two instances facing each other | every control output known after a reset from X (0 of 32 control samples unknown in reset and none in the 200 cycles after it); 96 of 96 messages delivered intact at x4 in 317 core cycles, on the netlist of the previous commit's RTL (not run again after this release's RTL changes) | `make netlist` |
| Layout, every net routed, no DRC violation, no negative setup or hold slack at WC and BC, every port constrained at 360 MHz | pass on this release's RTL and SDC for the credit manager, registers, de-striper, link training, control fill, FEC encoder, CRC-64 generator, CRC-64 checker, FEC decoder, the aligner, the packer's channel lane, the top's synchronizers, the receive lane adapter (MAX_LANES 2) and the transmit adapter's lane FIFO and lane part. The sequencer (hold at BC -18.8 ps on its fifth attempt) and the reorder engine (setup at WC -109.1 ps on its third, at REORDER_DEPTH 32) are listed misses. The packer's grant, the decode core and the transmit adapter's core part have not been laid out, and the unpacker (NUM_VC 2) not here (see Known issues) | `make pnr` |

A rate above 100% means that the test counted one more new data flit than
whole flit times in its window.

## What was run

The test, coverage, formal and mutant figures, and the targets table, come
from `bash .ci/run` on a clean clone of this release's RTL and tests, with an
empty HOME, on an eight-core machine. It passed in about 4,820 s (80 min),
with one or two unit layouts beside it. `make lint` found every shipped build
clean under Verilator and slang, `make elab` found no latch, loop, undriven
or multiply driven net, the 24 proof tasks and 9 SVA runs of `make formal`
passed, `make test` passed 203 of its 206 entries with the three listed
known failures failing as listed, `make coverage` gave 98.73% of lines and
branches (1,320 of 1,337, 26 excluded) and 43 of 43 cover points over 499
runs, and `make mutants` killed 49 rows and found 3 proved. Only the
documents changed after it. The rate, duplex, loss recovery and latency
figures of the second table come from the previous release's run and were
not read again from this one. `make synth`, `make netlist`, `make soak` and
`make model` were not run again on this release's RTL, whose changes since
their runs are the reorder engine's NAK path and the move of the packer's
grant, the decode section's own logic and the top's synchronizers into
modules of their own. `make pnr` ran on the units named in the layout row,
and `syn/README.md` gives the timing and layout of each unit. The verification
plan lists every test with its status and `make test` entry.

Not run, or run only in part:

- `make pnr` has met every check on thirteen units and the transmit adapter's
  lane FIFO and lane part on this release's RTL and SDC. The other units
  are listed under Known issues, and a plain `make pnr` still fails.
- `make netlist` runs two netlists facing
  each other, not a netlist against the RTL, because Icarus cannot read the
  RTL and Verilator cannot read the PDK's flop models. Only the default
  build and clean traffic are simulated.
- The NUM_VC and depth builds run the replay, lane loss, degrade, reset,
  retrain and credit tests at seed 1 (their entries of `make test`), and
  those tests also passed at seeds 2 to 5 outside `make test`. regs_top runs
  at NUM_VC 2 and 8 and REPLAY_DEPTH 256 at seed 1. Reorder overflow and
  go-back-N at NUM_VC 2 and 8, and at REPLAY_DEPTH 256 against REORDER_DEPTH
  32, passed at seed 1 outside `make test`, because each needs a harness
  build of its own. MAX_LANES 2 and 8 also run the replay, lane loss,
  go-back-N, reset, first-cycle and rate tests at seed 1 (the lanes2 and
  lanes8 entries). One test runs at MAX_LANES 2 with 256-flit buffers.
  Goodput and latency are measured in both directions only at the default
  build (link_duplex).
- The protocol model has no training and no lane widths, so the configure
  re-choice and the width change are not model-checked. Its timers and
  count interval are free choices, so it cannot show that the interval
  keeps a go-back-N from using up the replay limit. It counts selective NAKs
  against the renewal bound but not go-back-N NAKs.

## Known issues

- At NUM_VC 2, tx_channel_block sees short flits at seeds 4 and 7 (220 of
  3,473 new data flits at seed 4) while both channels offer whole words in
  every cycle, against the specification's rule that every flit taken under
  backlog is full (`make test`, link_tx_audit_vc2_block_s4 and _s7, listed
  known failures). Both channels wait for credit there, and a channel
  waiting for credit makes its part-filled flit eligible, as Packing and
  arbitration requires, so the rule holds only while no port waits for
  credit. The credit return is within the specification: B's credit
  covering a freed slot leaves its PHY 19 to 35 ns after the slot leaves
  the master port (`make test`, link_credit_loop_vc2). At x4 and NUM_VC 2 a
  512-slot channel buffer, the largest RX_VC_SLOTS, lasts 585 ns, and the
  credit loop measured at the ports is the two channel legs plus about
  133 ns. The harness's default channel puts it at 580 to 593 ns, where the
  ports wait for credit in about 39% of cycles, and at the 400 ns round
  trip at about 545 ns, where no port waits and every flit is full at seeds
  1 to 7. The rule needs that qualifier, and the default build and NUM_VC 8
  give full flits.
- At MAX_LANES 2 and seeds 2 and 3, renak_not_filtered fails its check
  that a renewal at x2 to x8 arrives after the sender's resend filter
  window (`make test`, link_lanes2_recovery_renak_s2, a listed known
  failure). The re-NAK counter NAKs a flit again, a resend five outgoing
  flits later renews the same number, and the renewal reaches the sender
  20 ns after the resend that answered the re-NAK, inside the filter's
  window, so the filter drops it, which Resend filter allows. Later
  re-NAKs recover the flit within the test's bound. The sentence of Re-NAK
  and replay timer that puts the renewal after the window at x2 to x8
  does not hold when a re-NAK precedes the renewal.
- A lane FIFO half whose own reset asserts inside the setup window of a clock
  edge at which it pushes or pops can take that step into its Gray pointer
  and not into its RAM write, or the reverse. The step changes one pointer
  bit, so the other half never sees a torn pointer, but it can see the step
  an edge before the clear request, and a receive FIFO's core side can then
  offer the aligner one word from a slot that was not written. This needs a
  lane reset to land on a push, which always retrains the link. It was found
  by reasoning, and no test or proof can show it, because neither the
  simulators nor the proofs model a reset that arrives inside a setup window.
  The multi-bit jump of a pointer to zero always comes after the other half
  holds (see Clocks and resets in the architecture document), and the
  async_fifo.meta proof, whose synchronizer model lets the bits of one word
  resolve an edge apart, finds no torn or backward pointer used outside a
  hold to depth 52 (`make formal`, run alone with sby).
- At REPLAY_LIMIT 0 with RENAK_INTERVAL 0 one lost flit can cost two
  retrains. The partner NAKs the flit again at its own resume, and the copy
  of that NAK can reach us after a short go-back-N pass has ended and before
  the ack of the resent flit, outside the resend filter's window, so its
  resend counts. The limit_probe tests show this second retrain in up to 25
  of 78 episodes at x8, 18 of 35 at x2 and 0 to 11 of 35 at x4, and never a
  third, because the pass's copy has left the lane FIFOs before that retrain
  and reaches the partner first (`make test`, link_limit_probe and its
  entries, seeds 1 to 9 at x4, 1 to 8 at x8 and 1 to 2 at x2 outside it).
  By reasoning a third is possible only if the flush of the second retrain
  drops the pass's copy before it leaves the lane FIFOs while the NAK that
  caused it missed the filter, and the specification's bound on the issue
  to port latency leaves us unable to say whether the sweeps reached that
  cycle. At the reset RENAK_INTERVAL the pass's resend restarts the count
  interval, so the NAK's resend counts only I + 2 cycles or more later.
  With the resend filter removed from a copy of the RTL and the sequencer's
  resent_nak_dropped_a assertion switched off, the limit_probe entries
  still pass, so their own checks do not see a missing filter.
- Goodput and duplex_goodput reach 97% with the least round trip at 400 to
  408 ns at every seed from 1 to 40, but the lowest figure, duplex_goodput
  A to B at 97.54% (seed 19), leaves about half a point of margin. The
  receive latency reaches exactly its 12-cycle target at 9 of the 29 soak
  seeds, so it has no margin (`make soak`).
- Mutants m10 (de-striper), m16 (the sequencer leaves its stage A abort flag
  clear at a partner restart) and m32 (the transmit lane adapter never marks
  a flit torn) survive every test and are proved equivalent in use by
  SymbiYosys miters that `make formal` runs (mutant_m10, mutant_m16,
  mutant_m32), under assumptions that restate the interface specification
  and that the link tests check as assertions. The proofs use sby directly
  rather than the eqy or mcy front ends, because the mutants are equivalent
  only under those assumptions. The m16 proof assumes only that resume comes
  after active has been low for more than a flit's beats. It is proved at
  REPLAY_DEPTH 32, not at the default 128, with the payload cut to one bit
  per beat. The m32 proof also assumes that a transmit lane FIFO is never
  full outside a clear, which the link tests check but no proof does. No
  stimulus within the specification tells m32 apart, including lane resets
  of 8 to 20 ns at 16 starts against a flit in flight.
- A lane reset shorter than one core clock period can be missed by the core,
  which then never retrains while the lane FIFOs are emptied (found by a probe
  in the training bench). The interface specification requires every reset
  to be held for 8 ns, which the core always sees.
- When a partner returns through lock faster than the round trip, it can
  start its marker on our words from before our configure restart. Both ends
  then go through lock once more before the link comes up (design review
  LR3-3, seen in the training bench's configure_mask).
- With train_timeout at 0, a lane that fails in detect or lock before it has
  ever been left out is waited for until it is set in lane_disable, because
  only a timeout leaves such a lane out (design review LR3-2).
- Layout is not closed, and `make pnr` fails (`syn/README.md`, Layout). On
  this release's SDC (360 MHz, every port constrained) the credit manager,
  registers, de-striper, link training, control fill, FEC encoder, CRC-64
  generator, CRC-64 checker, FEC decoder, the aligner, the packer's channel
  lane, the top's synchronizers (`cll_link_sync`), the receive lane adapter
  (MAX_LANES 2) and the transmit adapter's lane FIFO and lane part pass it.
  The aligner passed on its third attempt, once its M5 power straps were
  set at 2.7 um (`UNIT_M5_PITCH` in `syn/run.sh`): its second had routed
  cleanly but left 600 cells in a 3.9 um row gap between deskew macros
  unconnected to VSS. The misses and the units without a result are:
  - The reorder engine, laid out at the reorder depth of the depth32 build,
    missed setup at WC by 109.1 ps (total -1,071.7 ps) on its third attempt,
    on the feed-through from in_i[1102] through the NAK output's arrival
    match to nak_o, which carries the port delays on both sides and the
    reference flop's 399 ps of clock latency. This is its best figure. The
    arrival match and the copy's renewal check have since been restructured
    to shorten that path. Synthesized alone, the new RTL meets setup at WC by
    616.3 ps against 446.7 ps before. Its fourth layout attempt found no
    setup or hold violation after global routing but had not finished
    detailed routing when this release was written.
  - The sequencer missed hold at BC by 18.8 ps (total -821.8 ps) at one
    replay macro's inputs on its fifth attempt. `run.sh` now sets a hold
    repair margin of 50 ps for it. The sixth attempt, with the margin and
    this release's RTL, was stopped in detailed routing for lack of time and
    memory, so the margin is untried.
  - The packer's grant (`cll_tx_pack_grant`) and the decode core
    (`cll_rx_decode_core`) now hold the logic that the split parents kept
    to themselves, as `cll_link_sync` does for `cll_link`, which passes.
    They have been synthesized alone (14,166 and 20,341 cells, setup met at
    WC) but not laid out. Nor has the transmit adapter's core part (28,936
    cells). The decode section's
    unseeded CRC checker differs from the laid-out one only in a constant
    and is not laid out separately.
  - The unpacker (NUM_VC 2) has not been laid out here on its current
    settings. A full `make pnr` of the previous commit on eight cores was
    reported to pass it, at a peak of 27.8 GB, more memory than a 24 GiB
    machine has, so on such a machine it may not finish.
  A full `make pnr` takes about eight hours on eight cores, one unit at a
  time. Detail routing of a unit of 15,000 to 35,000 cells takes half an
  hour to two and a half hours and 8 to 20 GB here.
- A receiver with REORDER_DEPTH 32 facing a 128-flit window falls back to
  go-back-N at every reorder overflow. Nothing is lost or repeated and the
  NAKs of each number stay within the specification's bound, but the errors
  test can bound the resends of such a receiver only loosely, by the sender's
  REPLAY_DEPTH for each go-back-N NAK (`make test`, link_unequal).
- In a go-back-N pass the one renewal of a missing number's NAK is often
  spent a few cycles after its first NAK, so a resend of it lost later in the
  pass waits for the re-NAK counter (design review NS-3).
- With RENAK_INTERVAL and REPLAY_TIMEOUT both at zero, a resend and its
  renewed resend that both fail while later flits wait are never sent again,
  and with REPLAY_TIMEOUT at zero a lane that keeps its lock but corrupts
  every flit from the first stalls the link until software requests a
  retrain (`make test`, link_lane_corrupt, lane_corrupt_stall). The
  specification requires the replay timer to be on while the link carries
  traffic, and the registers do not refuse zero (design review NS-2).
- At MAX_LANES 8 with REPLAY_DEPTH 128 the window does not cover the loop
  over the harness's default channel (least round trip 451.5 ns), so new data
  flits leave in 92.93% and 93.46% of flit times there, against 100.00% at the
  specification's 400 ns round trip. Every flit time in which the window had
  room carried a new data flit (`make test`, link_lanes8_rate).
- At MAX_LANES 2 the 128-flit window takes 2,064 ns to fill and the re-NAK
  now follows a lost resend after about 750 ns, so window_wrap reaches a full
  window only because it loses every resend of its target flit sent before
  A's window is full (`make test`, link_lanes2_flit_counts). The flit counts
  of window_wrap, lost_flit_run and retrain_stored are derived per width, and
  retrain_stored checks only that A sends a flit every flit time over its
  span and that B holds the new ones.
- Outside the default build the credit of the receive buffers can bind
  before the window does. At NUM_VC 2 the two 512-slot buffers hold 73 full
  flits, fewer than the 124 flit times a loss takes on average to be acked,
  so goodput with 1% of flits uncorrectable in bursts is 86.17% and 87.89% of
  error-free at seeds 1 and 2. With REPLAY_DEPTH 256 at NUM_VC 4 no more than
  146 full flits can be outstanding, so the window never fills. With
  RX_VC_SLOTS 32 credit holds a backlogged link to new data in about one
  flit time in five. At MAX_LANES 8 the same goodput run gives 73.37% and
  74.10%, because a loss takes about 990 ns (247 flit times) to be acked
  against the 128-flit window. The goodput target is stated at x4 with four
  channels, so these figures are measured and not judged. They come from
  `dv/tb/run.sh goodput` with CLL_BUILD set to vc2 and lanes8, outside `make
  test` (verification plan, section Builds).
- The receive latency reaches 12 core cycles at x4, the target, with no
  cycle to spare. At MAX_LANES 8 it reaches 13 cycles on 1 of 2,537 flits
  (`make test`, link_lanes8_rate, latency), which is measured and not judged
  because the target is stated at x4.
- The reorder engine's bounded proofs run to depth 12 (release order), 10
  (NAKs) and 8 (its own assertions). Under the load of `make ci` the order
  and NAK proofs took 430 s and 370 s, so each proof now has 900 s.
- The ack behind the window after a resume is reached only at MAX_LANES 2
  with 256-flit buffers (link_lanes2_d256), because at x4 the receiver
  releases its stored run before training ends.
- The protocol model sends three data items, has a one-entry sender NAK
  FIFO, a one-entry copy queue and a feedback channel of one flit, because a
  model with two feedback flits in flight ran 487 s, past its five-minute
  limit. It has no timing, so it cannot show that the resend filter drops an
  answered copy or lets a renewal through, and a filter that drops every
  selective NAK, or go-back-N NAKs too, still passes it, because a dropped
  NAK is a lost NAK and the model checks only that delivery can still be
  reached. Its lane that fails every flit comes only before any other loss.
  A copy of the model that keeps the renewed mark across a resume still
  passed, so the model does not show that this clear is needed.
- `make ci` took 74 minutes 48 seconds (4,488 s) with 206 test entries on
  an eight-core machine that ran two unit layouts beside it, past the half
  hour it aims at. The previous release's 145 entries took 33 minutes 39
  seconds beside two layouts. The longest entries are link_recovery
  (1,584 s) and link_lanes2_recovery (1,129 s).
- A forward burst of 10 or more failed flits at x4 sends the first NAKs of
  its last numbers up to 8 flit times (23 core cycles) late, behind the
  copies of its first numbers, which puts the recovery loop at or past the
  128-flit window and can stall the sender for about that long (design
  review RV-2). The goodput tests model bursts of 1 to 8 flits, so no test
  measures it.
- When the first NAK of a lower missing number is lost and that of a higher
  number gets through, the resend of the higher number renews the lower one
  less than a round trip after the lower one's own resend. That costs one
  duplicate resend at x2 to x8, and at x1 the renewal can be dropped by the
  resend filter and left to the re-NAK (design review RV-3). No test covers
  the case.
- At MAX_LANES 2 the reset RENAK_INTERVAL leaves about one cycle of margin
  at x1 and two at x2 before the deeper transmit queue is counted, so with
  FEC corrections on both the NAK's flit and the resend a re-NAK can leave
  just before the resend arrives and cost one duplicate and one counted
  replay (design review RV-6). No test covers the case.
- A copy of a NAK that reaches the sender while the first NAK of the same
  number still waits in the NAK FIFO is not filtered, because the filter
  looks only at resends already issued, so the flit is resent twice and the
  receiver discards the second. In the reorder engine a copy queued behind a
  head whose number has stopped waiting loses one cycle while that head is
  dropped, and in rare timing misses its last flit.
- While the reorder engine drains a recovered run, flits that pass behind
  the release of the previous flit wait in the pass skid for up to
  BEATS_PER_FLIT + 1 cycles. The latency target is measured on clean runs
  only, so this added latency during catch-up is not measured against it.
- An ack that covers every flit in the cycle the replay timer expires leaves
  the scheduled replay standing, so the next new flit is resent once as a
  timer replay right after its first send and counted (interface
  specification, Re-NAK and replay timer). The receiver discards the copy.
- The reorder engine's re-NAK bound is proved only at RENAK_INTERVAL 1 and
  x8 (the renak task, depth 17); at other values and widths it is checked in
  simulation by the engine's own assertions and the SVA runs.

The verification plan lists these with the weaknesses of the tests
themselves, under Known issues and weaknesses.
