Link training
=============

Both ends of a link run the same training procedure. It resets the PHY lanes,
locks and deskews every receive lane on training words, exchanges lane masks
and parameters, agrees on a width and lane maps, and ends with a start marker
after which flits flow. Training runs again, keeping the protocol state, after
any retrain cause. Register ``link_enable`` low holds the link in reset state,
and lanes set in ``lane_disable`` take no part.

States
------

.. list-table::
   :header-rows: 1
   :widths: 12 28 22 38

   * - State
     - Entered
     - Lanes send
     - Left for
   * - reset
     - after a core reset, or whenever ``link_enable`` is low
     - nothing
     - detect when ``link_enable`` is high
   * - detect
     - from reset or retrain
     - nothing
     - lock when the lanes are up (see below)
   * - lock
     - from detect
     - TS_LOCK
     - configure when every lane being trained is locked and deskewed
   * - configure
     - from lock
     - TS_CONFIG, then TS_START
     - active after the first start column is written
   * - active
     - from configure
     - flits (the start marker is finished first)
     - retrain on any retrain cause
   * - retrain
     - from active, after a training step timed out above x1, or when a
       lane was lost or disabled in lock or configure (see `Lane loss during
       training`_)
     - nothing
     - detect after 24 core cycles, once no lane domain is in reset
   * - down
     - after a training step timed out at x1
     - nothing
     - reset when ``link_enable`` goes low

In lock and configure every lane that is not disabled sends a training word in
each lane clock cycle, whatever the width. A disabled lane sends nothing
(valid low) in every state, except that a lane disabled during lock or
configure sends training words until the side next enters active (see `Lane
loss during training`_).

Detect
------

Detect asks the PHY to reset every enabled lane, once in each detect. A
request is held until its acknowledge is seen and then dropped, whatever
training does meanwhile, and a new request is raised only once the
acknowledge of the last one has dropped. A lane is up once its request has
been acknowledged, the acknowledge has dropped again and both lock and signal
detect are high. Training moves to lock when every enabled lane is up, or when
one eighth of ``train_timeout`` has passed and at least one lane is up. In the
second case the lanes that are not up are left out of this training. With
``train_timeout`` at 0, training also moves to lock once every enabled lane
that was up when the last detect ended is up again, so a lane that has failed
for good is not waited for. After a reset, and while ``link_enable`` is low,
every lane counts as up in the last detect. With no lane up, detect starts
over with new reset requests on the lanes that have none pending, without
counting a failure, because the partner may not be there yet.

The PHY answers each request with a four-phase handshake. It raises the
acknowledge only while the request is high and drops it only after the request
has fallen. A core reset withdraws every request, but the PHY may still hold
the acknowledge of a withdrawn request after the reset has ended. The
acknowledge therefore counts as high from the core reset until its
synchronized value from the port is seen, so the first detect after a core
reset waits for an old acknowledge to drop before it raises a new request, and
never takes the old acknowledge for the answer to the new one. Lock and signal
detect count as low over the same cycles.

A lane whose PHY has not acknowledged is left out like any lane that is not
up, and its request stays high in lock, configure and active, and in reset
state while ``link_enable`` is low, until the acknowledge comes. Only a core
reset withdraws it. A detect that begins while the request is still pending
raises no second one on that lane, and takes the lane once it has been
acknowledged and has come up. For example, with ``train_timeout`` at 8000
and the PHY of lane 3 silent at MAX_LANES = 4, detect moves to lock after 1000
cycles on lanes 0 to 2, the link runs at x2, and phy_rst_req_o[3] stays high.
When the acknowledge comes, the request falls and nothing else happens until
the next detect, which takes lane 3 back.

A lane domain reset does not end detect. The reset holds phy_rst_req_o low,
the requests stay pending in the core, and they appear at the port again once
the lane logic is out of reset. If detect moves to lock while the lane domain
is still in reset, lock goes through retrain at once (see `Lane loss during
training`_).

Lock
----

Lock sends TS_LOCK with the running index and the physical lane number, and
restarts the receive aligner on the lanes that came up in detect.

The aligner locks a lane after four good training words in a row with
consecutive indices. A word is good when its sync pattern and check are right,
and any type counts. Once every lane being trained is locked, the aligner
compares the indices of the oldest word held on each lane and drops words on
the lanes that are behind until all lanes agree. From then on a column of
words leaves the aligner only when every lane has a word, so words with equal
index leave together. A skew of up to 16 words is removed at any clock phase.
The aligner holds 20 words per lane and passes one more straight through, so
a skew of more than 22 words always fails the step. Between the two the
outcome depends on the clock phases.

