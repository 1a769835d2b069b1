============================
Caddis-LL verification plan
============================

We verify Caddis-LL against the interface specification, not against the RTL.
The reference model and the tests are written from the specification by
engineers who do not read the RTL bodies, and expected values come from the
model or from an independent implementation. When the RTL and the model
disagree, the specification decides which one is fixed.

Each test below is marked planned until it exists and runs in CI.

Reference model
===============

The model in ``dv/ref`` is a C++17 library. It implements the flit format,
the LCW, CRC-64 and CRC-32, GF(2^8) arithmetic, RS(64,60) encoding and
decoding of the four codewords, lane striping and training words, a packing
model of the transmit side (one channel per flit, spanning messages, end
bits) and transaction-level sender and receiver models of the replay protocol
(sequence numbers, window, cumulative ack, NAK and go-back-N, reorder buffer,
re-NAK and timer). The harness uses it as the scoreboard and as the checker of
each flit seen on the wire.

The model's Reed-Solomon code is checked against reedsolo on vectors made
during the test. A C++ program draws random 60-byte messages and random error
patterns from a fresh seed, which it prints, and writes them out with the
model's parity and corrected data. ``dv/ref/check_rs.py`` encodes and decodes
the same vectors with ``reedsolo.RSCodec(nsym=4, nsize=255, fcr=0,
prim=0x11d, generator=2, c_exp=8)`` and compares parity and corrections. It
also checks the CRC-64 check value and the model's CRC-32 against Python's
``zlib.crc32``. If reedsolo cannot be imported the check fails.

Two-instance harness
====================

The harness in ``dv/tb`` is a Verilator C++ testbench with two ``cll_link``
instances, A and B. The core clocks run at 360 MHz and the lane clocks at
250 MHz, with phases that change with the seed. Assertions are on, and each
build starts from a random initial state (``--x-assign unique
--x-initial unique`` with a per-test seed).

The PHY and channel model handles each lane and direction. It delays words so
that the modeled round trip is 400 ns, adds a per-lane skew of 0 to 16 words,
can cross lanes to model lane reversal, and injects random symbol errors,
burst errors, whole-flit corruption and lane loss (valid and lock low). It
also models PHY lock, signal detect and the reset request and acknowledge
handshake. Errors and lane loss are off in the clean tests.

Traffic generators drive all slave ports with messages of 16 to 256 bytes,
random TVALID gaps, null slots inside messages and, after pauses of several
flit times, words with no kept slot and TLAST set. The master ports see random
TREADY backpressure. Each message carries an identifier and a checksum in its
bytes. The scoreboard checks that each accepted message arrives once, on the
same channel, in order, with intact bytes, whole-slot TKEEP from slot 0 and
TLAST on its last word, and after a drain that nothing is missing. A wire
monitor decodes both directions and checks each flit with the model for CRC,
parity and the LCW rules (idle seq equal to the next number, a data seq
either new or a resend with the same payload, acks monotonic, slot map
consistent with the payload). A cycle watchdog fails a test that stops making
progress. An APB driver reads and writes registers, using ``sw/cll_regs.h``
for the offsets.

Unit testbenches
================

.. list-table::
   :header-rows: 1
   :widths: 18 22 48 12

   * - Bench
     - Units
     - Checks
     - Status
   * - ``dv/unit/fec``
     - cll_crc64_gen, cll_fec_enc, cll_rx_decode
     - Transmit bytes exact against the model. Clean flits good. One and two
       symbol errors per codeword corrected with the right count. Bursts of up
       to 8 bytes on one lane at x4, x2 and x1 corrected. Three or more errors
       not accepted with wrong bytes. Flits leave in order. Clean-flit
       latency reported. The 200,000-flit soak with random and burst symbol
       errors, some flits uncorrectable, and zero corrupted flits accepted
     - planned
   * - ``dv/unit/ref``
     - reference model
     - RS against reedsolo, CRC-64 check value, CRC-32 against zlib
     - planned
   * - ``dv/unit/packer``
     - cll_tx_packer, cll_credit_mgr
     - Messages rebuilt from the taken flits by an independent model, in
       order per channel. Empty TLAST words after pauses. Slot fill for the
       three backlog mixes against 97%. Credit at start-up with RX_VC_SLOTS
       512 and 32, after a drain and across the 1024-slot wrap
     - planned
   * - ``dv/unit/aligner``
     - cll_rx_aligner, cll_lane_destripe
     - Lock, skew of 0 to 16 words, lane reversal, start marker, columns and
       beats against the expectation computed in the bench
     - planned
   * - ``dv/unit/reorder``
     - cll_rx_reorder
     - Random loss, duplication and reordering within the window, bad flits,
       idle flits, overflow forcing go-back-N, wrap past 1023, partner
       restart. Released order exactly once. Each missing number NAKed, and
       re-NAKed after the interval. Flit 100 lost with 101 to 140 stored, then
       the replay of 100
     - planned
   * - ``dv/unit/unpacker``
     - cll_rx_unpacker
     - Spanning messages, bank mapping, pass-through, backpressure, overflow,
       truncation at a partner restart
     - planned
   * - ``dv/unit/regs``
     - cll_regs
     - Reset values, configuration read and write with PSTRB, counter
       increment and saturation, write 1 to clear, PSLVERR on an unmapped
       address
     - planned

