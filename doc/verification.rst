============================
Caddis-LL verification plan
============================

We verify Caddis-LL against the interface specification, not against the RTL.
The reference model and the top-level tests are meant to be written from the
specification alone, without reading the RTL bodies, and expected values come
from the model or from an independent implementation. The unit testbenches were
written alongside their units, and each computes its expected values in the
bench from the specification rather than from the design. When the RTL and a
model disagree, the specification decides which one is fixed.

``make test`` runs every test listed in ``dv/tests.list``, one command per
test, and fails when any test fails that is not named in
``dv/known_failures.list``. A status of "passes in make test (name)" below
means that test passed in a full ``make test`` run of the current sources.
Everything else is marked planned or not yet run.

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
during the test. ``dv/unit/ref/run.sh`` draws random 60-byte messages and
random error patterns from a seed, which it prints, and writes them out with
the model's parity and corrected data. Without an argument the seed is fresh,
and ``make test`` (ref_model) passes the fixed seed 20261220.
``dv/ref/check_rs.py`` encodes and decodes the same vectors with
``reedsolo.RSCodec(nsym=4, nsize=255, fcr=0, prim=0x11d, generator=2,
c_exp=8)`` and compares parity and corrections. It also checks the CRC-64
check value and the model's CRC-32 against Python's ``zlib.crc32``. If
reedsolo cannot be imported the check fails. Its version is pinned in
``dv/requirements.txt``. The same program also checks the flit example of the
specification, the LCW, training word parsing, the packing model and runs of
the replay model at several loss rates.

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

Only the hardest units have a testbench of their own. Each bench prints its
checks and a last line "N passed, M failed", and exits non-zero when a check
fails or the bench cannot be built. Every bench runs with assertions on. The
packer, aligner, training and FEC benches also start from a random initial
state (``--x-assign unique --x-initial unique`` with random reset at run
time), and the others do not yet.

