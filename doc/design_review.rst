=======================
Caddis-LL design review
=======================

Before design work started, the architecture was checked by working concrete
cases through it step by step, at limits, under errors and across resets, and
by recomputing its budgets. Nothing was simulated at that stage. Each row
below is a fault shown that way, with its failing case, its severity, the
change made to the architecture and the test or run that must show the change
holds. DR-1 to DR-9 come from the first pass over the architecture and DR-10
to DR-14 from the second. The last column names the unit and top-level tests
that cover each fix. A test said to pass passed at seed 1 in the last full
``make test`` run, and the figures and the tests still planned are listed in
the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - E = R = 100, flit 100 lost, 101 to 140 stored. The replay of 100 went
       straight through, E moved to 101 only, and 101 to 140 stayed
       stored. Later copies of them were discarded as duplicates
     - deadlock
     - A flit equal to E passes straight through only when nothing is stored
       or being released. Otherwise it is stored and E moves past the whole
       stored run. Idle flits NAK only numbers neither stored nor NAKed
     - Reorder bench case dr1_gap_then_replay (make test, reorder and its
       three other sizes). Top-level lost_tail passes
   * - DR-2
     - At RX_VC_SLOTS = 512, limit minus sent is 512 modulo 1024 at start-up
       and after each drain. Read as a signed serial difference it is -512,
       so no channel could send. At RX_VC_SLOTS = 2 the first credit was 0
     - deadlock
     - The difference is compared unsigned and always lies between 0 and 512.
       RX_VC_SLOTS is at least 32
     - Packer bench credit checks (start-up credit, credit after a drain,
       1024-slot wrap on every channel, at RX_VC_SLOTS 512 and 32) in make
       test (packer). Top-level credit_start at RX_VC_SLOTS 512 and 32
       (make test, link_plan and link_depth32)
   * - DR-3
     - A message sent as one word of four slots without TLAST, then after a
       pause a word with no kept slot and TLAST. The flit with the four slots
       had already gone without an end bit, so this message and the next one
       were delivered as one
     - corruption
     - The packer holds back the last slot of an open message until the next
       word shows whether it ends there. A message with no kept slot is
       dropped and logged
     - Packer bench checks with empty TLAST words after pauses and empty
       messages (make test, packer). At the top level, the mixed traffic of
       clean_x4, errors, the reset tests, lane_loss, lane_fail_replay,
       training_payload and reversal ends some messages with an empty TLAST
       word after a pause, and these tests pass. Top-level empty_tlast (make
       test, link_plan)
   * - DR-4
     - Channel 0 carrying 16-byte messages (one slot per word) and channels 1
       to 3 carrying 256-byte messages. A central packer reading two words a
       cycle with per-flit round robin filled channel 0's flits with 6 to 11.5
       slots, for 86% to 95.5% fill, counted slot by slot for this mix in the
       review
     - target missed
     - One packing lane per channel fills that channel's flit buffers ahead
       of the arbiter, which grants eligible flits first. The lanes together
       take up to four words a cycle
     - Top-level fill passes at 100.00% slot fill on all four mixes in
       both directions (make test, link). Packer bench fill cases (make
       test, packer)
   * - DR-5
     - Flits 200 to 203 lost forward and their four NAKs lost backward. The
       review counted that the timer resent one flit per period, the window
       filled and about 370 flit times were lost for 4 flits. The same
       count, taken over 8-flit bursts in both directions, put goodput at
       96.8% to 97.0%
     - target missed
     - The receiver NAKs a number again when it is still missing one re-NAK
       interval later, so lost NAKs and replays recover together. The
       sender's timer stays as the backstop
     - Reorder bench cases nak_list_and_renak and random_lost_naks (make
       test, reorder). Top-level goodput on seeds 1 to 5 (make test,
       link_goodput and link_goodput_s2 to link_goodput_s5), after the
       shortened recovery loop of LR-1 to LR-12 below. Top-level
       nak_train_lost, this case with the replay timer off, where the NAK
       copies now bring the flits back, and nak_train_copies_lost, where the
       copies are lost as well and the re-NAK recovers them (make test,
       link_plan)
   * - DR-6
     - A's core resets while B holds 400 undelivered slots and a
       half-delivered message. A restarts with nothing sent and a 512-slot
       limit, overruns B's buffer, and its first message is joined to B's
       open one. B's packer sends the tail of a message whose head was
       discarded
     - corruption
     - The partner closes a partly delivered message with TLAST and logs it,
       its packer drops the rest of a message whose head was discarded, the
       fresh side waits for a credit field, and the partner rebases its
       receive accounting to its real free space
     - Top-level reset_core_a, reset_core_b and reset_core_a_blocked
       pass. Packer bench partner restarts and unpacker bench truncation
       checks (make test, packer, unpacker)
   * - DR-7
     - At MAX_LANES = 8 a flit arrives every 1.44 core cycles. Eight banks took
       14 slots in two cycles and a flit-wide single-port reorder RAM wrote a
       flit every two cycles, so the receive path overflowed with no way to
       push back
     - data loss
     - The bank count is the beat's payload slots rounded up to a power of two
       (16 at MAX_LANES = 8), and the reorder RAM takes a beat written and a
       beat read every cycle
     - MAX_LANES 8 unit builds pass in make test (aligner_lanes8,
       training_lanes8, fec_unit_l8, reorder_d32_l8, and the unpacker's
       MAX_LANES 8 build). Top-level rate at MAX_LANES 8 (make test,
       link_lanes8_rate) with one channel alone and then all channels. B
       releases a stored run of 67 and then 127 flits no slower than they
       arrive (127 flits in 88 flit times of 4 ns), with no channel buffer
       or reorder overflow and nothing lost. The entry itself is a listed
       known failure because of its window accounting (see Flit rate in the
       verification plan)
   * - DR-8
     - A payload whose 32 bytes form a valid training word for lane 0 made the
       receiver retrain while active. The replay after retrain carried the
       same bytes, so the link retrained forever
     - livelock
     - While active, a lane word counts as a training word only inside a flit
       that failed its CRC, and retrain needs several such flits in a row
     - Top-level training_payload passes. Aligner bench check that a
       training word in payload is not taken as one (make test, aligner,
       aligner_lanes2, aligner_lanes8)
   * - DR-9
     - The CRC sat after the decoder, so a clean flit paid the zero check, the
       CRC of each beat and the compare in series. With the synchronizer at 4
       cycles for the worst phase the path came to 13 cycles
     - target missed
     - The CRC runs on the raw beats beside the syndromes and stands for a
       clean flit. Only corrected flits are checked again. The budget counts
       4 cycles for the synchronizer and totals 10
     - Top-level latency passes with 12 core cycles at most and a mean of
       9.02 (make test, link)
   * - DR-10
     - After A's core reset, B's packer still held flits with the tail of a
       message whose head had gone out before the reset and was lost at A.
       Sent after the restart, the tail reached A as a message of its own
     - corruption
     - At a partner restart the packer empties all flit buffers and drops the
       rest of any message whose TLAST it has not accepted, counted and
       logged
     - Top-level reset_core_a, reset_core_b and reset_core_a_blocked
       pass. Packer bench partner restarts, with messages dropped and no tail
       sent (make test, packer)
   * - DR-11
     - A reset side set fresh only for the first training after the reset.
       When that training failed before the partner saw the flag, the next
       attempt went without it, and the partner resumed with sequence and
       replay state that the reset side no longer had
     - corruption
     - The reset side holds fresh across failed trainings until it sees
       fresh_ack. The partner restarts on fresh, which is harmless to repeat,
       and answers with fresh_ack. No start marker is sent before the fresh
       side has seen fresh_ack
     - Top-level reset_core_a and reset_core_b pass with the fresh restart
       seen on the wire. Top-level fresh_retry_hold loses B's fresh_ack words
       until A's first training fails, and passes with no marker sent
       meanwhile, fresh on A's retry, one restart at B, A's training failure
       counted, and nothing accepted after the reset lost or repeated.
       fresh_retry_marker loses B's start marker after B restarted and
       passes without a hang. Both failed before the training fixes and pass
       now (make test, link_fresh_retry)
   * - DR-12
     - At a partner restart the credit manager set sent to zero while the
       packer still held slots taken under the old count. Once those went
       out, sent no longer matched the slots at the partner, which could
       overrun its channel buffer
     - data loss
     - Since DR-10 empties the flit buffers, sent restarts at zero with
       nothing outstanding, and a channel packs nothing until its first new
       credit field arrives
     - Top-level reset_core_a, reset_core_b and reset_core_a_blocked
       pass. Top-level first_cycle_core_a and first_cycle_core_b pass, in
       which the reset side takes no word with kept slots before the
       partner's first credit field for that channel (make test, link_cases
       and link_lanes8_cases). Packer bench check that nothing is packed
       before the first credit, across partner restarts (make test, packer)
   * - DR-13
     - A source pausing for one cycle made its partly filled flit close and
       be granted. With sources offering a word every other cycle, flits left
       with four slots and the fill fell far below 97%
     - target missed
     - A flit that can no longer grow joins the round robin but keeps taking
       slots until it is granted, so under backlog each granted flit is full
     - Top-level fill passes at 100% with sources offering a word every
       other cycle (make test, link). Packer bench fill_half (make test,
       packer)
   * - DR-14
     - With the lane FIFOs allowed to fill (16 words per lane, 8 flits at x4)
       the queue after the flit mux added to the ack round trip, and the
       replay loop after a loss no longer fit the 128-flit window at a 400 ns
       round trip
     - target missed
     - The flits between the mux and the PHY are limited to what prevents
       underrun at each width
     - The sequencer issues a flit only while the lane FIFO fill seen by the
       core plus the lane words in flight stay within TX_LOOP_WORDS, and the
       adapter has no input queue (see LR-3 and LR-4). The training bench
       checks that a transmit lane never idles under backlog (make test,
       training), and the top-level rate and fill tests find no empty lane
       column at x2, x4 and x8 (make test, link_cases, link_lanes2_rate,
       link_lanes8_rate, the last a listed known failure for its window
       accounting)

