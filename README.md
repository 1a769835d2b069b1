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
```

CI runs `bash .ci/run`. `make synth` and `make pnr` run the ASAP7 flow outside
CI.

## Measured results

All targets are at x4.

| Target | Required | Measured by | Result |
|---|---|---|---|
| Payload slots filled under backlog, 16 to 256-byte messages over four channels | at least 97% | `make test` (fill) | not yet measured |
| Goodput with 1% of flits uncorrectable in bursts, 400 ns round trip | at least 97% of error-free | `make test` (goodput) | not yet measured |
| Corrupted messages over 200,000 flits with random and burst symbol errors | zero | `make test` (FEC soak) | not yet measured |
| Last lane word of a clean flit to its first message word | at most 12 core cycles | `make test` (latency) | not yet measured |

## Known issues

- The receive and transmit units are being integrated; see the test plan.
