# Caddis-LL

Caddis-LL is a flit-mode link layer for a four-lane chip-to-chip port at
64 Gb/s per lane, written in SystemVerilog. It moves 256 Gb/s each way in
256-byte flits with 224 bytes of payload, protected by four interleaved
Reed-Solomon codewords and a CRC-64, with selective replay from a 128-flit
buffer and four credited virtual channels. Messages enter and leave on
AXI4-Stream ports, and an APB4 port gives access to configuration, status,
counters, an error log and an interrupt.

```
 s_axis[4] -> packer -> sequencer --> CRC-64 --> control fill -> lane adapter -> PHY tx
                ^      (replay RAM) \-> FEC enc -/ (ack, NAK,   (striping, FIFOs)
                |           ^                       credit)
         credit manager     | ack, NAK, credit         ^
                ^           |                          |
 m_axis[4] <- unpacker <- reorder <- FEC dec, CRC <- destripe <- aligner <- PHY rx
                        (reorder RAM)

           link training (LTSSM)        registers (APB4, counters, IRQ)
```

## Features

- Four AXI4-Stream slave and four master ports, 512 bits wide, with TKEEP in
  whole 16-byte slots and messages of 16 to 256 bytes that may span flits
- Flits of 14 payload slots, an 8-byte link control word, a CRC-64 with the
  ECMA-182 polynomial and four RS(64,60) codewords over GF(2^8), each
  correcting two symbols, interleaved so that an 8-byte burst on one lane is
  corrected at every width
- 10-bit sequence numbers, cumulative ack, selective and go-back-N replay,
  re-NAK, replay timer and a replay count limit that retrains the link
- Reorder buffer for in-order release after a selective replay
- Cumulative per-channel credits, so a corrupted flit loses no credit
- Link training with deskew of up to 16 words, lane reversal, width degrade
  from x4 to x2 to x1 and retrain without message loss
- Core clock 360 MHz with a 1,024-bit datapath, lane clock 250 MHz
- Built with MAX_LANES 2, 4 or 8, NUM_VC 2 to 8, REPLAY_DEPTH and
  REORDER_DEPTH 32 to 256, and RX_VC_SLOTS 32 to 512

## Directory layout

| Directory | Contents |
|---|---|
| `rtl/` | RTL, the file list `cll_link.f` and lint waivers |
| `dv/` | Reference model, two-instance harness, unit testbenches, protocol model, mutant table |
| `doc/` | Interface specification, architecture, verification plan, design review |
| `syn/` | Synthesis and layout configuration for ASAP7 |
| `sw/` | Register header `cll_regs.h` |
| `scripts/` | Scripts behind the make targets |

## Build and test

The flow needs Verilator 5, slang, Yosys with `read_slang`, Verible, rumur for
the protocol model, and Python 3 with the packages in `dv/requirements.txt`.
The reference model's Reed-Solomon code is checked against reedsolo from PyPI.

```
pip install -r dv/requirements.txt
make lint      # Verilator -Wall and slang on each shipped build
make test      # unit and top-level tests, with the measurements
make elab      # Yosys check for latches, loops, undriven and multi-driven nets
make model     # Murphi protocol model with rumur (outside CI)
make mutants   # one-line RTL faults against their tests
make netlist   # synthesized netlist in Icarus: reset from X and clean traffic (after make synth)
```

`make test` runs `TEST_JOBS` tests at a time (half the cores by default).
The harness, unpacker and register builds use `VERILATOR_JOBS` compile jobs
(2 by default), and the link tests of one configuration share one harness
build. `make mutants` judges `MUTANT_JOBS` rows at a time (4 by default).

CI runs `bash .ci/run`. `make synth` and `make pnr` run the ASAP7 flow outside
CI. `make pnr` lays out the default build unit by unit from one configuration
and SDC (`syn/config.mk`, `syn/constraint.sdc`), and a unit past 40,000 cells
(the packer) needs a reduced build, which has not been chosen yet.

## Measured results

All targets are at x4 with the default build, measured in the two-instance
harness or the FEC bench on fixed seeds. The goodput runs set the channel so
that the least round trip, from a flit at A's PHY transmit port to the flit
acking it at A's PHY receive port, is 400 to 408 ns.

| Target | Required | Measured by | Result |
|---|---|---|---|
| Payload slots filled under backlog, 16 to 256-byte messages over four channels | at least 97% | `make test` (link, test fill) | 100.00% on all four traffic mixes, both directions |
| Goodput with 1% of flits uncorrectable in bursts of 1 to 8, 400 ns round trip | at least 97% of error-free | `make test` (link_goodput, link_goodput_s2 to link_goodput_s5) | 98.97%, 98.98%, 98.59%, 98.94% and 99.00% at seeds 1 to 5 |
| Corrupted payloads accepted over 200,000 flits with random and burst symbol errors | zero | `make test` (fec_soak) | 0 of 200,000 |
| Last lane word of a clean flit to its first message word | at most 12 core cycles | `make test` (link, test latency) | at most 12, mean 9.02, over 2,512 flits |
| Setup slack at 360 MHz (core) and 250 MHz (lane), ASAP7 slow corner before placement | no negative slack | `make synth` | core +538.4 ps, lane +2,326.4 ps. 703,594 cells, 127 macros, 133,453 um^2 |