Two margins were noted that are not faults. The replay window after a loss
comes close to 128 flits once the pipelines are added to the 400 ns channel,
so the transmit and receive pipelines must stay short. The recovery loop
review below deals with it. The FEC decoder stages and the slot shifters were
expected, from a count of their gate levels in the review, to close timing at
360 MHz with little margin. Synthesis (make synth, figures in the Synthesis
and layout README) found the reorder engine's NAK range update to be the
tight path instead. After its restructure the default build meets timing
with +538.4 ps of slack, and the reorder engine synthesized alone at
MAX_LANES 8 still misses by 141.3 ps.

Review of the shortened recovery loop
=====================================

The recovery loop was shortened to reach the goodput target: the transmit
queue is sized from the synchronizer latency, the link control fields are
filled just before the lane FIFOs with the CRC and parity corrected by the
control word's own contribution, feedback reaches the control fill with no
register in between, and a flit that fails its CRC is NAKed at once through
the NAK front F and the sent bound S. Before this RTL landed, the changed
architecture and interface specification were reviewed apart from their
design, with the requirements and nothing else. The review worked cases step
by step (a lost NAK, a replay lost again, a sequence wrap during a
replay, reorder overflow with REORDER_DEPTH 32 against a 128-flit window, a
retrain in mid-replay, a fresh restart, a failed idle at a full window, a
failed flit around training, late fill of a replayed flit) and recomputed the
loop budget. Nothing was simulated in the review. The rows below are its
findings.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A burst fails and one of its NAKs, or one of the replays, is hit by a
       burst the other way. The number stays NAKed, so only the re-NAK
       recovers it 512 to 1,024 cycles later and the sender stalls. The
       review's count of that wait put its cost near 2% of flit times
     - target missed
     - A data flit below S is a resend, so every NAKed number below it that
       is still missing is NAKed again at once. The RENAK_INTERVAL default
       stays 512
     - Reorder bench case renew_on_replay (make test, reorder). Goodput on
       seeds 1 to 5 (make test, link_goodput and link_goodput_s2 to s5)
   * - LR-2
     - The loop margin depends on what the 400 ns round trip includes. If it
       meant channel alone the loop would exceed the window
     - unclear spec
     - The round trip is the goodput test's, from a flit at A's PHY transmit
       port to the flit acking it at A's PHY receive port, and the test sets
       the channel so that its least value is 400 to 408 ns. The loop is
       measured, not only counted
     - MEASURED lines of the goodput test (loss to freeing ack, turnarounds)
   * - LR-3
     - The old three-flit input queue and the stage-B fill were still
       described in the flit issue rule and in several architecture
       paragraphs, against the new queue
     - unclear spec
     - Flit issue in the interface specification and the transmit path,
       beat stream and memory text of the architecture were rewritten
     - Reading only
   * - LR-4
     - The count behind the transmit loop limit could not be reproduced, and
       at MAX_LANES 8 the limit looked too small to keep a lane busy
     - unclear spec
     - A cycle-by-cycle worst-case count is given under Transmit queue in
       the architecture, and sets TX_LOOP_WORDS to 6 (8 at MAX_LANES 2)
     - Top-level fill and rate at x2, x4 and x8 find no empty lane column
       (make test, link, link_cases, link_lanes2_rate, link_lanes8_rate).
       Training bench (make test, training)
   * - LR-5
     - NAK state survived a resume, so a number NAKed before a retrain whose
       go-back-N copy failed again waited for the re-NAK
     - target missed
     - At resume every NAKed number is due again
     - Reorder bench case resume_renak (make test, reorder) and the protocol
       model (make model)
   * - LR-6
     - A failed duplicate during a go-back-N longer than the round trip
       marked an unsent number NAKed with no idle to undo it
     - target missed
     - A failed flit NAKs only when the last good data flit was new data
     - Reorder bench case early_nak_after_resend and the protocol model
   * - LR-7
     - F, S, the NAK bits and the go-back-N record were not defined after a
       core reset or a partner restart
     - unclear spec
     - Their restart values are given in the interface specification. The
       RTL already cleared them
     - Top-level reset_core_a, reset_core_b and the fresh restart tests
       (make test, link_resets, link_fresh_retry). F and S are not checked
       on their own
   * - LR-8
     - The rule of one go-back-N NAK per E left open when its interval starts
       and ends, what RENAK_INTERVAL 0 means and when the record is dropped
     - unclear spec
     - The interface specification answers each question. The record holds
       the E sent and is dropped when E moves, at resume and at restart
     - Reorder bench case gbn_once_per_e (make test, reorder), top-level
       reorder_overflow now sends one go-back-N NAK for one loss instead of
       53 (make test, link_reorder_overflow), and the protocol model
   * - LR-9
     - Counting of NAKs naming a number not yet sent differed between the
       NAK and replay table and the error table
     - unclear spec
     - One rule in both tables: a selective NAK at or past the next number
       is ignored without an error count, a go-back-N NAK past the next
       number is a transmit protocol error
     - Sequencer bench case nak_past_next_number (make test, tx_seq)
   * - LR-10
     - Same-cycle cases of the change were missing (a re-NAK tick against
       the fast head load, a failed-flit mark in the cycle R moves)
     - unclear spec
     - Three rows were added to the contention table. The fast head path is
       off on a re-NAK tick, a resume or a pull-back
     - Reorder bench (make test, reorder)
   * - LR-11
     - Pulling F back over a whole window looked like an empty range to
       7-bit comparators, so stale NAK bits would stay
     - unclear spec
     - The pull-back range uses an 8-bit count, so a whole window clears
     - Reorder bench case full_pull_back (make test, reorder)
   * - LR-12
     - The protocol model treated a failed flit as a lost one and had none
       of the new rules
     - unclear spec
     - The model now has failed flits, F, S, the pull-back, the renewals and
       the go-back-N record. It is cut to three data items to finish within
       five minutes
     - make model (outside CI)


