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
``dv/known_failures.list``. The status columns below name the ``make test``
entry that runs each test. A test whose entry is in
``dv/known_failures.list`` is marked as a known failure there and in `Known
issues and weaknesses`_, and every other test must pass for ``make test`` to
pass. A figure in a status column names the run it comes from.

Reference model
===============

The model in ``dv/ref`` is a C++17 library. It implements the flit format,
the LCW, CRC-64 and CRC-32, GF(2^8) arithmetic, RS(64,60) encoding and
decoding of the four codewords, lane striping and training words, a packing
model of the transmit side (one channel per flit, spanning messages, end
bits) and transaction-level sender and receiver models of the replay protocol
(sequence numbers, window, cumulative ack, NAK and go-back-N, reorder buffer,
re-NAK and timer). The receiver model includes the NAK of a failed flit, with
its NAK front and sent bound, and the sender model ignores a selective NAK
for a number it has not sent. The harness uses the model as the scoreboard
and as the checker of each flit seen on the wire.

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
the replay model at several loss rates. In those runs a lost flit arrives as a
failed flit, so the receiver model NAKs its front, every NAK passes the wire
checker's NAK rule, and no feedback field may count as a transmit protocol
error.

Two-instance harness
====================

The harness in ``dv/tb`` is a Verilator C++ testbench with two ``cll_link``
instances, A and B, run as ``dv/tb/run.sh <test[,test...]> [seed]``. The
core clocks run at 360 MHz and the lane clocks at 250 MHz, with phases that
change with the seed. Assertions are on. Both models are built with
``--x-assign unique --x-initial unique``, and the harness selects random reset
(mode 2) seeded with the test seed before it creates them. Verilator hashes
each model's instance name into its values, so A and B start from different
random register and memory contents, and a given test and seed always start
from the same ones.

The harness is built once per configuration, which these environment
variables of ``run.sh`` select:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Variable
     - Meaning
   * - ``CLL_BUILD``
     - One of the shipped builds of ``scripts/builds.sh`` (lanes2, lanes8,
       vc2, vc8, depth32, depth256), which sets the rest
   * - ``CLL_MAX_LANES``, ``CLL_NUM_VC``
     - The package macros, 4 by default
   * - ``CLL_PARAMS``
     - Top parameters of both ends, for example ``"REPLAY_DEPTH=32
       REORDER_DEPTH=32"``
   * - ``CLL_PARAMS_B``
     - Top parameters of B alone. B is then a second Verilator model with the
       class prefix ``Vcll_link_b``, built as a library and linked into the
       harness, and A keeps ``CLL_PARAMS``
   * - ``VERILATOR_JOBS``
     - Compile jobs of each build, 2 by default

The build folder is named after the configuration. ``make test`` places these
folders under ``build/harness``, so the tests of one configuration share one
build. A lock on the folder makes parallel tests wait while the first one
builds, and the others then find the build up to date. reorder_overflow needs
a receiver smaller than the sender's window, so where the configuration gives
no REORDER_DEPTH, ``run.sh`` runs it in a build with REORDER_DEPTH 32 at both
ends.

The PHY and channel model handles each lane and direction. It delays every
word by a fixed number of lane cycles each way, adds a per-lane skew of 0 to
16 words drawn from the seed, can cross lanes to model lane reversal, and
injects random symbol errors, bursts of up to 8 bytes on one lane, whole-flit
corruption and lane loss (valid and lock low). A test can also lose chosen
lane words of one direction, for example every training word of one type or
with one flag set, by breaking their check bytes. It also models PHY lock,
signal detect and the reset request and acknowledge handshake. The PHY of a
lane acknowledges a reset request 6 lane cycles after it rises, drops the
acknowledge with the request and locks 20 lane cycles later. A test can
withhold the acknowledge of a chosen lane, which keeps that lane's lock low
while the channel still delivers the partner's words on it. Errors, lane loss
and a withheld acknowledge are off unless a test turns them on.

Every top-level test prints the round trip from a new flit leaving A's PHY
port to the ack that covers it arriving back at A. The default delay is 40
lane cycles each way, which puts the least round trip at full width about
50 ns above the specification's 400 ns (451.5 to 455.5 ns in the rate
tests, see `Flit rate`_).

The goodput test sets the delay so that the round trip is the
specification's 400 ns, because the design's own share of the round trip
changes as the design changes. Before its two runs it repeats the first
8,000 core cycles of the error-free run at a trial delay, reads the least
round trip and moves the delay, starting from 35 lane cycles. The first step
splits the error between both directions. Later steps move the B to A delay
alone, because the round trip follows it one for one, while a change of the
A to B delay moves B's ack across its own flit boundaries in steps of 8 ns.
The search aims at 402 ns and stops between 401 and 406 ns. The delay is a
whole number of picoseconds, so it need not be a whole number of lane
cycles. The shortened run draws the same random numbers as the full one, so
the full run can only find a lower minimum. The error-free and the errored
run then use the same delays and lane skew, and each fails unless its least
round trip lies between 400 and 408 ns, one flit time above the required
figure. An errored run whose acks settle a flit time later than the
error-free run's therefore fails, as at seed 4 on the design before the NAK
copy and the resend filter (see Traced goodput misses in the architecture
document). After each run both ends must read 0 in TX_REPLAY_LIMIT and
LT_RETRAINS, because a retrain would stop the link in the middle of the
measurement.

Traffic generators drive all slave ports with messages of 16 to 256 bytes.
Depending on the test they add random TVALID gaps, null slots inside messages,
and messages ended after a pause of 24 to 64 cycles by a word with no kept
slot and TLAST set. The master ports see random TREADY backpressure where the
test asks for it. Each message carries an identifier and a checksum in its
bytes. The scoreboard checks that each accepted message arrives once, on the
same channel, in order, with intact bytes, whole-slot TKEEP from slot 0 and
TLAST on its last word, and after a drain that nothing is missing. A wire
monitor decodes both directions and checks each flit with the model for CRC,
parity and the LCW rules (idle seq equal to the next number, a data seq either
new or a resend with the same payload, acks monotonic, slot map consistent
with the payload). It also checks the NAK fields. A NAK must lie 1 to
REORDER_DEPTH ahead of the ack in the same flit (one more for go-back-N), and
nak_gbn must be clear when no NAK is carried. A go-back-N NAK may name the
sender's next number but none beyond it. A selective NAK may name a number the
sender has not sent yet only as far as the failed flits of that direction
since the receiver's last good idle flit allow, because each failed flit moves
the NAK front by one and a good idle pulls it back. A flit counts as failed
when the channel model put any error into it or lost a lane while it was sent,
so corrected flits count too and the check errs on the side of accepting. A
good idle counts for this check 500 ns after it reaches the receive port,
since the receiver applies it only after its pipeline and a NAK already on its
way out may still name a number beyond it. The checks of `Port checks`_ run on
both instances in every test. A watchdog fails a test that stops transferring
messages while traffic is pending. An APB driver reads and writes registers,
using ``sw/cll_regs.h`` for the offsets.

Some tests also count the NAKs that each number gets on a receiver's wire
and hold them to the bounds in the specification (Protocol, Re-NAK and replay
timer). A record for number X opens at the first flit from the receiver whose
NAK names X, and it closes when the receiver's ack covers X. A retrain closes
every record, and a good idle flit from the sender closes the records of the
numbers at or after its seq once it reaches the receiver, because both clear
the NAK state there. The first copy of a number reaching the receiver closes
its record too, because a failed flit can NAK a number that was not yet sent.
Closing a record early can only split its NAKs, so it never makes an excess. A record passes when it holds at most 3 + floor(T / I)
selective NAKs, with T from its first NAK of either kind to its last
selective one, and at most 1 + floor(Tg / I) go-back-N NAKs, with Tg between
its first and last go-back-N NAK (at most 3 and 1 with re-NAK off). I is
RENAK_INTERVAL plus three flit times of the width trained when the record
opened. T and Tg are wire times, which can differ from the times the
flits were taken by the lane FIFO crossing, so 8 core cycles are added to each.

The harness has these limits today:

- The two ends can differ in their top parameters only. Both are built with
  the same MAX_LANES and NUM_VC.
- Goodput and latency are measured in both directions only by duplex_goodput
  and duplex_latency. The goodput and latency tests measure from A to B and
  at B.

Port checks
-----------

The harness checks the port rules of the interface specification at every
clock edge of both instances, from the ports alone. A check in
``dv/tb/port_rules.cpp`` stops the test at once with the time, the side, its
core cycle and the port. The reset checks are counted and fail the test at
its end as "no transfer in reset", the master port checks fail the
scoreboard, and the wire checks fail the wire line of their direction.
Logic is taken to be in reset while its reset input is low and for the two
following edges of its clock, because the synchronizer releases it two edges
after the input rises (interface specification, Clocks and resets). The first
two edges of each clock are not judged, because Verilator's random initial
state only gives way to the reset at the first edge.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Rule
     - Specification
     - Checked in
   * - TREADY, master TVALID, PREADY and irq_o low while the core is in
       reset
     - Clocks and resets
     - ``sample_core``
   * - A word with kept slots is accepted only within the credit offered by
       the partner's credit fields, and after a core reset only once a field
       for its channel has come
     - Credits, Clocks and resets
     - ``credit_taken``
   * - The credit field of a channel never moves back on the wire
     - Credits
     - ``credit_field``
   * - A master word waits for TREADY unchanged
     - Message ports
     - ``Sink::sample``
   * - Master TKEEP marks whole slots from slot 0, and every word without
       TLAST carries four slots
     - Message ports
     - ``Sink::sample``
   * - A master word with no kept slot only closes an open message after a
       core reset of the partner
     - Message ports, Restart after a core reset
     - ``Sink::sample``
   * - Messages arrive once, in order and intact, with TLAST on their last
       word
     - Guarantees
     - scoreboard
   * - An APB transfer has no wait state, except one after a reset that
       held its setup phase
     - Registers, APB transfers
     - ``core_port_rules``
   * - PSLVERR is set exactly for an unmapped or unaligned address and a
       write to a read-only register, and such a read returns zero
     - Registers, APB transfers
     - ``apb_transfer_rules``
   * - Read data has no bits outside the register's fields, ID, PARAM and
       DEPTH hold the build's values, and STATE, the log count and the log
       entry code are in range
     - Registers
     - ``apb_transfer_rules``
   * - irq_o stays low for more than two cycles only while IRQ_ENABLE, as
       last written, has a bit set
     - Registers, Interrupt
     - ``core_port_rules``
   * - No lane word is sent in a lane reset, nor from the second lane
       clock edge of a core reset or while the core leaves it
     - Clocks and resets
     - ``sample_lane``
   * - The PHY reset request is held until acknowledged and dropped within
       16 lane cycles of the acknowledge
     - Link training, Detect
     - ``PhyLane::step``, ``lane_port_rules``
   * - A lane set in LANE_DISABLE sends nothing and requests no PHY reset,
       64 lane cycles after the write, or after the side next enters active
       when the write came outside active
     - Link training, States
     - ``lane_port_rules``
   * - While flits run, every lane of the width sends a word in every lane
       cycle. Outside a flit stream a lane sends training words or nothing
     - Lane striping, Link training
     - ``WireMonitor``
   * - Training words carry their type, lane, sizes, flags and reserved
       bytes as specified, a width of 1, 2, 4 or 8 in TS_CONFIG and TS_START,
       and an index one higher than the word before on the same lane
     - Training word
     - ``WireMonitor::training_word``
   * - Flits have a good CRC and parity, and their LCW and NAK fields follow
       the protocol
     - Flit format, Protocol
     - ``WireMonitor``, ``cll_ref::WireChecker``

The 16 and 64 lane cycles and the two cycles of irq_o are our allowances
for the clock crossings and the lane FIFO, not figures of the
specification, which gives none. The credit check counts a field from the
earliest time its flit can reach the partner, over the shortest lane, and
also counts fields of flits that the channel damaged, so it can only allow
more than the design has. Where a test rewrites the link control of a flit in
flight, as regs_top_reorder raises B's credit fields to overflow a channel
buffer, the check takes the field as delivered, and the rule that fields never
move back is checked on the fields as sent. After a core reset it counts the fields of the
partner's next training only, and the partner's slots again from the first
flit after its restart. The words of a message that a restart cut are not
counted, because the port takes them without credit.

Some rules are not checked at the ports:

- TREADY is computed from TKEEP and TLAST and never from TVALID. Checking
  this needs a second evaluation of each model in every cycle, so only the
  transmit side tests do it (see `Transmit side tests`_).
- TREADY is low in the cycle of a partner restart, and high while the rest of
  a cut message is discarded. The restart cycle is not visible at the ports.
- TREADY rises whenever credit and flit buffer room allow, and a master word
  waits only until its four slots or the message end have arrived. Both
  depend on internal state. The fill, rate and latency tests measure them,
  and tx_credit_edge checks TREADY against the credit where the credit alone
  decides it.
- Received lane words are discarded in reset. Only the scoreboard sees this.
- In lock and configure every enabled lane sends a training word in every
  lane cycle. The training state is not visible at the ports, so a missing
  word on a lane of the latest width is not caught.
- A slave slot with only some keep bits set is reported by an assertion. The
  sources never drive one.

The lane training tests set a lane in LANE_DISABLE in every training step
and in active (see `Lane disable and left-out lanes`_). That check has failed
only in the broken copy below.

Each check was shown to fail once on a copy of the harness, in the build
folder, with one value or stimulus changed. These are deliberate test bugs,
and the copy and its switch are not part of the repository. Every run used
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Change to the copy
     - Test
     - Result
   * - The first credit field of each channel is not taken in
     - clean_x4
     - Stops at 1.309 us, A s_axis ch0: word with 4 kept slots accepted before
       any credit field
   * - The credit limit is lowered by one slot at every field
     - clean_x4
     - Stops at 7.557 us, A s_axis ch1: accepted beyond credit, 2,591 slots
       against 2,587
   * - The 200th credit field sent is taken as one below the one before it
     - clean_x4
     - Stops at 1.888 us: B's credit field of ch0 moved back from 155 to 154
   * - PSLVERR is inverted
     - clean_x4
     - Stops at 84.535 us: read of ID ended with PSLVERR
   * - Bit 31 is set in a REPLAY_TIMEOUT read
     - clean_x4
     - Stops at 84.560 us: read returned 0x80000400, bits set outside its
       fields
   * - Bit 0 of an ID read is flipped
     - clean_x4
     - Stops at 84.535 us: ID read 0x434c4c00, expected 0x434c4c01
   * - PREADY is taken as low in the first access cycle of the third transfer
     - clean_x4
     - Stops at 84.552 us: pready_o low in access cycle 1
   * - Writes to IRQ_ENABLE are not followed
     - regs_top
     - Stops at 2.101 us: irq_o high with IRQ_ENABLE zero
   * - irq_o is taken as high in every cycle
     - clean_x4
     - 21 reset violations, the first at 8 ns (A irq_o high in core reset)
   * - The core reset checks run four edges past the input, not two
     - first_cycle_core_a
     - 9 reset violations, TREADY at 40 and 42 ns and PREADY at 25,002 ns. The
       design uses its ports from the third edge, as the specification allows
   * - A lane word is taken as sent at the first lane edge after the lane
       reset input rises
     - clean_x4
     - 2 reset violations (phy_tx_valid_o high in lane reset)
   * - Lane 1 of A is taken as set in LANE_DISABLE from the start
     - clean_x4
     - Stops at 0.257 us: phy_tx_valid_o[1] high on a lane set in LANE_DISABLE
   * - phy_rst_ack_i of B lane 2 is held low while the PHY model acknowledges
     - clean_x4
     - Stops at 0.136 us: phy_rst_req_o[2] still high 17 lane cycles after the
       acknowledge
   * - Slot 3 is cleared in the 500th master word without TLAST
     - clean_x4
     - Scoreboard fails at 2.513 us: 3 slots in a word without TLAST
   * - TKEEP is cleared in the 500th closing master word of a message
     - clean_x4
     - Scoreboard fails at 3.446 us: word with no kept slot and no partner
       restart to cut the message
   * - Byte 0 of lane 0 is flipped in the 100th training column
     - clean_x4
     - Wire fails at 0.384 us: lanes 0x1 sent words that are neither training
       words nor flit data
   * - A reserved byte is set in the 100th training word on lane 0, with its
       check recomputed
     - clean_x4
     - Wire fails at 0.384 us: training word on lane 0, reserved byte 21
   * - The 50th training index on lane 1 is taken as one higher
     - clean_x4
     - Wire fails at 0.284 us: index out of step on lane 1
   * - An empty column is taken in before the 201st flit
     - clean_x4
     - Wire fails in both directions: the lanes of the width sent nothing for
       a lane cycle between flits

The unchanged copy passes clean_x4.

Unit testbenches
================

Only the hardest units have a testbench of their own. Each bench prints its
checks and a last line "N passed, M failed", and exits non-zero when a check
fails or the bench cannot be built. Every bench runs with assertions on, and
every bench of RTL units starts from a random initial state. They are built
with ``--x-assign unique --x-initial unique`` and run with random reset on a
fixed seed. The unpacker, register, reorder and sequencer benches take it on
the command line (``+verilator+seed+N +verilator+rand+reset+2``). N is 1 to 4
for the unpacker entry, 5 and 6 for unpacker_lanes8, and 1 to 3 for the register builds. The reorder
entries pass the seed as the third argument of ``run.sh`` (3 for
reorder_d32_l8 and 1 for the others), and tx_seq and the reorder review and
probe benches run at seed 1.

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
       512 and 32 with two flit buffers a channel and at RX_VC_SLOTS 512 with
       four (BUFFERS 4). Random traffic with gaps, null slots, empty TLAST words
       after pauses, empty and long messages, partner restarts and core
       resets with a word offered in the first cycle after. Slot fill and
       absence of empty flit slots under backlog for six mixes (fill_mix,
       fill_small, fill_half, fill_half_x4, fill_x8, fill_half_long). Words
       with no kept slot on channel 0 while the other channels offer
       256-byte messages in every cycle, after a 2-slot message
       (null_after_message), inside a 6-slot message that a word with no
       kept slot and TLAST ends (null_inside_message) and as empty messages
       (null_empty_messages). Each part-filled flit must be taken at the
       latest after the flit on offer and one flit of each other channel,
       and must hold every slot placed so far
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
       the other, lane reset of one end, a configure timeout at one end,
       and the configure race (one end times out in configure alone and
       comes back with a lower cap, with the other end's timeout equal to
       or twice its own, and the link must come up one width narrower
       without link down). In configure_mask the end that has chosen sees
       its partner return through lock with the same width byte and one more
       receive lane lost, with its own timeout at 0 and at 20000, and flits
       must pass both ways within 20000 cycles with no training failure at
       that end, partner_fresh must pulse once at each end, and a third run
       fails lane 0 in both directions. In marker_lost every TS_START word
       towards B is spoiled with both timeouts at 0, and B must retrain on
       the missing training words and the link come up. In
       configure_lane_reset B's lane domain is reset in configure with both
       timeouts at 0, and B must go through retrain without a training
       failure and the link come up at full width. In detect_zero_timeout
       A's receive lane 1 is lost, the timeouts are then set to 0 and a
       retrain is requested, and detect must not wait for the lost lane. In
       reset_unacknowledged A's PHY never acknowledges the reset of its last
       lane with both timeouts at 8000, and the link must come up on the
       other lanes with that request still high, which must fall only after
       a late acknowledge and without a retrain. Every lane of A then
       withholds its acknowledge while A's link_enable goes low in active
       and again in detect, and the bench fails any request that falls
       before its acknowledge or rises while the last acknowledge is high. In
       disable_in_training A's lane 1 is disabled in the cycle after A
       enters lock, and in a second run configure. A must retrain within 20
       cycles, the link must come up one width narrower with no training
       failure at either end, and after the bit is cleared in active and a
       retrain is requested, at full width.
       In partner_retrain_quiet A runs with RETRAIN_BAD_FLITS 0 and B with a
       training timeout of 5000, no retrain may start on the clean link, and
       after a retrain requested at B, A must retrain within 3000 cycles and
       the link come back at full width with no training failure. In
       reset_in_detect A's core is reset for 3 to 5 cycles just after its
       PHY acknowledged the first requests, and the PHY keeps the old
       acknowledge until 2 to 11 lane cycles after the reset. Every lane
       must then acknowledge a new request before A enters lock, and no
       request may rise while the acknowledge is high, judged at every lane
       edge.
       Training words carry the CRC-32 of bytes 0 to 27
       as zlib computes it. An end that hears nothing fails lock at every
       width and ends in down with the link down event, and sends no more
       lane words after entering down than after entering retrain
     - training, training_lanes2, training_lanes8
   * - ``dv/unit/unpacker``
     - cll_rx_unpacker
     - Spanning messages, bank mapping, backpressure with per-port ready
       rates, pass-through timing (2 cycles) and RAM path timing (4 cycles),
       overflow with one pulse per beat, truncation at a partner restart,
       freed and used counts, reset behaviour. Four builds, including
       MAX_LANES 2 and 8, NUM_VC 2 and 8, RX_VC_SLOTS 32 and 64, and MAX_LANES
       8 at 512 slots and four channels at two seeds
     - unpacker, unpacker_lanes8
   * - ``dv/unit/regs``
     - cll_regs
     - Reset values, PSLVERR cases, PSTRB, configuration outputs, counters
       (increment, write, clear, saturation, all events in one cycle),
       interrupt status and enable, error log codes, order and overflow
       (the bench has no case for the merge of a repeated event), PREADY in reset and the first transfer after it, and the
       register header against the map. Builds at MAX_LANES and NUM_VC 4,
       8 and 2
     - regs
   * - ``dv/unit/reorder``
     - cll_rx_reorder
     - 35 cases: in_order, pass_latency, dr1_gap_then_replay,
       nak_list_and_renak (re-NAK from I + 1 to 5Q + 8 cycles after the
       copy), nak_order_top_entry, tail_loss_idle, overflow_go_back_n,
       duplicates_and_bad_flits, partner_fresh, early_nak_burst,
       gap_nak_next_cycle, early_nak_idle_resync, early_nak_resume,
       early_nak_gated, gbn_once_per_e, resume_renak,
       early_nak_after_resend, full_pull_back, renew_on_replay, renew_once,
       renak_order_wrap, random_loss_wrap, random_lost_naks,
       random_overflow, and the loss recovery cases copy_spacing,
       copy_full, copy_withheld, copy_of_cleared_nak, copy_priority,
       copy_at_resume, renak_phase, renak_small, renak_max, renak_change and
       gbn_record_lapse. Released
       order exactly once against a bench model
     - reorder (REORDER_DEPTH 128, MAX_LANES 4), reorder_d32_l8,
       reorder_d256_l2, reorder_d32_l4
   * - ``dv/unit/reorder`` (sequencer)
     - cll_tx_seq
     - 21 directed cases: window_full_idle_seq,
       no_bubble_under_backlog, ack_retirement, nak_resend,
       nak_past_next_number, lane_room, go_back_n, timer_and_replay_limit,
       replay_limit_spacing, resume_go_back_n, partner_fresh, flit_events,
       and the loss recovery cases filter_copy, filter_edge, filter_gbn,
       renewal_kept, renak_kept, count_interval, count_after_clear,
       limit_zero_resume and limit_zero_pass
     - tx_seq (REPLAY_DEPTH 32, MAX_LANES 4), tx_seq_l8 (REPLAY_DEPTH 32,
       MAX_LANES 8)
   * - ``dv/unit/reorder`` (review)
     - cll_rx_reorder
     - Directed same-cycle cases of the NAK tracker and copy queue against
       the Contention table, most with a control case one cycle apart. In
       the head group a resend commits in the cycle an outgoing flit takes
       its waiting NAK, once with flits three cycles apart and once paced at
       the line rate of the full width at every phase of the pacing, and the
       NAK must be withheld and the flit used. A missing flit that ends in
       the cycle of a resume must be used and not NAKed again. In the
       arrival group a flit arrives in the cycle its ripe copy would leave,
       and the copy must be dropped. In the renewal group the resend of 2
       arrives in the cycle of the ripe copy of 1 and renews it, and 1 must
       be NAKed twice in all, the copy replaced by a re-NAK. The degrade
       group (MAX_LANES 8, REORDER_DEPTH 32) retrains to x4 while a copy
       waits for its last ripe flit at x8, and no flit may leave with a head
       past its last flit. Every case also checks that each flit is delivered
       whole, once and in order
     - reorder_review_head, reorder_review_arrival, reorder_review_renewal
       (REORDER_DEPTH 128, MAX_LANES 4), reorder_review_degrade,
       reorder_review_head_l8, reorder_review_arrival_l8,
       reorder_review_renewal_l8 (32, 8), reorder_review_head_l2,
       reorder_review_arrival_l2, reorder_review_renewal_l2 (256, 2)
   * - ``dv/unit/reorder`` (probe)
     - cll_rx_reorder
     - In the resume group a reorder overflow's go-back-N NAK is still
       pending when the link retrains, with the overflowing flit decoded
       after the flush or the retrain starting in the cycle after it, and no
       go-back-N NAK may leave after the resume, whose go-back-N answers the
       overflow. The control has an outgoing flit take the NAK before the
       retrain. The dead group (MAX_LANES 8, REORDER_DEPTH 32) has flit 1
       arrive while its copy waits at the head of the copy queue behind a
       hold and a go-back-N NAK, and the copy of 2 must then leave on its
       own flit 10, ahead of the due numbers. In the burst group the copies
       of 1 to 5 die together ahead of a live copy of 7, 0 to 14 cycles
       after the first NAK of 7 and at 25 pacing phases, and the copy of 7
       must leave on the first flit from its ninth that no other NAK or hold
       takes, by its eleventh
     - reorder_probe_resume (REORDER_DEPTH 32, MAX_LANES 4),
       reorder_probe_resume_l8, reorder_probe_dead, reorder_probe_burst (32,
       8), reorder_probe_resume_l2 (256, 2)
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
       latency. Reset in mid-traffic, and a flush in mid-traffic after which
       a flit that had started to leave comes out whole
     - fec_unit, fec_unit_l2, fec_unit_l8
   * - ``dv/unit/fec`` (soak)
     - cll_crc64_gen, cll_fec_enc, cll_rx_decode
     - 200,000 flits with random and burst symbol errors, some flits
       uncorrectable, status of every flit against the model and zero
       corrupted payloads accepted
     - fec_soak

``make test`` runs every entry of the table, and ``dv/known_failures.list``
names none of them, so each must pass.

In the reorder bench the NAK consumer stands for the control fill of the
reverse direction. Each outgoing flit strobes flit_sent_i and takes the NAK on
offer, and the bench logs every NAK with the index of its outgoing flit. The
older cases send a flit in every cycle the consumer is free. The loss recovery
cases set the flit spacing themselves and judge flits and cycles against the
rules of the interface specification, with I and Q computed in the bench from
the register value and three flit times of the width in link_ctrl (2048 bits
over 64 Gb/s lanes at 360 MHz, rounded up). A copy must leave on the first of
its ripe flits (9 and 10 after its first NAK, and 11 at x8) that no go-back-N
NAK, older copy or hold after a NAK takes. copy_spacing checks this for gaps
and failed flits at one flit every 1, 2, 3 and 50 cycles and at random
spacing, that copies move neither the re-NAK nor the NAKs-sent event, and that
a renewal gets no copy. In copy_full twelve numbers go missing at once, the
ninth gets no copy and every NAK must land on the flit the order gives.
copy_withheld drops the copy of a number that is stored, passed, cleared by an
idle or due again. In copy_of_cleared_nak a failed flit NAKs 12 while the
copy of 10 waits in the queue, the next good idle clears 12, and a good 13
NAKs 12 again before the copy of 10 leaves. 12 must then be NAKed three
times, the two first NAKs and the copy of the second, so the copy of the
cleared NAK must not come back to life when the queue shifts. copy_priority
stops the flits after flit 8 while the window overflows, and flits 9 to 11
must then carry the go-back-N NAK, the copy and the next first NAK, and at
one flit a cycle the hold after each NAK must drop the copy, or at x8 move it
to flit 11. copy_at_resume checks the queue is
emptied at resume and at a partner restart.

With a flit in every cycle a re-NAK must leave 4Q + 3 to 5Q + 2 cycles after
the NAK before it, and all re-NAKs of a run on one phase of the counter.
renak_phase holds the first NAK until each phase of Q in turn, at
RENAK_INTERVAL 200 at full width and at x1, and fails when a phase is not
covered. renak_small runs the values 0 to 4 that way (0 must give the first
NAK and its copy only) at full width and x1, renak_max runs 65,535, and
renak_change lowers, raises, clears and sets the register while a number ages
and retrains to x1 and back, each against the bounds that the rule gives for
the cycle of the write. gbn_record_lapse requires the second go-back-N NAK for
one E 4Q + 2 to 5Q + BEATS_PER_FLIT + 2 cycles after the first while dropped
flits keep arriving, at four phases, and none with the re-NAK off.

The sequencer bench's only random stimulus is the lane room it withholds in
lane_room. NAKs reach it as feedback fields written by the bench. The path
from the reorder engine's NAK output through the transmit control fill is in
no bench and is exercised only at the top level. The loss recovery cases start
from reset with a full window and give lane room one issue slot at a time, so
every NAK arrives a known number of slots after the resend it follows.
filter_copy expects no resend and no protocol error for a NAK 1, 6, 10 and W
slots after a resend by a NAK, by the replay timer and by a go-back-N, at
every width of the build (W is 12, 14, 16 and 20 at x1 to x8), and filter_edge
expects a resend at W + 1 and W + 2 slots, in the cycle of the resend, after a
resume, and for a NAK of a new flit sent within the window. filter_gbn expects
the whole go-back-N for a go-back-N NAK 1 and W slots after a resend.
renewal_kept drops the copy at 10 slots and acts on the renewal one least
round trip (161 cycles, in whole flit times) after the resend, and renak_kept
acts on two re-NAKs one interval I apart at the reset value. count_interval
uses a replay limit of 1 and places the second resend from 3 cycles below to 3
above I + 2 at full width and x1. The retrain request must come exactly when
the resends are at least I + 2 apart, the interval must run from the last
counted resend, and with renak_interval 0 every resend must count.
count_after_clear sets the replay limit to 0 and resends the oldest flit in
the cycle right after the ack moves (the same feedback carries the NAK of the
new oldest flit), at full width and x1. That first resend must count and ask
for retrain. limit_zero_resume also sets the limit to 0, at full width and
x1 and with renak_interval 200 and 0. A NAK of the oldest flit must ask for
retrain, and the go-back-N of the resume that follows must resend the whole
window with no retrain request. With renak_interval 200 a NAK of the oldest
flit inside the interval from the pass's resend must be resent without a
request. A NAK past the interval (at once with renak_interval 0) and then a
timer replay must each ask for retrain. limit_zero_pass resumes at full width
with renak_interval 0 and 200 and resends the oldest flit three times during
the pass, for a NAK that arrives before the pass reaches it, for a NAK after
the pass has resent it outside the filter window, and for a timer replay.
None of these may ask for retrain, and the pass must still end in order. The
first NAK of the oldest flit past the interval after the pass must ask for
retrain.
replay_limit_spacing spaces its burst of NAKs past the filter window, so that
each NAK is resent.

The benches that use ``--timing`` drive their inputs with blocking writes on
the falling clock edge. With two nonblocking writes to one signal in one time
step (the end of one flit and the start of the next), Verilator applied them
out of program order.

Each bench prints its own pass count in its ``make test`` log. This document
records the bench figures that feed the targets (see `Measurements`_) and does
not repeat the check counts.

Protocol model
==============

``make model`` (outside CI) checks ``dv/model/cll_protocol.m`` with rumur. It
compiles the generated C with ``-O2 -mcx16``, runs on every core unless
``MODEL_THREADS`` says otherwise, and stops the run after five minutes, which
counts as a failure. The run also fails if any cover point of the model is
not reached. Note that rumur then reports only the missed cover point and no
liveness result. The sizes, the properties, what the model leaves out and the
rules its counterexamples led to are in the Protocol model section of the
interface specification, together with the directed test for each
counterexample.

The model follows the replay count of this release, in which no resend
counts while the go-back-N of a resume is under way. With
``MODEL_THREADS=6`` it explored 6,293,938 states and fired 34,247,860 rules
with no invariant, assertion, cover or liveness failure, in 101 s (106 s with
the C compile) at a load average of about 6 to 9 on eight cores.

The model is as small as it is because larger ones ran past the five-minute
limit. It sends three data items and has a one-entry sender NAK FIFO, a
one-entry copy queue and a feedback channel of one flit (a model with two
feedback flits in flight ran 487 s on eight threads). A failing lane comes
only before any other loss, so a lane that fails after a loss, or during the
go-back-N after a retrain, is not checked. The model has no timing, so it
cannot show that the resend filter drops an answered copy or lets a renewal
through, and whether a count interval has ended is chosen at each resend.
The README lists these limits under Known issues.

The faults below are deliberate test faults of the NAK copy and the resend
filter. Each was applied to a copy of the model, never to the model itself,
and the copy was checked with the rumur and compiler options of ``make
model`` on three threads. The copies were taken before this release's change
to the replay count, which left the copy and the filter rules alone.
Because the search runs on several threads, the number of states before a
failure differs from run to run.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Deliberate fault in a copy of the model
     - Result
   * - The copy of a stored flit stays in the queue and leaves without the
       check of its number as it comes up
     - Assertion "selective NAK of a number not missing" after 1,084 states.
       A failed flit NAKs 7, the resend of 7 is stored, and the copy of 7
       leaves
   * - The check as the copy comes up does not look at whether its number
       is due again
     - Invariant "NAK due or sent, never both" fails after 3,562 states
   * - Every NAK sent from the due numbers gets a copy, renewals and
       re-NAKs included
     - Bound assertion after 139,944 states. A number is NAKed with its
       copy, and each re-NAK after two ticks brings a copy of its own
   * - A copy stays at the head of its queue after it is sent
     - Bound assertion after 3,431 states. The copy of one number comes up
       three times
   * - The bound of selective NAKs per number starts at two, not three
     - Bound assertion after 102,897 states. The first NAK of a number, one
       renewal and its copy make three
   * - The filter may ignore any selective NAK in the window, resent or not
     - No error. 7,008,851 states, with every cover point reached
   * - The filter may also ignore a go-back-N NAK of a resent flit
     - No error. 5,933,405 states, with every cover point reached

Neither filter fault is found, and none could be. An ignored NAK is a lost
NAK, and the liveness property asks only that delivery can still be reached
from every state, which holds through the runs in which the NAK is taken. A
NAK ignored without cause costs time, because the number then waits for a
renewal, a re-NAK or the replay timer, and the model has no time. So the
model does not show that the filter's condition is needed.

Top-level tests
===============