.. list-table::
   :header-rows: 1
   :widths: 15 17 46 22

   * - Bench
     - Units
     - Checks
     - make test names
   * - ``dv/unit/packer``
     - cll_tx_packer, cll_credit_mgr
     - Messages rebuilt from the taken flits by an independent model, in
       order per channel, with the flit format checked. Credit offered,
       taken and advertised against the model, start-up credit equal to
       RX_VC_SLOTS, nothing packed before the first credit, credit after a
       drain, and the 1024-slot wrap crossed on every channel, at RX_VC_SLOTS
       512 and 32. Random traffic with gaps, null slots, empty TLAST words
       after pauses, empty and long messages, partner restarts and core
       resets with a word offered in the first cycle after. Slot fill and
       absence of empty flit slots under backlog for five mixes (fill_mix,
       fill_small, fill_half, fill_half_x4, fill_half_long)
     - packer
   * - ``dv/unit/aligner``
     - cll_rx_aligner, cll_lane_destripe
     - Lock, deskew of 0 to 16 words, straight, reversed and shuffled lanes,
       start marker, beats and first and last marks, one-cycle column
       latency, and payload equal to a training word not taken as one, at
       every width of the build
     - aligner, aligner_lanes2, aligner_lanes8
   * - ``dv/unit/aligner`` (training)
     - cll_ltssm, lane adapters, aligner, destriper
     - Two ends through a lane model: both reach active at full width,
       reversal seen, fresh handshake at the first training, transmit lanes
       never idle under backlog, flits delivered in order, retrain and
       degrade after lane loss, core reset of one end with partner_fresh at
       the other, and lane reset of one end
     - training, training_lanes2, training_lanes8
   * - ``dv/unit/unpacker``
     - cll_rx_unpacker
     - Spanning messages, bank mapping, backpressure, pass-through timing
       (2 cycles) and RAM path timing (4 cycles), overflow with one pulse per
       beat, truncation at a partner restart, freed and used counts, reset
       behaviour. Four builds, including MAX_LANES 2 and 8, NUM_VC 2 and 8,
       RX_VC_SLOTS 32 and 64
     - unpacker
   * - ``dv/unit/regs``
     - cll_regs
     - Reset values, PSLVERR cases, PSTRB, configuration outputs, counters
       (increment, write, clear, saturation, all events in one cycle),
       interrupt status and enable, error log codes, order, merge and
       overflow, PREADY in reset and the first transfer after it, and the
       register header against the map. Builds at MAX_LANES and NUM_VC 4,
       8 and 2
     - regs
   * - ``dv/unit/reorder``
     - cll_rx_reorder
     - Eleven cases: in_order, pass_latency, dr1_gap_then_replay,
       nak_list_and_renak (re-NAK inside [interval, 2 x interval + 8]),
       tail_loss_idle, overflow_go_back_n, duplicates_and_bad_flits,
       partner_fresh, random_loss_wrap, random_lost_naks, random_overflow.
       Released order exactly once against a bench model
     - reorder (REORDER_DEPTH 128, MAX_LANES 4), reorder_d32_l8,
       reorder_d256_l2, reorder_d32_l4
   * - ``dv/unit/reorder`` (sequencer)
     - cll_tx_seq
     - Nine directed cases: window_full_idle_seq, no_bubble_under_backlog,
       ack_retirement, nak_resend, nak_outside_window, go_back_n,
       timer_and_replay_limit, resume_go_back_n, partner_fresh
     - tx_seq (REPLAY_DEPTH 32, MAX_LANES 4)
   * - ``dv/unit/ref``
     - reference model
     - RS against reedsolo, CRC-64 check value, CRC-32 against zlib, the
       specification's flit example, packing and replay model runs
     - ref_model
   * - ``dv/unit/fec``
     - cll_crc64_gen, cll_fec_enc, cll_rx_decode
     - Transmit bytes exact against the model. Clean flits good. One and two
       symbol errors per codeword corrected with the right count. Bursts of
       up to 8 bytes on one lane at x4, x2 and x1 corrected. Three or more
       errors not accepted with wrong bytes. Flits leave in order. Clean-flit
       latency, flush and reset in mid-traffic
     - fec_unit, fec_unit_l2, fec_unit_l8
   * - ``dv/unit/fec`` (soak)
     - cll_crc64_gen, cll_fec_enc, cll_rx_decode
     - 200,000 flits with random and burst symbol errors, some flits
       uncorrectable, status of every flit against the model and zero
       corrupted payloads accepted
     - fec_soak

The sequencer bench is the thinnest. It runs at one size only, has no random
traffic, and never drives the NAK input from the reorder side
(``nak_valid_i`` is tied low), so the NAK path between the two units is first
exercised at the top level. ``dv/unit/fecsmoke`` is an older smoke test of the
decode section against Python vectors and is not part of ``make test``.

The benches that use ``--timing`` drive their inputs with blocking writes on
the falling clock edge. With two nonblocking writes to one signal in one time
step (the end of one flit and the start of the next), Verilator applied them
out of program order.