Review of the configure re-choice and the replay count interval
===============================================================

Two rules changed after the recovery loop review. A side in configure now
chooses again when the partner's width byte falls below its choice, and the
replay limit counts at most one resend of the oldest flit per re-NAK
interval. The minimum reset width was also written down. After the RTL of
these changes was written, the requirements and the changed interface
specification and architecture alone were given to a review that had no part
in them. It worked cases step by step (equal and unequal train timeouts, a
partner returning with a lower, equal or higher cap, lane reversal, degrade,
a flit lost on every copy with default registers, a go-back-N storm after a
reorder overflow, RENAK_INTERVAL at 0 and at its limits and changed mid-run,
different intervals at the two ends, a reset of the minimum width) and found
no fault in the reset rule. Nothing was simulated in the review. The rows
below are its findings. LR2-3 and LR2-4 were then checked against the
sequencer's RTL by reading it.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR2-1
     - With equal train timeouts and no lost words, a partner TS_LOCK
       restarts each side's configure timeout, so the two configure steps
       start within one lane delay of each other. When A times out, B times
       out before A's new TS_LOCK can arrive, and the re-choice never
       happens. The specification's example read as if it always did
     - unclear spec
     - The example now states when the re-choice applies: B's configure step
       must outlast A's retrain and detect, as when B entered configure well
       after A or has a longer timeout. Otherwise both sides lower their
       caps and retrain, as before the change
     - Training bench configure_race (make test, training) and top-level
       configure_race (make test, link_plan), both with A's view of B's
       words lost for a while
   * - LR2-2
     - A side keeps its lane maps when the partner comes back through lock
       with the same width byte but a different lane mask (one more receive
       lane lost at the partner). Both sides start the marker on maps that
       do not match, the aligners stall, and the link retrains only after
       the no-flit-framed train_timeout, or never when train_timeout and
       REPLAY_TIMEOUT are both 0. This was already so before the change
     - performance, hang with both timeouts off
     - A partner TS_LOCK seen after the partner's parameters were taken
       restarts the configure step: rx_ready is cleared, the choice is
       dropped and the aligner is restarted on every lane locked in lock,
       and the side chooses again from the partner's next TS_CONFIG. A
       partner marker is taken by the aligner only in configure with
       rx_ready set or in active, and a partner TS_START seen earlier
       restarts the aligner, so a marker started on old words frames
       nothing. In active, a partner TS_LOCK or unready TS_CONFIG before
       the partner's marker has arrived is a retrain cause
     - Training bench configure_mask (make test, training,
       training_lanes2 and training_lanes8) with B's train_timeout at 0 and
       at 20000, where A returns with the same width and a mask without
       lane 0, and top-level lane_loss_remask (make test, link_plan)
   * - LR2-3
     - The specification counted a resend once renak_interval cycles had
       passed, while the design's registered flag opens two cycles later.
       The architecture also did not say that the flag opens at resume and
       never closes at RENAK_INTERVAL 0, which the RTL does
     - unclear spec
     - The interface now gives renak_interval + 2 cycles, and the
       architecture gives the resume and zero cases as the RTL has them
     - Sequencer bench case replay_limit_spacing (make test, tx_seq) checks
       that resends within an interval do not count. The two-cycle offset
       itself is not checked by a test
   * - LR2-4
     - Read as an equality, a RENAK_INTERVAL lowered mid-run below the age
       counter would keep the flag shut until the counter wrapped, or for
       ever if it saturated, so a flit lost on every copy whose re-NAKs keep
       restarting the replay timer would never reach the limit
     - unclear spec
     - The RTL compares the age as at least the interval with a saturating
       counter, so a lower interval takes effect at once. The interface now
       says so
     - Not covered by a test


Review of the configure restart
===============================

After the configure restart of LR2-2 was written, the requirements, the link
training specification, the related sections of the interface specification
and the change itself were given to a review that had no part in them. It read
no RTL or test code and simulated nothing. Besides the rows below it worked
nine cases through and found them sound: a core reset of either side during
the other's configure, both sides returning through lock at once, a TS_START
in lock from an earlier attempt, a choice made from words sent before the
partner's restart, the width fall rule, training words in the payload of a
failed flit, the width descent to down, the configure timeout with a
returning partner and a start column written in the same cycle as a restart.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR3-1
     - B writes its first start column in the cycle it sees A's first
       TS_LOCK, so B is in active before A's marker, and only A's later
       TS_LOCK columns can retrain it. The Training word section and the
       note under Retrain said that in active a lane word counts as a
       training word only inside a failed flit. Read that way the new cause
       never fires, and with train_timeout 0 at both ends and no data at B
       (or REPLAY_TIMEOUT 0) B stays active while A waits in lock
     - documentation, hang if built as written
     - Both sections now say that until the partner's marker has arrived
       the columns on the lanes of the width are checked for training words
       in active as in configure, and that the failed-flit rule applies from
       the partner's marker on. The RTL already worked so
     - Not covered by a bench case that puts the start column in the same
       cycle. cll_ltssm asserts that a side which does not restart on a
       TS_LOCK has entered active (relock_only_after_start_a) and that a
       TS_LOCK in active before the marker retrains it
       (withdrawn_partner_retrains_a), in every training bench run
   * - LR3-2
     - The example of the Configure section with A's lane 0 failed in both
       directions. B's receive lane 0 carries nothing, so B's aligner, which
       holds lane 0 whether narrowed or restarted, never deskews again and B
       waits in configure for ever at train_timeout 0. With timeouts, B's
       step fails and the link may come up at x1 although x2 was available.
       The restart also stopped a receive lane outside B's width that had
       gone down since the choice from being ignored
     - hang with train_timeout 0, performance otherwise
     - In configure, a lane of the side's own rx_lane_mask whose lock or
       signal detect falls ends the step through retrain without a training
       failure and with the cap kept, so detect leaves it out and the
       partner sees the new mask. This is not done in lock, where a lane
       that does not lock is left out on the timeout as before, because a
       PHY whose lock drops while the partner resets its lanes in detect
       could otherwise send the two sides through detect in turn without
       end. With train_timeout 0, detect now waits only for the lanes that
       were up when the last detect ended. A lane that fails for the first
       time in detect or lock at train_timeout 0 is still waited for until it
       is set in lane_disable, which is listed as a known issue
     - Training bench configure_mask with lane 0 failed both ways (make
       test, training, training_lanes2 and training_lanes8): up at x2 with
       flits intact both ways and no training failure at B. Training bench
       detect_zero_timeout for the detect rule
   * - LR3-3
     - At a 400 ns round trip A's lock step is shorter than the round trip,
       so A reads B's words from before B's restart, which still show
       rx_ready and the same width, and starts its marker. When B has chosen
       again before A's TS_START arrives, B takes A's marker, and A then sees
       B's TS_CONFIG without rx_ready and retrains, which B sees as bad
       flits. Both ends go through lock once more
     - performance
     - None. An attempt bit echoed in TS_CONFIG and TS_START would let A
       wait for B's new choice, but it changes the training word. Listed as
       a known issue
     - Seen in the first two runs of the training bench configure_mask,
       where each end raises one retrain event after A's return
   * - LR3-4
     - After A resets its PHY lanes, the skew between them may move, or one
       of B's lanes may drop out for the few columns A spends in lock. B's
       aligner then pairs TS_LOCK words of unequal index or none. The
       specification did not say whether one TS_LOCK word counts or only a
       whole column, and under the column reading B misses A's return,
       which is LR2-2 again
     - documentation, hang with both timeouts 0 under one reading
     - The Configure section now says that one valid TS_LOCK word on any
       lane counts, with no index check, as the RTL already did. A partner
       TS_CONFIG or TS_START with an rx_lane_mask other than the one taken
       now restarts the step as well
     - Not covered by a bench case. The mask comparison is covered only by
       relock_restarts_step_a, which checks what any restart does
   * - LR3-5
     - Every start column of A reaches B with a corrupted word on some lane
       of the width. A frames B's flits and stays active, B frames nothing.
       The only cause for a lost marker was the no-flit-framed
       train_timeout, so with train_timeout and REPLAY_TIMEOUT 0 neither side
       ever retrains. This predates the configure restart
     - hang with train_timeout and REPLAY_TIMEOUT both 0
     - A new retrain cause needs no timer. In active before the partner's
       marker, 16 training columns in a row, each with some lane of the
       width holding no valid training word, retrain the link, because
       before its marker the partner sends training words only
     - Training bench marker_lost (make test, training, training_lanes2
       and training_lanes8) with both timeouts 0
   * - LR3-6
     - B's lane domain is reset while B is in configure with its choice
       made. The lane FIFOs are emptied but the aligner keeps its delayed
       words, so afterwards it pairs words several indices apart and no
       column of A's marker holds TS_START on every lane. A lane reset had a
       meaning only in active
     - documentation, one train_timeout lost, hang at train_timeout 0
     - A lane domain reset in lock or configure now ends the step through
       retrain without a training failure and with the cap kept, and detect
       waits for the reset to end
     - Training bench configure_lane_reset (make test, training,
       training_lanes2 and training_lanes8) with both timeouts 0
   * - LR3-7
     - A's core is reset. B takes A's TS_CONFIG with fresh, A clears fresh
       on B's fresh_ack, fails configure and returns through lock with fresh
       clear. If B's restart dropped the record that its partner was fresh
       along with the partner's parameters, B would resume its old window
       against A's reset state, the corruption of DR-11
     - documentation, data corruption if built that way
     - The Configure section now says that a restart keeps fresh_ack and the
       pending restart for a fresh partner, which end only once the side has
       entered active and written its marker. The RTL already kept them
     - Training bench configure_mask, which starts from a core reset of
       both ends, checks that partner_fresh pulses once at each end after B
       took A's TS_CONFIG with fresh and A returned with fresh clear