The step ends when every lane is locked, the lanes are deskewed and each lane
has delivered a deskewed training word, which gives the partner lane number
that the lane carries. If ``train_timeout`` passes first and some but not all
lanes are locked, the lanes that did not lock are left out and the timeout
starts once more. Otherwise the step has failed.

Configure
---------

Configure sends TS_CONFIG carrying the receive lanes locked in lock
(``rx_lane_mask``), the sender's MAX_LANES, NUM_VC, the log2 of its
REPLAY_DEPTH and REORDER_DEPTH, the flags and its E. Before this side has
chosen its configuration, the width byte carries the width cap (see `Width
and degrade`_) and rx_ready is clear. We take the partner's parameters from
its TS_CONFIG and TS_START words only, because its mask is final once it has
left lock.

On the first partner TS_CONFIG, each side works out its usable lanes, the
width and both lane maps as described below. The configuration is refused if
the partner's NUM_VC differs, its width byte is not 1, 2, 4 or 8, no lane is
usable, or two usable lanes report the same partner lane. Otherwise the side
narrows the aligner to the receive lanes of the width, writes the width into
its training words and sets rx_ready.

A side that has set rx_ready keeps reading the partner's words until it
starts the marker. A partner TS_LOCK seen after the side has taken the
partner's parameters from a TS_CONFIG or TS_START means that the partner has
gone back through lock, after a failed step or a retrain of its own, and its
mask, cap and lane numbers may all have changed. The side then restarts its
configure step. It clears rx_ready, drops the partner's parameters and its
own choice, and restarts the aligner on every lane it locked in lock, so that
lanes the first choice took out of the aligner lock and deskew again. It
chooses again from the partner's next TS_CONFIG as described above. One valid
TS_LOCK word on any lane is enough, whatever its index, because the aligner
may pair words of unequal index once the partner's lanes have been reset. A
partner TS_CONFIG or TS_START whose rx_lane_mask differs from the one taken
restarts the step in the same way, which catches a return whose TS_LOCK
words were all missed. The restart keeps fresh_ack and the pending restart
for a fresh partner, which end only once the side has entered active and
written its marker (see `Fresh handshake`_). A side that has already written
its first start column is in active, and retrains there instead (see
`Retrain`_).

For example, at MAX_LANES = 4 with A's receive lane 3 lost, B chooses x2 on
lanes 0 and 1 from A's first TS_CONFIG. A then times out in configure and
returns with a cap of x2 and with its receive lane 0 lost as well, so its mask
falls from lanes 0 to 2 to lanes 1 and 2 while its width byte stays 2. B sees
A's TS_LOCK, restarts the step, and both sides agree on x2 over lanes 1 and 2.
Nothing here waits for a timeout, so it works with ``train_timeout`` at 0.
With a timeout, B's own configure step must outlast A's retrain and detect.
With equal timeouts that holds only when B entered configure well after A, as
when A lost B's TS_LOCK words for a while, because a partner TS_LOCK restarts
the timeout. Where both sides entered configure together, B times out before
A's new TS_LOCK arrives, and both lower their caps and retrain.

A partner that returns through lock may start its marker on words we sent
before our restart, while those are still on their way. The aligner
therefore takes a partner's marker only while this side is in configure with
rx_ready set, or in active. A partner TS_START seen in lock, or in configure
before rx_ready is set, also restarts the aligner on the same lanes, and its
parameters are not taken. The partner sees our TS_LOCK or our TS_CONFIG
without rx_ready while it waits for our marker and retrains (see
`Retrain`_), and both sides meet again in lock.

A partner TS_START whose width byte differs from this side's own, seen in
configure after rx_ready is set, was started on words we sent before our last
retrain, restart or choice, because a partner starts its marker only on a width
byte equal to its own. The side restarts its configure step as on a partner
TS_LOCK. The aligner may already have taken that marker, and would then hide
the partner's training words from us, so the restart of the aligner matters
here. For example, with lane 1 set in ``lane_disable`` after A has chosen x4,
A goes back through lock and chooses x2 while B, which saw A's x4 words first,
starts its marker at x4. A restarts its step on B's x4 TS_START, B retrains on
A's TS_LOCK or on its TS_CONFIG without rx_ready, and both agree on x2.

If the partner's width byte falls below the width this side chose with no
TS_LOCK seen in between, the side clears rx_ready and works out its usable
lanes, width and maps again from the partner's latest words. That choice is
refused when it needs a receive lane that the first choice took out of the
aligner, and the step then fails on its timeout. A width byte above the
chosen width is not followed, because the partner takes the smaller width
itself.

A side starts the marker when all of these hold:

- it has set rx_ready and the partner's words show rx_ready,
- the partner's width byte equals its own,
- its own fresh flag is clear and the partner's words show fresh clear.