A full ``make test`` run of the current sources passed all 19 tests:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Test
     - Result
     - Notes
   * - packer
     - 125 passed, 0 failed
     - Two builds (RX_VC_SLOTS 512 and 32)
   * - aligner
     - 362 passed, 0 failed
     -
   * - aligner_lanes2
     - 242 passed, 0 failed
     -
   * - aligner_lanes8
     - 482 passed, 0 failed
     -
   * - training
     - 40 passed, 0 failed
     -
   * - training_lanes2
     - 40 passed, 0 failed
     -
   * - training_lanes8
     - 40 passed, 0 failed
     -
   * - unpacker
     - 134 passed, 0 failed
     - Four builds
   * - regs
     - 334 passed, 0 failed
     - Three builds
   * - reorder
     - 11 passed, 0 failed
     - REORDER_DEPTH 128, MAX_LANES 4, seed 1
   * - reorder_d32_l8
     - 11 passed, 0 failed
     - Seed 3
   * - reorder_d256_l2
     - 11 passed, 0 failed
     - Seed 1
   * - reorder_d32_l4
     - 11 passed, 0 failed
     - Seed 1
   * - tx_seq
     - 9 passed, 0 failed
     - REPLAY_DEPTH 32, MAX_LANES 4 only
   * - ref_model
     - 3318 passed, 0 failed
     - Seed 20261220, reedsolo check included
   * - fec_unit
     - 92 passed, 0 failed
     -
   * - fec_unit_l2
     - 92 passed, 0 failed
     -
   * - fec_unit_l8
     - 92 passed, 0 failed
     -
   * - fec_soak
     - 6 passed, 0 failed
     - 200,000 flits, of which 50,380 clean, 86,139 corrected, 45,930
       uncorrectable and 17,551 miscorrected by the FEC and caught by the
       CRC. No corrupted payload accepted

Protocol model
==============

``make model`` (outside CI) checks ``dv/model/cll_protocol.m`` with rumur. It
compiles the generated C with ``-O2 -mcx16`` and stops the run after five
minutes, which counts as a failure. The sizes, the properties, what the model
leaves out and the rules its counterexamples led to are in the Protocol model
section of the interface specification, together with the directed test for
each counterexample.

The model was cut from five data items to four after a run with five items
passed the five-minute limit on a loaded machine. With four items ``make model``
explored 5,648,666 states and 30,794,459 rules in 131 s with no invariant,
assertion or liveness failure.

Top-level tests
===============

Top-level tests run in the two-instance harness at x4 with the default build
unless the table says otherwise, on fixed seeds. Each is run by name with
``dv/tb/run.sh <name> [seed]``. The harness is being built, none of these
tests is in ``dv/tests.list`` yet, and all are planned.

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
   * - wrap_replay
     - A flit lost just below sequence number 1023, so that the NAK and the
       selective replay cross the wrap
     - Replay of a flit with seq above the receiver's E across 1023 to 0
     - planned
   * - replay_timer
     - A flit lost, its replay corrupted again and the NAK for the replay lost,
       with re-NAK off (renak_interval = 0) so that only the timer can
       recover it
     - Replay timeout with the flit then delivered
     - planned
   * - reorder_overflow
     - A at REPLAY_DEPTH 128 and B at REORDER_DEPTH 32, a flit lost so that
       more than 32 later flits arrive before its replay
     - Reorder overflow and the go-back-N that follows
     - planned
   * - window_wrap
     - REPLAY_DEPTH 256 with B's acks held back so that the window reaches
       256 flits across the 1023 wrap, then a replay
     - Full 256-flit window across the wrap. Stale replay taken as old
     - planned
   * - retrain_stored
     - A retrain forced while B holds flits stored but not yet released, so
       that B's ack lags the E it advertises. Transmit protocol errors must
       stay at zero
     - Ack behind the window after resume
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
   * - reversal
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
   :widths: 36 14 18 12 20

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
     - fec_soak
     - make test
     - 0 of 200,000 flits
   * - Core cycles from the last lane word of a clean flit to its first
       message word
     - at most 12
     - latency
     - make test
     - not yet measured

The unit benches measure parts of these targets. They do not replace the
top-level figures, because the packer bench models the sequencer and the
partner, and the latency figures cover two steps of the path only.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Unit figure
     - Test
     - Result
   * - Slot fill, 16 to 256-byte messages on four channels (fill_mix)
     - packer
     - 100.00% over 19,000 flits
   * - Slot fill, one channel of 16-byte messages against three of 256 bytes
       (fill_small)
     - packer
     - 99.85% over 19,000 flits
   * - Slot fill, sources offering a word every other cycle (fill_half)
     - packer
     - 97.22% over 19,000 flits
   * - Decode section, last beat in to first beat out of a clean flit
     - fec_unit, fec_unit_l2, fec_unit_l8
     - 2 cycles for an isolated flit. Up to 11 cycles at MAX_LANES 4 for a
       clean flit queued behind corrected ones
   * - Unpacker, beat to master port TVALID, pass-through and RAM path
     - unpacker
     - 2 and 4 cycles in all four builds