Review of the once-only NAK renewal
===================================

A resend below S used to renew the NAK of every missing number below it. A
go-back-N pass is a run of such resends, so while one flit X was missing
every copy above X NAKed it again, and X was resent on nearly every outgoing
flit (NS-1). The receiver now renews each missing number once. The
requirements, the Protocol section of the interface specification and the
architecture of the NAK tracker and of the replay count were then given to a
review that had no part in the change. It read no RTL or test code and
simulated nothing. Besides the rows below it found these cases sound: the
resend of X lost in a pass after a reorder overflow and in a pass after an
earlier go-back-N NAK, the NAK of X lost with re-NAK on and with re-NAK off
and the timer on, the sequence wrap during the pass with reorder entries
reused, a retrain during the pass with X NAKed and renewed, a resend and its
renewal both lost, the go-back-N record and the renewal on the same E, two
missing numbers in one pass, a merely slow link against the replay limit, and
a flit that keeps failing.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - NS-1
     - B has REORDER_DEPTH 32 and faces a 128-flit window. Flit X, its
       selective resend and the first copy of the go-back-N pass are lost.
       Every later copy of the pass is a resend below S and NAKs X again,
       so X was NAKed selectively 35 times in 1,344 ns and resent for each
     - performance
     - A resend renews the NAK of a missing number once. A renewed mark per
       number is cleared when its flit arrives, when its NAK state is
       cleared, at resume and at a partner restart, and the specification
       states the bound of 2 + floor(T / renak_interval) selective NAKs
     - link_gbn (gbn_resend_lost, gbn_nak_lost, gbn_nak_lost_timer) and the
       NAK bound in the errors test of link_unequal, which fail on the RTL
       before the change. Reorder bench case renew_once (make test,
       reorder)
   * - NS-2
     - renak_interval and replay_timeout both at zero, B at REORDER_DEPTH
       32. Flit 100, its resend and its one renewed resend fail while 101
       to 131 wait. The go-back-N record stands until E moves, so nothing
       sends 100 again and the link hangs. The old rule recovered through
       the next copies of the pass, but with equal depths a lost resend
       after traffic stops hung under both rules
     - hang with both timers at zero
     - The specification now says that nothing recovers such a loss with
       both at zero, and that at least one must be non-zero while the link
       carries traffic. The registers do not refuse the pair
     - None. Listed as a known issue
   * - NS-3
     - In a go-back-N pass, copy 134 shows that 133 is missing and NAKs it,
       and copy 135 arrives three cycles later as a resend below S and
       renews it at once. The one renewal is spent before any resend of
       133 could have come back, and a resend of 133 lost after that waits
       for the re-NAK counter
     - performance
     - None. Telling a useful renewal from an early one needs the time of
       each number's last NAK against the round trip, which the tracker
       does not keep. The cost is one extra resend per number that a pass
       finds missing, within the stated bound
     - gbn_resend_lost measures 2 selective NAKs of X against the bound of
       2. Listed as a known issue
   * - NS-4
     - X is NAKed, marked at the next tick, and renewed five flit times
       before the following tick. If the renewal kept the mark, X would be
       NAKed again at that tick, before its resend could return. The
       specification did not say whether a NAK sent restarts the count
     - documentation
     - Both documents now say that every NAK sent of a number clears its
       mark, which the RTL already did
     - gbn_nak_lost checks that the next NAK of X follows a lost one within
       two intervals
   * - NS-5
     - Resends of 300 to 331 arrive with nothing stored and are passed
       straight to the unpacker. The architecture cleared the renewed mark
       only when an entry was filled, so the marks could seem to stay set
     - documentation
     - The architecture now says that a passed flit fills its entry as a
       stored one does, as the RTL does
     - Assertion renewed_and_occupied_a in the NAK tracker. No directed case
   * - NS-6
     - REPLAY_DEPTH 48 maps 1008 and 0 to one entry
     - none
     - None. The Configuration section of the specification allows only
       powers of two, which the review did not have
     - Not applicable
   * - NS-7
     - At resume the sender frees 200 to 299 below the partner's E of 300
       while the last ack is 199, and may send up to 427 while the partner
       still releases from 200
     - none
     - None. The E advertised in configure covers every flit below it,
       which the partner holds in its reorder buffer across the retrain,
       and a partner core reset discards the replay buffer in any case
       (Restart after a core reset). Flits sent while the releases catch
       up can overflow the reorder buffer, which costs a go-back-N and
       loses nothing
     - retrain_stored (link_cases) and ack_behind_resume (link_lanes2_d256)
   * - NS-8
     - Failed flits NAK S and S+1 before a retrain. One place said that
       numbers from E to S-1 become due at resume, another every NAKed
       number. Under the second reading the NAKs of S and S+1 can leave
       before the pull-back clears them, for two extra copies
     - documentation
     - The specification now says every NAKed number, as the RTL does, and
       that each extra copy this costs is discarded as a duplicate
     - Retrain cases of link_resets and link_plan check delivery, not the
       number of extra copies