Top-level tests run in the two-instance harness at x4 with the default build
unless the table says otherwise. ``make test`` runs every written test at
seed 1, goodput also at seeds 2 to 5, and six seeds of the
`Seed soak`_ in link_soak entries of their own. The first tests of the table run in
the entries link, link_resets, link_reorder_overflow and link_goodput to
link_goodput_s5. The later ones run in link_cases and link_fresh_retry in the
default build, and in link_lanes8_cases, link_lanes8_rate and
link_lanes2_rate in the MAX_LANES 8 and 2 builds. lost_flit_run,
credit_start, empty_tlast, nak_train_lost, nak_train_copies_lost,
configure_race, stale_replay_wrap, lane_loss_sweep and lane_loss_remask run
in link_plan,
credit_start also in link_depth32, gbn_resend_lost, gbn_nak_lost and
gbn_nak_lost_timer in link_gbn, which is built like link_unequal, and
ack_behind_resume in link_lanes2_d256, a build at MAX_LANES 2 with
REPLAY_DEPTH and REORDER_DEPTH 256. disable_in_lock, disable_in_configure
and reset_ack_withheld run in link_lane_training at seed 1 and in
link_lane_training_s2 at seed 2, disable_in_configure_ready runs in
link_lane_training_ready, and disable_ready_partner, disable_each_step and
lane_locked_left_out run in link_lane_training_steps. rate_rt400 runs in
link_rate_rt400, link_lanes2_rate_rt400 and link_lanes8_rate_rt400, and
latency also in link_lanes8_rate. The tests
rate, rate_rt400, degrade and the first_cycle tests take the width from the
build they run in. The entries link_regs, link_regs_renak, link_regs_meet,
link_regs_merge and link_regs_control run the register tests (see `Register tests`_), and the
other builds run a subset in entries of their own (the README lists the builds).
regs_top_meet also runs in the MAX_LANES 2 and 8 and NUM_VC 8 builds, in
link_lanes2_regs_meet, link_lanes8_regs_meet and link_vc8_regs_meet.

Each status names the ``make test`` entries that run the test, and the test
must pass there unless its row calls it a known failure. Results at other
seeds come from runs outside ``make test``, which CI does not repeat, and
some of them were made on the RTL before this release.