Other figures:

| Figure | Measured by | Result |
|---|---|---|
| Loss of a flit to the ack that frees its replay entry, against the 128-flit window (368.6 core cycles) | `make test` (goodput, MEASURED lines) | mean 347 to 367 cycles, worst 357 to 389 cycles over seeds 1 to 5 (A to B) |
| New data flits per flit time under backlog, all channels | `make test` (link_cases, link_lanes2_rate, link_lanes8_rate, link_*rate_rt400) | 100% at x2 and x4; at x8 93% over the default channel and 100% at the 400 ns round trip |
| RTL line and branch coverage | `make coverage` (outside CI) | 98.20% on the default and REORDER_DEPTH 32 builds before the last merges, 36 of 43 cover points hit |
| Unit layout, every net routed, no DRC violation, WC and BC slack | `make pnr` (units named in `syn/README.md`) | registers, de-striper, link training and credit manager: all nets routed, no DRC violation, no negative setup or hold slack at WC or BC. The other units are not laid out yet |

`make mutants` kills 28 of its 30 one-line faults and waives two as
equivalent in use, with the reasons in `dv/mutants/waived.list`. `make formal`
proves the credit manager by k-induction (including that the sender's credit
never exceeds the receiver's free space, at 32 and 512 slots) and checks the
lane FIFO, the reorder engine and the sequencer by bounded model checking
(depths in the test plan). `make model` checks the replay protocol, with the
NAK of a failed flit, at 3-bit sequence numbers and three data items:
4,596,955 states in 287 s.

CI runs `make ci`, which is `lint elab test formal mutants`. Coverage, the
protocol model, netlist simulation, synthesis and layout run outside CI.

## Known issues

- Synthesized alone at MAX_LANES 8, the reorder engine misses the core clock
  by 141.3 ps before placement (`CLL_DEFINES="-D CLL_MAX_LANES=8" bash
  syn/run.sh synth DIR cll_rx_reorder`). The path is the update of the NAK
  front from the oldest unreleased number. It was 814.9 ps before the
  restructure, and the default build meets timing in the whole design.
- At MAX_LANES 8 the unpacker's synthesis was stopped after 16 minutes and
  the decode section has not been synthesized, so neither is timed at that
  width. The transmit lane adapter was timed only inside the whole design.
- `make pnr` has laid out four units (registers, de-striper, link training,
  credit manager), each passing. The aligner, both lane adapters, the decode
  section and the packer are past 40,000 cells and need a reduced build or a
  split, which has not been chosen, and the other units have not been run.
- The synthesized netlist (`make netlist`) leaves reset from an unknown state
  with every control output known, but with its lanes looped back it trains
  at x4, takes messages and delivers none, and the cause is open. The check
  runs one netlist instance looped back to itself, not two instances or a
  netlist against an RTL instance, because those did not fit the memory of
  the machine.
- `make coverage` reached 98.20% of lines and branches and 36 of the 43 cover
  points before the last merges, and has not been rerun on this version. It
  fails while a cover point is missed, so it stays out of CI.
- The mutation table has 20 rows in control logic and 10 in data paths,
  against half in control logic. The data-path rows that even it out are not
  drawn yet. A trial draw showed that the draw script can pick a line that
  an earlier row already holds, so the script must skip such lines first.
- The two waived mutants (m10 and m16) rest on bench assertions, not on an
  eqy equivalence proof.
- A receiver with REORDER_DEPTH 32 facing a 128-flit window falls back to
  go-back-N on every reorder overflow. Nothing is lost or repeated, but the
  replays exceed the errors test's bound, which assumes selective replay, and
  the sender still reaches its replay limit and retrains (`make test`,
  link_unequal, a listed known failure).
- At MAX_LANES 8 with REPLAY_DEPTH 128 the window does not cover the loop
  over the harness's default channel (least round trip about 450 ns), so a
  new data flit leaves in 93% of flit times there, against 100% at the
  specification's 400 ns round trip. The rate test's window accounting then
  judges no flit time at all (`make test`, link_lanes8_rate, a listed known
  failure). A run at REPLAY_DEPTH 256 reached 100% of flit times.
- The receive latency is at most 12 core cycles, exactly the target, with no
  cycle to spare.
- The reorder engine's bounded proof runs to depth 8, because depth 10 did
  not finish within the 420 s limit after the NAK front and sent bound were
  added.
- The protocol model runs with three data items to finish within five
  minutes (4,596,955 states in 287 s on two threads).
- By reading the training rules only: a side that stays in configure keeps
  the width it chose from the partner's first TS_CONFIG, so when the partner
  fails a configure step and returns with a lower cap, both sides can step
  each other down the widths. The top-level test configure_race shows it
  and is listed as a known failure.
- The builds other than the default run only three top-level tests each
  (clean traffic, errors and a retrain under traffic) at seed 1, apart from
  the rate, degrade and reset tests at MAX_LANES 8 and the rate tests at
  MAX_LANES 2. Latency is measured at B only and goodput in the A to B
  direction only.