Review of the deskew buffers in RAM
===================================

Each lane's deskew buffer moved from flops into a ``cll_ram_1r1w`` of 32 rows
behind a capture register and the RAM's read register. The requirements and
the architecture and specification sections on the receive path, the beat
stream, latency, memories, clocks, the PHY ports, striping and training words
were given to a review that had no part in the change. It read no RTL and
simulated nothing. It worked these cases and found them sound, given the
rules that DB-1 and DB-2 now state: a lane one and two words ahead, lanes a
core cycle apart through their own FIFOs, a word arriving as the head leaves
with 0, 1 or 20 words stored, a skew of exactly 16 words, the pointer wrap
at 32 rows, the first word after a reset, x1, and the macro count. Rows DB-1
to DB-3 were checked against the RTL, which already did what the fix asks,
so only the architecture text changed.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DB-1
     - Lane 0 is one word ahead. If "nothing older stored" is judged before
       the cycle's departure, A1 goes to the RAM while A0 leaves, and the
       next column takes A2 with B1
     - documentation
     - The architecture now says the choice is made after the cycle's
       departure, as the RTL does
     - Aligner bench (aligner, aligner_lanes2, aligner_lanes8) and mutant
       m43
   * - DB-2
     - The text refilled the read register only when its word left, so in
       its own two-words-ahead example the register was never loaded
     - documentation
     - The architecture now gives the read rule in full: a read whenever the
       RAM holds a word written in an earlier cycle and the read register is
       empty or leaving
     - Aligner bench and mutant m44
   * - DB-3
     - A refill that read the row being written would take undefined data
       from the macro while the flop model returned the new word, so only
       the netlist simulation could show it
     - none
     - None needed. At most 20 of the 32 rows are in use, so a read never
       meets the row being written, and the wrapper asserts it
       (``read_write_collision_a``)
     - The assertion in every simulation, and ``make netlist``
   * - DB-4
     - A skew of 24 words
     - none
     - None. The Link training section, which the review did not have, says
       that a skew above 16 words fails every width and ends in down, and the
       aligner drops the oldest word of a full lane while it aligns
     - Aligner bench, 24-word skew case
   * - DB-5
     - At x4 in active, B's receive lane 2 takes no word while its lock and
       signal detect stay up. The other lanes fill their 20 words and the
       aligner drops deskew and framing, but no retrain cause fired at B. A
       retrained on its replay limit, B never saw A's training words, and
       the link stayed down until ``retrain_req`` was written
     - hang
     - Training retrains on a low ``deskewed`` in active, with the lock loss
       event. The Retrain section of the specification gives the cause and
       how long a gap is absorbed
     - Training bench cases lane_stall and lane_disable (training,
       training_lanes2, training_lanes8), assertion
       ``lost_deskew_retrains_a``, and stall_lane_both and stall_lane_idle
       (link_stall), which fail on the RTL before the change
   * - DB-6
     - The latency table adds up to 10 cycles, the test measures 12, and the
       two extra cycles were not traced
     - latency target
     - None yet. The test measured at most 12 cycles with the deskew
       buffers in RAM, the same as before, and the Latency section says the
       worst phases are not traced
     - link, latency

Review of the message path
==========================

The packer, the credit manager and the unpacker were reviewed together
across resets of one side, retrains, a width change and lost credit fields.
The review was given the requirements, the interface specification with its
training and register sections, the architecture and the earlier reviews
above, and it read no RTL. It worked cases step by step through the rules of
the Message ports, Credits, Packing and arbitration and Restart after a core
reset sections, and each case was then written as a top-level test from
those rules and run on the RTL at seed 1. These were the cases:

- a message open at B's packer at A's core reset, with 8 kept slots still to
  come on one channel and only the empty TLAST word on another,
- two whole messages taken into B's flit buffers while the link retrains,
  with no message open at the restart,
- the receive rebase with 198 slots held at B behind a stalled port, a word
  on offer among them,
- two core resets of A while B's port stays stalled, with an open message
  at B at each, so that the second rebase counts slots of both sessions,
- the truncation of a message whose four received slots are all in the word
  on offer at a stalled port, and a stalled port released at 31 times from
  49 core cycles before B's first flit to 17 after it, around the cut,
- a held slot across a lane reset and retrain and across a degrade from x4
  to x2, with the empty TLAST word after the link is up,
- a complete message followed by 4,000 words with no kept slot and no TLAST
  while the other channels have backlog,
- messages of 17 to 1,100 slots, larger than the channel buffer and past the
  1,024-slot wrap of the counters, with the master port ready half the time,
- the first ten flits from A that carry one channel's credit field after
  A's core reset failing their CRC at B, while that channel of B offers
  words,
- the credit field rotation on the wire at NUM_VC 2, 4 and 8.

Every test passes on the RTL, so no row below is a fault of the design. The
rows are the places where the specification leaves an outcome unstated or
states one that the ports cannot show, with the outcome the RTL gives. The
other cases were found sound. A takes exactly 312 slots after the rebase
(512 less the 198 held, rounded down to four) and 492 after the second
of two restarts with 20 slots held from both sessions, the held slot gets its end
bit after the retrain and after the degrade, long messages arrive whole and
are each counted once, B takes no word on the channel until the first good
credit field after the lost ones has arrived, and the credit field steps
through the channels on every flit.

The tests run in the make test entries link_msgpath, link_msgpath_vc2,
link_msgpath_vc8 and link_msgpath_depth32 (RX_VC_SLOTS 32). They also passed
outside make test at MAX_LANES 8 and at seeds 2 and 3 of the default build,
and they were not run at MAX_LANES 2. CRC failures enter only through the
lost credit fields. Replays, go-back-N and reorder overflow were left to the
errors, lost_tail, credit_corrupt and reorder_overflow tests, which carry
mixed traffic through them.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MP-1
     - B's channel 0 has a 16-slot message open with 8 kept slots still to
       come when A's core is reset. After the restart B's port takes them
       and drops them. The Credits section takes credit for the kept slots
       of every accepted word, so read as written these 8 slots come off a
       count that restarted at zero, are never freed by A, and the channel
       loses them from its credit for good. Dropping a long message this way
       after each of a few restarts would leave the channel with no credit
     - documentation, credit lost if built as written
     - The Credits and Restart sections now say that the words dropped after
       a restart take no credit. The RTL takes none: B then places exactly
       RX_VC_SLOTS new slots while A's port takes nothing
     - restart_drop_credit
   * - MP-2
     - B's channel 0 port is stalled with the four received slots of A's open
       message on offer as a word without TLAST when A's core is reset. The
       Restart section gives that slot the end mark, so the word would have
       to raise TLAST while it is on offer, which AXI4-Stream does not allow,
       and the empty closing word applies only once all slots have left the
       port
     - documentation
     - The Restart section now says that a word on offer is never changed and
       the empty closing word follows it when the newest slot is in it. The RTL keeps the word unchanged and sends
       the empty closing word after it, also when the port is released
       around the cut
     - truncate_presented, truncate_race
   * - MP-3
     - A's channel 0 takes a complete three-slot message and then a word with
       no kept slot and no TLAST in every cycle, while the other channels
       have backlog. The Message ports section does not say what such a word
       does. Read as an accepted word, it keeps the channel's flit out of the
       round robin (Packing and arbitration), and the message waits for as
       long as these words come
     - documentation, unbounded wait if built as written
     - The Message ports and Packing sections now say that such a word is
       accepted, does nothing and counts as no word for eligibility, and so
       does the word of an empty message. The RTL delivers the message 306 ns
       after its TLAST word while the 4,000 null words continue
     - null_word_wait. Packer bench null_after_message, null_inside_message
       and null_empty_messages with the other channels offering a word in
       every cycle (make test, packer)
   * - MP-4
     - B's channel 0 takes two whole messages into its flit buffers while the
       link retrains after A's core reset, and no message is open at the
       restart. The Restart section counts a restart that drops anything,
       while the Errors table, TX_FRESH_DROPPED and log code 6 speak only of
       the rest of a message
     - documentation
     - The Restart section, the Errors table and the register descriptions now
       count a restart that drops whole messages or the rest of one. The
       RTL counts this restart once
     - restart_drop_whole