.. list-table::
   :header-rows: 1
   :widths: 16 44 20 20

   * - Test
     - Stimulus and checks
     - Cover points
     - Status (make test entry)
   * - clean_x4
     - Training, then mixed traffic on all channels in both directions over a
       clean channel, with random TREADY. A known register read and an
       unmapped address over APB. Scoreboard and wire monitor
     - Training reaches active on both sides. Each channel carries messages
       spanning flits
     - passes (link)
   * - fill
     - Backlog in both directions in four phases: 16 to 256-byte messages on
       every channel, channel 0 with 16-byte messages only, channel 0 with
       16 bytes against 256 bytes on the others, and sources offering a word
       every other cycle. Slot fill of new data flits of at least 97% over
       more than 1,000 flits, and a new data flit in at least 99% of flit
       times, in each phase and direction
     - Flit granted because its port ran dry. Flit granted full
     - passes (link)
   * - latency
     - Light traffic with gaps of up to 120 cycles, TREADY high, clock phases
       from the seed. Core cycles at B from the edge that takes a flit's last
       lane word to the edge that shows the first word of a message starting
       in it. The target of 12 cycles is judged only at MAX_LANES 4, and
       other builds print the figure as a MEASURED line
     - Pass-through in the reorder engine and the unpacker
     - passes (link). Measured at x8 in link_lanes8_rate (see `Measurements`_)
   * - errors
     - Random symbol errors and single-lane bursts in both directions, with
       at most one flit in 200 replayed, then uncorrectable flits, which must
       be replayed. Corrected symbol and uncorrectable counters read over APB.
       A direction whose receiver has a reorder buffer shorter than the flits
       in flight over the least round trip must use go-back-N, so its replays
       are held to the go-back-N cost instead. Each selective NAK sent and
       each timer expiry (one per REPLAY_TIMEOUT) allows one resend, and each
       go-back-N NAK or resume allows the sender's REPLAY_DEPTH, because a
       pass resends only unacknowledged flits. NAKs are counted as the
       receiver sent them, lost ones included. The NAKs of every number are
       counted on both wires and, where a receiver is shorter than its
       partner's window, must stay within the re-NAK bounds
     - Corrected flit followed by a clean flit waiting behind it. Selective
       replay
     - passes (link, link_unequal)
   * - goodput
     - Backlog in both directions, once with no errors and once with 1% of
       flits uncorrectable in bursts of 1 to 8 flits, both at the channel
       delays and lane skew that put the error-free run's least round trip at
       401 to 406 ns, and each run's least round trip must be 400 to 408 ns.
       Slots delivered at B over 60,000 cycles, against the error-free run.
       No retrain in either run. The recovery loop is measured at the PHY
       ports (see `Recovery loop`_)
     - Re-NAK. Window full
     - passes at seeds 1 to 5 (link_goodput, link_goodput_s2,
       link_goodput_s3, link_goodput_s4, link_goodput_s5) and at seeds 22
       and 24 (link_soak_goodput_s22, link_soak_goodput_s24), and
       at seeds 2 to 40 of ``make soak`` (see `Seed soak`_)
   * - duplex_goodput
     - The goodput stimulus and error model, judged in both directions. The
       channel delays of both runs are searched on the error-free run as in
       goodput, but each step after the first moves the return delay of the
       side whose least round trip is shorter, and each run fails unless
       both sides' least round trips are at least 400 ns and the shorter one
       is at most 408 ns. No retrain in either run. Slots
       delivered at A and at B over 60,000 cycles, each at least 97% of the
       error-free run, and slot fill of new data flits of at least 97% each
       way in the error-free run. Scoreboard, wire monitor and recovery loop
       in both directions
     - None
     - passes at seeds 1 to 3 (link_duplex, link_duplex_s2,
       link_duplex_s3, run apart from the rest of make test) and at seeds 6,
       22 and 24 (link_soak_duplex_goodput_s6, link_soak_duplex_goodput_s22,
       link_soak_duplex_goodput_s24), and at seeds 2 to 40 of ``make soak``
       (see `Seed soak`_)
   * - duplex_latency
     - Latency as in latency, measured at A with light traffic both ways,
       and then at A and at B with every channel backlogged both ways. Each
       of the three figures is held to 12 cycles at MAX_LANES 4
     - None
     - passes at seeds 1 to 3 (link_duplex, link_duplex_s2,
       link_duplex_s3, run apart from the rest of make test) and at seed 4
       (link_soak_duplex_latency_s4, see `Seed soak`_)
   * - lost_tail
     - Light traffic with gaps of up to 400 cycles, and one in ten new data
       flits from A lost, so that many losses are followed only by idle
       flits. Every lost flit is resent
     - NAK from an idle flit
     - passes (link)
   * - wrap_replay
     - Backlog, with the first copies of flits 1021, 1023 and 1 lost after
       more than 1,000 new flits, so that NAKs and selective replays cross
       the wrap
     - Replay of a flit with seq above the receiver's E across 1023 to 0
     - passes (link)
   * - replay_timer
     - A flit lost, its first replay lost too, and every NAK for it after
       that replay lost, so that only the replay timer can recover it. The
       replay timeout counter is read over APB
     - Replay timeout with the flit then delivered
     - passes (link)
   * - reorder_overflow
     - A's REPLAY_DEPTH 128 against B's REORDER_DEPTH 32, with both ends at
       REORDER_DEPTH 32 (link_reorder_overflow) and in the unequal pair
       (link_unequal). Backlog, one flit lost so that more than 32 later
       flits arrive before its replay. A go-back-N NAK and the reorder
       overflow counter. The log gives the resends of the lost flit and A's
       go-back-N, replay limit and retrain counters
     - Reorder overflow and the go-back-N that follows
     - passes (link_reorder_overflow, link_unequal)
   * - gbn_resend_lost
     - A's REPLAY_DEPTH 128 against B's REORDER_DEPTH 32 (link_gbn), backlog
       both ways. The first new data flit X after 2,000 cycles is lost, and
       so is every resend of X until A replays X+1, which shows that the
       go-back-N that B's reorder overflow asked for has started. The pass
       thus goes by B while X is missing. B must send a go-back-N NAK for X,
       X must be acked, and the NAKs of X and of every other number must stay
       within the re-NAK bounds. No retrain, scoreboard after a drain
     - Reorder overflow and the go-back-N that follows. Renewal of a NAK by
       a resend
     - passes (link_gbn)
   * - gbn_nak_lost
     - As gbn_resend_lost, and the first selective NAK of X that B sends
       after the pass starts is lost. At the default RENAK_INTERVAL of 200
       the next selective NAK of X, or a good copy of X from A, must follow
       the lost NAK within 5Q + 3 cycles, 8 cycles for the lane FIFO
       crossing and one flit time for the wait for an outgoing flit (two at
       x8). Q is ceil(I / 4), with I RENAK_INTERVAL plus three flit times of
       the trained width
     - Re-NAK
     - passes (link_gbn)
   * - gbn_nak_lost_timer
     - As gbn_nak_lost with B's RENAK_INTERVAL at 0. B must not NAK X again
       after the lost NAK, and A's replay timer must send a good copy of X
       within REPLAY_TIMEOUT and 32 cycles of the last lost resend. The
       replay timeout counter at A must move
     - Replay timeout with the flit then delivered
     - passes (link_gbn)
   * - limit_zero, limit_zero_renak_off
     - REPLAY_LIMIT 0 at A, and in limit_zero_renak_off RENAK_INTERVAL 0 at
       A as well. A sends 100 messages and B 8. New data flit 20 from A
       arrives uncorrectable once. All 100 messages must arrive within
       30,000 cycles, A must count exactly one retrain and at least one
       replayed flit, and no training may follow in the next 10,000 cycles
     - Replay limit retrain with the flit then delivered by the go-back-N
       of the resume
     - passes (link_replay_limit_zero, link_lanes8_replay_limit_zero, link_lanes2_replay_limit_zero)
   * - lane_fail_replay
     - A flit lost to start a replay, then lane 3 lost as its replay goes
       out. The link retrains at a lower width, the degrade counter moves and
       all messages arrive
     - Retrain with replay entries outstanding. Degrade x4 to x2
     - passes (link_resets)
   * - lane_loss
     - Lane 3 lost under mixed traffic. The link retrains at a lower width
       and all messages arrive
     -
     - passes (link_resets)
   * - lane_corrupt, lane_corrupt_stall
     - A's channels are backlogged from the end of reset, and B sends
       nothing until the link is back. From A's first flit on, every word on
       A's transmit lane 2 is damaged beyond the FEC while lock and signal
       detect stay up, so B never receives a good flit and NAKs nothing.
       REPLAY_TIMEOUT (1024), REPLAY_LIMIT (8) and TRAIN_TIMEOUT (100,000)
       are read back first. In lane_corrupt A's last flit at x4 must leave
       9 timer periods after the oldest flit was first sent, within 64
       cycles a period. The oldest flit must be resent 8 or 9 times, 1,016
       to 1,088 cycles apart, because the ninth resend starts the retrain
       and the flush may drop it. The first flit at x2 must follow within
       TRAIN_TIMEOUT and 10,000 cycles, since lock waits out one timeout
       before it leaves the lane out. A must count 9 replay timeouts and one
       replay limit. In lane_corrupt_stall A's REPLAY_TIMEOUT is 0. For
       27,648 cycles (three times 9 default periods) no A->B message may
       arrive and there may be no resend, timeout or retrain, with both
       sides active at x4. A retrain is then requested through A's CONTROL
       register, and the first flit at x2 must follow within TRAIN_TIMEOUT
       and 10,000 cycles. In both, no A->B message may arrive before the
       retrain. STATUS at each side must give x2 and the locked lanes and
       reversal of the lane rules, with B's receive lane 2 not locked, and
       A must send nothing on lane 2. Each side counts one degrade and no
       training failure, and the scoreboard passes after traffic both ways
       and a drain
     - Replay timeout with the flit then delivered. Degrade x4 to x2
     - passes (link_lane_corrupt), run alone at seed 1. Both also pass at
       seeds 2 and 3, run outside ``make test``
   * - stall_lane_both, stall_lane_idle
     - Mid-traffic, the PHY model holds B's receive lane 2 valid low for 200
       lane words while its lock and signal detect stay up, at the seed's
       skew. Words that reach the lane during the gap wait in the PHY and
       follow in order, so the lane runs late until a reset request to that
       PHY lane empties it. In stall_lane_both both sides send. In
       stall_lane_idle only A sends, and B's SEQ_STATUS must show all its
       flits acknowledged before the gap, so only B's receiver can see it.
       B's last flit before it trains again must leave before the gap ends,
       and B must count one lock loss with a log entry and the ERROR and RETRAIN interrupt
       bits. A must retrain without a lock loss, and neither side may count
       a training failure, degrade or link down. The first flits of both
       directions after the retrain, and every message accepted before the
       gap ended, must follow within 12,500 core cycles of the gap end. That
       is one eighth of TRAIN_TIMEOUT, the shortest training timeout, since
       every lane comes up and locks once the gap is over and no step has to
       wait for a timeout. Both sides must then be active at x4 with every
       lane locked, and the scoreboard passes after more traffic and a drain
     -
     - passes (link_stall). Run alone at seeds 1 to 3, B's last flit left
       17 to 28 lane words into the gap, and the messages from before the
       gap arrived 637 to 658 cycles after it
   * - stall_lane_short
     - As stall_lane_both with a gap of 2 lane words and no modeled skew,
       which the deskew buffers absorb. The lane must still run 2 words late
       afterwards. Neither side may train again, retrain, count a lock loss
       or a bad flit, and the scoreboard passes after a drain
     -
     - passes (link_stall_short), run alone at seeds 1 to 3
   * - credit_corrupt
     - Backlog with B's master ports ready 30% of the time, so credit limits
       the rate, and three in four flits from B that carry channel 0's credit
       field corrupted beyond the FEC. The channel keeps running and drains
     - Corrupted flit with a credit field for a channel at zero credit
     - passes (link)
   * - training_payload
     - Half of the messages carry slots equal to valid training words. No
       retrain during traffic
     - Training word inside a good flit ignored
     - passes (link)
   * - reversal
     - The channel model reverses the lanes in both directions. Training at
       x4 and mixed traffic
     - Reversal detected at x4 and after a degrade
     - passes (link)
   * - lost_flit_run
     - Backlog from start-up. The first copy of A's flit 100 is lost and the
       flits after it arrive good, then the replay. A cannot resend 100 before
       B's NAK has made a round trip, so when the replay leaves A must have
       sent at least N = min(floor(round trip / flit time) - 1, REPLAY_DEPTH
       - 1) flits after 100, with the least round trip measured at A in the
       same run (N is 55 at x4, 27 at x2 and 111 at x8 at seed 1). B's first
       NAK for 100 must be selective, no ack of B may cover 100 before the
       replay reaches B, and the ack must then move over the whole stored run
       in no more flit times than the run has flits plus two. Flit 100 must
       be resent exactly once, no other flit resent and B must count no
       duplicate
     - Release of a stored run
     - passes (link_plan)
   * - window_wrap
     - Backlog. The first copy of A's flit 960 and its first replay are lost,
       and so is every later replay sent before A's window is full, so B
       stores what follows and its ack stays at 959 while A fills its
       128-flit window from 960 across the wrap to 63 and then sends idle
       flits. A re-NAK brings 960 back. A's window as seen at its port must
       reach exactly REPLAY_DEPTH and never pass it. The window stays full
       until one round trip after the copy of 960 that gets through, and the
       re-NAK follows the first NAK by more than I (RENAK_INTERVAL plus
       three flit times of the width), so A must send at least N idle flits
       while full. N is the larger of floor((resend + round trip - window
       full) / flit time) - 3 and floor((I + round trip) / flit time) -
       (REPLAY_DEPTH + 1) - 3, with times at A's port and the least round
       trip measured in the same run (90 at x4, 49 at x2 and 305 at x8 at
       seed 1). B's acks must then land on both sides of the wrap, and the
       protocol error counters of both ends must stay at zero.
       Scoreboard and wire monitor
     - Full window across the wrap. Stale replay taken as old (hit by
       other tests, see `Coverage`_)
     - passes (link)
   * - retrain_stored
     - Flit X from A lost with every copy of it, until B holds at least 40
       later flits and A has resent X at least once. Then a retrain, first
       by CONTROL.RETRAIN at B and then by 60 lane cycles of lock loss on
       one of B's receive lanes. B must advertise E = X in its configure
       words, A must resume go-back-N with X, B must count as duplicates at
       least the flits it held when the retrain started, and both sides must
       return to the full width of the build with no transmit or receive
       protocol error. The flits held are the new flits A sent after X up to
       the retrain less the largest channel delay and 200 ns. There must be
       one per flit time of that span, less A's resends of X and idle flits
       in it and one, up to REPLAY_DEPTH - 1 (20 at x4, 16 at x2 and 35 at x8
       at seed 1). The lock loss is counted once at B
     - Retrain with flits stored and replays outstanding. The ack behind the
       window after resume is not reached, because B releases the stored run
       long before training ends, so its first ack after resume is E - 1. A
       trial round that let the replay through and requested the retrain 40
       cycles after it reached B (100 flits stored) still saw E - 1, so it
       was not kept
     - passes (link_cases)
   * - credit_start
     - Start-up at RX_VC_SLOTS 512 (default build) and 32 (depth32 build).
       A offers whole words on every channel from reset while B's master
       ports take nothing. The first credit field of every channel in each
       direction must be RX_VC_SLOTS / 4, and A must take no word on a
       channel before that field could have reached it. A must then take
       exactly RX_VC_SLOTS slots on every channel, and again after a full
       drain and after channel 0 alone has sent more than 1024 slots past
       the drain. After each drain B's last credit field of each channel must
       equal (RX_VC_SLOTS + slots sent) / 4 modulo 256, and B must count no
       channel buffer overflow
     - Available credit 512. Sent counter wrap
     - passes at RX_VC_SLOTS 512 (link_plan) and 32 (link_depth32)
   * - empty_tlast
     - Mixed traffic both ways, half of the messages ended by a word with no
       kept slot and TLAST after a pause of 24 to 64 cycles, and 24 empty
       messages per side between them. No last slot of a message closed
       that way may reach A's PHY port before its closing word was taken.
       TX_EMPTY_MESSAGES must equal the cycles in which empty messages were
       taken, the oldest log entry must be the empty message code with
       IRQ_STATUS.ERROR set, and RX_MESSAGES at the partner must equal the
       messages delivered
     - Held-back slot closed by an empty word. Empty message dropped and
       counted
     - passes (link_plan)
   * - nak_train_lost
     - Backlog from start-up with A's replay timer off. A's flits 200 to 203
       are lost and so is the first NAK of each on its way back (design
       review DR-5). The copy of each first NAK must leave B 9 or 10 of its
       outgoing flits after the first (9 to 11 at x8) and bring the flit
       back. Each flit must be sent exactly twice, each number NAKed exactly
       twice while missing, RX_RENAKS must not move and B must count no
       duplicate
     - NAK train lost, recovered by the copies
     - passes (link_plan)
   * - nak_train_copies_lost
     - As nak_train_lost, and the copy of each first NAK is lost as well, so
       only the re-NAK can bring the flits back. Each re-NAK must leave B
       4Q + 3 to 5Q + 3 cycles after the lost copy, within 8 cycles for the
       lane FIFO crossing, plus one outgoing flit for itself and one for each
       lower number's re-NAK (two at x8, for the hold after each NAK). Q is
       ceil(I / 4), with I RENAK_INTERVAL plus three flit times of the
       trained width. The four re-NAKs must come within one interval I,
       RX_RENAKS must move by 4, each number must be NAKed exactly three
       times while missing, each flit sent exactly twice and B must count no
       duplicate
     - Re-NAK of several numbers in one interval
     - passes (link_plan)
   * - configure_race
     - TRAIN_TIMEOUT 20000 at both ends and a retrain requested at B under
       traffic. A's training words are lost until A has sent TS_CONFIG for
       3,000 cycles, so B reaches configure that much later, and B's are lost
       from A's first TS_CONFIG until A's training fails, so A's configure
       step times out alone and A returns with a cap of x2 while B stays in
       configure. The link must then train within one step timeout of A's
       return, at x2 both ways, with one training failure at A, none at B and
       no link down
     - Partner back from a failed configure step with a lower cap
     - passes (link_plan)
   * - lane_loss_sweep
     - Traffic on every channel both ways, TRAIN_TIMEOUT (T below) 2000 at
       both ends and a retrain requested at B. A first retrain without a
       loss gives the moments at which each side first sends nothing,
       TS_LOCK, TS_CONFIG, TS_CONFIG with rx_ready (its choice made),
       TS_START and flits, and the time R from the request until both sides
       are up with every earlier message delivered (687 core cycles at
       seed 1). Each further run repeats the seed and loses one lane for good
       at a moment of that window: every 12 lane cycles from the request to
       64 lane cycles after the later side's first flit, and one lane cycle
       either side of each change of what a side sends, 72 runs in all. The
       runs take lanes 3 and 0 in turn and, in turn, B's receive lane alone,
       both directions of the lane, and B's receive lane alone with
       TRAIN_TIMEOUT and REPLAY_TIMEOUT 0 at A. B keeps its timeout, because
       with 0 detect waits for a failed lane (design review LR3-2). Each run
       must come up at x2, with STATUS at both ends (active, width, reversal,
       receive lanes of the width locked and the lost lane not) as the lane
       rules give for the lanes left, every message accepted before the loss
       delivered, no link down, no protocol error and no retrain in the next
       1,500 cycles. It must then drain with the scoreboard and wire monitor
       clean. A lane lost in configure or active ends the step at once and
       detect leaves it out after T/8, so there the bound from the loss is
       2R + T/8 and no training failure is allowed. A lane lost while its
       side sends nothing or TS_LOCK (retrain, detect or lock) may first
       hold the lock step for T, which may fail, so there the bound is
       2R + T/8 + T and that side may count one training failure. A hang is
       caught by the harness watchdog at 30,000 core cycles without a
       message transfer
     - Lane lost while each side sends nothing, TS_LOCK, TS_CONFIG before
       and after its choice, TS_START and flits (each run prints both
       sides' phase at the loss)
     - passes (link_plan), 72 runs at seed 1. Run alone, the test takes
       109 s (83 s of CPU time), and in a line coverage build its 73 pairs
       leave 146 coverage files (23 MB). Run outside ``make test`` at seeds
       2 and 3, all 69 runs of each passed
   * - lane_loss_remask
     - TRAIN_TIMEOUT 2000 at both ends and traffic on every channel. A clean
       retrain gives R. B's receive lane 3 is lost while active, and the
       link comes up at x2 on lanes 0 to 2. In a second retrain every A->B
       training word is lost until B comes back from a failed step, so B's
       width cap drops to x2. A third retrain is requested at B with every
       B->A training word carrying rx_ready lost, so A chooses x2 and waits
       in configure while B goes active. As B sends its first flit, B's
       receive lane 1 is lost and the words pass again. B must come back
       through lock with width byte 2 and another rx_lane_mask (0x05 after
       0x07), and the link must then be up at x2 on the lanes the rules
       give, with every earlier message delivered, within 3R + T/8, with no
       training failure. That is 2R + T/8 as in lane_loss_sweep and one
       more R for the extra round through lock that the specification
       allows when B starts its marker on A's words from before A's restart
       (design review LR3-3), which also allows one more retrain at each
       side than the two at B and one at A. A second run does the same with
       TRAIN_TIMEOUT and REPLAY_TIMEOUT 0 at A (design review LR2-2)
     - Partner back through lock with the same width byte and another mask
     - passes (link_plan). On a copy of the RTL without the configure
       restart (design review LR3-3) it fails, with the link up 3,527
       cycles after the loss against a bound of 2,317, and with A's
       timeouts at 0 the watchdog ends the run with A active and B down.
       Seeds 2 and 3, run outside ``make test``, pass
   * - disable_in_lock
     - TRAIN_TIMEOUT 8000 at both ends, traffic on every channel both ways,
       and a retrain requested at A. Once A's lanes carry TS_LOCK and STATUS
       reads lock, A's lane 1 (lane 2 at seed 2) is written into
       LANE_DISABLE with PSTRB on byte 1 alone. The enabled lanes of A must go
       quiet within 64 lane cycles with no flit sent before, and the disabled
       lane must send nothing while they are quiet. A's detect must request
       a PHY reset on every enabled lane and none on the disabled one. In the
       next lock and configure every TS_LOCK and TS_CONFIG column must carry
       on the disabled lane the same word as on the enabled lanes, with its
       own lane number, and from A's first flit on the disabled lane and the
       lanes outside the width must send nothing. A's rx_lane_mask must leave
       the lane out, no TS_CONFIG without rx_ready at either end may carry a
       width byte below 4, and the link must be up at x2 within 8,000 cycles
       of the write, with STATUS at both ends (active, width, reversal, the
       receive lanes of the width locked) as the lane rules give, no retrain
       in the next 3,000 cycles, no training failure or link down at either
       end, no lock loss at A, one degrade and at least one retrain at each
       end. With the bit cleared in active and a retrain requested, the link
       must come back at x4, which shows that neither cap was lowered. Drain,
       scoreboard and wire monitor. LANE_LOCKED is judged on the receive
       lanes of the width alone here, and in full by the tests of
       `Lane disable and left-out lanes`_
     - Lane disabled in lock
     - passes at seeds 1 and 2 (link_lane_training, link_lane_training_s2)
   * - disable_in_configure
     - As disable_in_lock, with the retrain requested at B and every A->B
       lane word lost from the request until the write, so that B stays in
       lock and A waits in configure with no partner TS_CONFIG to choose
       from. The write follows A's first TS_CONFIG on the wire by 20 cycles
       and a STATUS read, which must read configure with no rx_ready yet on
       A's lanes
     - Lane disabled in configure before the choice
     - passes at seeds 1 and 2 (link_lane_training, link_lane_training_s2)
   * - disable_in_configure_ready
     - As disable_in_lock, with the write once A's lanes carry TS_CONFIG with
       rx_ready, that is after A has chosen x4, and STATUS reads configure
     - Lane disabled in configure after the choice
     - passes at seed 1 (link_lane_training_ready)
   * - reset_ack_withheld
     - TRAIN_TIMEOUT 8000 at both ends, traffic on every channel both ways.
       A's PHY withholds the acknowledge of lane 3 and a retrain is
       requested at A. A's first TS_LOCK must follow the first reset request
       of detect by 1,000 cycles (an eighth of the timeout, -16 to +160), and
       the link must come up at x2 without lane 3 with phy_rst_req_o[3] high
       and no retrain for 3,000 cycles. The acknowledge is then given in
       active. The request must fall within 32 lane cycles of it, and
       nothing else may follow (no retrain, no width change and no new
       request for 3,000 cycles). The next requested retrain must bring the
       link back to x4 without waiting for the timeout. The acknowledge is
       withheld again, the link comes up at x2, and another retrain is
       requested with the request still pending, and the acknowledge given
       as detect raises its first request. The pending request must not
       fall before the acknowledge nor rise again, and that detect must take
       lane 3 back (x4 without waiting for the timeout). No training failure
       or link down, two degrades at each end, no request on any lane of A
       withdrawn before its acknowledge, then drain, scoreboard and wire
       monitor
     - Request pending through active. Request pending as detect begins
     - passes at seeds 1 and 2 (link_lane_training, link_lane_training_s2)
   * - disable_ready_partner
     - B's lane written into LANE_DISABLE in configure before B's choice
       while A has chosen (see `Lane disable and left-out lanes`_)
     - Partner of the side that chose disables a lane
     - passes at seed 1 (link_lane_training_steps, 30 checks)
   * - disable_each_step
     - A's lane written into LANE_DISABLE in detect, lock, configure before
       and after A's choice, and active, one pair each, then cleared (see
       `Lane disable and left-out lanes`_)
     - Lane disabled in detect. Lane disabled in active
     - passes at seed 1 (link_lane_training_steps, 143 checks)
   * - lane_locked_left_out
     - STATUS.LANE_LOCKED of a lane whose PHY withholds its acknowledge, of
       a lane disabled in active and of the partner lane facing it, and in
       detect after a flush (see `Lane disable and left-out lanes`_)
     - Left-out lane locked
     - passes at seed 1 (link_lane_training_steps, 26 checks)
   * - stale_replay_wrap
     - Backlog until A's flit 990, then A stops and sends idle flits. Eight
       idle flits fail, so B NAKs A's next number X from its NAK front, and A
       starts sending again as the last of them leaves. A must resend X after
       the NAK arrives, B's E must then be past the wrap, so the replay is 1
       to 512 behind E across 1023 to 0, and B's duplicate count must move
       by exactly the replays A sent, with no retrain
     - Stale replay taken as old
     - passes (link_plan)
   * - ack_behind_resume
     - Backlog. A's first new flit is lost with every copy until B holds a
       full reorder buffer behind it, then let through, and 6 cycles after it
       reaches B one of B's receive lanes loses lock for 40 lane cycles. B
       must advertise E past the whole run, and its first ack after resume
       must be behind that E, with no protocol error
     - Ack behind the window after resume
     - passes at MAX_LANES 2 with REPLAY_DEPTH and REORDER_DEPTH 256
       (link_lanes2_d256). Not reached in the default build
   * - rate
     - Full width of the build over the default channel. Channel 0 alone
       with a word offered every cycle, then all channels. In each phase a
       window of 20,000 cycles without errors is judged at each sender's own
       PHY ports (see `Flit rate`_), and then one new data flit of A is lost
       so that B stores what follows it and releases the run through the
       reorder RAM when the replay arrives. The run must hold at least 32
       flits, and B's ack must cover it no later than one flit time per flit
       plus two. One channel alone cannot fill x4 or x8 (4 slots a core
       cycle), so there only its rate is printed, and at x2 its rate and fill
       are checked only when its port never waited for credit in the window.
       No channel buffer or reorder overflow and no protocol error
     - Reorder release while new flits arrive every 1.44 cycles (design
       review DR-7)
     - passes at x2 (link_lanes2_rate), x4 (link_cases) and x8
       (link_lanes8_rate)
   * - rate_rt400
     - All channels backlogged at the full width of the build over the
       specification's 400 ns round trip. The channel delays are found as in
       goodput, from runs of the test's first 8,000 cycles of traffic, and
       the full run fails unless its least round trip is 400 to 408 ns. The
       window and its checks are those of rate
     - None
     - passes at x2 (link_lanes2_rate_rt400), x4 (link_rate_rt400) and x8
       (link_lanes8_rate_rt400)
   * - degrade
     - Lanes reversed both ways. Under mixed traffic B's receive lanes fail
       one after another, each time the lane carrying the last logical lane
       of the width: x4 to x2 on three lanes, x2 again on two (a lane failing
       at x2), then x1. At MAX_LANES 8 one lost lane takes x8 to x4. After
       each step STATUS of both sides (active, width, reversal where the
       width is at least 2, the receive lanes of the width locked and the
       lost ones not) is compared with the width and lane maps worked out
       from the link training rules, and the degrade, retrain and lock loss
       counters and the degrade interrupt bit must move by exactly the
       expected steps
     - Each width. Reversal after a degrade. Lane failing at x2
     - passes at x4 (link_cases) and x8 (link_lanes8_cases)
   * - fresh_retry_hold
     - Core reset of A with TRAIN_TIMEOUT 20000 at both ends. Every B->A
       training word with fresh_ack is lost until A's training fails, which
       shows on the wire as a lower width cap in A's next TS_LOCK. No start
       marker may be sent while A shows fresh, A's first training word of
       the retry must still carry fresh, the link must come up, B must
       restart exactly once and every message accepted after the reset must
       be delivered once. A's training failure counter must read 1
     - fresh held over a failed training. fresh_ack seen
     - passes (link_fresh_retry)
   * - fresh_retry_marker
     - Core reset of A with TRAIN_TIMEOUT 20000 at both ends. Every TS_START
       word from B is lost until B's first flit, so B restarts and goes
       active while A never sees B's marker. The link must recover without a
       hang, B must restart exactly once, and every message accepted after
       the reset must be delivered once
     - Partner's marker lost after it restarted
     - passes (link_fresh_retry)
   * - regs_top
     - Every register through the top in phases, each counter compared with
       the harness's own count of the events it drove (see `Register
       tests`_)
     - PSLVERR. Interrupt raised and cleared. Empty message dropped and
       counted
     - passes (link_regs)
   * - regs_top_lanes
     - Lanes crossed both ways, then B's receive lanes lost in two steps,
       x4 to x2 to x1. Width, reversal and lane registers, degrade and lock
       loss counters, log and interrupt at each step
     - Width x1. Reversal detected after a degrade
     - passes (link_regs)
   * - regs_top_renak
     - Two flits lost in a row, and the first NAK of each and its copy lost,
       with the replay timer off. Both numbers NAKed again in one interval,
       each re-NAK timed from the lost copy, RX_RENAKS against the re-NAKs on
       the wire (see `NAK copies and re-NAKs`_)
     - Re-NAK of several numbers in one interval
     - passes at seed 1 (link_regs_renak, run alone, 65 checks)
   * - regs_top_down
     - Every A to B byte damaged from reset, so B locks no lane. Three failed
       trainings, link down, its log entries and interrupt, then LINK_ENABLE
       low and high trains again at x4
     - Link down interrupt
     - passes (link_regs)
   * - regs_top_skew
     - As regs_top_down, with the A to B channel clean but lane 1 skewed by
       24 words against the others, more than the 22 that always fail the
       lock step. Training must fail at every width
     -
     - passes (link_regs)
   * - regs_top_reorder
     - REORDER_DEPTH 32 build. One flit lost under backlog: reorder
       overflows, go-back-N NAKs and duplicates against the wire. Then B's
       credit fields for channel 0 raised in flight, so that A oversteps the
       credit and B's channel buffer overflows
     - Reorder overflow
     - passes (link_regs)
   * - regs_top_meet
     - Register accesses placed on the core cycle of an event at A (see
       `Register accesses that meet events`_). The lags of IRQ_STATUS.ERROR,
       irq_o, LOG_STATUS.COUNT, LOG_STATUS.OVERFLOW and
       IRQ_STATUS.LOG_OVERFLOW against the register map. W1C of the three
       flags swept over seven cycles around the edge that sets each, and a
       LOG_DATA read of the full and of the empty log over six cycles around
       the write cycle of a new entry. Log merge and entry TIME for repeats
       2, 3 and 6 cycles apart. Empty and long messages together, counter
       write, clear and saturation against four increments a cycle, PSTRB on
       W1P bits, a core reset with irq_o high, a read set up in reset and
       every register read from the first cycles after it, and truncation
       logged on every channel
     - Log full. Event and clear in one cycle
     - passes at seed 1 (link_regs_meet, run alone, 187 checks), and at
       seed 1 in the MAX_LANES 2 and 8 and NUM_VC 8 builds
       (link_lanes2_regs_meet, link_lanes8_regs_meet, link_vc8_regs_meet,
       187 checks each)
   * - regs_top_merge
     - Two empty messages taken 1 and 2 cycles apart at A, with the log
       empty. They must be counted twice and logged once, with the TIME of
       the write cycle of the first
     -
     - passes at seed 1 (link_regs_merge, run alone, 15 checks)
   * - regs_top_control
     - LINK_ENABLE cleared on an active link, LINK_ENABLE 0 with RETRAIN 1
       on an active link, RETRAIN in reset state and RETRAIN in lock. No
       retrain, link down, training failure or degrade at A, in the
       counters, IRQ_STATUS, irq_o and the log, and a RETRAIN in active as a
       control
     - LINK_ENABLE low on an active link
     - passes at seed 1 (link_regs_control, run alone, 31 checks)

Lane disable and left-out lanes
-------------------------------

disable_ready_partner and disable_each_step share the steps of
disable_in_lock. The side that writes the bit is S and its partner P. Each run
trains at x4 with TRAIN_TIMEOUT 8000 at both ends and traffic both ways, then
writes one lane of S into LANE_DISABLE at the step under test and expects the
link up at x2 on the lanes the lane rules give, with every earlier message
delivered. disable_each_step does this at A in five runs, one per step, each
on a pair of its own and on lane (seed + step) mod MAX_LANES:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - How the write is placed, and what differs
   * - detect
     - A retrain requested at A, and the write as soon as A raises its first
       PHY reset request. Every PHY lock of A must still be low when the write
       completes, so detect had not ended. The lane must send nothing from the
       write on, and its reset request of that detect is allowed
   * - lock, configure before the choice, configure after the choice
     - As disable_in_lock, disable_in_configure and
       disable_in_configure_ready
   * - active
     - No retrain request. The lane must fall quiet within 64 lane cycles of
       the write and stay quiet
   * - disable_ready_partner
     - S is B. A retrain is requested at A, and every TS_CONFIG from A is lost
       until the write, so A chooses x4 and B cannot. The write follows A's
       first TS_CONFIG with rx_ready once STATUS shows both sides in
       configure. A must then restart its configure step, that is, send
       TS_CONFIG without rx_ready again, and neither TS_LOCK nor a quiet gap
       before its first flit

After a write in detect or active the lane is silent, so P's lane facing it
comes up in P's detect but never locks, and P's lock step must wait
TRAIN_TIMEOUT before it leaves that lane out. The link must then be up 8,000
to 16,000 cycles after the write, and otherwise within 8,000 cycles. Every run
also requires no training failure or link down at either end, one degrade at
each end, no lock loss at S and exactly one retrain at S, the one from active,
because the retrain of the write itself raises no event. P must count at least
one retrain, and one lock loss after a silent lane, whose lost deskew is the
only cause that ends P's active state. Both caps must stay at x4 in the width
byte of every TS_CONFIG without rx_ready, S's rx_lane_mask must leave the lane
out, and with the bit cleared in active a requested retrain must bring the
link back to x4.

STATUS.LANE_LOCKED is judged as the register map gives it. A bit reads 1 once
its lane has carried four of the partner's training words since the aligner
last restarted, whether or not the lane is in training. Every lane of both
sides must therefore read 1 at full width, and at x2 the left-out lanes too,
except P's lane facing a silent lane, which must read 0. lane_locked_left_out
reads the field at these points:

- at x2 with the acknowledge of A's lane 3 withheld, with that lane's PHY lock
  low (0x0f at both ends),
- in back-to-back reads while A is in detect after a requested retrain, when B
  still sends flits (0 in every read, at least one read in detect),
- after A's lane (seed mod MAX_LANES) is set in LANE_DISABLE in active, once
  STATUS shows A in configure and B in lock, and again at x2 (A 0x0f, B every
  lane but the one facing the disabled lane),
- at x4 after each return to full width (0x0f).

The active step and lane_locked_left_out are the tests that reach the port
check of a lane set in LANE_DISABLE in active (see `Port checks`_), which
allows 64 lane cycles of drain. All three tests run in the default build only.

Lane audit tests
----------------

These tests judge the lane rules of the interface specification (Lane
striping, Link training) from the ports, in ``dv/tb/tests_lanes_audit.cpp``.
Every one of them rebuilds each flit at both transmit ports from the lane
words alone. Segment s must sit on logical lane s mod W as word s div W, the
logical lanes must go out on the sender's lowest usable lanes in ascending
order as the lane rules give them, and the lanes outside the width must be
quiet in every column of a flit. The rebuilt flit must equal the one the wire
monitor decoded and pass the CRC-64. The wire monitor alone would not catch a
wrong order, because it searches for the lane order that gives a good CRC.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Stimulus and checks
   * - lanes_audit_stripe
     - Lanes crossed in a scramble that is the same both ways (A lane l to B
       lane (2, 0, 3, 1)[l] at MAX_LANES 4, (1, 0) at 2 and (5, 2, 7, 0, 3,
       6, 1, 4) at 8). Lanes are then lost one direction at a time, so each
       side finds other lanes failed, down to x1 on a lane other than 0, and
       finally every lane comes back and a requested retrain must return to
       full width. At each step STATUS of both sides, the flits on the wire,
       one degrade per narrower width and none on the way back, a lock loss
       exactly at the sides that lost a lane of the width, and no failure
   * - lanes_audit_skew
     - Four pairs at other clock phases with one lane 16 words late or 16
       words early against the others, both directions and once with lanes
       reversed. Full width, no retrain, scoreboard. Then one lane 23 words
       late with TRAIN_TIMEOUT 4000, which must fail every width (one
       failure per width and one link down at B) and send no flit
   * - lanes_audit_skew_between
     - One lane 17 to 22 words late, one pair each. The specification leaves
       the outcome to the clock phases, so each pair must either train at
       full width and carry its traffic intact, or fail every width and go
       down with no flit. The outcome is printed as a MEASURED line
   * - lanes_audit_skew_change
     - Both sides are held in detect by withheld PHY acknowledges until the
       channel is empty, the lane delays change (16 words on another lane, a
       random pattern, alternate lanes 16 late), and the link must come back
       at full width with one retrain at each side and nothing lost
   * - lanes_audit_gap
     - One lane 10 words late, then a gap of 6 lane words on it, a lead of
       16 that must be absorbed with no training, and after a retrain a gap
       of 13, a lead of 23 that must retrain B with one lock loss and A with
       none
   * - lanes_audit_causes, lanes_audit_causes_x1
     - Each retrain cause alone at A, at full width and after every lane
       pair but one is lost (x1): a RETRAIN write, PHY lock low alone and
       signal detect low alone for 90 core cycles, B's retrain seen as bad
       flits with RETRAIN_BAD_FLITS 15 and 1 (A's last flit word no earlier
       than N - 1 flit times after B's first TS_LOCK reached A), the same
       with 0, where 16 flits of training words alone retrain A (15 to 16
       flit times, no replay limit event), B's TS_START
       lost (16 columns of B's flits), and B's flits held from its first
       one (no flit framed, A retrains one TRAIN_TIMEOUT of 4000 after its
       own marker). After each, the retrain, lock loss and replay limit
       counts, no failure or degrade, full width again, and one PHY reset
       request on every lane in each detect
   * - lanes_audit_cap
     - TRAIN_TIMEOUT 4000 at both ends and every TS_CONFIG from B lost until
       a training step of A fails (configure, or lock when B's words turn to
       TS_CONFIG before A has locked every lane). The link must come up at
       half width on the lowest lanes with one failure at A, at most one at
       B (both sides may time out together) and one degrade at each. A
       requested retrain with
       every lane good must keep that width, and LINK_ENABLE low then high at
       both ends must return to full width with no degrade. The width byte
       of A's TS_CONFIG without rx_ready must show the cap each time (full
       width first only when A reached configure before it failed)
   * - lanes_audit_step_events
     - A lane reset of A in lock and in configure, and PHY lock or signal
       detect low on a locked lane in A's configure. A must count only the
       requested retrain, or one more where B's stale rx_ready starts A's
       marker (Configure), two detects and no failure, and the link must
       return at full width
   * - lanes_audit_outside
     - One lane lost, so a usable lane is left outside the width at each
       side. Lock and then signal detect low on those lanes for 300 cycles
       must start no retrain and count no lock loss. Not run at MAX_LANES 2,
       which has no such lane
   * - lanes_audit_slow_ack
     - A's PHY acknowledges one lane's reset after half of one eighth of
       TRAIN_TIMEOUT 8000, then after twice that, then at once. The first
       must train at full width, the second at the width without that lane
       and with one degrade, though the acknowledge lands during that
       training, and the third at full width again. Exactly one training
       each time and the request low after its acknowledge
   * - lanes_audit_cause_race
     - A RETRAIN write at A placed 6 core cycles before to 6 cycles after PHY
       lock falls on a lane of A's width, one retrain per offset. Each side
       must count exactly one retrain, and A one lock loss or none, since
       the fall counts only while A is still active

All entries run at seed 1: link_lanes_audit in the default build,
link_lanes_audit_l2 at MAX_LANES 2 (without lanes_audit_outside) and
link_lanes_audit_l8 at MAX_LANES 8. Every test passes in all three, run
alone, and outside ``make test`` also at seeds 2 to 7 in the default build
and at seeds 2 and 3 in the other two. Each entry takes under a minute of
simulation. The skews of 17 to 19 words trained at full width and 20 to 22
went down at every one of these seeds and builds, so the phase dependence
that the specification allows between 17 and 22 words was not seen. With RETRAIN_BAD_FLITS 15 A's last flit word left 23.1 flit times
after B's first TS_LOCK reached A at x4, and 8.1 with 1, so the count itself
accounts for the 15 flit times between them.

The allowance of 128 core cycles from a cause to the last flit word at the
port, and the 64 cycles around the lane FIFO, are ours, since the
specification gives no reaction time. They were set before any run.

Each check was shown to fail on a copy of the test file, built apart, with
one stimulus or expectation changed. These are deliberate test bugs, not part
of the repository, run at seed 1 in the default build:

.. list-table::
   :header-rows: 1
   :widths: 48 52

   * - Change to the copy
     - Result
   * - Segment of a lane word taken as l x 8/W + k instead of k x W + l
     - lanes_audit_stripe fails striping at x4 and x2 in both directions
   * - 16 words in place of 23 in the over-limit pair
     - lanes_audit_skew: B never reaches down and flits are sent
   * - 24 words on alternate lanes in the third skew change
     - lanes_audit_skew_change: link not up, then the watchdog
   * - PHY lock or signal detect never forced low
     - lanes_audit_causes: link not up after either cause
   * - RETRAIN_BAD_FLITS written as 1 where 15 is judged
     - lanes_audit_causes: last flit word 8.56 flit times after B's first
       TS_LOCK, expected at least 14
   * - B's TS_START not lost
     - lanes_audit_causes: A does not train again, counts and timing fail
   * - B's flits not held
     - lanes_audit_causes: A stays active, counts and timing fail
   * - LINK_ENABLE written as 1 where 0 is meant
     - lanes_audit_cap: not in reset state, link never retrained
   * - No lane reset in lock and configure
     - lanes_audit_step_events: one PHY reset request per lane for two
       detects
   * - Lock and signal detect dropped on lanes inside the width
     - lanes_audit_outside: two retrains and two lock losses at each side
   * - A gap of 3 words in place of 13
     - lanes_audit_gap: no retrain, link not up after it
   * - 23 words as the upper bound of the between range (no pair run)
     - lanes_audit_skew_between: 0 checks, so the test fails
   * - The slow acknowledge of the second round as short as the first
     - lanes_audit_slow_ack: x4 where x2 is expected, striping and counters
       fail
   * - A's lock loss required at every offset
     - lanes_audit_cause_race fails at the six offsets where the write comes
       first

Register tests
--------------

The register tests read every counter over APB and compare it with what the
harness itself did or saw. The harness counts the flits on each PHY transmit
port through the model's decoding, the messages at the master ports, and the
damage it puts in. Damage is placed in segment 7 of a flit in flight (the
LCW, CRC and parity), and the model's decoder on the damaged bytes decides
whether the flit counts as corrected (and by how many symbols), as a CRC
failure or as uncorrectable. Protocol errors come from flits whose LCW the
harness rewrites in flight with a good CRC and parity. An ack 201 ahead and
an idle flit whose seq is behind E must be counted. An ack or NAK behind the
window, a go-back-N NAK for the next number and a selective NAK for the next
number or 50 past it must be ignored without a count. Empty messages are
words with no kept slot and TLAST between messages, and long messages have
20 slots.

Most phases start from a quiet link with counters cleared and end with the
link quiet again, so that data flit, slot, replay, NAK, duplicate and decode
counters are compared exactly. Some counts cannot be exact from outside, and
those are checked against bounds:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Counter
     - Bound and reason
   * - TX_IDLE_FLITS, RX_IDLE_FLITS, RX_FLITS
     - Idle flits never stop, so the wire count is taken when the counter is
       cleared and read, within 8 flits at the sender (the transmit queue the
       specification allows, plus the counter lag) and within 48 flits at the
       receiver (channel delay, skew and aligner depth as well). The parts of
       RX_FLITS and RX_GOOD_FLITS must add up between two reads of the whole
   * - RX_DUPLICATES and RX_REORDER_OVERFLOWS
     - Every good data copy is taken once as new or discarded as one of the
       two, so their sum must equal RX_DATA_FLITS less the new flits. How the
       discards split depends on release timing, so overflows are checked to
       be at least the flits that arrived REORDER_DEPTH or more ahead of the
       missing one
   * - RX_NAKS_SENT
     - Between the selective NAKs on the wire less copies and RX_RENAKS, and
       the NAKs on the wire less copies, because the specification does not
       say whether re-NAKs and go-back-N NAKs are counted
   * - Counters in a phase with a retrain
     - Flits in flight are cut by the flush, and a partner's retrain shows up
       as bad flits. New data flits may be up to 8 fewer than on the wire per
       training, because a flit the flush stops is first seen whole in the
       go-back-N, and bad flits up to 8 more per training
   * - TX_FRESH_DISCARDS
     - B's flits on the wire that A's last ack did not cover, plus up to 16
       queued or cut
   * - RX_FRESH_DISCARDS, TX_GBN_RECEIVED and TX_NAKS_RECEIVED for ignored NAKs
     - 0 or 1 (0 to 3), because the specification does not say whether an
       empty reorder buffer or an ignored NAK is counted
   * - LT_DEGRADES in regs_top_down
     - 0 to 2, because the errors table counts a degrade per failed training
       above x1 and the training section only on entering active
   * - RX_BUFFER_OVERFLOWS
     - Between one less than the channel 0 flits sent past the credit and two
       per flit, because a flit has two beats at MAX_LANES 4

TX_CREDIT_STALLS is checked exactly over 3,000 cycles in which channel 0 waits
for credit with nothing else offered. The log entries are checked for code,
channel, order and TIME (within 16 cycles of the event, against the TIME
register), and the interrupt status and irq_o after every phase.

NAK copies and re-NAKs
~~~~~~~~~~~~~~~~~~~~~~

The receiver sends every first NAK twice, and no register counts the copy.
The harness tells copies apart on the wire by the rule of the interface
specification (NAK order and copy). It numbers each side's outgoing flits, data
or idle, and takes a selective NAK as a copy when the last NAK of the same
number that was not a copy went out 9 or 10 outgoing flits earlier and has no
copy yet. The copies are taken off the wire count before RX_NAKS_SENT is
compared with it. TX_NAKS_RECEIVED still counts them, because the sender
counts every selective NAK that arrives, also one that its resend filter
drops.

A re-NAK needs both the first NAK and its copy lost. The re-NAK phase of
regs_top (one flit) and regs_top_renak (two flits in a row) lose the first
copy of each flit, its first NAK and that NAK's copy, and let every later NAK
through. Each number must get exactly one copy, the first NAK let through must
be a re-NAK, and RX_RENAKS must equal the NAKs of each number after its first,
copies apart. The copy restarts the number's age, so the re-NAK must leave
4Q + 3 to 5Q + 2 cycles after the copy, plus the wait for an outgoing flit
(one flit time more than one per lost number, and the cycle of hold after
each NAK), with I = RENAK_INTERVAL + three flit times and Q = ceil(I / 4).
Both times are taken at B's transmit port, so 8 cycles are allowed either way
(207 to 282 cycles for one flit and 207 to 286 for two at x4 and the reset
value 200). The timer phase loses every NAK and copy of its flit with
RENAK_INTERVAL 0 at B, and checks that the first NAK still got its copy.

Register accesses that meet events
----------------------------------

regs_top_meet, regs_top_merge and regs_top_control place APB transfers and
events at A on chosen core edges. The events are empty messages (words with no
kept slot and TLAST) and 20-slot messages at A's slave ports, and the harness
notes the edge that takes each word and the edge that completes each transfer.
A read returns the value of its setup phase and a write takes effect on the
edge that ends its access phase, so back-to-back transfers give the register
contents cycle by cycle.

The ports do not show the cycle in which the packer reports an empty message,
so the tests take it from TX_EMPTY_MESSAGES. Two passes of back-to-back reads,
one cycle apart, find the first cycle in which the counter shows the word, and
both passes must agree. That cycle less two is the report, cycle 0. Every
other lag is then checked against the register map (Interrupt and Error log)
in the same way, exactly:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Flag
     - First read that sees it
     - Edge that sets it
   * - IRQ_STATUS.ERROR, and irq_o with ERROR enabled
     - cycle 2
     - end of cycle 1
   * - LOG_STATUS.COUNT for a new entry
     - cycle 3
     - end of cycle 2 (the write cycle)
   * - LOG_STATUS.OVERFLOW and IRQ_STATUS.LOG_OVERFLOW for a dropped entry
     - cycle 3
     - end of cycle 2

The report lag is assumed to be the same for every empty message, which the
two passes check only at one spacing. In the default build at seed 1
(link_regs_meet) the counter first shows the word two cycles after the cycle
in which the slave port takes it, so the packer reports it in that cycle.

A W1C of each flag is swept from three cycles before to three cycles after
the edge that sets it, with the flag already set by an earlier event. The flag
must be set afterwards for every W1C up to and including the one whose access
phase ends on that edge, and clear for the later ones, and irq_o must follow
the bit in every cycle of the run, including the cycles between an early W1C
and the event that sets the bit again.

A LOG_DATA read is swept from three cycles before to two cycles after the
write cycle of a new entry, once with the log full and once with it empty.
With the log full, a read set up before the write cycle must keep the new
entry (eight entries, no OVERFLOW), and one set up in the write cycle or
later must drop it (seven entries and OVERFLOW). With the log empty, a read
set up in the write cycle or before must return zero and leave the entry in
the log, and one set up later must return the entry and empty the log. The
entry's TIME must be the TIME of its write cycle, which the test takes from a
TIME read at the start of the run.

TX_CREDIT_STALLS adds NUM_VC in every cycle while every channel waits for
credit, which the test checks first over 1,000 cycles. A write followed by
reads on the next cycles must read back the written value and then NUM_VC
more per cycle, so the increment of the write's last cycle is lost. Values
written near the top must stop at 0xFFFFFFFF, including a step of four that
would pass it. CLEAR_COUNTERS must read zero in the next setup phase.

After a core reset of A with irq_o high, irq_o must be low at once and
throughout the reset. A read set up in the cycle after the first synchronizer
edge must complete with one wait state and the reset value, and TIME, every
register and every counter are read from the first cycles after the reset.
TIME must equal the cycles since the logic left reset.

At a partner restart with a message open on every channel from A, B must
count and log one truncation per channel, in channel order.

Two empty messages are taken 1, 2, 3 and 6 cycles apart with the log empty
(1 and 2 in regs_top_merge, 2, 3 and 6 in regs_top_meet). Both must be
counted. At 1 and 2 cycles the repeat is reported up to the write cycle of the
first entry, so the log must hold one entry. At 3 and 6 cycles it must hold
two, the second written in cycle 2 of its own report. Every entry is compared
whole, code and TIME, with the TIME of its write cycle.

regs_top_control clears LINK_ENABLE on an active link, then writes LINK_ENABLE
0 with RETRAIN 1 on an active link, then RETRAIN alone in reset state, and
last LINK_ENABLE 1 with RETRAIN 1 while STATUS shows lock. After each, A's
LT_RETRAINS, LT_LINK_DOWN, LT_TRAIN_FAILURES and LT_DEGRADES must not move,
IRQ_STATUS must have no RETRAIN, LINK_DOWN or DEGRADE bit, irq_o must stay low
with LINK_DOWN and RETRAIN enabled, and the log must hold no training failure
or link down entry. The first two must leave STATUS.STATE at reset and
CONTROL reading zero for 3,000 cycles. The last is checked with two STATUS
reads right after the write, the second set up two cycles after the request
acts, so it shows the state of the cycle after that. It must show detect,
lock or configure, so training was not active when the request acted. The
link must then come up with LINK_UP set and stay active for 3,000 cycles
with no retrain at A. Last, the same RETRAIN written in active must add one
LT_RETRAINS, set IRQ_STATUS.RETRAIN and raise irq_o, which shows that the
checks above can see a retrain.

Reset tests
-----------

Each reset is applied alone to one side, in mid-traffic, with messages of 64
to 256 bytes. In a core reset the APB driver holds an access open through the
reset. In the first core cycle after the reset ends it issues a read of the
ID register, which must complete with the right value and no PSLVERR. The
sources keep offering words across the release, and every channel must take
a message after the reset and deliver it. Both directions must train again.
The reset rules of the harness (see `Two-instance harness`_) apply throughout.

.. list-table::
   :header-rows: 1
   :widths: 20 46 16 18

   * - Test
     - Checks
     - Cover points
     - Status (make test entry)
   * - reset_core_a, reset_core_b
     - Core reset of one side. A sequence restart is seen on the wire. The
       reset side loses what was in flight, and the partner keeps message
       framing. A message is delivered whole or not at all, except one
       truncated at a partner restart, which must be a prefix of the sent
       message. The partner's partner_fresh counter is at least 1 and its
       truncated message counter equals the truncations seen at the master
       ports
     - Partner restart with a half-delivered message. Packer rest dropped
     - passes (link_resets)
   * - reset_core_a_blocked
     - As reset_core_a, with B's channel 0 master port stalled from 3,000
       cycles before the reset until 2,000 cycles after the retrain, so that
       B holds buffered slots and a half-delivered message when A resets
     - Partner restart with a half-delivered message
     - passes (link_resets)
   * - reset_lane_a, reset_lane_b
     - Lane reset of one side. The link retrains with no sequence restart,
       and no message is lost or repeated
     - Retrain caused by a lane reset
     - passes (link_resets)
   * - first_cycle_core_a, first_cycle_core_b
     - Core reset of one side. Two core edges after the reset input rises
       the logic is out of reset, and in the next cycle an ID read is set up
       and every channel offers a word with kept slots. The read must
       complete with no wait state. No word may be taken in that cycle, and
       on each channel the first word taken after the reset must come later
       than the partner's first credit field for that channel could have
       arrived (its send time plus the channel delay)
     - Fresh side waits for a credit field
     - passes at x4 (link_cases) and x8 (link_lanes8_cases)
   * - first_cycle_lane_a, first_cycle_lane_b
     - Lane reset of one side, whose sources pause 3,000 cycles before it so
       that its flit buffers are empty and its credit is back, while the
       other direction keeps running. In the first core cycle after the lane
       logic is out of reset an ID read is set up and every channel offers a
       word. The read must complete with no wait state and every channel
       must take its word in that cycle. No sequence restart, nothing lost
       or repeated
     - Message ports working through a lane reset
     - passes at x4 (link_cases) and x8 (link_lanes8_cases)

At MAX_LANES 8 the reset tests above run with the same checks, reset_lane_a
in link_lanes8 and reset_core_a, reset_core_b and reset_lane_b in
link_lanes8_cases. All four passed there at seed 1.

Register and reset audit
------------------------

These tests were written from the register map and the reset rules alone, to
cover what the register and reset tests above leave out. They run in the
default build, in link_regs_audit and link_regs_audit_traffic, and five of
them at MAX_LANES 8 in link_lanes8_regs_audit. All seven passed at MAX_LANES 8
at seed 1. The APB driver
can also drive PPROT, PSTRB on a read, and a transfer with PSEL low and every
other signal as in a real one.

.. list-table::
   :header-rows: 1
   :widths: 20 64 16

   * - Test
     - Checks
     - Status
   * - regs_audit_apb
     - On a quiet link at A: back to back TIME reads two cycles and two counts
       apart, a read right after a write of the same register, PPROT set on
       reads and writes, PSTRB set on a read, and writes with PSEL low to
       REPLAY_TIMEOUT, IRQ_STATUS, CONTROL (RETRAIN and CLEAR_COUNTERS) and a
       counter, which must change nothing. Every unmapped address one address
       bit away from nine writable registers and IRQ_STATUS, and the
       unaligned ones, must give PSLVERR and read zero, and the registers
       must keep their values. A write to TIME must not disturb its count.
       All 36 counters take distinct values at their own offsets, single
       byte strobes and no strobe, reads that do not clear, and
       CLEAR_COUNTERS that leaves TIME, IRQ_STATUS, LOG_STATUS and CONTROL
       alone. With the log overflowed by ten empty messages, no LOG_DATA
       entry may go to a read with PSEL low or to an address next to it,
       COUNT ignores writes, OVERFLOW (byte 1) and the IRQ_STATUS bits (byte
       0) clear only with their own byte strobe, and pops with PSTRB or PPROT
       set return the eight entries in TIME order, then zero
     - passes at seeds 1 to 3
   * - regs_audit_lowered
     - A lost data flit whose first NAK and copy are lost. RENAK_INTERVAL at
       B is lowered from 3,000 to 100 while the number waits, and the flit
       must be delivered within 400 cycles of the write (the old interval
       could not act for 800 more), with RX_RENAKS counted. Then, with the
       re-NAK off, REPLAY_TIMEOUT at A is lowered from 60,000 to 1,100 about
       2,200 cycles after the loss, and the flit must be delivered within
       1,500 cycles with one more TX_REPLAY_TIMEOUTS. Before each write B's
       SEQ_STATUS.RX_EXPECTED must still name the lost flit
     - passes at seeds 1 to 3
   * - regs_audit_reset_request
     - A's PHY withholds the acknowledge of its last lane, and the link runs
       without it with phy_rst_req_o high. A lane reset of A must hold every
       request low, and the pending one must return within 16 lane edges of
       the release. A core reset of A must hold them low from the second lane
       edge. With the acknowledge given, training after the core reset must
       take the lane back at full width
     - passes at seeds 1 to 3
   * - regs_audit_lane_down
     - TRAIN_TIMEOUT 8,000 at both ends, then A's lane reset held under
       traffic until B is down. A must read retrain and B down. B must count
       one training failure per width from MAX_LANES to x1 and one link
       down, log them in that order (codes 11, then 12) and set ERROR and
       LINK_DOWN. The degrade count is judged only against DEGRADE, because
       the two documents disagree on it (see `Known issues and
       weaknesses`_). After A's release and LINK_ENABLE low and high at B,
       the link must train with no sequence restart and every message must
       arrive once
     - passes at seeds 1 to 3
   * - regs_audit_enable
     - LINK_ENABLE cleared under traffic for 2,000 to 14,000 cycles at A, at
       B, at both, and at A again while it trains. The side must read reset
       state, the link must train again with no sequence restart and no link
       down event, counters and settings must be kept, and every message must
       arrive once. RETRAIN written at A twice back to back and once more
       while the link retrains must add exactly one LT_RETRAINS. Then B is
       reset while A is disabled, and once enabled A must count one partner
       restart and set PARTNER_FRESH
     - passes at seeds 1 to 3
   * - regs_audit_config
     - 48 writes spaced 800 to 3,200 cycles apart, under traffic both ways
       with 0.4% of flits corrupted in bursts of up to three and random
       symbol errors: REPLAY_TIMEOUT (1,100 to 65,535, with junk in bits
       31:16), RENAK_INTERVAL (0 to 3,000), REPLAY_LIMIT (1 to 255),
       RETRAIN_BAD_FLITS, TRAIN_TIMEOUT, IRQ_ENABLE, counters, CLEAR_COUNTERS
       and RETRAIN, each read back at once. The timer never goes below
       2.25 R + 700 for the harness round trip. Then every counter of both
       sides is loaded with 0xFFFFFFFC and traffic, errors and a retrain
       run for 8,000 cycles. No counter may read below that value, and
       TX_DATA_FLITS, TX_SLOTS, RX_CORRECTED_SYMBOLS, RX_GOOD_FLITS and
       RX_MESSAGES must read 0xFFFFFFFF. No link down, and every message must
       arrive once
     - passes at seeds 1 to 3
   * - regs_audit_resets
     - Under traffic: core and lane reset of A together, core resets of A
       and B together, lane resets of A and B together, a core reset of A
       while it trains after a retrain that B requested, a core reset of A
       held 8 ns and a lane reset of B held 8 ns. After each core reset a
       write set up in the first cycle must complete with no wait state and
       take effect, and every setting, counter, IRQ_STATUS and LOG_STATUS of
       that side must read its reset value (TX_CREDIT_STALLS at most
       NUM_VC per cycle since the reset, for the words offered meanwhile).
       The partner's settings must be kept, and both ends of a double core
       reset must show LINK_UP and PARTNER_FRESH. In the double core reset a
       write to B is set up in the reset and must complete after it and take
       effect. Through the lane resets
       every setting, counter, the log and TIME must carry on, irq_o must
       stay high with ERROR enabled, phy_rst_req_o must be low, and a read
       during the reset and one in the first cycle after it must complete
       with no wait state
     - passes at seeds 1 to 3

Each of these checks was shown to fail on a copy of the test with a wrong
stimulus or expectation: a write with PSEL high, RENAK_INTERVAL's offset
taken as unmapped, a counter left unwritten, W1C with the wrong byte strobe,
a LOG_DATA read with PSEL high, a core reset of B in the first LINK_ENABLE
round, a fourth RETRAIN written once the link was back, REPLAY_TIMEOUT expected without its mask, TX_SLOTS loaded with zero
instead of near saturation, a lane reset where a core reset was due and the
reverse, the write set up in reset driven with PSEL low, the lowered values
left unwritten, the request watched after the lane reset had ended, the
link down entry expected as one more training failure, and B left down.

Message path tests
------------------

These tests come from the message path review (design review MP-1 to MP-4)
and check the packer, credit manager and unpacker at a partner restart, a
retrain and a degrade. They run in link_msgpath, and the ones the table names
also in link_msgpath_vc2, link_msgpath_vc8 (NUM_VC 2 and 8) and
link_msgpath_depth32 (RX_VC_SLOTS 32), all at seed 1. Figures in a status
come from the entry's command run alone. All of them also passed at
MAX_LANES 8 and at seeds 2 and 3 of the default build, run outside ``make
test`` on an earlier RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus and checks
     - Status (make test entry)
   * - restart_drop_credit
     - B's channel 0 has a 16-slot message open with 4 or 8 kept slots still
       to come, and channel 1 one with only its empty TLAST word to come, at
       A's core reset. After the restart B's channel 0 sends one-word
       messages of four slots while A's port takes nothing. B must take
       exactly RX_VC_SLOTS new slots, A counts no channel buffer overflow,
       B counts one restart drop and no empty message
     - passes (link_msgpath, _vc2, _vc8, _depth32)
   * - restart_credit_lost
     - After A's core reset the first ten flits from A that carry channel 0's
       credit field fail their CRC at B, and B's channel 0 offers words from
       B's first flit on. B must take no word before the first good field
       reaches its PHY
     - passes (link_msgpath, _vc2, _vc8, _depth32), first word 39 ns after
       that field at x4
   * - double_restart
     - B's channel 0 port stays stalled through two core resets of A. At the
       first B offers four slots of an open message, and between the two A
       sends two four-slot messages and opens a nine-slot one with eight
       slots at B. After the second restart A's new slots must be exactly
       RX_VC_SLOTS less the 20 held, rounded down to four, with no overflow
       and two truncations
     - passes (link_msgpath, _depth32)
   * - restart_drop_whole
     - B's channel 0 takes two whole messages after its last flit before the
       retrain. Both are lost at the restart and nothing else on that
       channel, and B counts one restart drop
     - passes (link_msgpath, _depth32)
   * - restart_rebase_held
     - B's channel 0 port is stalled, holding A's slots with a word on offer,
       at A's core reset. After the restart A sends four-slot messages. B
       counts no overflow, the old and new slots fit RX_VC_SLOTS, and A's
       new slots are RX_VC_SLOTS less the held ones rounded down to four
     - passes (link_msgpath, _vc2, _vc8, _depth32)
   * - truncate_presented
     - B's stalled channel 0 port offers the four received slots of A's open
       message without TLAST at A's core reset. The word must not change,
       the message must end before A's next one and be counted as truncated
       once
     - passes (link_msgpath, _vc2, _vc8, _depth32)
   * - truncate_race
     - As truncate_presented with 12 or 8 slots received, over 32 resets,
       with the port released at 31 times from 49 core cycles before B's
       first flit after the restart to 17 after it. One truncation per reset
     - passes (link_msgpath, _vc2, _vc8)
   * - hold_across_retrain
     - A's channel 0 has a message open with its last slot held, across a
       lane reset of A and then across a loss of A's last lane (degrade to
       x2). Each empty TLAST word comes after the link is up, and each
       message arrives whole with no empty message counted. The credit field
       on the wire steps through the channels on every flit of a training
     - passes (link_msgpath, _vc2, _vc8)
   * - null_word_wait
     - A's channel 0 takes a three-slot message, offers no word for one
       cycle and then 4,000 words with no kept slot and no TLAST while the
       other channels have backlog. The message must arrive within 2 us
     - passes (link_msgpath), 306 ns
   * - long_message
     - Ten messages of 17 to 1,100 slots on A's channel 0 with B's port ready
       half the time. All arrive whole, ten long messages are counted and B
       counts no overflow
     - passes (link_msgpath, _depth32)

Partner retrain, PHY reset and lane FIFO reset tests
-----------------------------------------------------

These tests come from the retrain causes and Detect sections of the training
specification and from Clocks and resets. The link tests are in
``dv/tb/tests_mend_train.cpp`` and the lane FIFO benches in ``dv/unit/fifo``.
Every link test also checks the PHY reset handshake at the ports. A request
rises only while its acknowledge is low and stays up until the acknowledge,
except when a core reset, a lane reset or LANE_DISABLE withdraws it, and
every lane in a TS_CONFIG rx_lane_mask has completed a handshake of its own
since the side went quiet. That last rule accepts a handshake that ends
inside the 24 cycles of retrain, which the specification does not allow, so
it is a little looser than the specification. An acknowledge that is high at
the lane edge where a lane reset takes the request down counts as the answer
to that request, because the core has seen it.

The link tests run at seed 1 in the default build (link_partner_retrain_idle,
link_partner_retrain_controls, link_phy_reset_timing and
link_phy_reset_core_reset), at MAX_LANES 2 (link_lanes2_partner_retrain_idle,
link_lanes2_mend_train and link_lanes2_phy_reset_core_reset) and at
MAX_LANES 8 (link_lanes8_partner_retrain_idle, link_lanes8_mend_train and
link_lanes8_phy_reset_core_reset). The mend_train entries run
partner_retrain_unacked, partner_retrain_bad_flits and phy_reset_timing.
phy_reset_core_reset also runs at seeds 2 and 3 in the default build
(link_phy_reset_core_reset_s2 and link_phy_reset_core_reset_s3).

The reset_train tests (``dv/tb/tests_reset_train.cpp``) bring training to
lock before the transmit lane FIFOs take words again, so that its first
TS_LOCK columns are refused. In reset_train_detect_fast and
reset_train_detect_slow, a lane reset of A of 2, 3 or 5 lane cycles starts at
each lane edge of A's detect after a RETRAIN request, from the first PHY
reset request to past the lane coming up. reset_train_long resets A's lanes
in active for 2 to 48 lane cycles, across the 24 cycles of retrain, and
reset_train_enable clears and sets LINK_ENABLE at A in back-to-back writes.
The _both forms do the last two at both ends at once, and every case also
runs with TRAIN_TIMEOUT 0 at both ends (the _t0 forms). The PHY acknowledges
1, 2, 3 or 8 lane cycles after a request and locks 1, 3 or 20 lane cycles
after the acknowledge drops, and each reset starts either just after a lane
edge or just after a core edge. Traffic runs on every channel throughout.
Each round must bring both ends back at full width within 10,000 core cycles
with no failed training step, link down or degrade, every message must arrive
once and in order, and phy_rst_req_o must be low at every lane edge of the
lane reset and at the two after it. The cases run at x4, x2 and x8 at seed 1
(the link_reset_train_*, link_lanes2_reset_train_* and
link_lanes8_reset_train_* entries), and detect_fast, detect_slow_t0, long
and enable also passed at seeds 2 to 4 at x4 outside ``make test``. Lock was
seen as early as 7 core cycles after the lane reset ended, and the slowest
return took 656 core cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus and checks
     - Status (make test entry)
   * - partner_retrain_idle
     - Both ends active, every flit acknowledged, RETRAIN_BAD_FLITS 0 at A
       and TRAIN_TIMEOUT 5,000 at B. CONTROL.RETRAIN is written at B. Both
       ends must send flits at full width again within 24 + T/8 + 2T + 500
       cycles (11,149 for T = 5,000), with no training failure, link down or
       degrade, and every message delivered once and in order
     - passes, back in 618 cycles at x4, 641 at x2 and 606 at x8
       (link_partner_retrain_idle, link_lanes2_partner_retrain_idle,
       link_lanes8_partner_retrain_idle)
   * - partner_retrain_unacked, partner_retrain_bad_flits
     - The same with a flit of A unacknowledged when the write lands
       (REPLAY_LIMIT 2 at A, so that A's own timer cannot retrain it before
       B's lock step times out), and with RETRAIN_BAD_FLITS 1 and 15 at A
     - pass (link_partner_retrain_controls, link_lanes2_mend_train,
       link_lanes8_mend_train)
   * - phy_reset_core_reset
     - The PHY answers a request 3 to 40 lane cycles later and drops its
       acknowledge 2 to 11 lane cycles after the request falls, or after
       rst_ni rises when the request fell in reset. In A's first detect
       rst_ni falls 0 to 2 core cycles after an acknowledge, for 3 to 5 core
       cycles, eight draws a seed. Detect must wait for the old acknowledge
       to drop, raise one request a lane and hold it until its own
       acknowledge, and the link must train at full width and carry traffic
     - passes at seeds 1 to 3 (link_phy_reset_core_reset,
       link_phy_reset_core_reset_s2, link_phy_reset_core_reset_s3), and at
       seed 1 at MAX_LANES 2 and 8 (link_lanes2_phy_reset_core_reset,
       link_lanes8_phy_reset_core_reset)
   * - phy_reset_timing
     - The PHY timing above in eight rounds with no core reset. Every lane
       must complete its handshake and the link must train at full width and
       carry traffic
     - passes (link_phy_reset_timing, link_lanes2_mend_train,
       link_lanes8_mend_train)
   * - lane_fifo_cdc
     - A transmit FIFO (write 2.778 ns, read 4 ns) and a receive FIFO
       (write 4 ns, read 2.778 ns) with drifting phase and traffic, about
       600 resets a FIFO at every tenth of the other clock's period, a
       quarter within 60 ns of the last. Outputs read by one side may change
       only at that side's clock edges or in its own reset, and the words
       after each reset must be exactly those written after it
     - passes (lane_fifo_cdc)
   * - lane_fifo_reset, lane_fifo_reset_meta
     - The same two FIFOs (16 entries transmit, 8 receive) with about 400
       resets of each side drawn at random and about 100 flushes from the core
       side as the adapters use them (write side of the transmit FIFO, read
       side of the receive FIFO). Reset requests assert at once and release
       through ``cll_rst_sync`` as in the link, and each is held for two to
       seven periods of the slower clock. Half the resets and flushes are
       placed 1 to 40 ps before a rising edge of the other clock and the rest
       anywhere in its period, every tenth of the period must be hit, and
       some resets come within 60 ns of the last.

       A word offered by the read side must have been written, must not
       have been popped before and must not be older than a clear the read
       side has taken part in. An accepted word may go missing only if a
       clear that the write side takes part in follows it. The other side
       is given three of its edges to take part in a clear, and since the
       specification gives no timing for a flush, a flush gets the same.

       Neither side may accept or offer a word in its own reset. Clocks and
       resets lets a side enter the other domain's reset two or three of its
       edges after the reset input falls and leave it four or five edges
       after that domain leaves its reset. The bench therefore also forbids
       a word at the edges that lie in that reset under either timing, from
       the side's fourth edge after the input falls through its fourth edge
       after the other domain leaves reset. The check of an offer in the read
       side's own reset starts after the first read edge, because a flop
       whose reset net is low from time zero gets no reset edge in
       simulation and keeps its random state until its first clock edge.

       After every reset of either side the write side must be ready by the
       bound of Clocks and resets, its 22nd core clock edge (transmit) or
       15th lane clock edge (receive) after the reset side leaves reset. A
       word written after each reset must then be offered at the read side
       before the next reset, unless that one comes within 60 ns. Once the
       write side's bound has passed with no such offer, the writer pushes
       on every edge until one comes, so a low drawn rate cannot miss it.
       The read side's own restart is not timed.

       At least half the resets of each side must find the FIFO partly full.
       The bench meets this by construction. A reset drawn while no more than
       half of that side's earlier resets found the FIFO partly full is
       placed again at the same phase, with the writer or reader at full
       rate, until the FIFO is partly full, and more than 100 placements is
       an error. A reset within 60 ns of the last is drawn only while more
       than half did. An output may change only at the edges of the side that
       reads it or in that side's reset, at least one flush must land near
       the other clock's edge, and at least one word must be accepted in the
       first cycle of a restart. The FIFO's own assertions are on.

       lane_fifo_reset_meta builds the bench with a model of ``cll_sync``
       (``dv/unit/fifo/cll_sync_meta.sv``) in which a bit that moved within
       20 ps before an edge settles at random to its old or new value, so a
       Gray pointer can arrive torn and a bit one edge late
     - pass at seed 1, the seed of both entries (lane_fifo_reset,
       lane_fifo_reset_meta). Seeds 1 to 30 pass plain and with the
       synchronizer model (``bash dv/unit/fifo/run.sh [--meta] --bench reset
       SEED``, outside ``make test``). In that sweep the write side was first
       ready 15 to 22 core edges (transmit) and 11 to 15 lane edges
       (receive) after a reset ended, so the slowest restart meets the bound
       with no edge to spare

Replay limit and null word tests
--------------------------------

These tests hold the link to two rules, progress at REPLAY_LIMIT 0 and a
flit not held back by words with no kept slot. The replay limit tests run in link_replay_limit_zero,
link_lanes2_replay_limit_zero and link_lanes8_replay_limit_zero, beside the
sequencer's limit_zero cases, and the null word tests in
link_null_words, link_lanes2_null_words, link_lanes8_null_words and
link_vc8_null_words, all at seed 1.

The replay limit tests give the link one loss at REPLAY_LIMIT 0. Re-NAK and
replay timer makes the counted resend of the lost flit start a retrain, and
the retrain's flush drops it, so the go-back-N of the resume sends the flit
again and is not counted. We allow 1 to 3 retrains of A. Only the harness's cycle watchdog of 400,000 core cycles
without a message transfer decides that the link has stopped.

The limit_resume tests keep a NAKed number at B across a resume at
REPLAY_LIMIT 0 (link_limit_resume, link_lanes2_limit_resume,
link_lanes8_limit_resume and link_limit_resume_s13). B makes every NAKed and
missing number due again at its resume, and that NAK of the oldest flit
reaches A close to A's own resume. The interface specification (Re-NAK and
replay timer) counts no resend while the go-back-N of a resume is under way,
so the first loss costs one retrain and the pass delivers the flit. A lost
copy after a resume costs a retrain only when the resend for it is made after
the pass. A NAK that reaches A just after a short pass has ended can cost one
more retrain. Every test therefore requires at
least one retrain of A and at most two for each loss, counting the first
loss, each lost copy after a resume, B's own lost flit and a retrain_req at
B. Every message must also arrive within 20,000 core cycles. The figures
below are from seeds 1 to 5 at x4 and seed 1 at x2 and x8, run outside ``make
test``, which runs seed 1 and, for limit_resume_resend at x4, seed 13.

The limit_probe tests sweep the arrival of the partner's resume NAK at
REPLAY_LIMIT 0 and RENAK_INTERVAL 0 (link_limit_probe, link_limit_probe_s2,
link_limit_probe_long_ab, link_limit_probe_long_ba, link_limit_probe_both,
link_limit_probe_ready and their lanes2 and lanes8 entries). One message is
one data flit of channel 0. Each episode loses the first copy of one data
flit of A at B, with 0 to 12 flits behind it and 0 to 2 ahead, after an idle
gap of 0, 100 or 400 cycles, and then waits for delivery and 4,000 quiet
cycles. The long_ab and long_ba variants split the channel delay 60/20 and
20/60 lane cycles at the same round trip, both puts B at 0 and 0 as well and
loses one of its flits in each episode, and ready loses B's first 0 to 7
training words that show rx_ready, which moves A's resume against B's. When
A starts the retrain, B starts its marker one B-to-A delay before A, so B's
resume NAK reaches A within a few cycles of A's first resend. Every episode
must deliver its messages within 20,000 core cycles, end with the link up
and cost at most two retrains for each loss, counted both from the start
markers on the wire and from LT_RETRAINS. Over seeds 1 to 9 at x4, 1 to 8 at
x8 and 1 to 2 at x2, outside ``make test``, a loss cost one or two retrains
and never more.

On the RTL before the replay count stopped counting the resume pass, these
entries fail with 64 to 226 retrains in the first episode, and so do copies
of this release's RTL in which the pass is never marked or its resends are
counted. With the resend filter removed from a copy, the sequencer's
``resent_nak_dropped_a`` assertion fails, but with that assertion also
switched off link_limit_probe and link_limit_probe_both pass, so their own
checks do not see a missing filter.

The null word tests bound the time from the word that makes channel 0's flit
eligible to that flit's first lane word at A's PHY transmit port. One round
robin turn is NUM_VC flit times, the lane queue of Flit issue is
TX_LOOP_WORDS plus one flit of lane words per lane, and we add 24 core cycles
for the pipeline from the flit mux to the port and for clock phase, which the
specification does not give. That is 47 cycles at x4, 64.3 at x2, 39.9 at x8
and 58.6 at NUM_VC 8. The message must then reach B's port within the
requirements' 12 cycles of receive latency plus 4 cycles of clock phase.
Every null word is offered in the cycle after the last word, with TVALID
never low in between, because one cycle without a word makes the flit
eligible.

The other channels of A start their backlog from whole credit, and channel 0
offers its first word once each of them has taken two flits of slots. In a
steady backlog at x8 the three channels cannot keep the link full, because
their 1,536 slots of credit last about 110 flits (158 cycles) and the credit
loop is longer than that. Their flits then go short and idle flits appear,
and a flit that is not eligible is still granted when no channel has an
eligible one, so a packer that holds the flit back behind null words would
pass. From whole credit about 104 flits of backlog stay ahead of channel 0's
word, 150 cycles at x8 and more at the other widths, well past every bound.
Each test also checks that channel 0 takes a word with no kept slot at every
core edge until its flit is on the lanes, because such a word needs no credit
or room.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus and checks
     - Status (make test entry)
   * - replay_limit_zero
     - REPLAY_LIMIT 0 at A, other registers at reset. A sends 100 messages of
       1 to 16 slots under backlog, and new data flit 20 reaches B
       uncorrectable once. Every message must arrive once and in order, a
       copy of flit 20 must reach A's lanes, A must retrain 1 to 3 times and
       count the limit at least once
     - passes at x4, x2 and x8, one retrain of A and every message within
       964 to 1,188 core cycles
   * - replay_limit_zero_renak_off
     - As replay_limit_zero with RENAK_INTERVAL 0 at A as well
     - passes at x4, x2 and x8, one retrain of A and every message within
       968 to 1,211 core cycles
   * - limit_resume_resend
     - REPLAY_LIMIT 0 and RENAK_INTERVAL 0 at A. A sends 100 messages under
       backlog, its new data flits 20 and 21 reach B uncorrectable, and the
       first copy of 20 after the first resume that sends one is lost as
       well. Every message must arrive within 20,000 core cycles, A must
       retrain 1 to 4 times, both ends must end active at the trained
       width, and each end's LT_RETRAINS must equal the start markers on its
       wire
     - passes at x4, x2 and x8, 2 retrains and every message within 1,731
       to 1,984 core cycles. At seed 13 at x4 the NAK from B's resume is
       resent during the pass and the pass delivers flit 20, so A retrains
       once in 1,046 cycles (link_limit_resume_s13)
   * - limit_resume_resend_twice
     - As limit_resume_resend with the first copy lost after each of two
       resumes. A must retrain 1 to 6 times
     - passes, 3 retrains within 2,472 to 2,760 cycles
   * - limit_resume_nak
     - As limit_resume_resend with no copy lost, and every selective NAK
       of 20 or 21 from B lost before the first retrain, which A's replay
       timer then starts. A must retrain once or twice
     - passes, 1 retrain within 1,975 to 2,172 cycles
   * - limit_resume_nak_partner
     - As limit_resume_nak with retrain_req written at B 100 cycles after
       the first lost NAK, so B starts the retrain. A need not retrain on
       its own count, and may retrain 1 to 4 times
     - passes, 1 or 2 retrains within 883 to 1,165 cycles
   * - limit_resume_renak_a
     - As limit_resume_resend with A's RENAK_INTERVAL at its reset value.
       A must retrain 1 to 4 times
     - passes, 1 or 2 retrains within 1,190 to 1,836 cycles
   * - limit_resume_renak_b, limit_resume_nak_renak_b
     - As limit_resume_resend and limit_resume_nak with RENAK_INTERVAL 0 at
       B as well, with 1 to 4 and 1 or 2 retrains of A
     - passes, 2 and 1 retrains within 1,730 to 1,900 and 1,980 to 2,140
       cycles
   * - limit_resume_both
     - As limit_resume_resend with REPLAY_LIMIT 0 and RENAK_INTERVAL 0 at B
       as well, 100 messages from B, and B's new data flit 20 uncorrectable
       at A. A must retrain 1 to 6 times
     - passes, 2 or 3 retrains within 1,296 to 1,607 cycles
   * - null_words_flit
     - A's channels 1 and up stay idle through the warm-up and then take
       16-slot messages in whole words in every cycle, from whole credit.
       Once each has taken two flits of slots, channel 0 takes one word of 2
       kept slots with TLAST and then a word with no kept slot and TLAST
       clear at every core edge until its flit is on the lanes. Its flit
       must reach the lanes within the bound and B's port after it
     - passes, the flit on A's lanes 13.4 to 21.6 cycles after its word at
       x4, 24.4 to 28.3 at x2, 12.4 to 16.1 at x8 and 23.5 to 24.9 at NUM_VC
       8. On the RTL before null words stopped holding back the open flit it
       fails at every width, at x8 with the flit 162 to 165 cycles late
   * - null_words_open
     - As null_words_flit with 6 kept slots over two words without TLAST,
       then 2,000 words with no kept slot and TLAST clear and one with
       TLAST. Slots 1 to 5 must reach the lanes within the bound of the
       first null word, B's port must offer slots 1 to 4 before the null
       words end, and the message must arrive whole
     - passes, the first flit on A's lanes 18.7 to 20.1 cycles after the
       first null word at x4, 22.4 to 26.3 at x2, 13.5 to 14.8 at x8 and
       21.5 to 22.9 at NUM_VC 8. Fails on the RTL before the change like
       null_words_flit
   * - null_words_idle
     - As null_words_flit with TVALID low after the message, the baseline of
       the same bound
     - passes on this release's RTL and on the RTL before the change

The figures are the range over seeds 1 to 5 (1 to 8 at x8), run outside
``make test``, which runs seed 1.

Transmit side tests
-------------------

These tests check the slave ports, the packing and the channel arbitration
from the ports and the wire alone. They run in link_tx_audit in the default
build, link_tx_audit_vc2, link_tx_audit_vc2_block and link_tx_audit_vc8 at
NUM_VC 2 and 8, and link_tx_audit_depth32 at RX_VC_SLOTS 32, all at seed 1.
In every one of them the harness evaluates both models a second time after
each core edge of A with TVALID of every channel inverted, and TREADY must not
change. The inputs are put back and the models settled again before the next
edge, so the design never sees the probe. The same way of probing gives
TREADY for any TKEEP and TLAST on one channel without offering the word. In
a coverage build these extra evaluations count toward the line and branch
coverage of the logic they reach.

The credit left on a channel is taken from the ports alone: four times the
partner's last credit field on the wire, less the slots the slave port has
accepted, modulo 1024. It is exact once the partner's port has been stalled
for 2,000 core cycles, because no field can then still be on its way.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus and checks
     - Status (make test entry)
   * - tx_credit_edge
     - B's channel 0 port stalls while A's channel 0 offers one-word messages
       of 1 to 4 slots with null slots, and the other channels carry light
       traffic. Whenever A stops taking words, the word on offer must need
       more than the credit left, and TREADY must be high for exactly the 32
       TKEEP and TLAST patterns whose kept slots fit the credit. B's field
       must equal (RX_VC_SLOTS + freed) / 4 modulo 256, with freed counted
       at B's master port. B then frees one to three words 32 times. After a
       drain the credit must be RX_VC_SLOTS less A's slots modulo 4, and
       messages of exact sizes then bring it to 3, 2, 1 and 0 with the port
       idle. With two slots left and the port idle, a retrain requested at A
       and a lane reset of B must leave the credit, A's slots and B's field
       unchanged. Then one-slot words at about B's rate for 15,000 cycles,
       with TREADY probed for one to four kept slots after every edge: while
       under four slots show, the credit shown may fall only by the slots
       taken and rise only when none were taken, except in an edge that
       takes a word as a field arrives, and at least ten such edges must
       occur. Last, with the credit used up, a degrade after the loss of A's
       last lane must leave it unchanged too
     - passes in the default build, at NUM_VC 2 and 8 and at RX_VC_SLOTS 32
       (link_tx_audit, link_tx_audit_vc2, link_tx_audit_vc8,
       link_tx_audit_depth32)
   * - tx_channel_block
     - Every channel of A offers whole-word messages of 4 to 16 slots in
       every cycle. Four windows of 10,000 cycles: every channel, channel 1
       idle, channel 1 out of credit against B's stalled port, and after its
       release. In each window the new data flits must carry no closed
       channel, and none may be resent. A grant may skip a channel whose flit
       is not full yet, so the new data flits must follow the channel order
       over the open channels without a skip only where the next channel in
       order has had time for a full flit at every grant (three or more open
       channels at MAX_LANES 4). Where the open channels bring 1.5 flits of
       slots per turn on average (two or more at x4), every flit must be full
       and a new data flit must leave in 99% of flit times. The other
       channels must take at least 99% of the slots with channel 1 out of
       credit that they take with it idle, and channel 1 must take nothing.
       At MAX_LANES 8 the 128-flit window binds over the harness's default
       channel (see `Flit rate`_), so the rate check fails there and the test
       has no entry in that build
     - passes in the default build and at NUM_VC 8 (link_tx_audit,
       link_tx_audit_vc8), also at seeds 2 to 6 of the default build outside
       ``make test``, and at NUM_VC 2 and seed 1 (link_tx_audit_vc2_block).
       Fails at NUM_VC 2 and seeds 4 and 7 (link_tx_audit_vc2_block_s4 and
       link_tx_audit_vc2_block_s7, known failures). At seed 4, 220 of 3,473
       flits are short with both channels open, while both wait for credit
       (see credit_loop). Seed 6 passes
   * - credit_loop
     - Every channel of A offers whole words in every cycle. Each slot is
       timed at A's slave port, A's PHY transmit port, B's PHY receive port,
       B's master port, the first flit leaving B whose credit field covers
       it, and A's PHY receive port. The credit covering a freed slot must
       leave B's PHY within NUM_VC + 4 flit times and 4 core cycles of the
       slot leaving B's master port, and no field may cover a slot before
       that. The 4 cycles are the test's allowance for the freed count and
       the crossing, for which the specification gives no figure. The run is
       then repeated with the channel stepped until the least round trip is
       400 to 408 ns. It prints the loop, its stages and TX_CREDIT_STALLS
     - passes in the default build and at NUM_VC 2 and 8, seed 4
       (link_credit_loop, link_credit_loop_vc2, link_credit_loop_vc8). At
       NUM_VC 2 over the harness's default channel the loop to A's PHY is
       545 to 597 ns against the 585 ns that a 512-slot buffer lasts, and at
       the 400 ns round trip 515 to 534 ns with no credit stall
   * - tx_held_slot
     - Twelve rounds in which each channel of A, at random, stops offering
       after the first word of a message of 9 to 16 slots, stops before the
       empty TLAST word of a message of 1 to 16 slots, or keeps a backlog,
       with null slots in half the words. After 2,000 cycles every stopped
       channel must have put exactly one slot less on the wire than its port
       took. Once every message is closed, the wire must carry every slot
       taken
     - passes in the default build and at NUM_VC 2 and 8 (link_tx_audit,
       link_tx_audit_vc2, link_tx_audit_vc8)
   * - tx_credit_vc_range
     - Every channel of A uses its credit against B's stalled ports. For
       6,000 cycles each of B's flits then carries its channel's field
       raised by 64 (256 slots) under a credit_vc of NUM_VC or more, with CRC
       and parity made good. A must count no CRC failure or uncorrectable
       flit, and no channel may take a word or change its credit
     - passes in the default build and at NUM_VC 2 (link_tx_audit,
       link_tx_audit_vc2). At NUM_VC 8 every credit_vc names a channel, so the
       test fails there by design and has no entry

Each of these checks was shown to fail once on a copy of
``dv/tb/tests_tx_audit.cpp`` in the build folder, with one expectation or
stimulus changed at a time. These are deliberate test bugs, and the copy is
not part of the repository. Every run used seed 1 in the default build.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Change to the copy
     - Result
   * - TREADY expected only for kept slots below the credit
     - TREADY against credit fails, 236 of 1,344 patterns
   * - The TVALID probe also sets every keep bit
     - TREADY ignores TVALID fails on both sides
   * - B's field expected one unit higher
     - B's credit field fails, 44 of 44
   * - Slots taken counted as none in the step-by-step phase
     - Credit step by step fails (727 edges), and no meet is seen
   * - The credit after a retrain expected one higher
     - Credit kept after a retrain request, a lane reset and a degrade fail
   * - The exact-size messages send one slot less
     - Credit brought to 3, 2, 1 and 0 fail
   * - B's channel 1 port never stalls
     - No flit of a closed channel, round robin, ch1 held and others go on
       fail
   * - The next channel expected two places on
     - Round robin fails in every window
   * - One-slot messages in place of whole words
     - Full flits fails in every window
   * - Sources offer a word in one cycle in five
     - Flit rate fails in the windows without channel 1, full flits and
       round robin in every window
   * - Channels stopped in the middle keep offering
     - Newest slot held fails (13 of 34)
   * - The wire expected to carry every slot of an open message
     - Newest slot held fails (34 of 34)
   * - Messages waiting for their empty TLAST word are never closed
     - Nothing held after TLAST fails, and the drain and scoreboard fail
   * - Fields forged under the channel's own credit_vc
     - The port check stops the test when A takes a word beyond the credit
       that the forged fields moved back from
   * - Forged flits sent without a new CRC
     - Forged fields arrive good fails (1,884 CRC failures at A)

The unchanged copy passes tx_credit_edge.

Requests that meet
------------------

The interface specification gives the outcome wherever two requests or events
can meet at the ports in one cycle or in overlapping windows. The table lists
these cases with the section of the interface specification that gives the
outcome and the test that checks it. A case is "not tested" unless a test
checks that outcome itself. A test that only happens to run into the case
without judging it is named in brackets. The rows of the specification's
Contention table that stay inside the receiver are left out here.

.. list-table::
   :header-rows: 1
   :widths: 7 41 22 30

   * - Id
     - Case
     - Section
     - Test
   * - SM-1
     - Word offered at a slave port as a core reset asserts, during it and in
       the first cycle after it
     - Clocks and resets. Message ports
     - reset_core_a, reset_core_b (harness check of TREADY in reset).
       first_cycle_core_a, first_cycle_core_b
   * - SM-2
     - Word offered at a slave port as a lane reset asserts or ends
     - Clocks and resets
     - first_cycle_lane_a, first_cycle_lane_b
   * - SM-3
     - Word offered at a slave port in the cycle of a partner restart
     - Restart after a core reset. Contention
     - not tested
   * - SM-4
     - Slave port TREADY during a flush and the retrain after it
     - Retrain and resume
     - first_cycle_lane_a, first_cycle_lane_b, whose words are taken while
       the lane reset's retrain runs
   * - SM-5
     - Word held at a master port across a retrain
     - Retrain and resume
     - not tested (reset_lane_a, reset_lane_b and lane_loss run random
       master TREADY through a retrain, and the harness fails a held word
       that changes or drops, but no test makes sure that a word is held
       when the retrain starts)
   * - SM-6
     - Master port stalled across a partner restart
     - Restart after a core reset
     - reset_core_a_blocked
   * - SM-7
     - Word on offer at a master port when its own core reset asserts
     - Clocks and resets
     - reset_core_a, reset_core_b (harness check of TVALID in reset)
   * - SM-8
     - Core and lane reset of one side together
     - Clocks and resets
     - regs_audit_resets (core and lane reset of A together, judged as a
       core reset)
   * - SM-9
     - Lane reset or lane loss in the cycle the first start column is
       written
     - Lane loss during training
     - not tested
   * - SM-10
     - Lane reset during detect
     - Detect
     - not tested
   * - SM-11
     - phy_rst_req_o during a core or lane reset
     - Clocks and resets
     - regs_audit_reset_request, with a request pending when each reset
       asserts. phy_reset_core_reset checks the handshake after a core reset
       in detect
   * - SM-12
     - lane_disable written in detect, lock or configure, alone or with a
       lane reset
     - Lane loss during training
     - Training bench disable_in_training (training, training_lanes2,
       training_lanes8) writes it alone in lock and in configure. At the top,
       disable_in_lock, disable_in_configure and disable_in_configure_ready
       write it in lock and in configure before and after the choice, and
       disable_each_step in detect as well. A write that meets a lane reset
       is not tested
   * - SM-13
     - retrain_req and a retrain cause of the link itself, or several
       causes, in one cycle
     - Contention
     - not tested (regs_top_lanes loses lanes in one step and accepts
       one lock loss or one per lane)
   * - SM-14
     - retrain_req outside active, including the cycle of the first start
       column
     - Retrain
     - not tested
   * - SM-15
     - PHY lock or signal detect dropping and returning within one core
       cycle
     - Retrain
     - not tested
   * - SM-16
     - Lane reset shorter than a core clock period
     - Clocks and resets
     - not tested
   * - SM-17
     - Credit taken and credit field received on one channel in one cycle
     - Contention
     - tx_credit_edge, which sees each meet at the ports from TREADY probed
       for one to four kept slots (39 meets at seed 1) and checks the credit
       step by step and exactly after a settle
   * - SM-18
     - Credit field in the cycle of a partner restart
     - Contention
     - not tested (the packer bench sends no credit field in that cycle)
   * - SM-19
     - Ack and NAK in one received flit
     - Acknowledgement. Contention
     - not tested
   * - SM-20
     - NAK of a flit that an ack has freed, in the same flit or waiting in
       the NAK FIFO
     - NAK and replay. Contention
     - not tested
   * - SM-21
     - Selective NAK while a go-back-N pass runs
     - NAK and replay
     - not tested
   * - SM-22
     - Go-back-N NAK while a go-back-N pass runs
     - NAK and replay
     - not tested
   * - SM-23
     - Selective NAK and replay timer expiry in one cycle
     - Contention
     - not tested
   * - SM-24
     - Selective NAK reaching a full NAK FIFO in the cycle its head leaves
     - Contention
     - not tested
   * - SM-25
     - Ack or NAK received in the cycle of resume
     - Contention
     - not tested
   * - SM-26
     - Ack received in the cycle retrain starts
     - Contention
     - not tested
   * - SM-27
     - Lane lost and width degraded while a replay is in flight
     - Contention
     - lane_fail_replay
   * - SM-28
     - Flush while a flit leaves the decode section
     - Contention
     - fec_unit
   * - SM-29
     - Flush while a new data flit leaves the sequencer
     - Retrain and resume
     - not tested
   * - SM-30
     - NAK taken by a flit that a flush drops
     - Flit issue
     - not tested
   * - SM-31
     - Detect ending, or link_enable going low, while a lane's reset request
       waits for its acknowledge
     - Detect. PHY
     - Training bench reset_unacknowledged (training, training_lanes2,
       training_lanes8), and assertion ``phy_req_dropped_early_a`` in every
       test that holds the training unit. At the top, reset_ack_withheld
       checks detect ending and a new detect beginning while the request
       waits. link_enable going low while it waits is not tested at the top

Loss recovery tests
-------------------

These cases check the NAK copy, the resend filter and the re-NAK interval of
the interface specification (Protocol, sections NAK order and copy, Resend
filter, and Re-NAK and replay timer) at the top level, with every register at
its reset value. They are in ``dv/tb/tests_recovery.cpp``. Each case first
sets the channel delays so that the least round trip at the full width of
the build is 400 to 408 ns, as goodput does, from runs of its own first 4,000
cycles of backlog in both directions, and fails if the full run's least round
trip is outside that range. It then loses three single new flits of A, one at
a time with nothing else lost, and takes the longest loss to freeing ack and
the longest loss to first resend of these as its reference. Only then are the
case's own losses placed. The channel model loses chosen A data flits on the
way out and the B flits that carry chosen NAKs on the way back, which the
wire monitor finds by their nak_seq and nak_gbn fields. Traffic is backlogged
on every channel both ways, so B sends a flit every flit time.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Losses
     - Own checks
   * - copy_filtered
     - One new flit X
     - Exactly one resend of X, with the copy reaching A after that resend
       left, so that only the filter can drop it. TX_NAKS_RECEIVED at A
       counts the filtered copy
   * - lost_first_nak
     - X, and the B flit carrying the first NAK of X
     - Exactly one resend, for the copy
   * - lost_copy
     - X, and the B flit carrying the copy
     - Exactly one resend
   * - lost_both
     - X, the first NAK and the copy
     - A re-NAK from the counter
   * - resend_lost_again
     - X and its first resend
     - X NAKed again, by the counter or by a renewal. The lost resend is a
       failed flit at B, whose NAK of the front can bring a resend of a
       higher number and with it a renewal
   * - burst_naks_lost
     - Eight new flits in a row and the first NAK of each
     - Per flit as lost_first_nak
   * - burst_naks_lost_overflow
     - As burst_naks_lost, with REORDER_DEPTH 32, so that B's reorder buffer
       overflows while the eight are missing
     - B counts a reorder overflow and sends a go-back-N NAK of the first
       lost flit
   * - lost_nak_x2, lost_nak_x1
     - As lost_first_nak after B's receive lanes are lost until the link
       trains at x2, or at x1 (one lane, then two more at MAX_LANES 4), as
       in degrade
     - Width of both ends in STATUS and on the wire
   * - renewal_not_filtered
     - X and X+1, and the first resend of X
     - The resend of X+1 renews the NAK of X before the counter could, and
       A resends X again for it
   * - renak_not_filtered
     - X and its first three resends
     - At least one re-NAK from the counter, and every renewal and re-NAK
       that reaches A is followed by a resend of X before the next NAK of X
       arrives

Every case checks the following for each of its lost flits. I is
RENAK_INTERVAL plus three flit times of the trained width, Q is ceil(I / 4),
and times on B's wire are given 8 cycles of slack each way, as in the NAK
count check, for the lane FIFO crossing.

- The second selective NAK of the flit leaves 9 or 10 outgoing flits of B
  after the first. A NAK up to 12 flits after the first is taken for the
  copy, so a late copy fails this check rather than pass for a re-NAK.
- The copies of the flit on A's wire equal one plus the NAKs that A must act
  on: the first NAK if it arrived, the copy only if the first was lost, and
  every later NAK that arrived while the flit was unacknowledged. A later NAK
  that arrives within W + 4 flit times after a resend of the flit (W is the
  resend filter window of the width), or within 4 flit times before the
  freeing ack, may go either way, and so may one copy for each go-back-N NAK
  of the flit or an earlier one and for each replay timeout.
- A NAK after the copy that follows a resend of a higher number to B, and
  comes sooner than the counter could, is the renewal, taken once. Every
  other one is a re-NAK and must follow the NAK before it by 4Q + 3 to 5Q +
  3 cycles plus one flit time, or nine flit times in the burst cases where up
  to eight lower numbers can go first. The 3 cycles are the 2 cycles from
  the fifth tick to the NAK output and the one-cycle hold.
- The flit reaches B no later than that latest re-NAK time plus 13 cycles
  after its last NAK, so no re-NAK was missed. The 13 cycles allow a re-NAK
  that falls due while the flit is in B's receive path, taken as the 12
  cycles that a clean flit may need to its first message word.
- The loss to freeing ack, from the first lane word of the lost flit at A's
  port to the arrival at A of the first good flit whose ack covers it, is at
  most the reference plus the extra steps below and a slack of two flit
  times and 8 cycles. The ack is cumulative, so a flit also gets the bound of
  any lost flit ahead of it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Extra over the reference
   * - copy_filtered, lost_copy
     - None
   * - lost_first_nak, burst_naks_lost, burst_naks_lost_overflow,
       lost_nak_x2, lost_nak_x1
     - 10 flit times, the latest copy
   * - lost_both, resend_lost_again
     - 10 flit times and one latest re-NAK wait (5Q + 3 cycles and a flit
       time)
   * - renak_not_filtered
     - 10 flit times and three latest re-NAK waits
   * - renewal_not_filtered
     - For X, the reference loss to first resend and one flit time, the
       time for the resend of X+1 to reach B after the lost resend of X

The specification fixes the round trip but not the turnarounds inside each
end, so the bound does not start from 2 x 400 ns. It starts from the loop of
a plain loss in the same run at the same width and channel, and adds what
the specification's rules add to it. The reference loops are printed as
MEASURED lines with the least round trip of the run.

Each case also requires no replay timeout at A, no transmit protocol error,
no retrain, the NAK count bound for every number B NAKs in the run, and the
scoreboard after a drain. With the copy, the NAK count check of the harness
allows 3 + floor(T / I) selective NAKs per record, and 1 + floor(Tg / I)
go-back-N NAKs, with I taken at the width trained when the record opened.

The cases run in link_recovery (default build, all eleven, with
burst_naks_lost_overflow in a REORDER_DEPTH 32 build that ``run.sh`` picks
as for reorder_overflow) and link_lanes2_recovery (MAX_LANES 2, all but
lost_nak_x2, because x2 is the full width there, so lost_nak_x1 loses one
lane).

The table gives seed 1 in both entries, each run alone with RENAK_INTERVAL at
its reset value of 200, on the RTL of the release that added the NAK copy and
the resend filter. Figures are at x4 and, after the slash, at x2 in
link_lanes2_recovery. The reference loop was 972 ns at x4 and 964 ns at x2,
and the least round trip 402 ns in both. On that RTL without the copy and the
filter every case fails, most with no copy sent and a loss to freeing ack of
up to 3,580 ns.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Result
   * - copy_filtered
     - Passes. Copy 9 flits after the first, 2 copies of X, 980 ns. The copy
       reached A 7.2 cycles after the resend left A's port
   * - lost_first_nak
     - Passes. Copy 9 flits after the first, 1,052 / 1,108 ns
   * - lost_copy
     - Passes, 980 / 964 ns
   * - lost_both
     - Passes. Re-NAK 233.3 / 224.6 cycles after the copy (allowed 207 to
       279 / 215 to 292), 1,700 / 1,732 ns
   * - resend_lost_again
     - Passes. Re-NAK 233.3 / 224.6 cycles after the copy, then a renewal,
       4 copies of X as the NAKs ask, 1,700 / 1,732 ns
   * - burst_naks_lost
     - Passes. Every copy 9 flits after its first NAK, 1,060 to 1,068 /
       1,124 ns against 1,090 / 1,178 ns
   * - burst_naks_lost_overflow
     - Passes. Copies 9 flits after their first NAKs, 3 copies of each flit
       (the go-back-N adds one), 1,060 to 1,068 / 1,124 ns
   * - lost_nak_x2
     - Passes, 1,136 ns (reference 992 ns)
   * - lost_nak_x1
     - Passes, 1,404 / 1,356 ns (reference 1,116 / 1,068 ns)
   * - renewal_not_filtered
     - Passes. Renewal 24.5 / 30.2 cycles after the resend of X+1 reached B,
       answered by a third copy of X, 1,516 / 1,508 ns against 1,538 / 1,546
       ns
   * - renak_not_filtered
     - Passes. Re-NAKs 233.3 and 262.1 / 224.6 and 247.7 cycles after the
       NAK before them and a renewal, each answered by a resend, 2,724 /
       2,660 ns

The eleven cases of link_recovery also pass at seeds 2 and 3, run outside
``make test`` on the same version. With their harness builds up to date,
link_recovery took 58 s and link_lanes2_recovery 34 s, and each took about
6 minutes with its two harness builds on a loaded machine.


Each shipped build other than the default runs three tests in its own
``make test`` entry, at seed 1: clean_x4 (mixed traffic with random TREADY on
the master ports, which trains at the build's full width despite its name),
errors, and reset_lane_a, which retrains the link under traffic. Each of them
ends with the scoreboard drain and the wire and reset checks. The unequal pair
also runs reorder_overflow. A is the sender and B the receiver there, so A's
128-flit window meets B's 32-flit reorder buffer. link_depth32 also runs
credit_start at RX_VC_SLOTS 32. The table gives each entry's result and wall
time at seed 1 in a ``make test`` run of the release that added it.

.. list-table::
   :header-rows: 1
   :widths: 16 34 34 16

   * - make test entry
     - Build
     - Result (seed 1)
     - Wall time
   * - link_lanes2
     - MAX_LANES 2, trained at x2
     - 54 checks pass
     - 128 s
   * - link_lanes8
     - MAX_LANES 8, trained at x8
     - 54 checks pass
     - 264 s
   * - link_vc2
     - NUM_VC 2
     - 54 checks pass
     - 156 s
   * - link_vc8
     - NUM_VC 8
     - 54 checks pass
     - 244 s
   * - link_depth32
     - REPLAY_DEPTH 32, REORDER_DEPTH 32, RX_VC_SLOTS 32
     - 54 checks pass
     - 152 s
   * - link_depth256
     - REPLAY_DEPTH 256, REORDER_DEPTH 256
     - 54 checks pass
     - 180 s
   * - link_unequal
     - A default, B with REPLAY_DEPTH 32 and REORDER_DEPTH 32
     - passes (clean_x4, errors, reset_lane_a, reorder_overflow)
     - 253 s
   * - link_lanes8_replay
     - MAX_LANES 8, trained at x8
     - passes (lost_tail, wrap_replay, window_wrap, replay_timer,
       credit_corrupt, lost_flit_run, nak_train_lost, nak_train_copies_lost,
       stale_replay_wrap, reversal, lane_corrupt, lane_corrupt_stall,
       lane_fail_replay, lane_loss, retrain_stored, fresh_retry_hold,
       fresh_retry_marker)
     - 484 s, of which 352 s building the harness
   * - link_lanes8_lane_sweep
     - MAX_LANES 8, trained at x8
     - passes (lane_loss_sweep, lane_loss_remask)
     - 468 s, most of it waiting for the same build
   * - link_lanes8_gbn
     - MAX_LANES 8, REORDER_DEPTH 32 at both ends
     - passes (reorder_overflow, gbn_resend_lost, gbn_nak_lost,
       gbn_nak_lost_timer)
     - 371 s, nearly all of it building the harness
   * - link_lanes2_replay
     - MAX_LANES 2, trained at x2
     - passes (lost_tail, wrap_replay, replay_timer, credit_corrupt,
       nak_train_lost, nak_train_copies_lost, stale_replay_wrap, reversal,
       lane_corrupt, lane_corrupt_stall, lane_fail_replay, lane_loss,
       degrade, lane_loss_sweep, fresh_retry_hold, fresh_retry_marker)
     - 388 s, of which 288 s building the harness
   * - link_lanes2_gbn
     - MAX_LANES 2, REORDER_DEPTH 32 at both ends
     - passes (reorder_overflow, gbn_resend_lost, gbn_nak_lost,
       gbn_nak_lost_timer)
     - 282 s, nearly all of it building the harness
   * - link_lanes2_flit_counts
     - MAX_LANES 2, trained at x2
     - passes (window_wrap, lost_flit_run, retrain_stored), see below
     - 194 s in a ``make test`` run of this entry alone, most of it
       rebuilding the harness
   * - link_vc2_replay
     - NUM_VC 2
     - passes (wrap_replay, replay_timer, credit_corrupt, lost_flit_run,
       nak_train_lost, stale_replay_wrap, lane_fail_replay, lane_loss,
       degrade, retrain_stored, reset_core_a, reset_core_a_blocked,
       credit_start, empty_tlast)
     - 57 s of CPU time for its tests
   * - link_vc8_replay
     - NUM_VC 8
     - passes (the tests of link_vc2_replay and window_wrap)
     - 151 s of CPU time
   * - link_depth32_replay
     - REPLAY_DEPTH, REORDER_DEPTH and RX_VC_SLOTS 32
     - passes (wrap_replay, replay_timer, credit_corrupt, nak_train_lost,
       lane_fail_replay, lane_loss, degrade, reset_core_a,
       reset_core_a_blocked, empty_tlast)
     - 26 s of CPU time
   * - link_depth256_replay
     - REPLAY_DEPTH and REORDER_DEPTH 256
     - passes (the tests of link_vc2_replay)
     - 83 s of CPU time
   * - link_lanes2_cases
     - MAX_LANES 2, trained at x2
     - passes (reset_core_a, reset_core_b, reset_lane_b,
       reset_core_a_blocked, the four first_cycle tests, credit_start,
       empty_tlast, configure_race, fill)
     - 48 s of CPU time
   * - link_lanes8_plan
     - MAX_LANES 8, trained at x8
     - passes (reset_core_a_blocked, credit_start, empty_tlast,
       configure_race)
     - 26 s of CPU time
   * - link_vc2_regs, link_vc8_regs, link_depth256_regs
     - NUM_VC 2, NUM_VC 8, REPLAY_DEPTH and REORDER_DEPTH 256
     - passes (regs_top)
     - 35 s, 96 s and 56 s of CPU time

``make test`` runs several entries at once, so each wall time includes
building the entry's harness or waiting for another entry to finish it, and
is an upper figure for the tests alone. Where the table gives CPU time, the
entry's tests were run one at a time with ``dv/tb/run.sh`` on a loaded
machine, where wall times meant little. The entries from link_lanes8_replay
on reuse the harness builds of the entries above them, except the two gbn
entries, which add a build with REORDER_DEPTH 32 at both ends. The gbn
tests also pass in the unequal pair of link_gbn (B alone at REPLAY_DEPTH and
REORDER_DEPTH 32), but that pair needs two model builds and took 851 s at
MAX_LANES 8, so the entries use one build.

Outside ``make test``, at seed 1, reorder_overflow, gbn_resend_lost,
gbn_nak_lost, gbn_nak_lost_timer, errors and regs_top_reorder also passed at
NUM_VC 2 and 8 with REORDER_DEPTH 32 at both ends, and at REPLAY_DEPTH 256
against REORDER_DEPTH 32. lost_tail, reset_core_b, reset_lane_b,
lane_corrupt, lane_corrupt_stall, first_cycle_core_a, first_cycle_lane_b,
reversal, training_payload, latency and rate passed in the NUM_VC 2 and 8 and
REPLAY_DEPTH 256 builds, and fill and goodput at NUM_VC 8 and REPLAY_DEPTH
256 (98.93% and 99.02% of error-free). These take a harness build each and
were run on the RTL of an earlier release.

Several expectations of the harness depend on the build, and each is taken
from the build or the trained width:

- fill takes the flit time of the trained width.
- The reset value of DEPTH comes from REPLAY_DEPTH and RX_VC_SLOTS.
- regs_top sends its three 320-byte messages on the last channel where
  channel 2 does not exist (NUM_VC 2).
- regs_top allows B's error log to overflow when the truncations of a
  partner restart can pass eight entries (NUM_VC 8).
- The errors that the register tests write into flits in flight count as
  failed flits for the wire monitor's NAK check, like the channel model's
  errors.
- regs_top bounds B's transmit fresh discards by the ack of the last flit
  that leaves A's lane FIFOs, which can be one sent in the first lane cycles
  of A's core reset.
- The replay timer phase of regs_top counts only resends of the lost flit
  as its copies, not new flits that reuse its number after a wrap (MAX_LANES
  8).

Some tests need more than a build can give, and fail there for that reason
alone. They stay out of the entries:

.. list-table::
   :header-rows: 1
   :widths: 18 12 30 40

   * - Test
     - Build
     - Seen at seeds 1 and 2
     - Why
   * - window_wrap
     - vc2, depth32, depth256
     - A's window never fills: at most 74, 18 and 148 flits outstanding
     - While flit 960 is missing B releases nothing, so A can place at most
       NUM_VC times RX_VC_SLOTS slots past it. That is 73, 9 and 146 full
       flits, fewer than REPLAY_DEPTH
   * - lost_flit_run, stale_replay_wrap, retrain_stored
     - depth32
     - A sends 10 and 12 flits after 100 against N = 31. A's new flits stop
       12 and 13 numbers short of the wrap. B holds 18 to 21 flits against
       the 40 that retrain_stored waits for, and A reaches its replay limit
       and retrains while it waits
     - The same credit bound of 9 full flits
   * - fill, rate, goodput
     - depth32
     - 58% slot fill and new data in 18% of flit times with every channel
       backlogged, goodput 94.28% and 95.01%
     - 32 slots a channel cover a small part of a round trip, so credit
       paces the link
   * - fill
     - vc2
     - 70% slot fill in the three phases after the first
     - Packing is per channel. A channel of 16-byte messages places one
       slot a cycle, and the other channel cannot fill a flit every 2.88
       cycles alone. The target is stated over four channels
   * - goodput
     - vc2
     - 86.17% and 87.89% of error-free
     - Two channels of 512 slots hold 73 full flits, and a loss takes 124
       flit times on average to be acked, so A waits for credit after every
       loss
   * - goodput
     - lanes8
     - 73.37% and 74.10% of error-free
     - A loss takes about 990 ns to be acked, 247 flit times at x8, against
       the 128-flit window. The target is stated at x4
   * - fill
     - lanes8
     - 89% to 90% slot fill with a 16-byte channel, 74% to 75% with words
       every other cycle, and new data flits in 93% of flit times in every
       phase
     - Over the default channel the 128-flit window binds at x8, as rate
       shows. Sources offering a word every other cycle give at most 8 slots
       a core cycle against the 9.7 that x8 takes. The phases with a 16-byte
       channel were not analysed further. The target is stated at x4

A run of retrain_stored at REPLAY_DEPTH 32 with extra logging, which the
harness does not keep, showed that the early retrain comes from the replay
limit. A resent flit 251 seven times on the wire. Its replay timer then
expired as a NAK of 251 arrived, so the eighth and ninth counted resends
fell together, and neither reached the wire before the retrain flush. A's
replay limit counter read 1.

A flit takes 16 ns at x2 and 4 ns at x8, against 8 ns at x4, so a round trip
of the same time holds half or twice as many flits. window_wrap, lost_flit_run
and retrain_stored therefore take their flit counts from the trained width
and from the least round trip that the harness measures at A in the same run,
as their rows give, and each check prints its bound with the figures it came
from. The three
tests were run alone with ``dv/tb/run.sh`` in the lanes2, default and lanes8
builds, at seeds 1 and 2, and all passed.

At x8 the replay of flit 100 leaves after A's window has filled, so
lost_flit_run stores REPLAY_DEPTH - 1 flits there. The sources of
retrain_stored do not keep the packer busy at x8, and A sends idle flits
between the new ones. Its bound therefore leaves out the idle flits of the
span, and at x4 seed 2 one idle flit after the lock loss puts the bound at 19.

.. list-table::
   :header-rows: 1
   :widths: 22 12 33 33

   * - Count
     - Width
     - Bound, seeds 1 and 2
     - Seen, seeds 1 and 2
   * - window_wrap idle flits while full
     - x2
     - 4, 2
     - 9, 7
   * -
     - x4
     - 136, 138
     - 144, 145
   * -
     - x8
     - 814, 471
     - 829, 491
   * - lost_flit_run flits sent before the replay
     - x2
     - 27, 28
     - 35, 35
   * -
     - x4
     - 55, 56
     - 70, 70
   * -
     - x8
     - 111, 105
     - 127, 127
   * - retrain_stored flits held (request, lock loss)
     - x2
     - 16 and 16, 15 and 15
     - 17 and 17, 16 and 16
   * -
     - x4
     - 20 and 20, 20 and 19
     - 21 and 21, 21 and 20
   * -
     - x8
     - 35 and 22, 25 and 32
     - 36 and 23, 26 and 33

lane_loss_remask is not run at MAX_LANES 2, because its second loss takes
the last receive lane that B has left. The link then cannot come back, and
the run ends at the watchdog (seeds 1 and 2).

In the unequal pair nothing is lost or repeated. In reorder_overflow B sent 2
flits with nak_gbn set after the one lost flit, and A counted 2 go-back-N
NAKs, never reached its replay limit and did not retrain.
link_reorder_overflow, with both ends at REORDER_DEPTH 32, gave the same
counts. In the errors test of the unequal pair, B's 32-flit reorder buffer is
shorter than the 57 flits in flight over the least round trip (451.5 ns), so
that direction is held to the go-back-N cost, and the NAKs of every number at
both ends are held to the re-NAK bounds. The errors test logs each side's
replay limit and retrain counters.

Tests at x2 and x1
------------------

Most tests run at the full width of their build, yet a link that has lost
lanes can run at x2 or x1 for a long time, and several rules of the interface
specification depend on the trained width: the flit time, the issue of a flit
in every flit time under backlog, the ripe flits of the NAK copy, the resend
filter window W, the re-NAK interval I and the reorder overflow that a longer
recovery causes. These cases bring the default build (MAX_LANES 4) to x2 or
x1, and the MAX_LANES 2 build to x1, and judge those rules there. They are in
``dv/tb/tests_width.cpp``, and the recovery cases reuse the code of
``dv/tb/tests_recovery.cpp``.

The link is narrowed in one of two ways. width_traffic and width_gbn_x1 write
CONTROL at both ends while the link is active, with LINK_ENABLE set and every
lane from the width up set in LANE_DISABLE (0x0c for x2, 0x0e for x1). The
lanes go quiet, the link retrains on the lanes left, and STATUS at both ends
must then read active at the width, as must the wire monitor. The recovery
cases lose B's receive lanes until the link degrades to x1, as lost_nak_x1
does, and run the case of `Loss recovery tests`_ with the same checks. At x1
these use a flit time of 32 ns, W = 12 issue slots, and I = 235 core cycles
with Q = 59 at the reset value of RENAK_INTERVAL.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Case
     - Stimulus
     - Checks
   * - width_traffic_x2, width_traffic_x1
     - Channel delays set so that the least round trip at x4 is 400 to 408
       ns, from runs of 4,000 cycles of backlog, as in the recovery tests.
       Two runs on fresh links at those delays, each narrowed, then 3,000
       cycles of settling and 60,000 cycles of backlog on every channel both
       ways with 16 to 256-byte messages. The first run is error-free. In the
       second 1% of flits each way are uncorrectable, in bursts of 1 to 8,
       from the moment the link is narrowed. A light phase (gaps of up to 120
       cycles) follows the error-free window
     - Error-free run, at each sender's PHY port: a new data flit in at least
       99% of the flit times of the width (16 ns or 32 ns) with
       TX_CREDIT_STALLS unchanged, every new data flit holding 14 slots
       (Packing and arbitration), and no NAK at either end. Errored run:
       0.9% to 1.2% of the window's flits damaged each way, and the NAK bound
       of every number at both ends with I of the width. Both runs: no
       retrain, no replay limit, the width kept, the scoreboard after a drain
       (exactly once and in order) and the wire monitor. Printed and not
       judged: goodput of the errored run against the error-free one, whose
       97% target the requirements state at x4, and the receive latency at
       the width, whose 12-cycle target is also stated at x4
   * - width_copy_filtered_x1, width_lost_both_x1,
       width_resend_lost_again_x1, width_renak_x1, width_burst_x1
     - copy_filtered, lost_both, resend_lost_again, renak_not_filtered and
       burst_naks_lost after a degrade to x1
     - Those of the loss recovery tests at x1: the copy 9 or 10 outgoing
       flits after the first NAK, the copies of each flit that A must send
       (one resend only where the copy reaches A inside W of the resend), each
       re-NAK 4Q + 3 to 5Q + 3 cycles after the NAK before it, no re-NAK
       missed, the loss to freeing ack against a reference loss at x1, no
       timer replay, no retrain, the NAK bound and the scoreboard
   * - width_gbn_x1
     - REORDER_DEPTH 32 at both ends, so A's 128-flit window is longer than
       B's reorder buffer. Backlog at x1 after 3,000 cycles. A's next new
       data flit X and every resend of it are lost until A replays X+1
     - A go-back-N pass that goes by B while X is missing, B's reorder
       overflow counter and A's go-back-N NAK counter moving, a go-back-N NAK
       naming X within the NAK bound, every replay of the pass in order from
       X+1 (a restart from a number that a go-back-N NAK named, and resends
       of X, may come between) and at least 32 of them, X acked, no retrain,
       the NAK bound of every number and the scoreboard

width_gbn_x1 loses the resends of X as well, because at x1 a single lost
flit does not overflow a 32-flit reorder buffer. A loss takes about 608 ns to
its first resend there, and the copy of the first NAK adds nine flit times of
32 ns, so A sends only about 28 flits after the lost flit before its resend.

At x1 a renewal may reach the sender inside the resend filter window of a
resend of its number that left after the resend that caused the renewal, and
it is then a lost NAK (interface specification, Re-NAK and replay timer). The
recovery checks therefore take such a renewal, at x1 only, as one that may go
either way. The check of renak_not_filtered and renewal_not_filtered that
every renewal reaching A is answered excuses it, and the count of copies of
the flit allows one fewer. The filter compares a NAK with the resends issued
before the NAK reaches the sequencer, which the ports do not show, so we take
a NAK reaching A's port less than one NAK-to-resend turnaround before a
resend (measured on the first NAK of the flit in the same case) as possibly
after its issue. A NAK followed by an excused renewal may be answered after
the renewal has arrived.

A renewal can also leave B on the outgoing flit right after a re-NAK of the
same number. It then reaches the sender a flit time after the re-NAK, when
the resend for the re-NAK has been issued, and the filter drops it at any
width. The interface specification (Resend filter) does not describe this
case and says that at x2 to x8 a renewal arrives after the window and costs
one more resend. Nothing is lost, because one resend answers both NAKs. The
x1 checks excuse it, and at x2 to x8 the recovery checks still expect the
renewal to be answered, which fails link_lanes2_recovery_renak_s2 (see
`Known issues and weaknesses`_).

The entries run at seed 1 in ``make test``. The figures below come from each
entry's command run alone at seed 1 on the RTL of the previous release, and
each entry took 5 to 51 s of wall time with its harness up to date. Outside
``make test``, every width case also passed at seeds 2 and 3 on that RTL.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - make test entry
     - Build
     - Result (seed 1)
   * - link_width_traffic
     - default
     - Both cases pass (45 checks each). Channel delays 135.2 ns and 138.5
       ns, least round trip 402.0 ns at x4, 406 ns at x2 and 418 ns at x1.
       New data flits in 100.01% of flit times both ways at x2 (10,418 in
       10,417.4 flit times of 16 ns) and at x1 (5,209 in 5,208.7 of 32 ns),
       every one full, no credit stall. The errored runs damaged 0.99% and
       1.01% of flits at x2 and 0.92% both ways at x1, and sent at most 2
       selective NAKs of a number at x2 and 3 at x1. Goodput was 99.01% and
       99.00% at x2 and 99.08% and 99.09% at x1, and the receive latency at
       most 9 cycles (mean 9.00) at both widths, printed and not judged
   * - link_width_recovery
     - default, degraded to x1
     - All five pass. Every copy 9 outgoing flits after its first NAK. In
       width_copy_filtered_x1 the copy reached A 79.2 cycles after the
       resend left, and was dropped. Re-NAKs 253.4 cycles after the copy,
       and 288.0 and 299.5 cycles after the re-NAK before, against 231.0 to
       317.5. Loss to freeing ack 1,116 ns for the reference, 2,108 ns for
       lost_both and resend_lost_again, 3,740 ns for renak (bound 4,168
       ns), and 1,404 ns for each of the eight flits of the burst (bound
       1,522 ns). Least round trip 442.0 ns at x1
   * - link_width_gbn
     - REORDER_DEPTH 32, at x1
     - Passes (20 checks). Flit 259 and three resends of it lost, 16 reorder
       overflows counted at B and one go-back-N NAK received at A. The pass
       replayed 48 flits, 47 of them from 260 on in order and one resend of
       259, and 259 got 4 selective NAKs and one go-back-N NAK, within the
       bound
   * - link_width_lanes2
     - MAX_LANES 2, at x1
     - All four pass. width_traffic_x1 as in the default build (5,209 new
       data flits in 5,208.7 flit times, all full, goodput 99.05% and
       98.96%). The copy was filtered 73.4 cycles after the resend. In
       width_renak_x1 the renewal was excused as described above, and the
       re-NAKs came 276.5, 264.9 and 299.5 cycles after the NAK before.
       Least round trip 402.0 ns at x2 and 410.0 ns at x1

To show that each check can fail, copies of the test files were given wrong
expectations or wrong stimulus, built in a folder of their own and run at
seed 1. These are deliberate test bugs, and none of them is in the
repository.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Change in the copy
     - Outcome
   * - width_traffic_x2 takes its flit times at 8 ns, the x4 flit time
     - flit rate fails both ways (50.00% of flit times)
   * - width_traffic_x1 error-free run offers 16-byte messages on channel 0
       alone, one slot a cycle against 14 in 11.5 cycles
     - slot fill fails both ways (82.28%). The flit rate passes, because the
       arbiter still takes the open flit every flit time
   * - The recovery cases expect the copy 10 outgoing flits after the first
       NAK
     - NAK copy fails in width_copy_filtered_x1, width_lost_both_x1 and
       width_renak_x1, the cases run with this copy (the copy came 9 flits
       after)
   * - width_copy_filtered_x1 expects the copy to be resent as well (three
       copies of the flit)
     - one resend fails (two copies sent)
   * - The recovery cases take I with the three flit times of x4 (I = 209)
     - re-NAK interval fails in width_renak_x1 (288.0 and 299.5 cycles
       against at most 287.5). The re-NAK at 253.4 cycles of
       width_lost_both_x1 lies in both windows and passes
   * - width_gbn_x1 expects no reorder overflow
     - reorder overflow at x1 fails (16 overflows counted)
   * - width_gbn_x1 expects each replay of the pass two numbers after the
       one before
     - go-back-N order at x1 fails (23 of 48 replays out of that order)
   * - The harness NAK bound starts from 2 selective NAKs instead of 3
     - Nothing fails in the runs of this copy (both width_traffic cases,
       three recovery cases and width_gbn_x1), because no number had three
       selective NAKs within one interval. The bound was then started from 1,
       below
   * - width_traffic_x1 error-free run with one flit in 1,000 made
       uncorrectable each way
     - no NAK fails at both ends (18 and 52 NAKs)
   * - width_traffic_x2 errored run with a retrain requested through A's
       CONTROL in mid-window
     - no retrain fails (one retrain at each end)
   * - The harness NAK bound starts from 1 selective NAK instead of 3
     - NAK bound fails at both ends of both errored runs (every number gets
       its first NAK and the copy)
   * - width_traffic runs its errored phase on the link of the error-free
       one, where the channel model's share counts from the start of the run
     - uncorrectable share fails at x1 (2.09% and 2.15% of the window's
       flits)

The width cap and width kept checks were not given a wrong run. The drain,
the scoreboard and the wire monitor are the harness's own checks, shared with
every link test, and were not given one here either.

Receive side tests
------------------

These cases judge the receive rules of the interface specification that the
tests above reach only in passing: the limits of the Reed-Solomon code and
the CRC-64 behind it, the edges of the receiver's sequence window and reorder
buffer, a master port stalled for a long time, and the receive latency over
several sets of clock phases. They are in ``dv/tb/tests_rx_audit.cpp``. The
damage and forged flits are written into the lane words in flight, and the
expected outcome of every damaged flit comes from the reference model's
decoder and CRC, never from the design. The entries run at seed 1, and
figures in a status come from the entry's command run alone on an earlier
RTL.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Test
     - Stimulus and checks
     - Status (make test entry)
   * - rx_fec_limits
     - A's channels backlogged, B's master ports ready a quarter of the time
       so that A waits on credit. One new A data flit in 24 gets one of 14
       patterns in turn: one symbol in every codeword, two in every codeword
       (anywhere, in the payload alone, on every LCW byte, on every CRC
       byte, on parity bytes 240 to 247 and 248 to 255), an 8-byte burst on
       one lane that straddles the end of a lane word where the width
       allows, an 8-byte burst on one lane that runs from the end of the flit
       into the next new data flit (both flits are judged), three symbols in one codeword with and without two in the
       others, a payload byte changed with the parity made to match and the
       CRC left stale, and two patterns that leave bytes 0 to 239 as sent
       (so the raw CRC passes) and replace the parity by that of a flit
       with one or two other payload symbols per codeword, so that the
       decoder moves to a wrong payload that only the CRC over the
       corrected bytes can catch. One B flit in 29 is sent with its ack
       256 ahead, its credit 64 units up, a go-back-N NAK for the oldest
       flit, or all three, behind a stale CRC, once with the FEC clean and
       once reached only through correction. Then, with B's ports ready,
       half of all A flits for 5,000 cycles get two symbols in every
       codeword of segment 7 in any mix with clean flits. RX_CORRECTED_SYMBOLS,
       RX_UNCORRECTABLE and RX_CRC_FAILURES at both ends must equal the
       model's counts exactly. No flit that the model corrects to good may
       be resent, no number that never failed may be resent, every failed
       flit is resent, and A may count no transmit protocol error or take
       credit beyond the real fields
     - passes at x4 (link_rx_audit), x8 (link_rx_lanes8) and x2
       (link_rx_lanes2), and at seeds 2 and 3 at x4 outside ``make test``
   * - rx_seq_window
     - Light traffic. A new A data flit s, with every flit before it
       delivered so that E = R = s at B, is sent with a good CRC and parity
       as s + 512 (512 behind E), s + 511, s + REORDER_DEPTH,
       s + REORDER_DEPTH + 1 and s - 1, one round each. The behind rounds
       must count exactly one duplicate per copy of s beyond the first
       that reaches B, no reorder overflow and no go-back-N NAK. The ahead
       rounds must count exactly one reorder overflow and send a go-back-N
       NAK for s and none for another number. No protocol error or retrain
     - passes (link_rx_audit, link_rx_depth32), and at seeds 2 and 3 at x4
       outside ``make test``
   * - rx_port_stall
     - Every channel backlogged both ways. B's channel 0 port stops taking
       words for 33,000 cycles. Once it has settled, A's channel 0 must have
       taken at least L - 3 and at most L slots, where L is four times the
       credit (RX_VC_SLOTS + slots freed) / 4, and every channel 0 credit
       field from B must equal that credit. The other channels must keep a
       new data flit in 99% of flit times at 97% slot fill over 12,000
       cycles. This is judged only where REPLAY_DEPTH is at least 128,
       RX_VC_SLOTS is 512, at least two channels are left and the width is
       at most x4, because otherwise the window, the buffer or a single
       port's four slots a cycle binds first. The other channels must
       also keep delivering while 1% of A's flits are lost in bursts of up
       to 8.
       Over the whole run no credit field from B may exceed RX_VC_SLOTS
       plus the slots that have left its master port. No channel buffer
       overflow, then the port is released and everything drains in order
     - passes (link_rx_audit, link_rx_depth32, link_rx_vc8), and at seeds 2
       and 3 at x4 outside ``make test``. At RX_VC_SLOTS 32 the other channels carried a
       new data flit in 15% of flit times, which is measured only
   * - rx_reorder_edge
     - REORDER_DEPTH 32 at both ends and REPLAY_LIMIT 255 at A. A's first
       new flit X after the start is lost with every copy, so R = E = X at
       B, until the arrivals 32 to 511 ahead of X reach one and a half
       replay windows. Then every A flit is lost while B's counters are
       read. RX_REORDER_OVERFLOWS must equal the good arrivals 32 to 511
       ahead, RX_DUPLICATES the arrivals of numbers 1 to 31 ahead already
       held, all of X + 1 to X + 31 must reach B, and B's go-back-N NAKs
       must all name X and none may leave before the first arrival beyond
       the edge
     - passes (link_rx_reorder_edge), and at seeds 2 and 3 outside ``make
       test``
   * - rx_latency_phases
     - The latency measurement of the latency test over six sets of clock
       phases and lane skews in one run, 20,000 cycles each, with the
       maximum held to 12 cycles at MAX_LANES 4
     - passes (link_rx_audit), at most 12 cycles, mean 9.01 over 7,502
       flits. The latency test alone at seeds 2 to 9, run outside ``make
       test``, gave at most 11 or 12 cycles at every seed

Each check was shown to fail on a copy of ``dv/tb/tests_rx_audit.cpp`` in
the build folder, with one stimulus or expectation changed at a time and the
RTL unchanged. These are deliberate test bugs, and the copy is not part of the
repository. Every run used seed 1 and the default build (REORDER_DEPTH 32 for
rx_reorder_edge), and the unchanged copy passes. The copy has no burst across
the end of a flit in rx_fec_limits, so its counts differ from those of the
committed test.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Test
     - Change to the copy
     - Result
   * - rx_fec_limits
     - The forged ack of B's flits gets a good CRC
     - A counts 10 transmit protocol errors, and 6 A->B resends of numbers
       that never failed
   * - rx_fec_limits
     - The forged credit gets a good CRC
     - The credit manager's own assertion (avail_range_a) stops the run at
       A, before the harness credit rule is reached
   * - rx_fec_limits
     - The forged go-back-N NAK gets a good CRC
     - 870 A->B resends of numbers that never failed, 20 of them of flits
       corrected to good
   * - rx_fec_limits
     - Two corrected symbols expected for each uncorrectable flit
     - RX_CORRECTED_SYMBOLS at B 7,225 against 7,245 expected
   * - rx_fec_limits
     - Three symbols in codeword 0 in the dense phase
     - 424 resends in the dense phase
   * - rx_seq_window
     - REORDER_DEPTH - 1 instead of REORDER_DEPTH ahead
     - No reorder overflow and no go-back-N NAK, and the stored forgery
       later stops the run on the credit manager's assertion
   * - rx_port_stall
     - Freed slots counted four short
     - Credit fields ahead of the free space, and the stalled channel's
       field and A's credit use one unit off
   * - rx_port_stall
     - A's channel 0 stops offering words as the stall begins
     - A's channel 0 took 3,861 slots against a limit of 3,984
   * - rx_reorder_edge
     - The buffer's edge taken one number lower in the expectation
     - 30 of 31 numbers held, and RX_REORDER_OVERFLOWS and RX_DUPLICATES
       differ from the counts expected

Mixed stress test
-----------------

The tests above mostly take one feature at a time. mix, in
``dv/tb/tests_mix.cpp``, runs them together in one seeded run, so that
retrains, replays, stalls and setting changes land on each other. Every event
and its time is drawn from the seed, and the run prints what it drew.

After training, all four channels send both ways for the whole run. Each slave
port gets its own TVALID rate (30% to 100%), message sizes of 16 to 256 bytes,
beats with null slots, messages closed by an empty TLAST word and gaps between
messages. Each master port is ready 50% to 100% of the time, and three to five
long stalls hold one master port's TREADY low for 3,000 to 25,000 cycles. In
both directions 1% of flits are made uncorrectable in bursts of 1 to 8 flits,
and correctable symbol errors (2e-5 per byte) and 8-byte lane bursts (2e-5 per
lane word) come on top. The errors stay on through the final drain.

Link events run one after another, each 3,000 to 20,000 cycles after the link
was last back up, in an order drawn from the seed:

- one or two losses of one receive lane of the width (valid and signal detect
  low), each followed later by the lane's return and, 200 to 3,000 cycles
  after it, a RETRAIN write at either side,
- one to three RETRAIN writes at either side,
- last, a core reset of one side for 40 to 400 cycles with traffic running.

Every event other than the core reset gets, at random, a second RETRAIN write
at either side 0 to 300 cycles after its own write or loss. Three to six
writes of RENAK_INTERVAL and REPLAY_TIMEOUT at either side land at random
times, during training as well. The harness channel's least round trip R is
161 cycles, and the values are drawn at or above the settings that the
register description gives for it: RENAK_INTERVAL from R + 56 to four times
that, and REPLAY_TIMEOUT from the larger of 2.25 R + 700 and the latest re-NAK
at x1 plus the loop, up to 4,096. Even seeds run with the lanes reversed.

The checks are these:

- After each event both directions train again within 1,200,000 cycles, at
  the width that the lane rules of the training specification give for the
  lanes left (x2 after a loss at MAX_LANES 4, x4 at MAX_LANES 8, and full
  width after the return), as seen on the wire.
- Before the core reset, the counters of both sides have moved from their
  values after the first training by the expected steps. Each lane loss, return
  and RETRAIN episode is one retrain at each side. The overlapping write is
  ignored when its side has already left active, and otherwise starts that
  side's retrain itself, so it adds none. Each drop to a narrower width is one
  degrade at each side, and each loss is one lock loss at the receiving side.
  Link down, training failures, partner restarts, protocol errors at both
  ends, receive buffer overflows and truncations stay at zero.
- After the core reset, the reset side's counters count from zero, and all of
  them stay at zero except RX_TRUNCATED. The partner counts one retrain and one
  partner restart and nothing else. At each side, RX_TRUNCATED equals the
  truncated messages that the scoreboard saw at its master ports.
- Every message arrives exactly once and in order on its channel with its
  bytes and keep intact. Across the core reset the scoreboard allows the loss
  and truncation that the specification permits at a partner restart, and
  nothing else.
- The harness port rules (credit, APB, reset, PHY handshake) and every RTL
  assertion hold throughout, and the wire monitor finds no error.
- At the end the link is up at full width, STATUS at both sides shows active
  at full width, and every accepted message has been delivered.

``make test`` runs mix at seeds 1 and 2 in the default build (link_mix,
link_mix_s2), at seed 1 at MAX_LANES 8 (link_lanes8_mix), and at seed 7
(link_mix_s7), where a channel port stalled across a retrain makes B's first
credit field after it a whole buffer (128 units) ahead. The specification
allows that step, and the harness credit rule takes it as a step forward.
Seeds 1 to 10 were also run in the default build
outside ``make test``, two at a time, on an earlier RTL, and the table gives
those runs. Lost and truncated messages are those of both
directions that the scoreboard allowed at the partner restart. At MAX_LANES 8,
seeds 1 to 3 pass, with each loss taking the link from x8 to x4 and each
return taking it back to x8. These runs used the harness builds of ``run.sh`` and
were not run through ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 8 44 16 12 20

   * - Seed
     - Events drawn (lane losses, RETRAIN episodes, overlapping writes,
       stalls, setting writes, core reset)
     - Cycles after training
     - Wall time
     - Result
   * - 1
     - 1, 1, 2, 3, 5, B for 387 cycles
     - 148,752
     - 18 s
     - passes, 185 messages lost at the restart, 3 truncated
   * - 2
     - 1, 2, 2, 3, 3, A for 214 cycles
     - 163,710
     - 36 s
     - passes, 171 lost, 2 truncated
   * - 3
     - 1, 2, 2, 4, 3, B for 350 cycles
     - 149,942
     - 22 s
     - passes, 150 lost, 1 truncated
   * - 4
     - 2, 2, 3, 3, 4, A for 355 cycles
     - 151,162
     - 32 s
     - passes, 202 lost, 1 truncated
   * - 5
     - 1, 1, 2, 5, 5, A for 361 cycles
     - 143,432
     - 20 s
     - passes, 193 lost, 2 truncated
   * - 6
     - 1, 1, 2, 4, 4, B for 296 cycles
     - 122,673
     - 28 s
     - passes, 191 lost, 2 truncated
   * - 7
     - 2, 3, 3, 5, 3, A
     - not recorded
     - 191 s
     - passes, 47 checks (through ``scripts/test.sh``)
   * - 8
     - 1, 1, 1, 4, 5, B for 399 cycles
     - 153,510
     - 22 s
     - passes, 158 lost, 1 truncated
   * - 9
     - 1, 2, 2, 3, 6, A for 240 cycles
     - 154,986
     - 18 s
     - passes, 154 lost, 3 truncated
   * - 10
     - 2, 1, 3, 4, 6, A for 242 cycles
     - 158,643
     - 37 s
     - passes, 268 lost, 2 truncated

Each check was shown to fail on a copy of ``dv/tb/tests_mix.cpp`` in the
build folder, with one expectation or stimulus changed at a time and the RTL
unchanged. These are deliberate test bugs, and the copy is not part of the
repository. Every run used seed 1 and the default build, and the unchanged
test passes at that seed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change to the copy
     - Result
   * - A lane loss is expected to cause no degrade
     - LT_DEGRADES +1 at A and B against +0 expected, before the core reset
   * - The lost lane is left out of the expected lanes
     - Width x2 on the wire against x4 expected after the loss. The lane is
       then never returned, so the later width, STATUS and degrade checks
       fail as well
   * - Each overlapping RETRAIN write is expected to add a retrain
     - LT_RETRAINS +3 at A and B against +4 expected
   * - The scoreboard is not told of B's core reset
     - Both scoreboards fail, and RX_TRUNCATED at A (+3) no longer matches
       the scoreboard's truncations
   * - The reset side is expected to count the partner restart
     - LT_PARTNER_FRESH +0 at B, the reset side, against +1 expected
   * - Stimulus: the lost lane is never returned
     - The link ends at x2, so the end-of-run width, STATUS and degrade
       checks fail

The harness credit rule, the other port rules and the RTL assertions were not
broken in this test, since they are shared with every top-level test.

Measurements
============

Each target is measured at x4 by the test named. The required figures are
those of the specification. The results of the table come from the ``make
ci`` run of this release that `CI and sign-off targets`_ describes, and the
other figures of this section from the runs they name.

.. list-table::
   :header-rows: 1
   :widths: 30 11 23 36

   * - Target
     - Required
     - Test (make target)
     - Result
   * - Payload slots filled under backlog, 16 to 256-byte messages mixed over
       four channels
     - at least 97%
     - fill (make test, link)
     - 100.00% in all four phases, both directions
   * - Goodput with 1% of flits uncorrectable in bursts, 400 ns round trip,
       against error-free goodput
     - at least 97%
     - goodput (make test, link_goodput and link_goodput_s2 to
       link_goodput_s5)
     - 98.90%, 98.91%, 98.81%, 98.79% and 99.00% at seeds 1 to 5, every
       errored run's least round trip 401.2 to 403.3 ns
   * - Corrupted messages over 200,000 flits with random and burst symbol
       errors at the FEC testbench
     - zero
     - fec_soak (make test)
     - 0. Of the 200,000 flits at seed 1, 50,419 were clean, 86,119
       corrected, 46,125 uncorrectable and 17,337 failed the CRC, and no
       corrupted payload was accepted
   * - Core cycles from the last lane word of a clean flit to its first
       message word
     - at most 12
     - latency (make test, link)
     - 12 at most, mean 9.01, over 2,545 flits across clock phases

The latency test also runs at MAX_LANES 8 in link_lanes8_rate, where the
figure is printed as a MEASURED line and not judged, because the target is
stated at x4. At seed 1 it gave 13 cycles at most, mean 9.02, over 2,537
flits. Of those, 2,517 took 9 cycles, 18 took 11, one took 12 and one took
13, so at x8 a few flits exceed the figure that x4 must meet.

With both directions loaded at once, every ack, NAK and credit rides on a
flit that carries a full payload the other way. The tests
duplex_goodput and duplex_latency measure the goodput, fill and latency
targets under that load (``make test``, link_duplex, link_duplex_s2 and
link_duplex_s3). We take B's round trip the way the harness takes A's, from a
new flit's last lane word at B's PHY transmit port to the last lane word of
the partner flit that acks it. At one channel delay the two least round trips
differ by up to about 15 ns, because each holds the lane skew of its own outward
direction and the partner's ack turnaround. The shorter one is therefore set
to 400 to 408 ns, and the other direction is judged over a longer loop. Both
runs of each seed settled on the same delays. The table gives the three
entries run alone on the RTL of an earlier release, where each took 42 to
50 s of wall time with the harness already built.

.. list-table::
   :header-rows: 1
   :widths: 8 14 18 14 14 12 20

   * - Seed
     - Channel delay each way (ns)
     - Least round trip at A and at B (ns)
     - Goodput A->B
     - Goodput B->A
     - Slot fill, both ways
     - Latency, most cycles at A (light traffic), at A and B (backlog)
   * - 1
     - 140.769
     - 416.308, 401.230
     - 98.61%
     - 98.50%
     - 100.00%
     - 11, 9, 9
   * - 2
     - 140.000
     - 412.301, 403.699
     - 97.95%
     - 98.62%
     - 100.00%
     - 12, 9, 9
   * - 3
     - 147.301
     - 403.903, 402.699
     - 98.59%
     - 98.75%
     - 100.00%
     - 11, 9, 9

Every check passed at all three seeds, including the scoreboard in both
directions. The lowest figure is 97.95% from A to B at seed 2. In that run the
longest time from the loss of an A flit to the ack that freed it was 718.5
core cycles, against a mean of 366.8.

The unit benches measure parts of these targets on their own. The packer
bench models the sequencer and the partner, so its fill figures do not
replace the top-level ones.

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Unit figure
     - Test (make test)
     - Result
   * - Slot fill, 16 to 256-byte messages on four channels (fill_mix)
     - packer
     - 100.00%
   * - Slot fill, one channel of 16-byte messages against three of 256 bytes
       (fill_small)
     - packer
     - 99.85%
   * - Slot fill, sources offering a word every other cycle (fill_half)
     - packer
     - 97.22%
   * - Slot fill and flit slots without a flit, 16 to 256-byte messages on
       four channels with a flit slot every 1.44 cycles as at x8 (fill_x8)
     - packer
     - 100.00%, 0 of 26,389 flit slots empty

fill_half offers about 6.8 slots a cycle against 7 of capacity, so it has
little margin above the target.

Flit rate
---------

The rate and rate_rt400 tests check the flit issue guarantee with every
channel backlogged at the full width of the build, and rate also times how
fast B releases a run of stored flits after a replay. These are checks of the
guarantees, not of the x4 targets.

The guarantee holds only while the sender has credit and replay space, so
each flit time is judged by what the sender knew when it decided that flit.
A new data flit shows by itself that the window had room and its channel had
credit at that moment, so every new data flit is an eligible flit time that
passes. The test has to decide only for the other flits (idle or replayed)
whether the sender could have sent new data instead, and for that we take
each sender's view at its own PHY ports. Its unacknowledged flits
are the newest new data number at its transmit port less the newest ack that
has arrived at its receive port, modulo 1024. A flit's decision is dated
back from its first lane word by the sender's own delay from an ack arriving
to a flit issued on it. The test takes that delay as the shortest time in the
window from the ack that opened the window to the new data flit it let out,
plus one core cycle and one lane cycle, because the ack crosses into the core
clock and the flit crosses back. The delay is never taken above a bound made
of the transmit queue that Flit issue in the interface specification allows
(the flit's own lane words and TX_LOOP_WORDS more on each lane, 8 words at
x4) and 12 core cycles each for the receive path to the sequencer and the
transmit path up to the flit mux, which the specification does not bound. The
bound is 114.7 ns at x2 (MAX_LANES 2), 98.7 ns at x4 and 94.7 ns at x8.

At x2 and x4 the window is never full, so the bound does not matter, and at
x8 the measured delay (54.8 ns over the default channel) stays under it.

An idle or replayed flit is excused when the window was full at that date,
or when TX_CREDIT_STALLS, read back to back on both sides through the window,
moved in the delay before it. Otherwise it is an eligible flit time without
new data, a bubble. A flit time with no flit at all is a bubble too. In each
direction the test requires at least 1,000 eligible flit times, of which at
least 99% carry a new data flit, so a window in which nothing was eligible
fails. It also requires that no new data flit is sent with REPLAY_DEPTH
flits unacknowledged at the sender's ports, even without the delay. The
plain rate over all flit times is printed as a MEASURED line.

The credit rule above rests on the stall counter. As a check from the wire,
the test also prints the least credit each sender had on each channel
through the window, by the rules of Credits in the interface specification,
from the partner's credit fields at the sender's receive port and the slots
taken at its slave ports. Over the default channel with every channel
backlogged it stayed at 351 or 352 slots at x2, 237 to 240 at x4 and 26 to
28 at x8 (link_lanes2_rate, link_cases and link_lanes8_rate), so credit
never bound there, as the stall counters also show. With channel 0 alone it
fell to 0 to 2 slots.

Until this rule, a new data flit counted only when the window had room at
its own dated decision. While the window binds, the ack that opens it for a
new data flit arrives within the delay, so every flit time looked
window-full and the x8 test over the default channel judged nothing.

To show that the rule can fail, rate was run at MAX_LANES 8 with a copy of
the harness in which the test takes the window as REPLAY_DEPTH plus 1, 2 or
3 flits, as if the sender had stopped short of its window. The flit rate
check failed in both directions each time. With one flit more, 972 of A's
983 idle flits and 198 of B's 909 became bubbles (93.00% and 98.50% of
eligible flit times with new data), and with two or three flits more every
idle flit did.

At x8 the window binds. Over the default channel (link_lanes8_rate), new data
flits left 48 to 56 ns (A) and 48 to 52 ns (B) after the ack that opened
their window, so the delay is 54.8 ns both ways. Idle flits left 44 to 48 ns
(A) and 40 to 44 ns (B) after the ack that would have opened the window for
them, sooner than the sender can act on an ack, so all 983 idle flits of A
and all 909 of B were excused by a full window and none was a bubble. Counted
at one instant, at most 118 flits (A) and 122 flits (B) were unacknowledged
at the sender's ports. The 128 flits of the window last 512 ns at x8, and
they must cover the round trip at the PHY ports (least 451.5 ns here), the
lane skew of the return direction (up to 16 words) and the sender's delay.
New data flits therefore left in only 92.93% (A to B) and 93.46% (B to A) of
flit times. That is a measured figure of this channel, not a target, and the
test passes because every flit time in which the window had room carried a
new data flit. At the 400 ns round trip (link_lanes8_rate_rt400) the window
never filled, the delay was 66.8 ns and new data flits left in 100.00% of
flit times both ways. At x2 and x4 the window was never full either.

The figures below are from seed 1, each entry's command run alone on an
earlier RTL (link_cases with its rate test only). The ``make ci`` run during
this release gave the same rates.

.. list-table::
   :header-rows: 1
   :widths: 11 19 20 18 10 22

   * - Build
     - Least round trip at the PHY ports (make test entry)
     - New data flits in all flit times, A->B and B->A
     - New data flits in eligible flit times, A->B and B->A
     - Slot fill
     - Stored run released
   * - MAX_LANES 2
     - 455.5 ns (link_lanes2_rate)
     - 100.01%, 99.98%
     - 100% of 3,472 and of 3,473
     - 100.00%
     - 35 flits in 25 flit times of 16 ns
   * - MAX_LANES 2
     - 402.0 ns (link_lanes2_rate_rt400)
     - 99.98%, 100.01%
     - 100% of 3,473, both ways
     - 100.00%
     - not run
   * - MAX_LANES 4
     - 451.5 ns (link_cases)
     - 100.00%, 100.00%
     - 100% of 6,945, both ways
     - 100.00%
     - 70 flits in 48 flit times of 8 ns
   * - MAX_LANES 4
     - 402.0 ns (link_rate_rt400)
     - 100.00%, 100.01%
     - 100% of 6,946 and of 6,945
     - 100.00%
     - not run
   * - MAX_LANES 8
     - 451.5 ns (link_lanes8_rate)
     - 92.93%, 93.46% (window bound)
     - 100% of 12,908 and of 12,982
     - 100.00%
     - 127 flits in 88 flit times of 4 ns
   * - MAX_LANES 8
     - 402.0 ns (link_lanes8_rate_rt400)
     - 100.00%, 100.00%
     - 100% of 13,891, both ways
     - 100.00%
     - not run

The test prints 100.01% where it counted one more new data flit than flit
times in the window. The plain rate of one channel alone is printed but not
checked, because one channel cannot fill x4 or x8. At x2 the lone channel
waited for credit in the window, so its rate and fill were not checked
either (see `Known issues and weaknesses`_).

Recovery loop
-------------

The goodput test times the recovery loop at the PHY ports of both instances
during its errored run, and prints each timing as a MEASURED line with its
minimum, mean and maximum in ns, core cycles (2.778 ns) and flit times
(8 ns). A flit arrives at the lane edge that takes its last lane word at the
receive port, and it leaves with its first lane word at the transmit port.
A receiver model on each side, fed with the flits as they arrive and with the
channel model's knowledge of which ones failed, names the flit that caused
each ack and NAK.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Timing
     - From and to
   * - Turnaround at an end, acks
     - From the arrival of a flit that lets the receiver release numbers (the
       flit itself when it arrives in order, the replay that fills a gap
       otherwise) to the first flit of that end whose ack covers the lowest
       number it released. A release that waits behind earlier releases
       counts in full
   * - Turnaround at an end, first NAKs
     - From the arrival of the flit that calls for a number's first NAK (the
       good flit that shows the gap, or the failed flit that moves the NAK
       front) to the first flit of that end carrying that NAK. Re-NAKs are
       not counted
   * - Replay turnaround
     - From the arrival at the sender of a good flit carrying a NAK for an
       unacknowledged flit to the first lane word of that flit's replay
   * - Loss to freeing ack
     - From the first lane word of a new data flit whose first copy the
       channel model made uncorrectable to the arrival at the same sender of
       the first good flit whose ack covers it

The combined turnaround line of each end (ack or NAK) merges the first two.
An end NAKs on the failed flit itself (see NAK of a failed flit in the
interface specification), so its first-NAK turnaround does not include the
rest of the error burst. A full ``make test`` run of an earlier release
(link_goodput and link_goodput_s2 to link_goodput_s5) gave these means, with
the range in parentheses:

.. list-table::
   :header-rows: 1
   :widths: 6 9 17 17 17 17 17

   * - Seed
     - Goodput (%)
     - Ack turnaround A, B (ns)
     - First-NAK turnaround A, B (ns)
     - Replay turnaround A, B (ns)
     - Loss to freeing ack, A->B flits (flit times)
     - Loss to freeing ack, B->A flits (flit times)
   * - 1
     - 98.97
     - 104.0 (44 to 412), 100.5 (48 to 400)
     - 60.0 (60 to 60), 64.0 (64 to 64)
     - 52.0 (52 to 52), 52.3 (48 to 72)
     - 121.6 (121.5 to 125.5)
     - 123.6 (120.0 to 192.0)
   * - 2
     - 98.98
     - 107.2 (48 to 400), 102.5 (48 to 400)
     - 64.0 (64 to 64), 64.0 (64 to 64)
     - 52.4 (48 to 64), 52.3 (48 to 64)
     - 120.6 (120.0 to 124.0)
     - 120.6 (120.0 to 128.0)
   * - 3
     - 98.59
     - 104.5 (48 to 416), 106.9 (44 to 420)
     - 64.0 (64 to 64), 60.0 (60 to 60)
     - 52.9 (48 to 64), 52.1 (52 to 60)
     - 127.4 (127.0 to 135.0)
     - 127.6 (127.5 to 132.5)
   * - 4
     - 98.94
     - 101.9 (44 to 404), 99.0 (48 to 408)
     - 60.0 (60 to 60), 64.0 (64 to 64)
     - 52.0 (52 to 52), 53.1 (48 to 56)
     - 123.5 (123.5 to 123.5)
     - 123.5 (122.0 to 130.0)
   * - 5
     - 99.00
     - 105.4 (44 to 388), 97.3 (48 to 392)
     - 60.5 (60 to 68), 64.0 (64 to 64)
     - 52.0 (52 to 52), 52.0 (48 to 56)
     - 117.6 (117.5 to 125.5)
     - 117.2 (116.0 to 119.0)

The mean loop from a loss to its freeing ack is 117.2 to 127.6 flit times
over the five seeds, just inside the 128-flit window. Each mean is taken over
204 to 212 losses.

Seed soak
---------

The random top-level tests of the default build were also run at seeds that
``make test`` does not use, each as ``bash dv/tb/run.sh <test> <seed>`` with
the channel, error and skew models of the test unchanged. ``make soak`` runs
these sweeps, with goodput and duplex_goodput at seeds 2 to 40, outside CI
from ``dv/soak.list``, and its expected failures are listed in
``dv/soak_known_failures.list``, which is empty.

The whole list last ran on the RTL of the previous release, before its last
two reorder engine changes (a dead copy-queue entry dropped at once, a
pending go-back-N NAK dropped at resume), so none of this release's RTL
changes has been through the soak. It ran through ``scripts/test.sh`` with
the settings of ``make soak``, three entries at a time, and took 2,450 s.
Every one of the 397 entries passed, with every scoreboard, wire, reset and
assertion check.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Sweep
     - Entries
     - Figures
   * - errors
     - 39
     - 9 to 24 flits replayed in the correctable phase (bound 104), no
       go-back-N NAK, no number NAKed over the bound
   * - latency
     - 29
     - at most 11 cycles at 17 seeds and 12 at 12 seeds
   * - duplex_latency
     - 31
     - at A under light traffic at most 11 (19 seeds) or 12 (12 seeds),
       under backlog at most 9 at both ends
   * - reorder_overflow, lane_loss, resets, degrade, replay
     - 39 each
     - every check passes, no figure printed
   * - lane_loss_sweep
     - 25
     - 1,791 loss cases, worst recovery 3,177 cycles against a bound of
       3,572
   * - goodput
     - 39
     - 97.89% to 99.23%, uncorrectable share 0.96% to 1.03%, least round
       trip under errors 401.150 to 405.844 ns
   * - duplex_goodput
     - 39
     - A to B 97.89% to 99.06%, B to A 97.77% to 99.19%, fill 100.00% both
       ways, shorter least round trip 401.576 to 405.805 ns

The latency targets have no margin at these seeds, since about four in ten
reach exactly 12 cycles, and each seed ran once per RTL, which shows no
flaky run but cannot rule one out.

The six link_soak entries of ``make test`` (goodput at seeds 22 and 24,
duplex_goodput at seeds 6, 22 and 24, and duplex_latency at seed 4) are
seeds at which earlier designs missed the goodput or latency target in the
soak, so that CI runs them as well.

Coverage
========

Coverage is measured on the link tests, the entries of ``dv/tests.list`` that
run ``dv/tb/run.sh``. With ``CLL_COVERAGE`` set to a folder, ``run.sh`` builds
the harness with Verilator coverage, binds the cover properties of
``dv/coverage/cll_cover_points.sv`` into the design and writes each test's
counts into that folder with its exit status. ``make ci`` runs ``make test
COVERAGE=1``, which sets the folder for every link entry, and then ``make
coverage``, which only merges the counts and reports. The tests are built and
run once, and every link entry counts.

Line coverage slows a harness build and each of its runs (see `Cost`_), so
``run.sh`` records lines and branches only in the default top and in its
REORDER_DEPTH 32 variant, which reorder_overflow and regs_top_reorder use.
Every other configuration (the six other shipped builds and the unequal pair)
records the cover points alone, which adds only their counters. The lines of
those builds are therefore not measured, and ``CLL_COVERAGE_LINES=all``
records lines in every configuration for a run outside CI.

Run alone, ``make coverage`` uses the counts of the last ``make test
COVERAGE=1`` when that run had the same link entries and nothing it was built
from has changed since. Otherwise it runs the link entries itself through
``scripts/test.sh``, two at a time (``COVERAGE_JOBS``), and leaves out the
entries listed as known failures. Only tests that pass count in the figures,
so a passing test inside a known-failure entry still counts.

``dv/coverage/cover_points.txt`` maps each cover point of the test plan to its
cover properties. Most are cover properties on the design. Those that are
plain to see at the ports or on the wire are counted by the harness
(``cp_span_every_channel``, ``cp_nak_from_idle``, ``cp_credit_lost_at_zero``,
``cp_empty_word_close``, ``cp_stored_run_release``, ``cp_credit_512``,
``cp_sent_wrap``, ``cp_fresh_ack``), or by the register test that places the
damage (``cp_corrected_then_clean``). The point that each build trains and passes the
scoreboard has one property per shipped build, ``cp_build_<name>``, which the
harness counts when a test reaches the end of its final checks with every
check passed. ``run.sh`` names the build when a configuration matches one of
``scripts/builds.sh``, and the point is hit only when all seven are.

A cover point that no passing test hits fails ``make coverage`` unless it is
listed in ``dv/coverage/known_missed.list`` with its reason. A listed miss is
reported by name and left out of the count of hit points, and a listed point
that is hit is reported so that the list can be cut. A point leaves the plan
only when it is shown to be unreachable, with the reason given here. No point
has left it. Exclusions of RTL lines are in ``dv/coverage/exclusions.txt``,
each with its reason, and an exclusion that names no line or no coverage
point fails the report.

Results
-------

The figures below come from ``make coverage`` in the run of ``bash .ci/run``
on this release's RTL and tests that `CI and sign-off targets`_ describes,
after ``make test COVERAGE=1`` in the same run. Every link entry of
``dv/tests.list`` counts. Lines and branches come from the default build and
its REORDER_DEPTH 32 variant, and cover points from every build. The report
counts 496 passing test runs of the link entries, with the failing runs of
the three listed known failures left out.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Measure
     - Required
     - Result (make coverage)
   * - RTL line and branch points
     - 90%
     - 98.72% (1,316 of 1,333, with 26 excluded)
   * - Test plan cover points
     - all 43
     - 43 hit

The files with the lowest figures were:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - File
     - Lines and branches hit
   * - ``rtl/cll_ltssm_ts_crc.sv``
     - 62.50% (5 of 8)
   * - ``rtl/cll_fec_err_beat.sv``
     - 83.33% (5 of 6)
   * - ``rtl/cll_regs_log.sv``
     - 92.86% (39 of 42)
   * - ``rtl/cll_ltssm.sv``
     - 95.31% (61 of 64, with 1 excluded)
   * - ``rtl/cll_ltssm_causes.sv``
     - 96.43% (27 of 28)

The table gives every cover point with its hits summed over both instances
and all counted tests, and the tests that hit it. A test named without an
entry ran in the default build. The hits come from a coverage run of the 25
link entries of an earlier release, except the ack behind the window after
resume, whose hits come from the CI run above. ``make coverage`` prints the counts of its own run.

.. list-table::
   :header-rows: 1
   :widths: 32 26 12 30

   * - Cover point
     - Property
     - Hits
     - Hit by
   * - Training reaches active on both sides
     - cp_active
     - 6,592,094
     - every test
   * - Each channel carries messages spanning flits
     - cp_span_every_channel
     - 1,314,439
     - every test
   * - Flit granted because its port ran dry
     - cp_grant_open
     - 238,661
     - every test
   * - Flit granted full
     - cp_grant_full
     - 1,495,716
     - every test
   * - Pass-through in the reorder engine
     - cp_reorder_pass
     - 2,611,799
     - every test
   * - Pass-through in the unpacker
     - cp_unpack_pass
     - 532,604
     - every test
   * - Corrected flit followed by a clean flit waiting behind it
     - cp_corrected_then_clean
     - 394
     - regs_top
   * - Selective replay
     - cp_selective_replay
     - 7,839
     - errors in every build, goodput, wrap_replay, window_wrap and others
   * - Re-NAK
     - cp_renak
     - 2,697
     - goodput, credit_corrupt, replay_timer, window_wrap and others
   * - Window full
     - cp_window_full
     - 203,244
     - goodput, window_wrap, rate and others
   * - Replay of a flit with seq above the receiver's E across 1023 to 0
     - cp_selective_replay_wrap
     - 790
     - wrap_replay, window_wrap, errors and others
   * - Replay timeout with the flit then delivered
     - cp_replay_timeout
     - 75
     - replay_timer, lane_fail_replay, degrade and others
   * - Reorder overflow
     - cp_reorder_overflow
     - 164
     - reorder_overflow (also in link_unequal), regs_top_reorder
   * - The go-back-N that follows
     - cp_go_back_n_rx
     - 7
     - reorder_overflow (also in link_unequal), regs_top_reorder, regs_top
   * - Full window across the wrap
     - cp_window_full_wrap
     - 9,931
     - window_wrap, wrap_replay, goodput and others
   * - Stale replay taken as old
     - cp_stale_replay_old
     - 2,485
     - credit_corrupt, errors, retrain_stored, reorder_overflow,
       lane_fail_replay and others, and stale_replay_wrap (link_plan), but
       not window_wrap
   * - Ack behind the window after resume
     - cp_ack_behind_after_resume
     - 79
     - ack_behind_resume (link_lanes2_d256)
   * - Retrain with replay entries outstanding
     - cp_retrain_outstanding
     - 63
     - lane_fail_replay, the reset tests and others
   * - Degrade x4 to x2
     - cp_degrade_x4_x2
     - 13
     - lane_fail_replay, lane_loss, degrade, regs_top_lanes and others
   * - Corrupted flit with a credit field for a channel at zero credit
     - cp_credit_lost_at_zero
     - 24
     - credit_corrupt, errors (link_depth32)
   * - Release of a stored run
     - cp_stored_run_release
     - 860
     - errors, lost_tail, rate, retrain_stored and others
   * - NAK from an idle flit
     - cp_nak_from_idle
     - 9
     - lost_tail
   * - Available credit 512
     - cp_credit_512
     - 126,109
     - nearly every test
   * - Sent counter wrap
     - cp_sent_wrap
     - 19,580
     - every test
   * - Held-back slot closed by an empty word
     - cp_empty_word_close
     - 49,353
     - clean_x4, errors and the reset tests in every build
   * - Empty message dropped and counted
     - cp_empty_message
     - 13
     - regs_top
   * - Re-NAK of several numbers in one interval
     - cp_renak_two_numbers
     - 2,328
     - regs_top_renak, goodput, credit_corrupt
   * - Reorder release while new flits arrive every 1.44 cycles
     - cp_release_x8_arrivals
     - 288
     - errors (link_lanes8)
   * - Training word inside a good flit ignored
     - cp_train_word_in_flit
     - 10,519
     - training_payload, the reset tests and others
   * - Width x4
     - cp_active_x4
     - 5,141,460
     - every test at x4
   * - Width x2
     - cp_active_x2
     - 716,978
     - degrade, lane_loss, the link_lanes2 entries and others
   * - Width x1
     - cp_active_x1
     - 63,133
     - degrade, regs_top_lanes
   * - Link down interrupt
     - cp_link_down
     - 4
     - regs_top_down, regs_top_skew
   * - Reversal detected at x4
     - cp_reversed_x4
     - 120,796
     - reversal, degrade (also at MAX_LANES 8), regs_top_lanes
   * - Reversal detected after a degrade
     - cp_reversed_degraded
     - 88,517
     - degrade, regs_top_lanes
   * - fresh held over a failed training
     - cp_fresh_over_failed_training
     - 13
     - fresh_retry_hold, regs_top_down, regs_top_skew
   * - fresh_ack seen
     - cp_fresh_ack
     - 76,904
     - every test
   * - Each build trains and passes the scoreboard
     - cp_build_default, cp_build_lanes2, cp_build_lanes8, cp_build_vc2,
       cp_build_vc8, cp_build_depth32, cp_build_depth256
     - 43, 5, 12, 3, 3, 3, 3
     - the tests of each build's entries
   * - PSLVERR
     - cp_pslverr
     - 125
     - clean_x4 in every build, regs_top, regs_top_reorder
   * - Interrupt raised and cleared
     - cp_irq_cleared
     - 19
     - regs_top, regs_top_down, regs_top_skew, regs_top_reorder
   * - Partner restart with a half-delivered message
     - cp_message_truncated
     - 11
     - the core reset and first_cycle_core tests, fresh_retry_hold,
       fresh_retry_marker, regs_top
   * - Packer rest dropped
     - cp_packer_rest_dropped
     - 12
     - as the row above
   * - Retrain caused by a lane reset
     - cp_lane_reset_retrain
     - 14
     - the lane reset and first_cycle_lane tests in every build

Some points need a word on what they count. A stale
replay is a good data flit whose number is 1 to 512 behind the receiver's E,
which the reorder engine must drop as old. Many tests make one (see the
table), but window_wrap does not. The ack behind the window is an ack 1 to
512 behind the sender's window, taken after a resume from a retrain and
before the first ack that moves the window. The reorder release at the x8
rate is a read of the reorder RAM in the same cycle as a good data flit
arriving one or two cycles after the last one and being stored, at width x8.
It is hit by errors at MAX_LANES 8, and not by rate_rt400, which loses no
flit. fresh held over a failed training is a training failure event while the
side still shows fresh, as it has done since its reset. The re-NAK of several
numbers in one interval is a re-NAK sent by the reorder engine for a number
other than the one it last NAKed again, less than one re-NAK interval
(RENAK_INTERVAL) later. It is counted in the design, so any test that makes
one counts. regs_top_renak also counts it on the wire, two re-NAKs less than
one interval I apart (``cp_renak_several``, hit once), which is kept as a cross-check and is not in the plan.

The ack behind the window after resume is hit only by ack_behind_resume at
MAX_LANES 2 with REPLAY_DEPTH and REORDER_DEPTH 256 (link_lanes2_d256).
retrain_stored holds stored flits across a retrain, but at x4 the receiver
releases the stored run long before training ends, so its first ack after
resume is E - 1 and never behind the window. ``dv/coverage/known_missed.list``
is empty.

Cost
----

The coverage run of the 25 link entries of an earlier release took 1,569 s of
wall time, two entries at a time, on a machine shared with other jobs (load
average 7 to 13 on 8 cores). Its two line coverage builds took 433 s and
442 s. The cost of line coverage was measured on an earlier RTL, in a run of
the same 25 entries that took 3,110 s at a load average of 14 to 17. That run
made two line coverage builds, the default top in 582 s and its
REORDER_DEPTH 32 variant in 620 s, and seven builds with cover points only,
which took 202 s to 409 s each. To compare, the entries link,
link_reorder_overflow and link_regs were run again without coverage in the
same way and at the same load. There the two builds took 467 s and 463 s, the
eleven tests of link took 112 s against 192 s with coverage, and the five of
link_regs about 115 s against 267 s. Line coverage therefore costs about a
quarter more build time and 1.7 to 2.3 times the run time of a test. In that
run the default-build link tests ran for about 1,470 s in total with
coverage. At about twice the run time, ``make test COVERAGE=1`` should
therefore take roughly 740 s more test time than ``make test``, spread over
its parallel jobs, and about 2 minutes more for the default build. After
``make test COVERAGE=1``, ``make coverage`` takes a few seconds.

Formal
======

``make formal`` runs every SymbiYosys proof under ``formal/`` and then the
same properties as concurrent SVA in Verilator (``dv/formal_sva``). A proof
that ends with a counterexample and is listed in
``formal/known_failures.list`` is reported without failing the run. A proof
error, an undecided result or a time-out always fails it.
``formal/known_failures.list`` is empty, so every proof and every Verilator
run must pass.

The times in parentheses are wall times of single runs. Most come from a
``make formal`` run on a machine shared with other jobs (load average 17 to
23 on 8 cores), made before this release's changes to the lane FIFO and to
the reorder engine's NAK output. The times of async_fifo.reset_deep and
async_fifo.meta come from runs alone with sby on this release's RTL, and
those of the arrival tasks from the run described below the table.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Proof
     - Size and properties
     - Mode and depth
     - Result
   * - async_fifo.traffic
     - Lane FIFO at DEPTH 4 with both clocks free. Every word popped was
       pushed, in order, none invented or repeated, no write into a full
       FIFO, and a pending word offered within three read clocks
     - bmc, 40
     - pass (14 s)
   * - async_fifo.flush
     - As traffic, with flushes on either side at any time. Across a clear
       words may be dropped but are never repeated or reordered
     - bmc, 44
     - pass (31 s)
   * - async_fifo.reset
     - As flush, with resets of either side at any time, each held across
       two edges of either clock as the interface specification requires.
       A write reset counts as a clear from its start
     - bmc, 44
     - pass (13 s)
   * - async_fifo.reset_deep
     - As reset
     - bmc, 52
     - pass (37 s). At 64 steps it did not finish in 900 s. Without the
       reset width rule it fails at step 52 (read_clear_drops_a), with
       resets that the specification does not allow
   * - async_fifo.meta
     - As reset, with every ``cll_sync`` replaced by a formal model in which
       a bit whose input changed in the solver step before a clock edge can
       resolve to its old value there and arrive an edge late. Outside its
       hold, neither half sees the other pointer torn (a mix of its values
       before and after one change) or moving back
     - bmc, 52
     - pass (55 s). A copy of the lane FIFO whose Gray pointers are reset
       together with the clear request fails it at step 44
       (pointer_forward_r_a, the read side sees the write pointer drop to
       zero before the request), so the depth of 52 covers that case
   * - credit_mgr.main
     - Two credit managers facing each other at NUM_VC 2 and RX_VC_SLOTS 32,
       with lost and delayed credit fields and a core reset of either side.
       The receive buffer never holds more than was advertised, the credit
       the sender holds never exceeds the space left in the receiver's buffer
       (``credit_within_space_a``), and nothing is offered after a restart
       before that channel's first field
     - k-induction, 8
     - proved (16 s)
   * - credit_mgr.main_512
     - As main at RX_VC_SLOTS 512, where the window is half the 1024-slot
       count space
     - k-induction, 8
     - proved (45 s)
   * - credit_mgr.fresh_field
     - As main, with a credit field meeting the partner_fresh pulse, which
       must be dropped
     - bmc, 16
     - pass (403 s, see below)
   * - rx_reorder.order
     - Reorder engine at REORDER_DEPTH 32 and MAX_LANES 8 under good, bad,
       duplicate and out-of-window flits, retrains, partner restarts, any
       renak_interval in any cycle, a width that changes at a resume and an
       outgoing flit (``flit_sent_i``) in any cycle. Released numbers
       consecutive, each released at most once per pass of the sequence
       space and carrying the payload it came with, every number from the
       release port up to E received, and the ack moving within three cycles
     - bmc, 12
     - pass (286 s)
   * - rx_reorder.nak
     - As order. NAKs only for numbers not yet received, a go-back-N NAK
       always for E, a missing E NAKed at once, and NAKed again within the
       re-NAK bound after a NAK for it was taken
     - bmc, 10
     - pass (281 s)
   * - rx_reorder.renak
     - As nak at renak_interval 1 and x8, where a re-NAK comes soonest, with
       ``renak_progress_a`` alone
     - bmc, 17
     - pass (74 s)
   * - rx_reorder.unit
     - As order, with the engine's own assertions in the RTL (such as
       ``store_twice_a``, ``due_and_naked_a`` and the copy queue's
       ``used_in_range_a``) in place of the wrapper's
     - bmc, 8
     - pass (182 s)
   * - rx_reorder.arrive
     - As order, with a partner restart in any cycle. A due head NAK or a ripe
       copy is withheld when a good data flit with its number ends in the
       cycle, and the write stage then fills that entry
       (``head_arrival_fills_a``, ``copy_arrival_fills_a``,
       ``fill_arrives_a``). A match on the fill would withhold exactly the
       same NAKs (``head_rules_agree_a``, ``copy_rules_agree_a``)
     - bmc, 13
     - pass (80 s, see below)
   * - rx_reorder.arrive_x4
     - As arrive at MAX_LANES 4, where a flit takes two beats, with gaps
       allowed between them, and is classified a beat before it commits
     - bmc, 12
     - pass (40 s, see below)
   * - rx_reorder.arrive_cover
     - As arrive. A due head NAK's flit arrives alone, above E, with a
       renewal, at a resume, with a go-back-N NAK pending and after a partner
       restart, and a ripe copy's flit arrives
     - cover, 13
     - reached (9 s, see below)
   * - tx_seq
     - Sequencer at REPLAY_DEPTH 32 and MAX_LANES 8 with retrains, a width
       that changes at a resume and renak_interval 0 to 63. The window never
       exceeds REPLAY_DEPTH, an entry leaves the window only after an ack
       that covers it, every copy of a flit carries what the packer gave for
       it, new flits take consecutive numbers, a selective NAK that the resend
       filter keeps is replayed within four flit slots, and nothing leaves
       while the link is inactive
     - bmc, 14
     - pass (261 s)
   * - mutant_m10.prove
     - De-striper against mutant m10, outputs equal (see `Proofs of the
       unkilled rows`_)
     - PDR, unbounded
     - proved (4 s)
   * - mutant_m10.cover
     - The two copies part after a flush and a beat leaves later
     - cover, 12
     - reached (4 s)
   * - mutant_m32.original
     - Transmit lane adapter at MAX_LANES 4, both clocks free. The torn flag
       is never set while every lane FIFO takes words, assuming the lane
       FIFO's own assertions and no full lane FIFO outside a clear. The lane
       FIFO's peer reset synchronizers are tied to the resets behind them by
       counts of clock edges since each reset was released
     - k-induction, 24
     - proved (12 s)
   * - mutant_m32.miter
     - The adapter against mutant m32, outputs equal, given the result of
       the original task
     - k-induction, 4
     - proved (61 s)
   * - mutant_m16.prove
     - Sequencer at REPLAY_DEPTH 32 and MAX_LANES 4 against mutant m16,
       outputs equal (see `Proofs of the unkilled rows`_)
     - k-induction, 2
     - proved (51 s)
   * - mutant_m16.prove_lanes2
     - As prove at MAX_LANES 2
     - k-induction, 2
     - proved (89 s)
   * - mutant_m16.prove_lanes8
     - As prove at MAX_LANES 8
     - k-induction, 2
     - proved (33 s)
   * - mutant_m16.cover
     - The two copies' abort flags part at a partner restart and a beat
       leaves after that
     - cover, 12
     - reached (26 s)

Proof times depend heavily on the load of the machine. credit_mgr.fresh_field
needs about 206 s of CPU time, and its solver time grows by about a minute
with each step from step 12 on. Under load the reorder engine's order and NAK
proofs have taken up to 430 s and 370 s of wall time, so every proof has a
limit of 900 s, and the other stages of ``make ci`` run at a lower priority
than the proofs. The engine's assertion-only counters (the cycles since each
entry's last NAK in ``cll_rx_reorder_nak.sv`` and the flits since each first
NAK in ``cll_rx_reorder_copy.sv``) are in the cone of the unit task only,
because the other tasks remove the engine's assertions and with them the
counters.

The times of the three arrival tasks come from a run of the reorder proofs
alone (``FORMAL_ONLY=rx_reorder make formal``) on this release's RTL at a
load average of about 16, in which order, nak, renak and unit took 104 s,
98 s, 44 s and 68 s. The arrival tasks add 129 s of proof time, about a
minute of ``make formal`` at two proofs at a time. The two agreement checks
and the covers sit in ``cll_rx_reorder_nak_agree.sv``, which is bound into
the NAK tracker for these tasks and for the Verilator reorder runs. A copy is ripe only on the
ninth outgoing flit after its first NAK, so its own flit can arrive at step
12 at x8 and at step 13 at x4 at the earliest. The arrive task reaches that
case in its last step only, and arrive_x4 checks the head case alone. On
copies of the NAK tracker, one that never matches a copy's arrival failed
arrive at step 12 (``copy_rules_agree_a``), and one that never matches the
head's failed arrive_x4 at step 5 (``head_rules_agree_a``).

The bounded proofs hold only up to their depth, counted in core cycles from
reset. The rx_reorder and tx_seq depths are where the run time became too
long, as noted in their ``.sby`` files. The wrappers in ``formal/`` check
their properties on the unit's ports and watch one sequence number that the
solver is free to choose (the Verilator runs pick it at random, and
the reorder run picks a new one at every partner restart).

Verilator runs
--------------

The Verilator runs of the reorder engine last 2,000,000 cycles each, at x1
with renak_interval 4 (rx_reorder), at x8 with renak_interval 1
(rx_reorder_x8) and with a width drawn at every resume and renak_interval 4
(rx_reorder_widths). Their sender answers a NAK only once the NAK has been
taken, after a round trip of 8 to 40 cycles, and loses one answer in four,
so the re-NAK has work to do. An outgoing flit leaves in one cycle in three.
The watched number is picked again among 0 to 63 at every partner restart,
because a run reaches only a few hundred numbers between restarts. The
sequencer run lasts 1,000,000 cycles with a width drawn at every resume. A
failing assertion of the unit does not stop a run, so the property counts
still come out, but it fails the run.

In one set of the three reorder runs on an earlier RTL the wrapper
properties were exercised as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 36 14 14 14

   * - Property
     - Counted when
     - rx_reorder
     - rx_reorder_x8
     - rx_reorder_widths
   * - released_once_a
     - the watched number is released
     - 1,114
     - 1,075
     - 1,109
   * - held_until_released_a
     - the watched number lies between the release port and E
     - 9,235 cycles
     - 6,724 cycles
     - 8,002 cycles
   * - nak_first_a
     - E is owed its first NAK
     - 32 cycles
     - 63 cycles
     - 49 cycles
   * - renak_progress_a
     - a NAK for E was taken more than 4Q cycles ago
     - 45 cycles
     - 327 cycles
     - 117 cycles
   * - nak_ahead_bound_a
     - another number's NAK is taken after E is due
     - 8
     - 71
     - 27

In the sequencer run freed_by_covering_ack_a counted 450 numbers leaving
the window and nak_replay_bound_a 34 replays that left after at least one
flit slot of waiting.

The engine's own assertions are on in these runs. Its four timing checks
(``renak_early_a``, ``renak_late_a``, ``gbn_lapse_early_a`` and
``gbn_lapse_late_a``) hold a re-NAK from the counter and the lapse of a
go-back-N record to the interval of the trained width. A number made due by
a resume is a first NAK again, not a counter re-NAK, and the checks leave
out each number until its next NAK after a change of renak_interval or
width, the cycle of the change included.

Sign-off properties
-------------------

The four rules that the requirements ask the formal runs to cover map onto
the properties as follows.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Rule
     - Proof
     - Properties
   * - In-order, exactly-once release
     - rx_reorder.order
     - ``released_in_order_a`` (numbers consecutive from zero after reset or
       a restart), ``released_once_a`` (no number released twice before the
       ack is half the sequence space past it), ``held_until_released_a``
       (every number from the release port up to E has been received and is
       still waiting, so none is skipped), ``released_was_accepted_a`` and
       ``released_payload_a`` (each release carries the payload of a flit
       received with that number)
   * - No replay entry freed without a covering ack
     - tx_seq
     - ``freed_by_covering_ack_a``: when a number leaves the window, an ack
       from that number up to the last number sent, or a resume point past
       it, has been received since the number was last taken. A partner
       restart, which discards the window, is excluded
   * - Credits never exceeded
     - credit_mgr.main, main_512
     - ``credit_within_space_a``, proved without a depth bound
   * - Progress after a loss
     - rx_reorder.nak, rx_reorder.renak, rx_reorder.order, tx_seq
     - ``nak_first_a``, ``renak_progress_a``, ``nak_ahead_bound_a``,
       ``release_progress_a`` and ``nak_replay_bound_a``, with the bounds
       given below

The wrapper gives the engine an outgoing flit (``flit_sent_i``) in any cycle
the solver picks, and that flit takes the NAK on offer, as the control fill
does. The receiver knows that E is missing once a flit ahead of it is stored.
``nak_first_a`` checks that a NAK for E is then on ``nak_o`` in the first
or second cycle after that flit's beat, unless a NAK for E was already taken.
The NAK tracker loads a new mark straight into its head register, and when a
re-NAK tick meets the mark the priority tree takes one more cycle. E is the
lowest missing number, so no other due number can go ahead of it (the
interface specification, Receiver and reorder buffer). Two things can still
delay it (the interface specification, NAK order and copy): a ripe copy of
another number's first NAK, which waits on ``nak_o`` until an outgoing flit
takes it, and the cycle after every NAK taken, in which nothing is offered.
The wait therefore does not count cycles in which ``nak_o`` offers another
number or which follow a NAK taken.

``renak_progress_a`` covers a lost NAK. Once a NAK for E has been taken, E
is due again 4Q + 1 to 5Q cycles later, with Q = ceil(I / 4) and I the
register value plus three flit times of the width (5, 9, 18 or 35 cycles at
x8, x4, x2 and x1), and it reaches ``nak_o`` two cycles after the tick that
made it due (the interface specification, Re-NAK and replay timer). Counted
from the cycle after the NAK taken, E is offered again by 5Q + 1 cycles. Up
to 5Q every cycle counts, because other due numbers are NAKed before E is
due again, and from 5Q on the cycles of another number's NAK and after a NAK
taken do not count, as for the first NAK. ``nak_ahead_bound_a`` keeps those
exceptions from hiding a stuck output: once E is due, at most nine NAKs of
other numbers may be taken before E is offered, the eight of a full copy
queue and one head NAK that was already on offer. The properties apply while
renak_interval and the width stay as they were when the NAK was taken, for
renak_interval from 1 to 1,023. A NAK taken for E includes its copy and a
go-back-N NAK that names E. The nak task reaches no re-NAK within its depth,
so ``renak_progress_a`` is proved only by the renak task, at renak_interval
1 and x8 (I = 6 and Q = 2), where E is due again 9 to 10 cycles after its
NAK. The Verilator runs check it at x1, x8 and changing widths.

On the sending side, ``nak_replay_bound_a`` checks that a selective NAK for
an unacknowledged flit that enters the NAK FIFO has that flit's replay at the
beat output by the end of the fourth flit slot with lane room that follows,
plus two cycles. The FIFO holds four NAKs and sends its head first at every
flit slot (the interface specification, NAK and replay), so at most three
are ahead of it, and the flit leaves through stages A and B two cycles after
its slot. At MAX_LANES 8 with lane room in every cycle this is 6 cycles from
the feedback that carried the NAK. The wrapper counts the FIFO itself from
the same rules. The bound is not required when the link leaves active, at a
resume or partner restart, or when an ack covers the flit first, because the
FIFO entry is then dropped. Nor is it required for a NAK that the resend
filter drops, that is, one whose number was resent in the W issue slots
before the NAK's cycle, with W 12, 14, 16 or 20 at x1, x2, x4 and x8 (the
interface specification, Resend filter). The wrapper learns that a flit was
a resend from ``events_o.replay_flit``, a cycle after the flit's beat and
three cycles after its issue, so it checks a watched NAK against the resends
three cycles after the NAK came. Its FIFO count ignores the filter, which can
only overstate the FIFO, so a NAK it counts as taken may be one the FIFO
dropped as full, and the bound is then not checked. Without the filter rule
the property failed 39 times in the Verilator run. No property
checks that the filter drops a NAK it should drop, or the replay count and
its interval. The sequencer's own filter checks (``filtered_nak_resent_a``,
``resent_nak_dropped_a``, ``unfiltered_nak_pushed_a`` and
``unfiltered_nak_last_a``) sit in one block with bookkeeping of 1,024
entries, and two of them use ``|=>``, which read_slang does not take, so the
tx_seq and mutant_m16 proofs define SYNTHESIS to leave that block out. They
run in simulation only.

Deliberately broken copies
--------------------------

Each new property was run once against a copy of the RTL with one line
changed, in the build folder. These are deliberate test bugs and never part
of the product. The formal runs of these copies kept only the property under
test and turned the other assertions off, because bmc stops at the first
failing assertion.

.. list-table::
   :header-rows: 1
   :widths: 22 36 42

   * - Property
     - Change to the copy
     - Result
   * - released_once_a
     - ``cll_rx_reorder.sv``: a flit one behind E is classified like E
       (``ahead == '0 || ahead == '1``), so a duplicate of the last number
       passes again
     - formal (order task): fails at step 3 (50 s). Verilator: not
       caught, because the watched number was never the duplicated one
   * - held_until_released_a
     - ``cll_rx_reorder.sv``: E moves one number too far when a run of
       stored flits is joined (``expected_q + SEQ_W'(2) + ...``)
     - formal (order task): fails at step 3 (87 s). Verilator: not
       caught, for the same reason
   * - nak_first_a
     - ``cll_rx_reorder.sv``: a stored flit ahead of E marks nothing for a
       NAK (``mark_valid = 1'b0``)
     - formal (nak task): fails at step 4 (14 s, and 340 s under load once
       the copy queue and the free outgoing flit were in the RTL).
       Verilator: 832 failures
   * - renak_progress_a
     - ``cll_rx_reorder_nak.sv``: a NAKed entry becomes due at the sixth
       tick instead of the fifth (``AGE_LAST = AGE_W'(5)``)
     - formal (renak task at depth 16): fails at step 15 (under 20 s).
       Verilator: not run
   * - renak_progress_a
     - ``cll_rx_reorder_nak.sv``: the fifth tick clears the entry's NAK
       state without making it due (``due_d[i] = 1'b0``)
     - formal (renak task at depth 16): fails at step 15 (under 20 s).
       Verilator: not run
   * - freed_by_covering_ack_a
     - ``cll_tx_seq.sv``: a moving ack frees one entry more than it covers
       (``acked_d = fb_i.ack + SEQ_W'(1)``)
     - formal: fails at step 8 (48 s). Verilator: 54 failures
   * - nak_replay_bound_a
     - ``cll_tx_seq.sv``: the NAK FIFO head is live only with two or more
       entries, so a lone NAK is popped without a replay
     - formal: fails at step 13 (46 s). Verilator: 174 failures

The Verilator runs of the broken copies used the arguments of
``dv/formal_sva/runs.list`` with ``+verilator+error+limit`` raised, so that
the unit's own assertions, which also fired on three of the copies, did not
stop the run first. The copies were made from the RTL of earlier releases,
each from the RTL on which its property was added, and none has been
repeated on this release's RTL. A copy of the sequencer wrapper without its
resend filter rule failed ``nak_replay_bound_a`` 39 times in the Verilator
run, as noted above.

Depth of the reorder proof
--------------------------

As one bmc run of every assertion the reorder engine did not reach depth 10
within 420 s. The solver time of each step grows with every assertion in the
cone, so the proof is split into tasks, and each keeps only its own
assertions (``chformal -remove`` in the ``.sby`` file).
The order task reaches depth 12 and the nak task depth 10. Each step took
two to three times as long as the one before, and the last step took 68 s
(order) and 74 s (nak) in a trial run with other jobs on the machine, so we
stopped there. The unit task keeps the engine's own assertions at depth 8.

A re-NAK comes no earlier than I + 1 cycles after its NAK, and I is at
least 6 (renak_interval 1 at x8), so the re-NAK property needs 15 steps before
a re-NAK one tick late shows, and the nak task at depth 10 reaches no re-NAK
at all. The renak task therefore holds renak_interval at 1 and the width at x8
and keeps ``renak_progress_a`` alone. With that one assertion its steps stay
short up to step 14 and then double (15 s, 33 s), so depth 17 took 70 s in a
trial without retrains and 74 s in the run above. The broken copies fail at
step 15, so depth 17 leaves one step past the first that shows a late re-NAK.
A trial at depth 22 with flits numbered near E took 91 s for step 18 alone and
was stopped. The engine's own timing checks (``renak_early_a``,
``renak_late_a``, ``gbn_lapse_early_a``, ``gbn_lapse_late_a``, and the copy
queue's ``copy_spacing_a``, which needs nine outgoing flits after a first NAK)
lie beyond the unit task's depth of 8, so they run in simulation only.

We tried two other ways at depth 8 first. A 2-bit payload in place of the
16-bit one took as long (193 s against 156 s, both with other jobs on the
machine), so the payload is not what makes the proof hard. The smtbmc engine
with yices was slower than abc bmc3 from step 6 on. REORDER_DEPTH 16 or 8 is
not possible, because the engine's own parameter check (``depth_range_a``)
asks for 32 to 256. We did not try k-induction on the reorder engine. Its
state includes the reorder RAM, the NAK state and a 3-bit age per entry and
the copy queue, and we have not written the helper invariants that an
inductive proof would need.

Notes on the credit and reorder proofs
--------------------------------------

The credit properties are proved without a depth bound, so they hold in
every reachable state, across any number of wraps of the 1024-slot counters.
``credit_within_space_a`` adds the credit the sender holds to the slots on the
wire and in the receiver's buffer without wrapping, so a limit or sent count
mishandled at the wrap shows up as an offer past the buffer. Dropped credit
fields stand for fields in corrupted flits, which the receiver discards. The
Verilator runs (credit_mgr and credit_mgr_512) also fail unless the sent count
wraps with slots outstanding, a field is dropped and each side restarts at
least once. Two deliberately broken copies of the credit manager, one adding a
credit unit to each received limit and one keeping the old limit across a
partner restart, each failed ``credit_within_space_a`` in the Verilator run.
``field_monotonic_a`` lets a field lead the previous one by up to
RX_VC_SLOTS, because at RX_VC_SLOTS 512 a field can lead by exactly 512 slots
once the sender has used all its credit and the receiver has then freed its
whole buffer.

The reorder engine does not react to a flush, because the decode section
finishes any flit it has started to emit. Its assertion
``passed_flit_whole_a`` checks that every beat of a passed flit reaches the
unpacker and that no other flit starts before its last beat. The sequencer
writes every beat of a new flit into the replay RAM even when a flush catches
it, so its entry is whole for the go-back-N after resume.

Mutation testing
================

``dv/mutants/mutants.tsv`` holds 52 one-line RTL faults. These are deliberate
test bugs, applied only to a copy of ``rtl/`` and never part of the product.
Each row gives the unit, whether the line is control or data logic, the file
and line, the old and the new text, and the test from ``dv/tests.list`` that
must catch it. 29 of the rows are in control logic and 23 in data logic.

.. list-table::
   :header-rows: 1
   :widths: 18 30 10 10 32

   * - Unit
     - Rows
     - Control
     - Data
     - Test
   * - tx_packer
     - m01, m02, m03, m31
     - 2
     - 2
     - packer
   * - credit_mgr
     - m04, m05
     - 1
     - 1
     - packer
   * - lane_adapter
     - m06, m07, m08, m32, m46
     - 2
     - 3
     - training
   * - rx_aligner
     - m09, m10, m43, m44, m45
     - 3
     - 2
     - aligner
   * - ltssm
     - m11, m12, m13, m33, m34
     - 2
     - 3
     - training
   * - tx_seq
     - m14, m15, m16, m35, m50, m51
     - 3
     - 3
     - tx_seq
   * - rx_reorder
     - m17, m18, m36, m47, m49, m52, m53, m54
     - 6
     - 2
     - reorder, reorder_review_arrival (m47), reorder_review_head (m49),
       reorder_review_head_l8 (m53), reorder_review_arrival_l8 (m54)
   * - rx_unpacker
     - m20, m21, m22, m37
     - 2
     - 2
     - unpacker
   * - regs
     - m23, m24
     - 1
     - 1
     - regs
   * - fec_dec
     - m25, m26, m27, m38
     - 2
     - 2
     - fec_unit
   * - crc64_gen
     - m28
     - 1
     - 0
     - fec_unit
   * - fec_enc
     - m29, m39
     - 1
     - 1
     - fec_unit
   * - crc64_chk
     - m30, m40
     - 1
     - 1
     - fec_unit
   * - tx_ctrl_fill
     - m41, m42
     - 2
     - 0
     - link_regs_renak
   * - total
     - 52
     - 29
     - 23
     -

Row m19 (rx_reorder, data, ``aged_d[i] = 1'b1;`` in
``cll_rx_reorder_nak.sv``) has left the table, because its line was removed
when the quarter-interval age count replaced the aged bit. The table keeps no
placeholder for it, so a draw numbers a new row after the highest id in the
table (m55 next), not after the row count, and no id is used twice.

The split of link training into ``cll_ltssm``, ``cll_ltssm_phy_reset``,
``cll_ltssm_select`` and ``cll_ltssm_causes`` moved no row to another file.
m11, m13 and m34 stay in ``cll_ltssm.sv`` at lines 417, 488 and 376, and m12
and m33 sit in ``cll_ltssm_lane_map.sv`` and ``cll_ltssm_ts_crc.sv``, which the
split left alone. The text of m34 (``flush_d = 1'b1;``) appears three times in
the new file, and the row still takes the one in the lock step's timeout
branch at x1, where it was drawn. On this version every row finds its old
text with the script's locate rule (``bash scripts/mutants.sh apply DIR ID``
for each row). Twelve rows are found at other lines than the table records
(m07, m09, m10, m14, m15, m16, m17, m18, m30, m35, m36 and m40), which the
script reports when it judges them.

Drawing rows
------------

``scripts/mutants.sh draw UNIT COUNT SEED TEST FILES...`` lists the candidate
lines of the unit's files with ``scripts/mutant_ops.py`` and draws among them
with shuf, which takes its random bytes from the seed and the unit name
repeated. A line is control logic when it holds an if condition or its text
contains valid, ready, state, count, ptr, seq, credit, first, last, ack, nak,
full, empty or lock, and data logic otherwise. Each fault comes from the first
operator of the script's fixed list that applies to the line. The draw skips
every line that reads as the old text of a row in the same file, because a
row is found by its text once edits have moved it, so no line is drawn twice.

The first 30 rows were drawn unit by unit as each unit landed, half from
control lines where the count allowed. Units with an odd share got the extra
row in control, which left 20 control and 10 data rows. The seeds of that draw
are not recorded. Rows m31 to m40 come from a second draw with seed 2 and
``MUTANT_KIND=data``, which takes data lines only. It drew one row for each
unit that had one control row more than data rows. The CRC-64 generator has
no line that the script calls data, so its row was drawn from link training,
the unit with the most data lines, and the crc64_gen command below adds no
row. The table was committed before any of these rows ran. The second draw was:

.. code-block:: sh

   export MUTANT_KIND=data
   d() { bash scripts/mutants.sh draw "$@"; }
   d tx_packer 1 2 packer rtl/cll_tx_packer.sv rtl/cll_tx_pack_lane.sv
   d lane_adapter 1 2 training rtl/cll_lane_adapter_tx.sv \
     rtl/cll_lane_adapter_rx.sv rtl/cll_async_fifo.sv
   d ltssm 2 2 training rtl/cll_ltssm.sv rtl/cll_ltssm_lane_map.sv \
     rtl/cll_ltssm_ts_gen.sv rtl/cll_ltssm_ts_crc.sv
   d tx_seq 1 2 tx_seq rtl/cll_tx_seq.sv
   d rx_reorder 1 2 reorder rtl/cll_rx_reorder.sv \
     rtl/cll_rx_reorder_first.sv rtl/cll_rx_reorder_nak.sv
   d rx_unpacker 1 2 unpacker rtl/cll_rx_unpacker.sv rtl/cll_rx_unpack_vc.sv
   d fec_dec 1 2 fec_unit rtl/cll_fec_dec.sv rtl/cll_fec_syndrome.sv \
     rtl/cll_fec_solver.sv rtl/cll_fec_chien.sv rtl/cll_fec_forney.sv \
     rtl/cll_fec_err_beat.sv
   d crc64_gen 1 2 fec_unit rtl/cll_crc64_gen.sv
   d fec_enc 1 2 fec_unit rtl/cll_fec_enc.sv
   d crc64_chk 1 2 fec_unit rtl/cll_crc64_chk.sv rtl/cll_rx_decode.sv

Rows m41 to m46 come from a third draw with seed 3, for the modules that had
no row or rows of one kind only. The control fill (cll_tx_ctrl_fill) and the
aligner's deskew buffer (cll_rx_deskew) had none, the de-striper had only
the data row m10 and the lane FIFO only the control row m07, so each of
these two got one row of the other kind. The decode section (cll_rx_decode)
already had m30 and m40 and got none. The script calls every candidate line
of the control fill a control line, the CRC and parity lines as well,
because the word feedback contains ack, so both of its rows are control
rows. The control fill is in no unit bench, and its rows name
link_regs_renak, a one-case entry of the default build, whose re-NAK phase
matches the NAKs on the wire against the receiver's re-NAK counter. The
harness build is nearly all of the time of every default-build link entry,
so none is cheaper. The third draw was committed before any of its rows ran:

.. code-block:: sh

   d() { bash scripts/mutants.sh draw "$@"; }
   MUTANT_KIND=control d tx_ctrl_fill 2 3 link_regs_renak \
     rtl/cll_tx_ctrl_fill.sv
   d rx_aligner 2 3 aligner rtl/cll_rx_deskew.sv
   MUTANT_KIND=control d rx_aligner 1 3 aligner rtl/cll_lane_destripe.sv
   MUTANT_KIND=data d lane_adapter 1 3 training rtl/cll_async_fifo.sv

Rows m47 to m51 come from a fourth draw with seed 20261221, for three pieces
of the loss recovery RTL that had no rows: the NAK copy queue
(``cll_rx_reorder_copy.sv`` lines 54 to 156, leaving out the per-entry
spacing record below them, which only feeds assertions), the NAK tracker's
lines that withhold a head or a copy whose flit arrives and drop a copy that
a renewal replaces (``cll_rx_reorder_nak.sv`` lines 142 to 163), and the
sequencer's resend
filter and replay count age (``cll_tx_seq.sv`` lines 187 to 199, 206, 213 to
232, 287, 466 to 469, 492, 493 and 495 to 502). The draw takes whole files
and has no line range. Each file was therefore drawn on a copy of the table
with COUNT twice its number of candidates, so that shuf put every candidate
of each kind in a random order, and we kept the first control and the first
data line of that order that fall in the piece (for the NAK tracker the first
line, since all its candidates there are control lines). The kept rows were
numbered from m47 and each got the cheapest bench entry that should catch it
before the table was committed. The draws were:

.. code-block:: sh

   d() { bash scripts/mutants.sh draw "$@"; }
   d rx_reorder 54 20261221 reorder rtl/cll_rx_reorder_copy.sv
   d rx_reorder 168 20261221 reorder rtl/cll_rx_reorder_nak.sv
   d tx_seq 220 20261221 tx_seq rtl/cll_tx_seq.sv

In the copy queue the first control and data lines of the order (99 and 112)
both fell in the piece. In the NAK tracker line 163 came third, after lines
117 and 298. In the sequencer line 230 was the 13th control line of the order
and line 196 the 18th data line.

Rows m53 and m54 were not drawn. They were added by hand when the NAK tracker
began to recognise an arriving flit by comparing the seq of a good data flit
that ends in the cycle with the head's and the ripe copy's number
(``cll_rx_reorder_nak.sv`` lines 165 and 166, ``head_arrives`` and
``copy_arrives``). Each takes the fault that ``scripts/mutant_ops.py fault``
gives its line (``==`` to ``!=``) and names the MAX_LANES 8 entry of its
review case, because there a flit is classified and committed in one cycle
and the compare is the only thing that withholds the NAK. Both rows are
control rows and were committed before they ran.

Four rows have since moved with the job of their line. The NAK tracker now
compares the seq on the beat and the seq held from the flit's first beat
separately, so m53 and m54 sit on the compare of the beat's seq
(``head_beat_match`` and ``copy_beat_match``), which is the one in use at
MAX_LANES 8, with the same ``==`` to ``!=`` fault. m01 moved with the round
robin into ``cll_tx_pack_grant.sv``, and m30 and m40 with the decode
section's output and order check into ``cll_rx_decode_core.sv``, each with
its old and new text unchanged. m01, m30 and m40 were killed by their tests
on the moved lines (``scripts/mutants.sh``, and the fec bench on a copy of
``rtl/`` with the fault applied by the script). The table's own run in
``make mutants`` judges all four.

Judging rows
------------

``make mutants`` first runs every test named in the table on a copy of the
unchanged RTL, then applies each row to its own copy and runs the row's test
against it, MUTANT_JOBS (default 4) at a time in both steps. A mutant whose
test fails is killed. A row is a survivor when its test passes, times out
after 1,800 seconds (MUTANT_TIMEOUT), is missing from ``dv/tests.list``, or fails or times out on
the unchanged RTL, and when a job ends without writing its verdict. A row
whose line no longer reads as its old text, or which does not build, is
reported as such. When edits have moved a row's text, the row is found by
its rank among the lines of the file that read the same, as long as the file
holds as many of them as when the row was drawn (taken from git), and
otherwise at the nearest such line. ``scripts/mutants.sh run DIR ID...`` judges only the
named rows. ``dv/mutants/waived.list`` takes at most two waivers, each with a
reason. Note that the unit tests read their benches from the working tree,
so a bench must not be edited while rows are judged.

A row that no legal stimulus kills is proved equivalent instead. ``bash
scripts/mutants.sh apply DIR ID`` makes the same mutated copy of ``rtl/`` in
``DIR/rtl`` that judging uses, and a proof in ``formal/mutant_ID`` compares
the unit against that copy. ``make formal`` builds the copy for every such
folder, renames the mutated module to ``MODULE_ID`` so that both copies can be
read together, and runs the proof with the others. A waiver names the proof
that backs it.

Results
-------

``make mutants`` judges every row of the table against its test. In the
``make ci`` run of this release (see `CI and sign-off targets`_) it killed
49 of the 52 rows and counted m10, m16 and m32 as proved equivalent (see
`Proofs of the unkilled rows`_). No row is waived and
``dv/mutants/survivors.list`` is empty.

Survivors of earlier draws got new checks written from the specification.
The packer bench case arbitration_order was added for m01, startup_fresh for
m03, the training configure timeout for m11, tx_seq flit_events for m15 and
reorder nak_order_top_entry for m17, and these:

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Row
     - Fault
     - New check
   * - m31
     - The head of the packer's flit buffer ring steps back instead of
       forward
     - With the default two flit buffers a channel the one-bit pointer
       reaches the same buffer either way, so the fault is equivalent there.
       The architecture allows two or more buffers, so the packer bench
       also runs at BUFFERS 4, where the ring order breaks and 37 of its
       checks fail on the mutant
   * - m33
     - The training word check is built with OR where XOR belongs
     - Both ends share the wrong code, so training still succeeds. The
       training bench checks every training word on the wire against its
       own CRC-32 of bytes 0 to 27, as the interface specification defines
       the check (`Training word`), and every word fails it on the mutant
   * - m34
     - No flush when lock fails at x1 and training goes to down
     - The lane FIFOs are not emptied, so the training words queued in them
       still go out after down is entered. The training bench lets an end
       that hears nothing fail lock at every width and checks that down sends
       no more lane words than retrain, because neither sends anything. At x4
       an end sends 12 lane words in the 32 lane cycles after each retrain
       and after down, and 20 after down on the mutant

The rows m47 to m51 of the fourth draw were killed by the tests below, m48
and m50 only once the bench cases copy_of_cleared_nak and count_after_clear
were added for them (see `Unit testbenches`_). m50 keeps the count flag
closed for the cycle after the ack moves or a resume, so a resend of the
oldest flit in that cycle does not count. Section Re-NAK and replay timer
counts the first resend after the ack moves, and after a resume that starts
no go-back-N pass (no resend counts during the pass of a resume). The times
include the build of the mutated copy.

.. list-table::
   :header-rows: 1
   :widths: 7 22 7 30 18 16

   * - Row
     - File and line
     - Kind
     - Change
     - Test
     - Result
   * - m47
     - cll_rx_reorder_copy.sv:99
     - control
     - A first NAK is queued only when the queue is full
     - reorder_review_arrival
     - killed, no copy ripe on flit 9 (16 s)
   * - m49
     - cll_rx_reorder_nak.sv:163
     - control
     - The head is taken as sent with every pop, and whenever nothing is
       ahead of it
     - reorder_review_head
     - killed by ``push_with_flit_a`` and the head check (14 s)
   * - m50
     - cll_tx_seq.sv:230
     - control
     - The count flag stays closed for a cycle after the ack moves or a
       resume
     - tx_seq
     - killed by count_after_clear (16 s)
   * - m51
     - cll_tx_seq.sv:196
     - data
     - The resend filter never matches
     - tx_seq
     - killed by ``resent_nak_dropped_a`` (17 s)

The assertions stop a bench at their first failure. m51 is caught by the
sequencer's own assertion in the first filter case, so the bench's filter
checks do not get to judge it.

m48 left the table when the copy queue came to drop every dead entry ahead
of its first live one in one cycle and its line was removed. The same draw on
the new file (`d rx_reorder 60 20261221 reorder rtl/cll_rx_reorder_copy.sv`
on a copy of the table without m47 to m51) put line 97 first among the data
lines of the piece, so line 97 is m52 (``head_live = 1'b1`` to ``1'b0`` at
cll_rx_reorder_copy.sv:97, no copy is ever offered, judged by reorder).

m53 and m54 change the NAK tracker's compares of an arriving flit's number
with the head and with the copy. Both were killed by the review bench's own
checks (``MUTANT_JOBS=1 VERILATOR_JOBS=2 bash scripts/mutants.sh run DIR m53
m54``, 88 s with both baselines), in the same-cycle case and in every phase
of the paced case of their group. On m53 the NAK of the arriving number
leaves in the cycle its flit arrives, and on m54 the copy of 1 leaves in the
cycle flit 1 arrives. The control cases, which move the arrival one cycle,
pass on both mutants.

The rows m41 to m46 of the third draw were killed as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 44 36 12

   * - Row
     - Fault
     - Caught by
     - Build and run
   * - m41
     - The CRC correction for the feedback fields ORs the fields with the
       matrix column instead of masking them, so every flit fails CRC
     - link_regs_renak, link not up after 300,000 core cycles
     - 472 s
   * - m42
     - A pending NAK is popped in every cycle instead of with the last beat
       that carries it, and the queue is popped when it is empty
     - link_regs_renak, ``pop_needs_valid_a`` in cll_rx_reorder_nak
     - 389 s
   * - m43
     - The deskew buffer's read register is marked free whenever the capture
       register is empty, taken or not
     - aligner, ``count_matches_stages_a`` in cll_rx_deskew
     - 20 s
   * - m44
     - The read register is marked full in nearly every cycle, whether or
       not a word was read into it
     - aligner, ``head_held_when_stored_a`` in cll_rx_deskew
     - 17 s
   * - m45
     - The de-striper stores a lane's word from every column but its own.
       At x4 a beat is one column and takes its words straight from the
       input, so only x2 and x1 show it
     - aligner, 24 beat checks at x2 and x1
     - 21 s
   * - m46
     - The read side of a lane FIFO leaves a pending clear set after each
       clear, so the next flush clears again without end
     - training, 29 checks, the link never returns after a retrain
     - 57 s

Each control fill row rebuilds the whole link harness, because the change
sits inside ``cll_link``, and ccache saves little there. m36 and m40 change
bookkeeping that exists only for assertions (inside ``ifndef SYNTHESIS``),
and an assertion of the same module kills each of them. The candidate list
does not skip such lines.

``make mutants`` runs four jobs at a time with two compile jobs for each
bench build. The two link rows are the longest and come last in the table,
so they can end up on the critical path of the stage.

Proofs of the unkilled rows
---------------------------

The three rows that no test kills are m10, m16 and m32. For m32 we first
looked again for a stimulus within the interface specification that tells the
mutant apart. The training bench gained a reset sweep (``reset_sweep`` in
``dv/unit/aligner/train_tb.cpp``). With flits in flight at x4 it applies, to
end A, lane resets of 8, 12 and 20 ns, a retrain request, a core reset alone
and a core and lane reset together, 16 times each. Each start lies a further
250 ps after the first flits following the previous retrain, so it moves
across the flit and across both clocks. After each one the link
must come back, and every flit received at either end must be intact and in
order. A second case disables lane 0 of end A through the control register in
mid-flit and then requests a retrain. The bench has no replay timer, so end B,
which stops receiving flits, is sent into retrain through its register as its
replay limit would do, and the link must come back narrower. The unchanged
RTL passes all of it, and so does the m32 mutant. In every case the
core sees the lane reset within two core cycles and flushes in the third,
while a lane FIFO stays held for the reset, its release through two
synchronizers and the clear handshake, so the torn flag is cleared before it
could matter.

The proofs are SymbiYosys miters of the unit against its mutated copy, with
the same inputs and an assertion that the outputs are equal. Their
environment restates the interface specification, and each rule that another
unit provides is also checked as a concurrent assertion in every link test
(``dv/formal_sva/cll_link_mutant_rules.sv``, bound into ``cll_link`` and the
lane FIFOs by the link harness).

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Row
     - Proof (make formal)
     - Assumptions and where they are checked
   * - m10
     - ``mutant_m10.prove``: de-striper at MAX_LANES 4, outputs equal (beat
       valid always, beat and training flag when valid). Proved by PDR,
       unbounded. ``mutant_m10.cover`` reaches a flush after which the two
       copies' ``in_flit_q`` differ, and a beat after that, so the assumptions
       leave the fault reachable. Without the first assumption below the
       miter fails
     - After reset and after a flush the first column is a first column,
       every flit's first column is marked and no other, and width and lane
       map are set a cycle before a column and held while the stream is open
       (``stream_opens_with_first_a``, ``first_at_flit_start_a``,
       ``rx_maps_held_a``)
   * - m32
     - Transmit lane adapter at MAX_LANES 4 with its four lane FIFOs, both
       clocks free within the ratio below. ``mutant_m32.original`` proves on
       the original alone that its torn flag is never set while every lane
       FIFO takes words (k-induction, length 24). ``mutant_m32.miter`` proves
       equal room, training ready, PHY valid and PHY data where valid, given
       that (k-induction, length 4)
     - Each solver step moves the core clock, the lane clock or both, the
       core clock rises once or twice between two lane rising edges and the
       lane clock at most once between two core rising edges (360 against
       250 MHz at any phase). Each reset starts asserted and is held over at
       least two rising edges of either clock (8 ns). A flit is issued only
       with room (``issue_with_room_a``), its beats follow in order
       (``beat_owed_a``, ``beat_framing_a``), a flush drops the beats still
       owed, training columns, width and lane maps wait for a flush once a
       flit is issued (``train_after_flush_a``, ``maps_after_flush_a``), and
       a lane reset seen by the core flushes in the next cycle
       (``lane_reset_flushes_a``). The original task also assumes the lane
       FIFO's own assertions, checked by the async_fifo proofs to depth 44 and
       in every simulation, and that a transmit lane FIFO is never full
       outside a clear (``never_full_a``), which the room rule should give
       but which is checked only in simulation
   * - m16
     - Sequencer at REPLAY_DEPTH 32 with its replay RAM, at MAX_LANES 4, 2
       and 8 (``mutant_m16.prove``, ``prove_lanes2``, ``prove_lanes8``).
       Equal outputs in every cycle, the beat included, proved by
       k-induction of length 2 with helper assertions that every register
       and replay row but the abort flag is equal in both copies and that
       the flags agree while stage A holds a flit. ``mutant_m16.cover``
       reaches a partner restart after which the flags differ, and a beat
       after that. Without the assumption, a bounded run outside ``make
       formal`` found the outputs apart at step 5, after a resume with
       partner_fresh in the cycle after an issue
     - Resume comes only while active rises without a flush, after active
       has been low for more than a flit's beats (``resume_after_idle_a``
       in the link tests, and an assertion of the same name on the idle
       cycles in the training bench). Active, flush, partner_fresh,
       feedback, configuration and lane room are otherwise free

The m10 and m32 proofs cut the lane words to one free bit per lane (and the
training sync pattern for m32) and start the data registers that have no
reset at zero in both copies, because the units move data without steering on
it. The m16 proof cuts the payload to one free bit per beat in the same way
and keeps the slot map and control word whole. Yosys then drops the replay
RAM bits that are always written zero, which leaves 33 of the 1,024 bits of a
row at MAX_LANES 4. Its data registers without reset start at zero, and the
replay rows start equal in both copies. Its script spells out the steps of
prep without the check pass, which took about 100 s on the full-width rows,
and sby runs check on the reduced model. The m32
proof holds for MAX_LANES 4 only. Its never-full assumption is the weak
point. Proving it needs the read pointer synchronizer and clear handshake
invariants of the lane FIFO, which we did not finish (an attempt with the
budget bookkeeping as helper assertions failed induction). A cover run of
the m32 miter with the same assumptions, outside ``make formal``, reached a
torn flag set in the original at step 36 and one set after the lane reset
request was released at step 39 (5.7 minutes), so the assumptions leave the
fault reachable.

m10, m16 and m32 are listed in ``dv/mutants/proved.list``, and
``dv/mutants/waived.list`` holds no row. ``make mutants`` counts a row on the
proved list only when ``formal/mutant_<id>`` holds its proof, and ``make
formal`` runs that proof, so a failing proof fails CI. The proofs are
SymbiYosys miters, not runs of eqy or mcy, because the mutants are equivalent
only under the specification's rules, which an equivalence check without
assumptions cannot take.

The four m16 tasks take 142 s in all when run one at a time with
``FORMAL_JOBS=1 FORMAL_ONLY=mutant_m16 bash scripts/formal.sh``. A run of the
same miter at REPLAY_DEPTH 128, the default, outside ``make formal`` also
passed by k-induction of length 2, in 232 s next to one other proof, which is
too long to add to ``make formal``.

Equivalence of restructured RTL
===============================

When RTL is only moved between modules, we prove the new tree equivalent to
the old one with ``formal/equiv/run.sh GOLD_TREE GATE_TREE [DEFINE=VALUE
...]``, which reads both with the slang front end, flattens them, pairs
their registers by name and proves the pairs equal by register
correspondence in Yosys (``equiv_simple -seq 2``, then ``equiv_status
-assert``). It fails when a register is left without a partner or sits on a
different clock. It runs by hand, not in CI.

The split of the transmit lane adapter into ``cll_lane_tx_core``,
``cll_lane_tx_phy`` and its lane FIFOs was proved equivalent to the
single-module adapter at MAX_LANES 2, 4 and 8 (12,978, 21,842 and 39,576
register pairs, at most 59 s a run). Three faults applied to copies of the
split were caught at MAX_LANES 4: an inverted ``room_o``, a training fill
threshold compared with ``<=`` and the lane part clocked on the core clock.
The method treats asynchronous resets as multiplexers and compares registers
cycle by cycle, so a difference that shows only in the relative timing of
the two clocks is outside it, and a register that reaches no output (such as
one that feeds only an assertion) is not compared.

Netlist simulation
==================

``make netlist`` simulates the netlist that ``make synth`` writes for the
default build (``1_synth.v`` or ``1_2_yosys.v`` under ``build/synth``, or a
netlist given in ``CLL_NETLIST``) in Icarus Verilog. The standard cells come
from the PDK's own models (the ``*RVT*.v`` files and ``empty.v`` of the
platform's ``verilog/stdcell`` folder, read through ``FLOW_HOME``) and the RAM
macros from our models in ``syn/models``. The testbench
``dv/netlist/cll_link_netlist_tb.sv`` holds two instances of the netlist
facing each other through a channel, and makes two checks in one simulation.
With ``NETLIST_PAIR=0`` it holds one instance with its lanes looped back,
which needs about half the memory. The script fails before compiling when
the machine has less memory available than the compile needs (14 GB for two
instances, 8 GB for one).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Check
     - Stimulus and pass condition
   * - reset_from_x
     - Every flop and RAM starts unknown. Both resets are asserted for 20
       core cycles, the lane reset ends first and the core reset three cycles
       later. The control outputs of every instance (slave TREADY, master
       TVALID, PHY transmit valid and reset request, PREADY, PSLVERR and the
       interrupt) are sampled at every falling core edge and must be known in
       each of the 200 cycles after the reset. The ID register of the first
       instance is read in the first cycle after the reset and must return its
       value without PSLVERR
   * - traffic
     - Each instance's lanes reach the partner through a channel of 10 lane
       cycles and a PHY model that acknowledges reset requests after 6 lane
       cycles and locks 20 lane cycles after a request ends, as the harness's
       PHY does. The two core clocks run a third of a period apart. Each slave
       port sends 12 messages of 16 to 256 bytes from the core reset release
       on, and the master ports drop TREADY one cycle in 16. Every slot, TKEEP
       and TLAST is compared with the message the partner sent, control
       outputs must stay known, and all messages must arrive within 2,000 core
       cycles

A netlist against an RTL instance does not run here. Icarus cannot read the
RTL (packed array parameters and streaming concatenation), and Verilator,
which runs the harness, cannot read the PDK's UDP flop models. Verilator
needed 267 MB and 187 s to build the 12,289-cell netlist of cll_regs with flop
models written for the purpose, and at that rate the 714,661 cells of the
whole netlist would need about 13 GB and several hours. We did not try it.

With ``NETLIST_PROBE=1`` the testbench also writes the ports of every unit of
the first instance in every core cycle after the reset, and the script runs
the same testbench on the RTL in Verilator and prints the first lines that
differ. Synthesis keeps the units as modules, so this names the first unit
whose netlist behaves differently from its RTL.

Results
-------

The netlist is the whole default build synthesized by ``make synth`` from
this release's RTL before its last changes (the sequencer's count during a
resume pass, the lane FIFO's pointer reset delay and the reorder engine's
NAK output match), run as two instances with the testbench and RAM models of
this release. It passes both checks.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Netlist
     - Check
     - Result (make netlist)
   * - default build, two instances
     - reset_from_x
     - pass. No control output of either instance was unknown in the 32
       samples in reset or in the 200 cycles after it, and the ID register
       read 0x434C4C01 without PSLVERR
   * -
     - traffic
     - pass. All 96 messages, 48 each way, delivered intact in 317 core
       cycles after the reset

Icarus needs about 170 s and 12 to 13.4 GB to compile the pair, and 335 s
to simulate it with a peak of about 5 GB on a lightly shared machine (over
1,300 s beside a layout and two syntheses). One instance looped back takes
161 s and 7.4 GB to compile and 236 s and 2.7 GB to simulate.

Simulation of the netlist is the only check that would see the RTL read
differently by Yosys and by Verilator. Such a difference has been seen with a
signed index into an unpacked array (a size cast of an ``int`` loop variable
keeps its sign, so lane 2 read as -2), where Yosys took the out-of-range read
as don't care. An elaboration of all seven shipped builds with the synthesis
front end (read_slang, then proc) finds no signed index.

Known issues and weaknesses
===========================

``dv/mutants/survivors.list`` and ``dv/soak_known_failures.list`` are
empty, and ``dv/known_failures.list`` holds link_tx_audit_vc2_block_s4 and
link_tx_audit_vc2_block_s7 (short flits under backlog at NUM_VC 2, below) and
link_lanes2_recovery_renak_s2 (a renewal filtered behind a re-NAK at x2,
below). The six link_soak entries of ``make test`` are seeds that once failed
in the seed soak. The rows below are known from the runs above or from
reading the code.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Issue
     - Reason and status
   * - The go-back-N cost bound of the errors test is loose
     - Where a receiver is shorter than the flits in flight over one round
       trip, each go-back-N NAK that it sends allows the sender's whole
       REPLAY_DEPTH of resends. A pass after a reorder overflow resends about
       REORDER_DEPTH plus one round trip of flits, and after a lapsed record
       it can resend the whole window, so no tighter figure holds for every
       NAK. The bound therefore checks that the sender resends no more than
       it was asked for, and says little about how often the receiver asks.
       The NAK bound of the same test covers the asking. In the builds where
       no receiver is shorter than its partner's window the NAK counts are
       logged and not judged. In 21 runs of the errors test in the NUM_VC 2
       and 8 and REPLAY_DEPTH 32 and 256 builds (seeds 1 to 5) and at
       MAX_LANES 8 (seed 1) no number was NAKed more than twice, and none
       went over the bound. In the default build at seed 1 no number was
       NAKed more than once. Open
   * - A renewal right behind a re-NAK is filtered at x2
     - renak_not_filtered at MAX_LANES 2 fails its check that every renewal
       and re-NAK reaching the sender is answered by a resend at seeds 2
       and 3 (seed 1 passes). At seed 2 the re-NAK counter NAKs flit 594
       again, and five outgoing flits later the resend of flit 625 renews
       it. The sender resends 594 for the re-NAK 60 ns after it arrives, and
       the renewal arrives 20 ns after that resend, inside the window of the
       resend filter, which drops it as section Resend filter of the
       interface specification requires. Later re-NAKs recover the flit
       within the case's bound. The case excuses a filtered renewal only at
       x1, and section Re-NAK and replay timer says that at x2 to x8 a
       renewal arrives after the window, which leaves out a re-NAK from the
       counter just ahead of the renewal. Either the case and that sentence
       allow this or the receiver should not renew a number that it NAKed
       within the window. Nothing is lost, because one resend answers both
       NAKs. At x1 the same case was seen in width_resend_lost_again_x1 and
       width_renak_x1 at seed 3, where the checks excuse it. Listed in
       ``dv/known_failures.list`` (link_lanes2_recovery_renak_s2). Open
   * - null_word_wait leaves a cycle without a word
     - The harness source offers its next word in the step that takes the
       last one, and null_word_wait sets its null words up only after the
       message is taken. Channel 0 therefore offers no word for one cycle,
       which makes its flit eligible, and the test passes on RTL that holds
       the flit back behind null words. null_words_flit sets the null words
       up while the message word is on offer. Open
   * - Short flits under backlog at NUM_VC 2
     - tx_channel_block at NUM_VC 2 gives short flits at seeds 4 and 7 (220
       of 3,473 new data flits at seed 4) while both channels of A offer
       whole words in every cycle, against the interface specification's
       rule that under backlog every flit taken is full (Packing and
       arbitration). credit_loop shows both channels waiting for credit
       there. At x4 and NUM_VC 2 a 512-slot channel buffer lasts 585 ns, and
       the harness's default channel puts the loop at 580 to 593 ns, so the
       ports wait in about 39% of the cycles, and a waiting port makes its
       part-filled flit eligible, as the same section requires. B's credit
       return takes 19 to 35 ns, within the specification. At the 400 ns
       round trip no port waits and every flit is full at seeds 1 to 7. The
       rule needs the qualifier "while no port of its channel waits for
       credit", and the test should judge fill only there. Listed in
       ``dv/known_failures.list`` (link_tx_audit_vc2_block_s4 and
       link_tx_audit_vc2_block_s7). Open
   * - The lane audit leaves some lane rules unjudged
     - The PHY model drops its reset acknowledge with the request, so the
       rule that a new request waits for the last acknowledge to fall is not
       exercised. The retrain reaction allowance (128 core cycles) is ours,
       so a slow reaction within it passes. Skews of 17 to 22 words are
       judged only for a clean outcome either way, one pair per skew. The
       skew plus gap boundary is tried at one split (10 and 6, 10 and 13) on
       one lane. There is no width cap register, so the cap is read from the
       width byte of TS_CONFIG on the wire. Open
   * - The tests at x2 and x1 leave some width rules unjudged
     - They run at seed 1 only. Goodput and receive latency at x2 and x1
       are printed and not judged, because the requirements state those
       targets at x4. The flit rate is a count of new data flits over the
       window against its flit times, not the dated decision of each flit
       that rate uses, and it is judged only with no credit stall. One
       re-NAK at x1 (width_lost_both_x1) cannot tell I of x1 from I of x4,
       because the two windows overlap, and only the later re-NAKs of
       width_renak_x1 fall outside the x4 window. The top-level cases show
       that the x1 filter window drops a copy 79 cycles after the resend
       and acts on re-NAKs more than 250 cycles after it, but no NAK near
       the window edge is placed at x1 (the sequencer bench places them).
       The x1 error share came out at 0.92%, near the 0.9% floor, because the
       channel model counts it from the start of the run, narrowing
       included. x2 in the default build carries only width_traffic_x2, and
       the recovery cases at x2 run at the full width of the MAX_LANES 2
       build (link_lanes2_recovery). Open
   * - A renewal at x1 is excused when it falls in the filter window
     - The recovery checks take a renewal at x1 that reaches A within W flit
       times after a resend of its number, counted from one turnaround
       before that resend appears at A's port, as one that may go either
       way, as the interface specification allows. The excuse is taken from
       port times, so a renewal that the design dropped for another reason
       at that moment would pass too. The re-NAK interval and loss-to-ack
       checks of the same case still apply. Open
   * - lane_loss_sweep covers one retrain at one seed
     - The moments are those of one retrain requested at B, at seed 1 with
       its lane skew and clock phases, 12 lane cycles apart away from the
       changes of phase. The three kinds of loss and the two lanes rotate, so
       a given kind and lane recur every 36 lane cycles. Losses are for good,
       and a lane that comes back is not swept. The initial training after
       reset and retrains requested at A are not swept. TRAIN_TIMEOUT 0 is
       set at A only, never at a side that loses a lane, and lane_disable is
       not used. The phase of each side at a loss is read from what it
       sends, which lags its state by a few cycles
   * - The one renewal can be spent early in a pass (design review NS-3)
     - In a go-back-N pass the copy after the one that shows a number
       missing renews its NAK a few cycles after the first NAK, before any
       resend could have returned. A resend of that number lost later in the
       pass then waits for the re-NAK counter, one to 1.25 intervals. This
       costs one extra resend per number and stays within the bound. Open
   * - Both recovery timers at zero (design review NS-2)
     - With RENAK_INTERVAL and REPLAY_TIMEOUT both at zero, a resend and its
       renewed resend that both fail while later flits wait in the reorder
       buffer are never sent again. The specification requires one of them
       to be non-zero, and the registers do not refuse the pair. No test
       runs that pair under errors. Open
   * - The window binds at x8 over the default channel (link_lanes8_rate)
     - With every channel backlogged at x8 over the default channel (least
       round trip 451.5 ns), new data flits leave in 92.93% and 93.46% of
       flit times. Every flit time in which the window had room carried a
       new data flit, so the test passes, and the rate is a measured figure
       (see `Flit rate`_). The 128-flit window covers a 400 ns round trip at
       x4 (50 flits) but not the 100 flits of x8 plus the pipelines and
       skew. A larger REPLAY_DEPTH at x8 has not been run. Open
   * - The rate test measures the sender's delay itself
     - An idle flit is judged against the sender's shortest delay seen in the
       window from an ack to the new data flit it let out, plus one core
       cycle and one lane cycle, and never more than the bound of `Flit
       rate`_. A sender that is slow on every ack but stays under that bound
       is not caught, and where the window binds it shows only as a lower
       rate. Copies of the harness that take the window 1 to 3 flits larger
       fail at x8, so a sender that stops one flit short of its window is
       caught there. The 99% threshold leaves room for errors in dating a
       decision, and at x8 it would pass up to 130 bubbles among the
       12,908 eligible flit times of A
   * - Register rules that the audit tests leave open
     - The register map does not say when a REPLAY_TIMEOUT written below the
       cycles already counted expires, so regs_audit_lowered allows 1,500
       cycles after the write (the flit came 115 cycles after it at seed 1).
       It does not say what a transfer set up before a core reset with its
       access phase in the reset does, or whether a write with no byte
       strobe to a read-only register gets PSLVERR, and neither is tested.
       TIME is not run to its wrap at 2^32, and phy_rst_req_o in reset is
       judged only by regs_audit_resets and regs_audit_reset_request, not by
       the harness at every edge. The audit runs at seed 1 in ``make test``,
       in the default and MAX_LANES 8 builds only. Open
   * - Receive latency at x8 reaches 13 core cycles
     - The latency test in link_lanes8_rate measured 13 cycles at most
       (two of 2,571 flits) at seed 1. The target of 12 is stated at x4, so
       this is printed and not judged (see `Measurements`_)
   * - The reorder proofs are bounded
     - rx_reorder is three bounded proofs. The release and exactly-once
       properties hold for the first 12 cycles from reset, the NAK properties
       for 10 and the engine's own assertions for 8 (see `Formal`_)
   * - The protocol model is cut down
     - It sends three data items, has a one-entry sender NAK FIFO and copy
       queue and one feedback flit in flight, and its lane that fails every
       forward flit comes only before any other loss, to finish within five
       minutes (see `Protocol model`_). It has no training, no lane widths
       and no timer values, so the configure re-choice is not model-checked,
       it cannot show that the replay count interval keeps a go-back-N from
       using up the replay limit, and a resend filter that drops every
       selective NAK still passes it
   * - The longest proofs depend on the machine's load
     - Under load credit_mgr.fresh_field has taken up to 403 s and the
       reorder engine's order proof up to 430 s, against a limit of 900 s a
       proof (see `Formal`_). A more loaded machine could still reach the
       limit, which fails the run. Open
   * - Ack behind the window after a retrain reached only at MAX_LANES 2
       with REORDER_DEPTH 256
     - B's ack after resume lags its advertised E only while B is still
       releasing a stored run when training ends. At MAX_LANES 4 B releases
       a full 127-flit run in about 700 ns, and a retrain over the default
       channel takes about 1.8 us, so ack_behind_resume does not reach it in
       the default build (first ack E - 1). At MAX_LANES 2 a flit takes four
       core beats, and 255 stored flits outlast the retrain, so the test runs
       in its own build (link_lanes2_d256), which adds one harness build to
       ``make test``. The rule that such an ack is ignored without a count
       is also checked with an ack forged 100 behind in regs_top
   * - window_wrap loses the target until A's window is full
     - At x2 A needs 2,064 ns from the lost flit to fill its 128-flit window,
       while the re-NAK can follow the copy of the first NAK after I + 1
       cycles (I is 218 cycles at x2 at the default RENAK_INTERVAL of 200),
       about 750 ns after the first NAK. With only the first copy and the
       first replay lost, the replay for that re-NAK would reach B before
       the window is full (A reaches only 117 outstanding flits at seed 1).
       Every replay of the target sent before the window is full is
       therefore lost at every width. At x4 and x8 the window fills before
       the first re-NAK's replay leaves, so there the extra losses change
       nothing
   * - window_wrap runs at REPLAY_DEPTH 128 only
     - It runs at MAX_LANES 2, 4 and 8 with 128-flit buffers. It fills the
       window with full flits under backlog. At REPLAY_DEPTH 256
       the four 512-slot channel buffers hold about 146 full flits, so the
       window could only fill with partly filled flits, which the test does
       not make. window_wrap itself takes no stale replay as old, although
       other tests do (see `Coverage`_)
   * - The goodput round trip is set on the error-free run
     - Both runs of a seed use the delays found on the error-free run's
       first 8,000 cycles. An errored run whose acks settle a flit time
       later measures 8 ns more and fails its round trip check, and a run
       whose turnaround shortens after its first 8,000 cycles fails it too
       rather than passing unnoticed
   * - The NAK wire check is looser than the specification
     - It counts a flit as failed whenever the channel model put an error
       into it, takes a good idle into account 500 ns after it arrives, and
       bounds a go-back-N NAK by the sender's next number rather than the
       receiver's E. It catches a NAK outside the reorder window, a NAK of an
       unsent number that no failed flit explains and a go-back-N NAK beyond
       the next number, but not every NAK the specification rules out
   * - The loop probe assumes full width
     - It dates a flit's arrival by the slowest of all lanes, which is right
       only while every lane carries flits, as in goodput
   * - One channel alone is credit bound
     - Measured by rate (link_cases, link_lanes8_rate, link_lanes2_rate, seed
       1). A single backlogged channel takes 0.71 to 0.72 words a core cycle
       at x4 and x8 and 0.66 at x2, and its flits leave 53% to 68% full at
       x4 and x8 because its flit buffer becomes eligible each time the port
       waits for credit. At x2, where one port could fill the line, new data
       flits go out in 96.29% and 97.71% of flit times at 95% to 96% fill.
       RX_VC_SLOTS 512 covers less than the credit loop at one channel's
       port rate. No target applies to one channel, so this is recorded and
       not checked
   * - An extra round through lock after a configure restart
     - A partner that returns through lock faster than the round trip can
       start its marker on our words from before our restart, and both ends
       then go through lock once more (design review LR3-3). The training
       bench's configure_mask shows one retrain event at each end after the
       partner's return. Open, as a cost in training time only
   * - A failed lane with train_timeout 0
     - At train_timeout 0 detect skips only lanes that were already down when
       the last detect ended, and lock has no way to leave a lane out. A lane
       that fails for the first time in detect or lock is waited for until
       it is set in lane_disable (design review LR3-2). Open
   * - Harness limits
     - The builds other than the default run only clean_x4, errors and
       reset_lane_a at seed 1, apart from the rate, rate_rt400, degrade,
       reset and first_cycle tests at MAX_LANES 8, rate and rate_rt400 at
       MAX_LANES 2, credit_start at RX_VC_SLOTS 32 and ack_behind_resume at
       MAX_LANES 2 with REORDER_DEPTH 256. The two ends of a pair differ
       only in their top parameters. Goodput and latency are measured both
       ways only at the default build (link_duplex)
   * - The receive latency has no margin
     - latency measures at most 12 core cycles against a target of at most
       12 (see `Measurements`_)
   * - Timing and layout are not closed everywhere
     - Every unit synthesized alone at MAX_LANES 8 meets both clocks before
       placement. ``make pnr`` has not passed on every unit, and the full
       default build misses setup at 360 MHz before placement. The
       synthesis and layout README gives the figures, the misses and the
       units not yet run. Open
   * - Mutation rows are 29 control and 23 data
     - The requirement is half in control logic. The per-unit draw rounds an
       odd share toward control, and the draw script sorts lines by keyword,
       so m41, a line of the control fill's CRC, counts as control because
       the word feedback contains ack
   * - The m16 proof runs at REPLAY_DEPTH 32
     - ``make formal`` proves m16 equivalent at REPLAY_DEPTH 32 only, with
       the payload cut to one bit per beat. The default of 128 was proved
       once outside ``make formal`` (see `Proofs of the unkilled rows`_).
       Open
   * - The m32 proof assumes the lane FIFOs are never full
     - ``mutant_m32.original`` assumes the lane FIFO's own assertions and that
       a transmit lane FIFO is never full outside a clear. The first are
       proved to depth 44 by the async_fifo proofs, and both are checked in
       simulation only (``never_full_a`` in the link tests). Open
   * - The netlist runs against a second netlist, not against the RTL
     - Icarus cannot read the RTL and Verilator cannot read the PDK's flop
       models, and a Verilator build of the whole netlist was estimated at
       13 GB and several hours. Only the default build and clean traffic are
       run (see `Netlist simulation`_)
   * - A lane reset shorter than one core clock period is not seen by the
       core
     - Found by a probe in the training bench. The core samples the lane
       reset level through ``cll_sync``, so a pulse between two core rising
       edges is missed. The lane FIFOs are still emptied, so end A stopped
       sending (its transmit lane adapter waits for a flush) and its receiver
       lost flit framing, and nothing retrained in that bench, whose decode
       stand-in has no CRC. The interface specification requires every
       reset to be held for two cycles of the slower clock (8 ns), so such a
       pulse is outside the specification, and a reset synchronizer with
       asynchronous assertion on the core side would remove the hazard. The
       full design has not been run with such a pulse
   * - Register meets that the ports cannot place exactly
     - The ports do not show the cycle in which a unit reports an event, so
       regs_top_meet, regs_top_merge and regs_top_control take the report of
       an empty message from the first read of TX_EMPTY_MESSAGES, less the
       two-cycle counter lag. Every other lag is checked exactly against that
       cycle. A design whose counter lagged by a different amount would shift
       the reference for every check, and one whose packer reported empty
       messages with a varying delay is checked only at the spacings the tests
       use. A merged entry that finds the log full must be dropped once, which
       the ports cannot tell apart from a drop per report. regs_top_merge and
       regs_top_control run in the default build only, and every test here at
       seed 1 only
   * - Register rules without a test
     - PPROT and PSTRB on reads are always driven low by the APB driver, so
       "PPROT is ignored" and "reads ignore PSTRB" are not tested. TIME is
       not run to its wrap at 2^32, the one-cycle lag of STATUS and
       SEQ_STATUS is not checked at the top level, and log entries of one code
       on several channels in one cycle are checked only for truncations at a
       partner restart, where the ports do not show whether they were
       reported in one cycle. Registers are not read back after a lane reset
       alone. Merging of a repeated event that waits behind entries of lower
       codes is not reached, because the harness cannot time such events.
       The cycle in which a cleared LINK_ENABLE reaches the reset state, and
       the one-cycle lag of IRQ_STATUS.LINK_UP behind STATUS, are not checked
   * - LANE_LOCKED of left-out lanes is judged in a few cases
     - disable_ready_partner, disable_each_step and lane_locked_left_out
       judge the whole field in the default build only, at seed 1 in
       link_lane_training_steps and at seeds 2 and 3 outside ``make test``.
       A lane dropped in lock
       that later carries good training words is not run, and the older lane
       training tests judge the lanes of the width alone
   * - The credit check allows a little more than the design
     - The check counts each credit field from the earliest time its flit can
       reach the partner and also counts fields of damaged flits, so a port
       that took a few slots beyond its own limit within the receive latency
       would pass. The least credit left at an accepted word reached zero in
       errors, credit_corrupt, rate, degrade, credit_start, lane_loss_sweep,
       reset_core_a_blocked and regs_top at seed 1, so the bound is reached
       in those tests
   * - The mixed stress test keeps its link events apart
     - mix runs its lane losses, RETRAIN episodes and the core reset one
       after another, and overlaps only a second RETRAIN write within 300
       cycles of each, so two lane losses, a lane loss in training or a core
       reset during a retrain are not run. It loses one direction of one lane
       at a time, draws RENAK_INTERVAL and REPLAY_TIMEOUT only at or above
       the documented settings and leaves REPLAY_LIMIT, RETRAIN_BAD_FLITS and
       TRAIN_TIMEOUT at their reset values. Its retrain counts assume one
       retrain at each side for each episode, which held at seeds 1 to 10

CI and sign-off targets
=======================

The CI runs ``bash .ci/run``, which installs ``dv/requirements.txt`` and runs
``make ci``: lint, elab, ``make test COVERAGE=1``, coverage, formal and
mutants. ``make ci`` starts lint, elab, ``make test COVERAGE=1`` with
``make coverage`` after it, formal and mutants side by side, each with its own
jobs, and prints the output of each stage when it ends. Tests and mutants run
at nice 10, so they take little time from the proofs, which have a time limit,
and the longest proofs start first. ``make test`` starts its entries in the
order of ``dv/tests.order``, and the Verilator builds go through ccache, with
the cache in ``build/ccache``.

``make ci`` aims at half an hour. A run of ``bash .ci/run`` on a clean
clone of this release, with an empty HOME, passed in 4,488 s (74 min 48 s)
with 206 test entries on an eight-core machine that ran two unit layouts
beside it, well past that aim. Its longest entries were link_recovery
(1,584 s) and link_lanes2_recovery (1,129 s). The run of the previous
release took 2,019 s with 145 entries beside two layouts.

Harness builds are most of the cost of ``make test``. It builds the harness
ten times: the default build, shared by every default-build link entry, the
REORDER_DEPTH 32 build of link_reorder_overflow, the six other shipped builds
(each shared by the entries of that build), the unequal pair, which builds
two models, and the MAX_LANES 2 build with REPLAY_DEPTH and REORDER_DEPTH 256
of link_lanes2_d256. That last build took 4 to 5 minutes at ``-j 2`` on the
loaded machine and is not part of the 1,377 s below. In a full ``make
test`` run of an earlier release the seven build entries took 1,377 s of
wall time between them, with several entries running at once (the README lists the builds). In ``make ci``
the default build and its REORDER_DEPTH 32 variant are line coverage builds
and the others carry the cover points (see `Coverage`_).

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
       a reason) and the test plan's cover points, from the runs of ``make
       test COVERAGE=1`` or its own runs of the link tests. A missed point
       fails it unless listed as a known miss
     - CI, after ``make test COVERAGE=1``
   * - make formal
     - SymbiYosys proofs at small sizes, each property also run as SVA in
       Verilator. A bounded proof states its depth
     - CI
   * - make mutants
     - 52 one-line RTL faults drawn across the units, about half in
       control logic, each applied to a copy and run against the test named
       in its row.
       These are deliberate test bugs and not part of the product
     - CI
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
   * - make netlist
     - Two instances of the synthesized netlist of the default build facing
       each other in Icarus, from an unknown state through reset and with
       clean traffic at x4
     - release, outside CI
