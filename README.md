# Caddis-LL

Caddis-LL is a flit-mode link layer for a four-lane chip-to-chip port at
64 Gb/s per lane, written in SystemVerilog. It moves 256 Gb/s each way in
256-byte flits with 224 bytes of payload, protected by four interleaved
Reed-Solomon codewords and a CRC-64, with selective replay from a 128-flit
buffer and four credited virtual channels. Messages enter and leave on
AXI4-Stream ports, and an APB4 port gives access to configuration, status,
counters, an error log and an interrupt.

```
 s_axis[4] -> packer -> sequencer -> CRC-64 -> FEC enc -> lane adapter -> PHY tx
                ^      (replay RAM)                      (striping, FIFOs)
                |           ^
         credit manager     | ack, NAK, credit
                ^           |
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
build.

CI runs `bash .ci/run`. `make synth` and `make pnr` run the ASAP7 flow outside
CI. `make pnr` lays out the default build unit by unit from one configuration
and SDC (`syn/config.mk`, `syn/constraint.sdc`), and a unit past 40,000 cells
(the packer) needs a reduced build, which has not been chosen yet.

## Measured results

All targets are at x4 with the default build, measured in the two-instance
harness or the FEC bench on fixed seeds.

| Target | Required | Measured by | Result |
|---|---|---|---|
| Payload slots filled under backlog, 16 to 256-byte messages over four channels | at least 97% | `make test` (link, test fill) | 100.00% on all four traffic mixes, both directions |
| Goodput with 1% of flits uncorrectable in bursts, 400 ns round trip | at least 97% of error-free | `make test` (link_goodput, link_goodput_s2 to link_goodput_s5) | 98.17%, 96.74%, 94.59%, 96.29% and 98.84% at seeds 1 to 5, missed at seeds 2 to 4 |
| Corrupted payloads accepted over 200,000 flits with random and burst symbol errors | zero | `make test` (fec_soak) | 0 of 200,000 |
| Last lane word of a clean flit to its first message word | at most 12 core cycles | `make test` (link, test latency) | at most 11, mean 9.0, over 2,509 flits |
| RTL line and branch coverage | at least 90% | `make coverage` (default and REORDER_DEPTH 32 builds) | 98.20%, but 7 of 43 cover points missed |
| Setup slack at 360 MHz (core) and 250 MHz (lane), ASAP7 slow corner before placement | no negative slack | `make synth` | core -63.4 ps in the reorder engine, missed; lane +2,326.4 ps. 707,976 cells, 127 macros, 134,494 um^2 |

The mutation flow (`make mutants`) kills 28 of its 30 one-line faults and
waives two as equivalent in use, with the reasons in `dv/mutants/waived.list`.
`make formal` proves the credit manager by k-induction and checks the lane
FIFO, the reorder engine and the sequencer by bounded model checking (depths
in the test plan). `make model` checks the replay protocol at 3-bit sequence
numbers, 5,648,666 states in 131 s.

CI runs `make ci`, which is `lint elab test formal mutants`. Coverage, the
protocol model, synthesis and layout run outside CI.

## Known issues

- Goodput under 1% uncorrectable flits is 95.1% to 96.6% of error-free goodput
  against the 97% target. Every error burst stalls the sender on the 128-flit
  window, because the loop from a loss to its ack is about 420 core cycles
  (about 145 flit times). About 50 cycles each way come from the transmit
  queue, the lane skew and the receive pipeline, and a lost replay waits one
  to two re-NAK intervals. The goodput test stays in `make test` as a listed
  known failure.
- `make coverage` reaches 98.20% of lines and branches on the default and
  REORDER_DEPTH 32 builds but misses 7 of the 43 cover points of the test
  plan (six wait for planned tests, and one is hit only by a test that
  fails), so it fails and stays out of CI.
- Two numbers NAKed again in one re-NAK interval count as one in RX_RENAKS
  (`make test`, link_regs_renak, a listed known failure).
- A receiver with REORDER_DEPTH 32 facing a 128-flit window retrains after a
  reorder overflow, because the go-back-N NAKs of one overflow take the
  sender past its replay limit. Nothing is lost or repeated, but the errors
  test fails in that pair (`make test`, link_unequal, a listed known
  failure).
- The builds other than the default run only three top-level tests each
  (clean traffic, errors and a retrain under traffic), at seed 1, apart from
  the rate, rate_rt400, degrade and reset tests at MAX_LANES 8 and the rate
  and rate_rt400 tests at MAX_LANES 2.
- After a core reset, when the partner's start marker is lost once the
  partner has restarted, the reset side stays active without framing the
  partner's flits and the partner ends in down (test fresh_retry_marker, a
  known failure). A failed training step above x1 lowers the width but is
  not counted in LT_TRAIN_FAILURES (fresh_retry_hold, a known failure).
- At MAX_LANES 8 the 128-flit replay window does not cover the round trip,
  so under backlog a new data flit leaves in 88.0% to 88.7% of flit times over
  the harness's default channel and in 94.2% to 99.0% at the 400 ns round
  trip (`make test`, link_lanes8_rate and link_lanes8_rate_rt400). Every idle
  flit leaves with the window full, so the flit issue guarantee holds.
- The mutation table has 20 rows in control logic and 10 in data paths,
  against half in control logic, because each unit's odd share was rounded
  toward control. Rows can only be added, so the split stays.
- The two waived mutants (m10 and m16) rest on bench assertions, not on an
  eqy equivalence proof.
- The reorder and sequencer benches start from zero-initialized state rather
  than a random one.
- `make synth` misses the core clock by 63.4 ps at the slow corner before
  placement. The path is the reorder engine's update of the NAK range, three
  modulo compares in series, and it has not been fixed yet. Synthesized
  alone, the engine meets timing by 167.7 ps, and at MAX_LANES 8 it misses by
  814.9 ps on the same path. Every other unit has at least 1,002 ps of slack
  in the whole-design run (figures per unit in `syn/README.md`).
- At MAX_LANES 8 the unpacker's synthesis was stopped after 16 minutes and
  the decode section has not been synthesized, so neither is timed at that
  width. The transmit lane adapter is timed only inside the whole design.
- `make pnr` has laid out only the credit manager (no DRC violation, setup
  slack 1,620 ps at WC).
- The synthesized netlist (`make netlist`) leaves reset from an unknown state
  with every control output known, but with its lanes looped back it trains
  at x4, takes messages and delivers none. The cause is open. The check runs
  one netlist instance against itself, because two instances did not fit the
  memory of the machine.