Review of the loss recovery timing
==================================

The goodput runs lost most of their margin to two kinds of event: a NAK
carried in a flit that fails on the way back, and a resend that fails again.
Each used to wait for the re-NAK, one to two intervals of 512 cycles. The
change sends every first NAK twice, has the sender drop a selective NAK of a
flit it has just resent, re-NAKs one to 1.25 intervals after the last NAK,
makes the interval the register value plus three flit times of the trained
width, and derives the reset values of RENAK_INTERVAL and REPLAY_TIMEOUT from
the specification's round trip. Before the RTL was written, the planned
timing was reviewed apart from its design, with the requirements and the
Protocol section of the interface specification. The review worked cases by
hand and simulated nothing. The rows below are its findings, and the change
above already holds both fixes.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RT-1
     - A re-NAK interval fixed in core cycles, sized for x4. At x1 the NAK's
       flit and the resend's flit each take eight lane words and the resend
       waits up to 11.5 cycles for a flit slot, which adds 17 to 26 cycles
       to the NAK-to-resend time of x4. An interval of 208 cycles then
       re-NAKs before the resend arrives, the flit is sent twice, and the
       extra resend can count toward the replay limit. With two FEC
       corrections on the way, x4 reaches 208 cycles too
     - waste
     - The interval is RENAK_INTERVAL plus three flit times of the trained
       width, and the reset value of 200 is derived from the round trip
       with a stated margin at every width
     - Top-level cases lost_first_nak, lost_nak_x2 and lost_nak_x1 (make
       test, link_recovery and link_lanes2_recovery), at x4, x2 and x1
       after degrade with the default registers, which judge the time from
       NAK to re-NAK and the number of copies of the flit. Reorder bench
       cases for the quarter ticks and the age (make test, reorder)
   * - RT-2
     - With the re-NAK at one to 1.25 intervals, each lost NAK and each lost
       resend still stalls the sender 190 to 256 cycles. At two or three of
       each in a 60,000-cycle duplex run, four or more happen in about a
       quarter of the runs and cost up to 1.7%, so seeds near 98.6% fall
       below the 97% target
     - target missed
     - Every first NAK is sent again 9 or 10 outgoing flits later, and the
       sender drops a selective NAK of a flit that it resent in its last 12
       to 20 issue slots (by the trained width), so a lost NAK costs the copy's spacing and only a lost
       resend waits for the re-NAK
     - Top-level cases lost_first_nak, lost_copy, lost_both,
       resend_lost_again, burst_naks_lost and burst_naks_lost_overflow
       (make test, link_recovery and link_lanes2_recovery). Reorder bench
       cases for the copy queue (make test, reorder). Goodput at seeds 1 to
       5 one way and duplex (make test, link_goodput, link_goodput_s2 to
       link_goodput_s5, link_duplex to link_duplex_s3) and at every seed of
       make soak

Once the specification and the architecture had been changed, the changed
text went to a second review that had no part in the change. It got the
requirements, the interface specification's Protocol sections on the
window, the acknowledgement, NAK and replay with the resend filter, the
receiver with the NAK of a failed flit and the NAK order and copy, the
re-NAK and replay timer, the Errors and Contention rows on these, the
architecture's Recovery loop and Recovery timer settings, and the rows of
REPLAY_TIMEOUT, REPLAY_LIMIT and RENAK_INTERVAL. It read no RTL or test
code and worked the cases by hand. The NAK order at x8 and x4 was also
checked with a small script of the receiver's order rule alone, with the
one-cycle hold, the copy's ripe flits and the copy queue, at every clock
phase, which is not part of the project. Besides the rows below it found
sound a single loss at every width, the copy filtered at every width, a
lost resend, a lost NAK and copy, the copies of a burst of up to eight, a
go-back-N pass over the copies at x4 and REORDER_DEPTH 32, and the figures
of the filter window, the re-NAK interval, the replay timer and the longer
channel. It worked the go-back-N pass at x4 only and reasoned the width
change and the full copy queue from the text without cycle counts.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV-1
     - x8 at MAX_LANES 8. Flits 201 to 204 fail, and their first NAKs leave
       on outgoing flits 5, 6, 8 and 9, with flit 7 held. The copies of 201
       to 203 take flits 14, 16 and 18, with 15 and 17 held, and flit 19 is
       held as well, so the copy of 204, ripe on flits 18 and 19 only, is
       dropped. A return burst over flits 5 to 12 then loses all four first
       NAKs, and 204 waits about 200 cycles for the re-NAK, beyond the
       184-cycle window of x8. Bursts of three or more failed flits lost
       copies in this way at many clock phases
     - stall
     - At x8 a copy is ripe on flits 9, 10 and 11 after its first NAK
       (``nak_copy_latest()`` in ``cll_pkg``). Its latest arrival after the
       resend is then 16 cycles, or 24 with an FEC correction, inside the
       filter window of 28.8 cycles, and the review's script of the order
       rule drops no copy for bursts of 1 to 8
     - Reorder bench entry reorder_d32_l8 (make test) and assertion
       ``copy_spacing_a``, which hold every copy that leaves to its ripe
       flits. Neither checks that no copy is dropped, and no top-level test
       loses the first NAKs of a burst at x8
   * - RV-2
     - x4, a forward burst of 12 flits, 200 to 211. The first NAKs of 200 to
       208 leave on flits k to k+8, and 208 finds the copy queue full. The
       copies of 200 to 207 go ahead of every due number on k+9 to k+16, so
       the first NAKs of 209 to 211 leave 8 flit times, 23 cycles, late.
       Their loop grows from 342 to 365 counted cycles, and from 350 to 373
       at the measured mean, against the window of 368.6, and the sender
       stalls. The architecture said that a longer burst adds no stall.
       Every burst of 10 or more flits does this at x4
     - stall
     - None. The order stays, because letting due first NAKs go ahead would
       drop the copies of the burst's first numbers, and a first NAK lost
       without its copy waits more than 200 cycles for the re-NAK. Both
       documents now give the delay and the stall. Listed as a known issue
     - None. The goodput test models bursts of 1 to 8 flits, and no test
       makes a burst of 10 or more and measures the stall
   * - RV-3
     - x1. Flits 300 and 301 fail, the first NAK of 300 is lost on the way
       back, and that of 301 gets through. A resends 301 at once and 300 for
       the copy about 8 flits later. The resend of 301 renews 300 at B, and
       the renewal reaches A 57 to 69 cycles after the resend of 300, inside
       the 138-cycle filter window, so it is dropped. At x2 and x4 it
       arrives after the window and A resends 300 once more. The
       specification said that the filter never drops a renewal at its
       round trip
     - waste
     - None in the design. Keeping the renewal apart would need the
       outgoing flit count of each number's last NAK in the tracker. The
       specification now states the case. At x1 the dropped renewal is a
       lost NAK that the re-NAK covers, and at x2 to x8 it costs one
       duplicate. Listed as a known issue
     - None. No test loses the first NAK of a lower number while that of a
       higher number gets through
   * - RV-4
     - Longer channels gave 145 ns at x2, which follows from the earlier
       12-slot window, where the 14-slot window gives 177 ns, and left out
       the 81 ns of x4
     - documentation
     - The architecture now gives 337 ns at x1, 177 ns at x2 and 81 ns at
       x4, as the specification does
     - None, wording
   * - RV-5
     - RENAK_INTERVAL 4 at x8 gives I = 9 and Q = 3. The number is due 13 to
       15 cycles after its first NAK, while its copy is ripe from 12 or 13
       cycles, so the copy can leave first. The specification said that
       values 1 to 4 always drop the copy
     - documentation
     - The specification states the exception
     - None, wording
   * - RV-6
     - MAX_LANES 2. An FEC correction there takes 11 cycles, so the most
       NAK-to-resend time is 238 cycles at x1 and 221 at x2, against the
       re-NAK's earliest arrival at the NAK output of 239 and 223, before
       the build's transmit queue of TX_LOOP_WORDS 8 instead of 6 (up to 2.9
       cycles) is counted. A re-NAK of a number whose resend answers a copy,
       a renewal or a re-NAK can then leave before that resend arrives. The
       margin had been shown at MAX_LANES 4 only
     - waste
     - None in the reset value, because such a loss costs one duplicate and
       one counted replay. The architecture now gives the margin at
       MAX_LANES 2. Listed as a known issue
     - None. No test corrects both the NAK's flit and the resend at
       MAX_LANES 2
   * - RV-7
     - An ack moves in the cycle the replay timer expires. The timer text
       had every ack before the resend cancel it, while the Contention row
       had the replay go out for the oldest flit left, counted toward
       REPLAY_LIMIT
     - documentation
     - The timer text now exempts the ack of the expiry cycle, as the
       Contention row and the sequencer do. Both now also give the case of
       an ack that leaves nothing unacknowledged, where the replay goes out
       for the next new flit
     - None, wording. No test makes the two meet in one cycle
   * - RV-8
     - During a go-back-N pass over a missing X, the Errors row for re-NAKs
       read as one count per passing flit, while the text takes the renewal
       once per number
     - documentation
     - The row now says once per missing number until its renewed mark is
       cleared
     - None, wording
   * - RV-9
     - The resend filter text said that the window misses one case and then
       that neither case loses data
     - documentation
     - The text now names both cases, the early copy at x8 and the renewal
       of RV-3
     - None, wording
   * - RV-10
     - The requirements' corner case of a replayed flit corrupted again
       while its NAK is lost, recovered by the timer, is recovered by the
       re-NAK at the reset values. Each resend restarts the timer, and the
       longest re-NAK recovery, 922 cycles at x1, stays below the 1,024 of
       REPLAY_TIMEOUT. The specification did not say how the timer comes
       into the case
     - documentation
     - The specification now says that the re-NAK recovers the case at the
       reset values, and the timer with renak_interval at zero or with the
       re-NAKs lost as well
     - replay_timer (make test, link and link_lanes8_replay) loses the
       flit, its first replay and every NAK of it after that replay at the
       default registers. gbn_nak_lost_timer (make test, link_gbn and
       link_lanes8_gbn) loses the resends and then a NAK of a flit with B's
       RENAK_INTERVAL at 0