Each bench prints its checks and a last line "N passed, M failed", and exits
non-zero when a check fails.

Protocol model
==============

``dv/model/cll_protocol.m`` is a Murphi model of the ack, NAK, selective
replay, go-back-N and timer protocol of one link direction, checked with
rumur by ``make model`` (outside CI). It uses 3-bit sequence numbers, a window
below half the sequence space, a reorder buffer smaller than the window, a
bounded number of data items and a bounded budget of lost flits, both ways.
It checks that the receiver delivers the items in order with no gap or
duplicate, and that no reachable state is a deadlock with items still
undelivered. Each run must finish within five minutes.

The model leaves out the reverse data direction (feedback flits carry no
data), credits, core reset and the fresh restart, and real timer values
(timer expiry and re-NAK are free choices). A corrupted flit is modeled as a
lost one, because a bad flit is dropped whole. Each counterexample the model
finds becomes a directed top-level test.

Top-level tests
===============

Top-level tests run in the two-instance harness at x4 with the default build
unless the table says otherwise, on fixed seeds. Each is run by name with
``dv/tb/run.sh <name> [seed]``.

.. list-table::
   :header-rows: 1
   :widths: 17 47 26 10

   * - Test
     - Stimulus and checks
     - Cover points
     - Status
   * - clean_x4
     - Training, then mixed traffic on all channels in both directions over a
       clean channel. Scoreboard and wire monitor
     - Training reaches active on both sides. Each channel carries messages
       spanning flits
     - planned
   * - fill
     - Backlog on four channels with 16 to 256-byte messages, then one
       channel of 16-byte messages against three of 256 bytes, then sources
       offering a word every other cycle. Slot fill of new data flits
     - Flit granted because its port ran dry. Flit granted full
     - planned
   * - latency
     - Light traffic, TREADY high, many clock phases. Core cycles from the
       last lane word of a flit at B's receive port to the first word of a
       message starting in its slot 0
     - Pass-through in the reorder engine and the unpacker
     - planned
   * - errors
     - Random symbol errors (corrected) and uncorrectable flits (replayed) in
       both directions
     - Corrected flit followed by a clean flit waiting behind it. Selective
       replay
     - planned
   * - goodput
     - Backlog with 1% of flits uncorrectable, in bursts, in both directions,
       over a 400 ns round trip. Goodput against the same run with no errors,
       and the peak number of unacknowledged flits
     - Re-NAK. Window full
     - planned
   * - seq_wrap_replay
     - A flit lost just below sequence number 1023, so that the NAK and the
       selective replay cross the wrap
     - Replay of a flit with seq above the receiver's E across 1023 to 0
     - planned
   * - replay_lost_nak
     - A flit lost, its replay corrupted again and the NAK for the replay lost,
       with renak_interval set longer than replay_timeout so that the timer
       recovers it
     - Replay timeout with the flit then delivered
     - planned
   * - reorder_overflow
     - A at REPLAY_DEPTH 256 and B at REORDER_DEPTH 64, a flit lost and its
       NAKs lost until more than 64 later flits arrive. With equal depths the
       window keeps the sender inside the reorder buffer, so overflow needs a
       larger sender window
     - Reorder overflow and the go-back-N that follows
     - planned
   * - lane_fail_replay
     - A flit lost to start a replay, then lane 2 lost during the go-back-N.
       The link retrains at x2 and all messages arrive
     - Retrain with replay entries outstanding. Degrade x4 to x2
     - planned
   * - credit_corrupt
     - RX_VC_SLOTS 32 so that credit limits the rate, and a flit carrying a
       channel's credit field corrupted beyond the FEC. The channel keeps
       running on the next field and reaches full credit after a drain
     - Corrupted flit with a credit field for a channel at zero credit
     - planned
   * - lost_flit_run
     - Flit 100 lost and 101 to 140 good, then the replay. Also a lost tail
       followed only by idle flits
     - Release of a stored run. NAK from an idle flit
     - planned
   * - credit_start
     - Start-up at RX_VC_SLOTS 512 and 32, a full drain, and more than 1024
       slots on one channel
     - Available credit 512. Sent counter wrap
     - planned
   * - empty_tlast
     - Messages ended by a word with no kept slot and TLAST, after pauses of
       several flit times, and messages with no kept slot at all
     - Held-back slot closed by an empty word. Empty message dropped and
       counted
     - planned
   * - nak_train_lost
     - Four flits lost forward and their NAKs lost backward
     - Re-NAK of several numbers in one interval
     - planned
   * - rate_x8
     - MAX_LANES 8, one channel at full rate, a replay and its drain
     - Reorder release while new flits arrive every 1.44 cycles
     - planned
   * - training_payload
     - Payloads equal to valid training words on all lanes
     - Training word inside a good flit ignored
     - planned
   * - degrade
     - Lanes lost one after another, x4 to x2 to x1, then link down at x1
     - Each width. Link down interrupt
     - planned
   * - lane_reversal
     - The channel model reverses the lanes
     - Reversal detected at x4 and after a degrade
     - planned
   * - fresh_retry
     - Core reset of A while training keeps failing, so A must hold fresh
       across failed trainings
     - fresh held over a failed training. fresh_ack seen
     - planned
   * - build_matrix
     - clean_x4 at MAX_LANES 2 and 8, NUM_VC 2 and 8, REPLAY_DEPTH and
       REORDER_DEPTH 32 and 256, and ends with different depths
     - Each build trains and passes the scoreboard
     - planned
   * - regs_top
     - APB access to each register through the top, counters against the
       event counts kept by the harness
     - PSLVERR. Interrupt raised and cleared
     - planned