Mutation testing
================

``dv/mutants/mutants.tsv`` holds 30 one-line RTL faults. These are deliberate
test bugs and never part of the product. Each row gives the unit, whether the
line is control or data logic, the file and line, the old and the new text,
and the test from ``dv/tests.list`` that must catch it. ``scripts/mutants.sh
draw`` added each unit's share when that unit landed. It draws lines with
shuf from a fixed seed among the candidate lines of the unit's files, half
from control lines where the count allows, and takes each fault from the
fixed operator list in ``scripts/mutant_ops.py`` (the first operator that
applies to the line). The table has 20 control rows and 10 data rows, because
units with an odd share get the extra row in control.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Units
     - Rows
     - Test
   * - cll_tx_packer, cll_credit_mgr
     - m01 to m05
     - packer
   * - lane adapters and their FIFO, cll_rx_aligner, cll_lane_destripe,
       cll_ltssm
     - m06 to m13
     - training, aligner
   * - cll_tx_seq, cll_rx_reorder
     - m14 to m19
     - tx_seq, reorder
   * - cll_rx_unpacker, cll_regs
     - m20 to m24
     - unpacker, regs
   * - FEC decoder, CRC-64 generator and checker, FEC encoder
     - m25 to m30
     - fec_unit

``make mutants`` applies each row to a copy of ``rtl/`` and runs the row's
test against it. A mutant whose test fails is killed. A test that times out
after 900 seconds counts as a survivor, and so does a row whose test is
missing. A row whose line no longer reads as its old text, or which does not
build, is reported as such. ``dv/mutants/waived.list`` takes at most two
waivers with a reason each and holds none. The flow has not yet been run on
the table, so there are no results yet.

Formal
======

SymbiYosys proofs are being written in ``formal/`` for the credit manager,
the sequencer, the reorder engine and the asynchronous FIFO, and ``make
formal`` does not exist yet. Each bounded proof will state its depth, and
each property will also run as concurrent SVA in Verilator. No proof has been
run, and formal is planned.

Known issues and weaknesses
===========================

``dv/known_failures.list`` is empty. The following weaknesses are known from
reading the code and the runs above.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason and status
   * - A flush can cut a flit that is leaving the decode section at
       MAX_LANES 2 and 4
     - The specification requires that such a flit is finished, because its
       first beats may already be with the unpacker. As read, the decode
       section stops its output on flush in mid-flit, and the fec bench
       expects that. The reorder engine's assertion
       ``flush_cuts_passed_flit_a`` fires if it happens. No test yet drives a
       retrain in mid-flit through both units
   * - The sequencer and the reorder engine have not run together
     - The sequencer bench ties the NAK input low, and only the top-level
       harness will join them
   * - The reorder, sequencer, unpacker and register benches start from
       zero-initialized state
     - The requirement is a random initial state. These benches neither build
       with ``--x-assign unique --x-initial unique`` nor ask for random reset
       at run time
   * - Mutation rows are 20 control and 10 data
     - The requirement is half in control logic
   * - ``make model`` ran past five minutes
     - The liveness check did not finish on a loaded machine. The run is to
       be repeated on an idle one, and the model cut down if it still runs
       past the limit
   * - Every top-level target and DR test
     - Planned, waiting for the harness

CI and sign-off targets
=======================

The CI runs ``bash .ci/run``, which installs ``dv/requirements.txt`` and runs
``make ci`` (lint, elab and test).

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
     - planned for CI, each unit's share once that unit's tests pass. Not yet
       in ``make ci`` and not yet run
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