Review of the loss recovery RTL
===============================

This review read the RTL of the NAK tracker, the copy queue, the reorder
engine with its pass skid and the sequencer's resend filter and count age
against the interface specification (NAK order and copy, Resend filter,
Re-NAK and replay timer, Contention) and the architecture's Recovery loop and
Recovery timer settings. It found no defect in the sequencer, whose filter,
count age and timer were checked by reading only. Each row below was shown
in a directed bench (dv/unit/reorder/tb_review_reorder.sv), with a control
case that moves the event by one cycle or leaves out the width change. The
same-cycle case of each row failed on the RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - Flits 0 and 2 arrive, so the NAK of 1 waits at the head. The resend
       of 1 commits on its last beat in the cycle an outgoing flit takes a
       NAK. The head was offered from the registered due bits, so the NAK
       of 1 went out and the sender resent a flit already delivered
     - minor, a wasted resend
     - The head is withheld in the cycle a flit fills its entry
     - reorder_review_head, reorder_review_head_l8 and
       reorder_review_head_l2 (make test)
   * - RR-2
     - First NAK of 1 on flit 0, and the resend of 1 commits in the cycle
       flit 9 leaves. The ripe copy of 1 was still sent
     - minor, a wasted resend
     - The copy is withheld in the cycle a flit fills its entry, and the
       queue drops it next cycle because the number no longer waits
     - reorder_review_arrival, reorder_review_arrival_l8 and
       reorder_review_arrival_l2 (make test)
   * - RR-3
     - First NAKs of 1 and 2 on flits 0 and 1, and the resend of 2 commits
       in the cycle flit 9 takes the ripe copy of 1. The copy went out and
       the renewal's re-NAK followed, so 1 was NAKed three times where the
       Contention table gives two
     - minor, one extra NAK and resend
     - The copy is withheld in the cycle a resend renews its number. The
       Contention row now says a renewal, because a fifth tick in the cycle
       of a copy does not count (the next row), which the two rows had
       stated against each other
     - reorder_review_renewal, reorder_review_renewal_l8 and
       reorder_review_renewal_l2 (make test)
   * - RR-4
     - At x8 the copy head misses flits 9 and 10 (a go-back-N NAK takes 9,
       the hold takes 10), so its age is 11. The link retrains and
       configure sets x4, whose last ripe flit is 10. The copy queue's
       check that no head is past its last ripe flit fired every cycle
       until the resume, although no flit leaves before the resume empties
       the queue
     - check only
     - The check now holds in every cycle a flit leaves
     - reorder_review_degrade (make test)

The cases of RR-1 to RR-3 run at MAX_LANES 4 with REORDER_DEPTH 128, at
MAX_LANES 8 with 32 and at MAX_LANES 2 with 256 (the entries ending in _l8
and _l2). A flit takes two beats at MAX_LANES 4, four at 2, and one at 8,
where it is classified and committed in the same cycle. The outgoing flits
of these cases leave three cycles apart, the spacing of x4, so each row also
has a paced case (head_withheld_on_paced_arrival,
copy_dropped_on_paced_arrival and copy_dropped_on_paced_renewal) in which
they leave at the line rate of the full width, at every one of the 25 clock
phases of that rate. A first run without the arriving flit finds the
outgoing flit that takes the head's NAK or the copy. A second run ends the
flit of that number in exactly that cycle and checks that the NAK was on
offer just before the flit's last beat. It then checks that no NAK of the
number leaves (for RR-3, that one re-NAK of 1 follows on a later flit) and
that every flit reaches the unpacker whole, once and in order. The head
group also ends flit 1 in the cycle of a resume, which makes every number
that is NAKed and still missing due again (head_filled_on_resume). The flit
is used and 1 is not NAKed again, while in the control case without flit 1
the resume makes 1 due and it is NAKed again.

The review also reasoned two cases it could not show at the time. A directed
bench (dv/unit/reorder/tb_probe_reorder.sv) later showed both, each beside a
control case, and neither is fixed yet.

A go-back-N NAK still pending at resume is kept. It is pending when a reorder
overflow is classified after the last outgoing flit before the retrain, a
flit that finishes decoding after the flush included, so the window is one
outgoing flit interval (3 cycles at x4, 12 at x1). The NAK then leaves on the
first flit after the resume and names the E from which the partner's resume
go-back-N has already started. The partner restarts that go-back-N when the
NAK arrives, about one one-way trip after the resume, and by count sends some
25 to 30 flits at x4 a second time. This was not measured at the top level.
The specification keeps NAK state across a retrain and says nothing of a
pending go-back-N NAK, but the resume's go-back-N answers it, as the
Contention table already says for a go-back-N NAK that meets the resume. The
NAK tracker now drops a pending go-back-N NAK at resume, and the go-back-N
record paragraph of Re-NAK and replay timer says so. The test
reorder_probe_resume showed the NAK after the resume on the RTL before this
change and passes now, as does its control, whose NAK leaves before the
retrain.