Reset tests
-----------

Each reset is applied alone, in mid-traffic, with messages spanning flits and
a blocked master port on the partner. In the first cycle after the reset ends,
the test offers a word on each slave port, starts an APB read and sends lane
words. During the reset the test checks that
TREADY, PREADY and the master TVALID stay low and that no lane word is sent.

.. list-table::
   :header-rows: 1
   :widths: 17 57 16 10

   * - Test
     - Checks
     - Cover points
     - Status
   * - reset_core_a, reset_core_b
     - Core reset of one side. The reset side loses what was in flight. The
       partner keeps message framing. A message is delivered whole or not at
       all, except one truncated at a partner restart, which must be a prefix
       of the sent message and is counted as truncated. All messages accepted
       after the reset are delivered
     - Partner restart with a half-delivered message. Packer rest dropped
     - planned
   * - reset_lane_a, reset_lane_b
     - Lane reset of one side. The link retrains and no message is lost or
       repeated
     - Retrain caused by a lane reset
     - planned

Measurements
============

Each target is measured at x4. A result is written here only when the named
test has produced it.

.. list-table::
   :header-rows: 1
   :widths: 40 16 16 12 16

   * - Target
     - Required
     - Test
     - Make target
     - Result
   * - Payload slots filled under backlog, 16 to 256-byte messages mixed over
       four channels
     - at least 97%
     - fill
     - make test
     - not yet measured
   * - Goodput with 1% of flits uncorrectable in bursts, 400 ns round trip,
       against error-free goodput
     - at least 97%
     - goodput
     - make test
     - not yet measured
   * - Corrupted messages over 200,000 flits with random and burst symbol
       errors at the FEC testbench
     - zero
     - ``dv/unit/fec`` soak
     - make test
     - not yet measured
   * - Core cycles from the last lane word of a clean flit to its first
       message word
     - at most 12
     - latency
     - make test
     - not yet measured

CI and sign-off targets
=======================

The CI runs ``bash .ci/run``.

.. list-table::
   :header-rows: 1
   :widths: 14 60 26

   * - Target
     - What it runs
     - When
   * - make lint
     - Verilator ``-Wall`` and slang on each shipped build, each waiver with
       its reason
     - CI
   * - make test
     - Unit and top-level tests on fixed seeds with assertions on, including
       the measurements. Tests listed as known failures are reported without
       failing the run
     - CI
   * - make elab
     - Yosys reads the whole design and finds no unintended latch,
       combinational loop, undriven or multiply driven net
     - CI
   * - make coverage
     - Line and branch coverage of the RTL (90% required, each exclusion with
       a reason) and the cover points above
     - CI once all units run at the top level (not yet in the Makefile)
   * - make formal
     - SymbiYosys proofs at small sizes of ordering, single ownership, nothing
       lost or duplicated and bounded progress, each property also run as SVA
       in Verilator. A bounded proof states its depth
     - CI once all units run at the top level (not yet in the Makefile)
   * - make mutants
     - 30 one-line RTL faults drawn across the units, half in control logic,
       each applied to a copy and run against the test named in its row.
       These are deliberate test bugs and not part of the product
     - CI, each unit's share once that unit's tests pass
   * - make model
     - The Murphi protocol model with rumur
     - outside CI
   * - make synth
     - Synthesis and timing of the full-size design on ASAP7
     - outside CI
   * - make pnr
     - The OpenROAD flow on each block, routed with no DRC violation and no
       negative slack at the slow and fast corners
     - release, outside CI