The start marker is four TS_START columns whose indices run from a multiple
of four, so a side that is ready waits up to three columns for that index.
A receiver that sees any one of the four columns as good TS_START on every
lane of the width knows where the marker ends, and the column after the one
with index 3 mod 4 is the first column of the first flit. So a marker survives
up to three corrupted columns. The other lanes carry TS_START too but are not
looked at.

A side that has taken the partner's marker in configure uses the partner's
flits from then on, before it enters active itself. The E in each of its
training words is its receiver's E as the word is written (0 while it sets
fresh_ack).

The side enters active as the first start column is written. ``active`` rises,
``resume`` pulses with ``resume_seq`` set to the partner's E, and
``partner_fresh`` pulses with it when this side restarted for a fresh partner.
The lane adapter offers the sequencer no room until the rest of the marker
is written, so the first flit follows the marker. Lanes outside the width
then send nothing.

A partner that still sends TS_LOCK restarts the configure timeout, since it is
making progress. If ``train_timeout`` passes otherwise, the step has failed.

Lane loss during training
-------------------------

Three events end a lock or configure step at once: a lane domain reset, a
``lane_disable`` bit newly set on a lane that was enabled when detect ended,
and, in configure only, a fall of lock or signal detect on a lane of this
side's rx_lane_mask. The side goes through retrain to detect, as after a
retrain cause in active, but counts no training failure, keeps its cap and
raises no event. Detect leaves a disabled lane out at once and a failed lane
once one eighth of ``train_timeout`` has passed, and the partner sees the new
mask. With ``train_timeout`` at 0 detect waits for a failed lane until it is
set in ``lane_disable``.

A lane disabled this way is not silenced until the side next enters active.
Retrain and detect send nothing on any lane, and the next lock and configure
send training words on it as on an enabled lane. The partner may be in
configure with the lane in its aligner, and restarts its aligner on every lane
it locked when our TS_LOCK comes back, so a quiet lane would hold it there
until its step failed. Our new rx_lane_mask leaves the lane out of both sides'
usable lanes, so the words it carries are never used. For example, at
MAX_LANES = 4 with lane 1 disabled while both sides are in configure, we
retrain, and the link comes up at x2 on lanes 0 and 2 with no training failure
and both caps at x4. From active on the lane sends nothing.

A side that writes its first start column in the same cycle as any of the
three events enters active. It retrains there on a lost lane or a lane reset.
A newly disabled lane then goes quiet as one disabled in active would.

A ``lane_disable`` bit written in detect takes effect at once. A bit cleared
in lock or configure restores the lane's transmit side from the next column,
but the lane joins the training only at the next detect. A bit set in active
silences the lane once its lane FIFO has drained, and the partner loses deskew
on it and retrains, which retrains this side too.

Lane numbering and reversal
---------------------------

Lanes are numbered physically at each end, and the two directions of a
physical lane run beside each other. When lane i of one end is wired to lane j
of the other, it is so in both directions. A lane received on our lane p
carries partner lane P(p), read from the lane field of its training words.

Our lane p is usable when we locked it in lock, and the partner's
``rx_lane_mask`` has bit P(p) set, meaning the partner locked the other
direction of the same lane. Both ends therefore find the same number of usable
lanes.

Each sender uses its lowest-numbered usable lanes in order, so our transmit
logical lane l is our l-th usable lane (``tx_lane_map``). The partner does the
same in its own numbering, so its logical lane l arrives on the usable lane
whose P(p) is the l-th smallest (``rx_lane_map``). ``lanes_reversed`` is set
when the partner's logical lanes 0 and 1 arrive in descending order.

For example, at MAX_LANES = 4 with lane i wired to lane 3 - i and our lane 1
lost in the receive direction, our usable lanes are 0, 2 and 3, and the width
is x2. We send logical lanes 0 and 1 on lanes 0 and 2. The partner's usable
lanes are 3, 1 and 0, it sends on its lanes 0 and 1, and those arrive on our
lanes 3 and 2, so ``rx_lane_map`` = (3, 2) and ``lanes_reversed`` is set.

Width and degrade
-----------------

Each side proposes the largest power of two that is not above its usable lane
count and not above its width cap. The agreed width is the smaller of its own
proposal and the partner's latest width byte, which both sides compute alike.

The width cap starts at MAX_LANES after reset and whenever ``link_enable``
goes low. A failed lock or configure step raises the training failure event,
lowers the cap one step and goes through retrain to detect. A failed step at a
cap of x1 goes to down and raises the link down and training failure events,
and the interrupt comes from the registers. A lane that fails to come up or to
lock lowers the width through the usable lane count instead. The degrade event
pulses when the link enters active at a width below the one it last ran at,
counting MAX_LANES as the width before the first training.

Deskew failures are not tied to a lane, so a skew above 16 words on one lane
fails every width and ends in down.