Dead copy heads leave the queue one per cycle. We reasoned that a live copy
still reaches the head by its last ripe flit, because stamps rise by at least
one outgoing flit per entry and at most one flit leaves per cycle. An idle
that clears S to F-1 kills only copies queued behind every live one, because
first NAKs go out lowest number first and new marks lie at or above F. A
copy can still lose flits 9 and 10 at x8 while a dead head drains, and then the hold can take flit 11. The test reorder_probe_dead
shows this at x8 line-rate pacing. The hold and a go-back-N NAK take the
head's ripe flits 9 and 10, the head's flit arrives in the following gap, and
the copy behind it is lost where the specification sends it on its flit 10.
Its control, with the arrival one cycle earlier, passes. The go-back-N
already resends the copy's number, so the loss costs one re-NAK interval only
when that go-back-N NAK and the number's first NAK are both lost. The queue now
offers its first live entry and drops every dead entry ahead of it in the
same cycle, and reorder_probe_dead passes. The test reorder_probe_burst guards
the common case and passes before and after the change. A renewal kills up to five copies at once ahead of a live one, at 25
pacing phases and 15 kill times, and the live copy leaves on the first ripe
flit that no other copy or hold takes.

Review of the resume count and the reset changes
================================================

This release changed six parts of the plan: the replay count during the
go-back-N of a resume, words with no kept slot and TLAST clear, the retrain
cause for bad flits made of training words, the PHY reset handshake after a
core reset, the lane FIFO under a reset of one domain alone, and the NAK
withheld for an arriving flit. The requirements, the architecture, the
interface specification and its training and register sections were given to
a review that had no part in the changes. It read no RTL or test code,
simulated nothing and worked the cases by hand. The verification plan was
read afterwards only to fill in the last column.

Besides the rows below it found these cases sound. With REPLAY_LIMIT 0 and
RENAK_INTERVAL 0, flit 20 failing once costs one retrain, or two when the
partner's resume NAK of 20 reaches us after a short pass, and the pass copy
has left the lane FIFOs by then. After a retrain that we started, the partner
finishes lock first and usually resumes first, and its resume NAK then
arrives within W issue slots of the pass's resend and is filtered.
A second loss of 20 in the pass or right after it costs one more retrain and
is recovered by the renewal, the copy or the timer. A retrain in mid-pass, a
go-back-N NAK during the pass and a timer expiry during a pass of 128 flits
at x1 (about 1,475 cycles) also held. Null words between credit stalls, an
empty TLAST word with and without a held slot, a null word while both flit
buffers are full and null words before the first credit field after a core
reset all leave the eligibility rule well defined. A partner retrain at
RETRAIN_BAD_FLITS 0 retrains us with our traffic unacknowledged, with the
partner's last flit cut, with its lane skew moved by its PHY reset, at x1 and
x8, and ahead of RETRAIN_BAD_FLITS 15. A core reset with the request and
acknowledge both high, with only the acknowledge high, with every lane up and
in lock left detect consistent. So did a lane reset and a core reset
overlapping in either order, lane resets closer together than the
synchronizers and a reset of the minimum width. The withheld NAK holds at
MAX_LANES 2, 4 and 8. A good flit of a NAKed number always fills its entry,
because a NAKed number lies below R + REORDER_DEPTH and R only grows, and the
compare on all 10 bits of seq lets no other number alias the entry. A
go-back-N NAK that leaves in the cycle its E arrives names the old E, by the
rule of NAK order and copy, and costs duplicates only. The review could not
recompute the restart bound of 22 core and 15 lane edges, because the plan
does not give the handshake edge by edge.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RC-1
     - The text ends the resume pass once it has resent the last flit sent
       before the retrain. Some resumes never do that. At the first resume
       after power-up, after a core reset of either end and after a retrain
       with every flit acknowledged, the go-back-N of the resume has nothing
       to resend. At x2, with flit 100 missing and 101 to 163 stored at B,
       the pass resends one flit every 5.76 cycles and needs 369 cycles. B
       releases the stored run at a flit every 2 cycles, so the ack passes
       the pass at about flit 146 and covers 163 about 300 cycles after the
       resume, and the go-back-N ends without resending it. Read as written,
       none of these passes ends and no resend counts until a go-back-N NAK
       arrives. A lane that then keeps its lock and corrupts every forward
       flit never reaches the replay limit, because no timer replay counts
     - documentation, hang if built as written
     - Re-NAK and replay timer now ends the pass once it has resent the last
       flit sent before the retrain or when the ack covers every flit sent,
       and a resume that finds nothing to resend starts no pass. The
       architecture describes the pass flag as the RTL has it, cleared with
       the go-back-N
     - None yet. The passing limit_zero test counts a retrain after the
       first resume from power-up, so the RTL ends an empty pass there. No
       test lets an ack overtake the pass
   * - RC-2
     - MAX_LANES 4 in detect. Lanes 0 to 2 are up, and lane 3 has been
       acknowledged and waits for its lock. lane_rst_ni is low for 8 ns, and
       phy_lock_i[3] rises so that lane 3 is up two core cycles after the
       core stops seeing the lane reset. Training then enters lock and
       writes TS_LOCK columns. The Clocks and resets section lets the
       transmit lane FIFOs take words as late as their 22nd core edge after
       the lane domain left its reset, while the core stops seeing that
       reset 4 or 5 edges after it, so up to about ten columns can be
       refused. Neither document says what becomes of a refused training
       column. The only rule for a column that a lane FIFO cannot take
       (architecture, Special cases) drops the flits in flight and offers no
       room until the flush of the retrain that follows, and no retrain
       follows here. Read that way the side trains, writes its marker and
       then issues no flit. The partner retrains after train_timeout with no
       flit framed, or on its replay limit if it has traffic. The same can
       follow a lane reset longer than the 24 cycles of retrain, or
       LINK_ENABLE cleared and set again in back-to-back writes, with a PHY
       that answers a reset request within about 10 ns
     - documentation, one train_timeout lost and a hang at train_timeout 0
       if built as written
     - The architecture (Special cases) now states that a training column
       is written only when every lane FIFO has room, and that link training
       holds the column, its word index and the start marker until then, so
       refused columns are only delayed
     - reset_train tests (the entries named link_reset_train_*,
       link_lanes2_reset_train_* and link_lanes8_reset_train_*): lane resets of 2 to 48 lane cycles
       across detect and active and LINK_ENABLE toggled in back-to-back
       writes, at TRAIN_TIMEOUT default and 0. Lock was seen 7 core cycles
       after the lane reset ended, and every round returned at full width
   * - RC-3
     - Lane 3's PHY has not acknowledged its reset request, so
       phy_rst_req_o[3] stays high into active, as the Detect section
       allows. The core is reset, which withdraws the request, and the PHY
       acknowledges the withdrawn request 1 us later. The first detect after
       the reset saw the acknowledge low a few cycles after the reset ended
       and raised a new request, so it takes the late acknowledge as the
       answer to that request. The Detect section says that detect never
       takes an old acknowledge for the answer to a new one, and it does not
       say what a PHY may do with a request withdrawn before its acknowledge
     - documentation
     - Detect now states the PHY's side of the handshake. The PHY raises the
       acknowledge only while the request is high and drops it only after
       the request has fallen, so a withdrawn request is never acknowledged
       late
     - None yet