Retrain
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cause (while active)
     - Note
   * - Replay count over ``replay_limit``
     - from the sequencer
   * - Lock or signal detect low on a receive lane of the width
     - also raises the lock loss event
   * - ``retrain_req`` written
     -
   * - A lane domain reset
     - retrain waits until it has ended
   * - ``retrain_bad_flits`` bad flits in a row, each with a training word
     - a good flit or a bad flit without a training word restarts the count,
       and zero turns this cause off
   * - 16 bad flits in a row, each made of training words only (every lane
       word of the width in every column of the flit)
     - the partner went back through training after its marker. Any other
       flit restarts the count. This cause is always on, and 16 is one more
       than the largest ``retrain_bad_flits``, so while the bad-flit cause is
       on it comes first
   * - No flit framed within ``train_timeout`` cycles of entering active
     - the partner's start marker was lost or the partner is still training,
       and zero turns this cause off
   * - A partner TS_LOCK, or a partner TS_CONFIG with rx_ready clear, before
       the partner's start marker has arrived
     - the partner went back through lock or restarted its configure step,
       so its marker will not come
   * - 16 training columns in a row before the partner's start marker has
       arrived, each with some lane of the width holding no valid training
       word
     - the partner's marker was missed and its flits follow, since before its
       marker the partner sends training words only
   * - A lane of the width more than 20 words ahead of another at the
       aligner (see below)
     - also raises the lock loss event

A ``retrain_req`` write is acted on only in active. In any other state,
including the cycle in which this side writes its first start column, it is
dropped and not kept for later, because training is already under way or the
link is held in reset or down.

Lock and signal detect reach the core through a synchronizer, so a drop
shorter than a core clock period may be missed or seen for one core cycle,
and a checker must accept both. Seen on a receive lane of the width in
active, it retrains with the lock loss event like any longer drop. Missed, it
has no effect, and a flit it damaged fails its CRC and is replayed. In
configure a drop seen on a lane of this side's rx_lane_mask ends the step as
described in `Lane loss during training`_.

Retrain pulses ``flush``, clears ``active`` and raises the retrain event. The
flush empties the lane FIFOs at both ends, the transmit pipeline after the
flit mux and the receive pipeline up to the reorder engine, and restarts the
aligner. Nothing else is reset, as described in `Retrain and resume`_.

Until the partner's marker has arrived, the aligner still passes columns of
training words, and in active those on the lanes of the width are checked for
training words as in configure. From the partner's marker on, a lane word
counts as a training word only inside a flit that failed its CRC, so payload
that happens to look like a training word causes nothing. A partner that
retrains after its marker has arrived is therefore seen from active as bad
flits holding training words, and once its lanes carry training words again
every lane word of those flits is one. Symbol errors practically never turn
data into a training word, whose 64-bit sync pattern and 32-bit check must
both be right, so 16 such flits in a row retrain us even with
``retrain_bad_flits`` at 0. For example, with ``retrain_bad_flits`` at 0 on
our side and ``retrain_req`` written at the partner while nothing is in
flight, the partner's TS_LOCK columns fill 16 of our flits in 32 lane clock
cycles at x4, we retrain, and both sides meet again in lock.

A receive lane may take no word for a while (valid low) with its lock and
signal detect up. The other lanes of the width keep delivering, and their
words wait in the aligner until the quiet lane delivers the matching ones.
The aligner holds 20 words per lane, so such a gap is absorbed as long as no
lane of the width gets more than 20 words ahead of the quiet lane, counting
the skew that was there before the gap. A lane that holds 20 words and
delivers another overruns its buffer, the aligner loses deskew and framing,
and training retrains with the lock loss event. No other cause would catch
this, because the lane keeps its lock and no flit is framed. Measured at the
PHY ports, where the lane FIFOs can move one lane's words against another's
by a core cycle, a lead of skew plus gap of up to 16 words is always absorbed
and a lead of more than 22 words always retrains. Between the two the outcome
depends on the clock phases, as for the skew in lock. For example, with the
lanes arriving up to 3 words apart, a gap of 12 lane cycles on the latest
lane is absorbed, and a gap of 20 retrains.

Fresh handshake
---------------

The rule is given in `Restart after a core reset`_. In training words the
fresh side sets flag fresh until it sees fresh_ack, and the partner sets
fresh_ack from the first word with fresh it sees until it has entered active
and written its marker. While it sets fresh_ack, the partner advertises E = 0,
because it restarts its receiver on entering active. Both flags are kept
across failed trainings. After a core reset of both ends, each end is the
other's fresh partner, and ``partner_fresh`` pulses at both.

Timeouts
--------

``train_timeout`` is in core cycles and applies to each step as described
above. Zero turns every training timeout off, and training then waits in its
current step.
