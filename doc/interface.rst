=================================
Caddis-LL interface specification
=================================

Caddis-LL is a flit-mode link layer for a four-lane chip-to-chip port running
64 Gb/s per lane. It takes messages from AXI4-Stream channels, packs them into
256-byte flits with 224 bytes of payload, protects each flit with a CRC-64 and
four interleaved Reed-Solomon codewords, and stripes the flits over the PHY
lanes. The receiver corrects what the FEC can fix, drops flits that fail the
CRC, gets them resent from the sender's replay buffer and puts everything back
in sequence before it rebuilds the messages. Acknowledgements, NAKs and
channel credits travel in the link control word of each flit going the other
way.

A link is two instances of ``cll_link`` joined by their PHY lanes. This
document gives what is seen at the ports and registers of one instance and
what crosses the lanes between the two, in enough detail to build a checker
from it.

Guarantees
==========

The link gives the following guarantees at its message ports:

- Every message accepted at a slave port is delivered once at the partner's
  master port of the same channel, in the order of acceptance within that
  channel, across CRC failures, replays, retrains and width changes. The only
  exception is a core reset of either end, which loses the messages in flight
  (see `Clocks and resets`_).
- No payload that the FEC failed to fix reaches a master port. Such a flit
  fails the CRC and is replayed.
- A sender never places more slots of a channel in flight than the
  receiver's channel buffer can hold.
- A replay buffer entry is freed only when a cumulative ack covers it.
- Under backlog, with credit and replay space available, a flit leaves every
  flit time. Packing, replay insertion and credit return add no idle flits.

There is no ordering between channels.

Configuration
=============

.. list-table::
   :header-rows: 1
   :widths: 16 26 9 20 29

   * - Name
     - Set by
     - Default
     - Legal values
     - Meaning
   * - MAX_LANES
     - ``+define+CLL_MAX_LANES=N``
     - 4
     - 2, 4, 8
     - Physical lanes, and the core beat is 256 bits per lane
   * - NUM_VC
     - ``+define+CLL_NUM_VC=N``
     - 4
     - 2 to 8
     - Message channels
   * - REPLAY_DEPTH
     - ``cll_link`` parameter
     - 128
     - power of two, 32 to 256
     - Replay buffer size in flits, which is also the transmit window
   * - REORDER_DEPTH
     - ``cll_link`` parameter
     - 128
     - power of two, 32 to 256
     - Reorder buffer size in flits
   * - RX_VC_SLOTS
     - ``cll_link`` parameter
     - 512
     - power of two, 32 to 512
     - Receive buffer of each channel in 16-byte slots

MAX_LANES and NUM_VC are macros because they change the widths of the shared
types in ``cll_pkg``. The three sizes are module parameters, so the two ends of
a link in one simulation can be built with different sizes. Both ends must be
built with the same NUM_VC. When the sender's REPLAY_DEPTH is larger than the
receiver's REORDER_DEPTH, the receiver falls back to go-back-N more often but
nothing is lost.

The run-time settings (timers, limits, lane disables) are registers and are
listed in `Registers`_.

Ports
=====

Each port belongs to one clock domain and is sampled or driven on the rising
edge of that clock. Per-channel and per-lane ports are packed arrays, with
channel v or lane l at index v or l.

Clock and reset inputs
----------------------

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 14 50

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - clk_i
     - in
     - 1
     - core
     - Core clock, 360 MHz
   * - rst_ni
     - in
     - 1
     - asynchronous
     - Core reset, active low
   * - lane_clk_i
     - in
     - 1
     - lane
     - Lane clock shared by all lanes, 250 MHz
   * - lane_rst_ni
     - in
     - 1
     - asynchronous
     - Lane reset, active low

Message transmit
----------------

One AXI4-Stream slave per channel.

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 8 50

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - s_axis_tvalid_i
     - in
     - NUM_VC
     - core
     - TVALID
   * - s_axis_tready_o
     - out
     - NUM_VC
     - core
     - TREADY
   * - s_axis_tdata_i
     - in
     - NUM_VC x 512
     - core
     - TDATA, slot k at bits 128k+127:128k
   * - s_axis_tkeep_i
     - in
     - NUM_VC x 64
     - core
     - TKEEP, the bits of slot k at 16k+15:16k
   * - s_axis_tlast_i
     - in
     - NUM_VC
     - core
     - TLAST, set on the last word of a message

Message receive
---------------

One AXI4-Stream master per channel.

.. list-table::
   :header-rows: 1
   :widths: 18 8 16 8 50

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - m_axis_tvalid_o
     - out
     - NUM_VC
     - core
     - TVALID
   * - m_axis_tready_i
     - in
     - NUM_VC
     - core
     - TREADY
   * - m_axis_tdata_o
     - out
     - NUM_VC x 512
     - core
     - TDATA, slot k at bits 128k+127:128k
   * - m_axis_tkeep_o
     - out
     - NUM_VC x 64
     - core
     - TKEEP, whole slots from slot 0
   * - m_axis_tlast_o
     - out
     - NUM_VC
     - core
     - TLAST, set on the last word of a message

PHY
---

.. list-table::
   :header-rows: 1
   :widths: 18 8 18 14 42

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - phy_tx_data_o
     - out
     - MAX_LANES x 256
     - lane
     - Transmit word of each physical lane
   * - phy_tx_valid_o
     - out
     - MAX_LANES
     - lane
     - Transmit word valid
   * - phy_rx_data_i
     - in
     - MAX_LANES x 256
     - lane
     - Receive word of each physical lane
   * - phy_rx_valid_i
     - in
     - MAX_LANES
     - lane
     - Receive word valid
   * - phy_lock_i
     - in
     - MAX_LANES
     - asynchronous
     - Receiver locked, synchronized into the core
   * - phy_sig_det_i
     - in
     - MAX_LANES
     - asynchronous
     - Signal detected, synchronized into the core
   * - phy_rst_req_o
     - out
     - MAX_LANES
     - lane
     - PHY lane reset request, held until acknowledged
   * - phy_rst_ack_i
     - in
     - MAX_LANES
     - asynchronous
     - PHY lane reset acknowledge, synchronized into the core

A lane word is taken only in a cycle with its valid bit set. Received lanes may
be skewed against each other by up to MAX_SKEW_WORDS (16) words, which the
aligner removes.

Control
-------

APB4 slave and interrupt, core clock.

.. list-table::
   :header-rows: 1
   :widths: 18 8 10 8 56

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - psel_i
     - in
     - 1
     - core
     - PSEL
   * - penable_i
     - in
     - 1
     - core
     - PENABLE
   * - pwrite_i
     - in
     - 1
     - core
     - PWRITE
   * - paddr_i
     - in
     - 12
     - core
     - PADDR, byte address of a 32-bit register
   * - pprot_i
     - in
     - 3
     - core
     - PPROT, not decoded
   * - pwdata_i
     - in
     - 32
     - core
     - PWDATA
   * - pstrb_i
     - in
     - 4
     - core
     - PSTRB, byte enables of a write
   * - prdata_o
     - out
     - 32
     - core
     - PRDATA
   * - pready_o
     - out
     - 1
     - core
     - PREADY
   * - pslverr_o
     - out
     - 1
     - core
     - PSLVERR
   * - irq_o
     - out
     - 1
     - core
     - Interrupt, a level, active high

Message ports
=============

A message is a sequence of 16-byte slots. A word on a slave port carries up to
four slots, and slot k of a word is TDATA bits 128k+127:128k with TKEEP bits
16k+15:16k. A slot is kept when its 16 keep bits are all set and null when they
are all clear. The source must not drive a slot with only some keep bits set.
If it does, the slot is carried as a kept slot and a simulation assertion
reports it.

On the slave ports:

- Null slots are dropped wherever they sit in the word. The kept slots of a
  word join the message in order of slot index.
- TLAST closes the message. A message is normally 16 to 256 bytes (1 to 16
  kept slots).
- A longer message is counted and logged as a long message and is carried as
  received.
- A word with no kept slot and TLAST set ends the open message of that
  channel, even when it arrives many flit times after the message's last kept
  slot.
- A message with no kept slot at all (a word with no kept slot and TLAST set
  while no message is open) is dropped, counted and logged as an empty
  message.
- TDATA of null slots is ignored.
- TREADY of a channel can be low while that channel's credit does not cover
  the kept slots of the offered word or its flit buffers are full. It is low
  while the core is in reset.

On the master ports:

- TKEEP marks one to four whole slots, always starting at slot 0.
- A word never holds slots of two messages, and TLAST is set on the word that
  carries the last slot of a message.
- The slots of a message arrive in the order they were sent. The division into
  words may differ from the one at the slave port, and a word inside a message
  can carry fewer than four slots when the following slots have not yet
  arrived.
- TDATA outside the kept slots is undefined.
- The only word with no kept slot is the closing word of a message truncated
  at a partner restart (see `Restart after a core reset`_).

Flit format
===========

A flit is 256 bytes. Byte i sits at bits 8i+7:8i of a flit vector.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0 to 223
     - Payload, slot k (0 to 13) at bytes 16k to 16k+15
   * - 224 to 231
     - Link control word (LCW), byte 224 holds LCW bits 7:0
   * - 232 to 239
     - CRC-64 over bytes 0 to 231, byte 232 holds CRC bits 63:56
   * - 240 to 255
     - Reed-Solomon parity of the four codewords

A data flit carries slots of one channel only, in slots 0 to slot_count-1.
Unused slots are zero. An idle flit has is_data, slot_count, slot_vc,
slot_last and the whole payload at zero. Each flit, data or idle, new or
replayed, gets current ack, NAK and credit fields when it is sent, so the CRC
and parity are computed after the LCW is filled in.

Link control word
-----------------

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 0
     - is_data
     - 1 for a data flit, 0 for an idle flit
   * - 10:1
     - seq
     - Data flit: its sequence number. Idle flit: the next number the sender
       will assign
   * - 20:11
     - ack
     - Last sequence number released in order by this side's receiver (E-1
       modulo 1024, so 1023 after reset)
   * - 30:21
     - nak_seq
     - Sequence number asked for again. Equal to ack when no NAK is carried
   * - 31
     - nak_gbn
     - 1 asks for go-back-N from nak_seq, 0 for that flit alone. Zero when no
       NAK is carried
   * - 34:32
     - credit_vc
     - Channel whose credit is carried, below NUM_VC
   * - 42:35
     - credit
     - Cumulative receive credit of credit_vc in units of four slots, modulo
       256
   * - 45:43
     - slot_vc
     - Channel of all used slots, below NUM_VC
   * - 49:46
     - slot_count
     - Used slots, 1 to 14 in a data flit and 0 in an idle flit
   * - 63:50
     - slot_last
     - Bit 50+k set when slot k ends a message

A message may start in one data flit and end in a later one. The slots of a
channel, taken over its data flits in sequence order, form one stream in which
slot_last marks the message ends.

CRC-64
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Parameter
     - Value
   * - Polynomial
     - 0x42F0E1EBA9EA3693 (ECMA-182)
   * - Initial value
     - all ones
   * - Final XOR
     - all ones
   * - Input and output reflection
     - none
   * - Check value of ASCII "123456789"
     - 0x62EC59E3F1A4F00A

These are the CRC-64/WE parameters. The CRC runs over bytes 0 to 231 in byte
order, each byte most significant bit first, and is stored big-endian in bytes
232 to 239.

Reed-Solomon code
-----------------

Each flit holds four interleaved RS(64,60) codewords over GF(2^8) with
primitive polynomial 0x11D and alpha = 0x02. Symbol j (0 to 63) of codeword c
(0 to 3) is flit byte 4j+c, and it is the coefficient of x^(63-j), so symbol 0
has the highest degree. Symbols 60 to 63 are the parity, held in bytes 240 to
255 (symbol j of codeword c in byte 240+4(j-60)+c). The code is systematic.
The parity is the remainder of m(x) x^4 modulo the generator below, where a
stands for alpha::

   g(x) = (x - 1)(x - a)(x - a^2)(x - a^3)
        = x^4 + 0x0F x^3 + 0x36 x^2 + 0x78 x + 0x40

and the syndromes are S_i = c(a^i) for i = 0 to 3. This is the encoding of
``reedsolo.RSCodec(nsym=4, nsize=255, fcr=0, prim=0x11d, generator=2,
c_exp=8)`` applied to the 60 message symbols of a codeword, listed from
symbol 0.

The decoder corrects up to two symbol errors in each codeword. A codeword with
nonzero syndromes and no solution of at most two errors at positions 0 to 63
is uncorrectable, and so is one whose solution places an error outside those
positions. A flit is good when no codeword is uncorrectable and the CRC over
the corrected bytes 0 to 231 passes. The status of each received flit counts
the corrected symbols.

For example, take a flit whose bytes 0 to 231 hold the values 0x00 to 0xE7
(byte i = i). Its CRC and parity bytes are::

   bytes 232..239  d9 e4 8a 7c 39 e3 fc 3a
   bytes 240..255  38 fc 53 8b 46 f8 3a 61 59 52 d6 7e c3 55 cd d6

Bursts on a lane
~~~~~~~~~~~~~~~~

A lane word is always 32 consecutive flit bytes starting at a multiple of four
(see `Lane striping`_). The bytes on a lane therefore step through codewords
0, 1, 2, 3, 0, 1 and so on at every width, across word and flit boundaries,
and a burst of up to 8 consecutive bytes on one lane puts at most two symbols
into any codeword. Three bursts of 8 bytes, given as flit bytes and the
codeword symbols they hit:

.. list-table::
   :header-rows: 1
   :widths: 8 22 30 40

   * - Width
     - Where
     - Flit bytes
     - Symbols hit (codeword: symbols)
   * - x4
     - lane 2, word 1, lane bytes 5 to 12
     - 197 to 204
     - 0: 50, 51. 1: 49, 50. 2: 49, 50. 3: 49, 50
   * - x2
     - lane 1, last 4 bytes of word 0 and first 4 of word 1
     - 60 to 63, 96 to 99
     - every codeword: 15, 24
   * - x1
     - lane 0, last 6 bytes of word 7 and first 2 of the next flit
     - 250 to 255, then bytes 0 and 1 of the next flit
     - 2: 62, 63. 3: 62, 63. 0: 63 and next flit 0. 1: 63 and next flit 0

Lane striping
-------------

The flit is cut into eight segments of 32 bytes (segment s is bytes 32s to
32s+31), each one lane word. At link width W, segment s travels on logical
lane s mod W as that lane's word s div W of the flit, and byte k of the lane
word (bits 8k+7:8k) is flit byte 32s+k. On each lane the words of one flit
follow each other, and the next flit follows directly.

.. list-table:: Logical lane / word of each segment
   :header-rows: 1
   :widths: 12 18 16 16 16 16

   * - Segment
     - Bytes
     - x8
     - x4
     - x2
     - x1
   * - 0
     - 0 to 31
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 0 / 0
   * - 1
     - 32 to 63
     - 1 / 0
     - 1 / 0
     - 1 / 0
     - 0 / 1
   * - 2
     - 64 to 95
     - 2 / 0
     - 2 / 0
     - 0 / 1
     - 0 / 2
   * - 3
     - 96 to 127
     - 3 / 0
     - 3 / 0
     - 1 / 1
     - 0 / 3
   * - 4
     - 128 to 159
     - 4 / 0
     - 0 / 1
     - 0 / 2
     - 0 / 4
   * - 5
     - 160 to 191
     - 5 / 0
     - 1 / 1
     - 1 / 2
     - 0 / 5
   * - 6
     - 192 to 223
     - 6 / 0
     - 2 / 1
     - 0 / 3
     - 0 / 6
   * - 7
     - 224 to 255
     - 7 / 0
     - 3 / 1
     - 1 / 3
     - 0 / 7

Logical lane l is sent on physical lane ``tx_lane_map[l]`` and received from
physical lane ``rx_lane_map[l]``. Training sets both maps, which is how lane
reversal and degraded widths are handled (see `Link training`_). While the
link is active, the lanes of the width carry a word in each lane clock cycle
and the other lanes send nothing (valid low).

Core beat
---------

Inside the core a flit moves as beats of 256 bits per lane, so the beat is the
same at all link widths and only the lane adapter knows the width. Beat b
holds bytes BEAT_BYTES*b to BEAT_BYTES*(b+1)-1, and its data bits 8j+7:8j hold
byte BEAT_BYTES*b+j. The LCW, CRC and parity are always in the last beat.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - MAX_LANES
     - Beat bits
     - Beat bytes
     - Beats per flit
     - Flit every
   * - 2
     - 512
     - 64
     - 4
     - 4 core cycles
   * - 4
     - 1024
     - 128
     - 2
     - 2 core cycles
   * - 8
     - 2048
     - 256
     - 1
     - 1 core cycle

Beats move between units as a valid-qualified stream with first and last
markers and no ready. Beats of one flit need not be in consecutive cycles, and
beats of different flits never interleave.

Protocol
========

Sequence numbers and window
---------------------------

Sequence numbers are 10 bits and all arithmetic on them is modulo 1024. Below,
"a is d ahead of b" means d = (a - b) mod 1024. Each new data flit takes the
next number. Idle flits carry the next number without using it and are not
stored or replayed, so a receiver sees a lost data flit from the idle flits
that follow it even when traffic stops.

The sender keeps each data flit it has sent until an ack covers it. These are
the unacknowledged flits, and there are at most REPLAY_DEPTH of them (always
fewer than 512). A new data flit is sent only while there are fewer than
REPLAY_DEPTH. The replay buffer entry of a flit is seq mod REPLAY_DEPTH.

Acknowledgement
---------------

The ack field is cumulative. It names the last number the receiver has
released in order, and it covers that flit and all earlier ones. An ack that
is ahead of the sender's last acknowledged number by no more than the number
of unacknowledged flits retires the covered flits and frees their entries. An
ack equal to the last acknowledged number changes nothing. Any other ack is
ignored and counted as a transmit protocol error. Because the field is
cumulative, a lost or corrupted flit loses no acknowledgement.

The sender uses the ack, NAK and credit fields of each good flit it receives,
data or idle, duplicate or not. When one flit carries both an ack and a NAK,
the ack is applied first.

NAK and replay
--------------

A NAK is carried when nak_seq differs from ack. It always names a number that
the receiver has not yet released. With nak_gbn at 0 the sender resends that
one flit. With nak_gbn at 1 it resends that flit and all later ones it has
sent, in order (go-back-N). A NAK whose number is not among the
unacknowledged flits is ignored and counted as a transmit protocol error.
Each outgoing flit carries at most one NAK, and the receiver sends its queued
NAKs oldest first.

A resent flit keeps its sequence number, slot map and payload, and gets
current ack, NAK and credit fields. Once per flit slot the sender picks a
replay first, then a new data flit if the packer offers one and the window has
room, and otherwise an idle flit.

Receiver and reorder buffer
---------------------------

A flit that fails the CRC or is uncorrectable is dropped whole, link control
included, and counted. The loss shows up through the sequence numbers of later
good flits.

The receiver keeps E, the next expected number, and R, the oldest number not
yet released to the unpacker. R equals E when the reorder buffer holds nothing
and no release is under way, and E is at most REORDER_DEPTH ahead of
R. Stored flits sit at entry seq mod REORDER_DEPTH. A good data flit with
sequence number s is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Action
   * - s = E, reorder buffer empty and no release under way
     - Pass the flit straight to the unpacker and advance E by one
   * - s = E, flits stored or still being released, and s less than
       REORDER_DEPTH ahead of R
     - Store the flit, advance E past it and the stored successors that follow
       it without a gap, and release them in order after the flits already
       being released
   * - s is 1 to 511 ahead of E and less than REORDER_DEPTH ahead of R
     - Store the flit unless that number is already stored, in which case
       discard it as a duplicate. Queue a NAK for each number from E to s-1
       that is neither stored nor already NAKed
   * - s is 0 to 511 ahead of E and at least REORDER_DEPTH ahead of R
     - Drop the flit and queue one go-back-N NAK for E (reorder overflow)
   * - s is 512 to 1023 ahead of E (that is, behind E)
     - Discard as a duplicate

A good idle flit whose seq is 1 to 511 ahead of E shows that the numbers from
E to seq-1 were sent. Those that are less than REORDER_DEPTH ahead of R and
neither stored nor already NAKed are queued for a NAK. Released flits
leave to the unpacker whole and in sequence order, and the ack field this side
sends is the last number released.

For example, with E = R = 100, flit 100 is lost and flits 101 to 140 arrive
good. Flit 101 queues a NAK for 100, and 101 to 140 are stored. When the
replay of 100 arrives it is stored too, E moves to 141, and 100 to 140 are
released in order.

Re-NAK and replay timer
-----------------------

A number that is still missing one re-NAK interval (register ``renak_interval``,
in core cycles, set longer than the round trip) after it was last queued for a
NAK is queued again and counted as a re-NAK. Lost NAKs and lost replays
therefore recover together within about one interval.

The sender's replay timer (register ``replay_timeout``, in core cycles) runs
while any flit is unacknowledged. It restarts when the ack moves and when the
oldest unacknowledged flit is resent. On expiry the oldest unacknowledged flit
is resent alone and a replay timeout is counted. The timer is the backstop for
a link on which nothing comes back.

The sender counts how often the oldest unacknowledged flit has been resent,
by NAK, go-back-N or timer. The count is cleared when the ack moves past that
flit and when the link resumes after a retrain. A count above register
``replay_limit`` starts a retrain, and the replay buffer and sequence state are
kept across it.

Retrain and resume
------------------

Retrain keeps the sequence, replay, reorder, NAK and credit state of both
sides. When it starts, the lane FIFOs, the transmit pipeline after the flit
mux and the receive pipeline up to the reorder engine are emptied, so flits in
those places are lost and their feedback with them. During configure each side
advertises its E. On entering active each sender frees all replay entries
below the partner's E and resends go-back-N from it. A partner E that is not
among the unacknowledged flits or the next number is ignored and counted as a
transmit protocol error. No message is lost or repeated across a retrain.

The causes of retrain, the states and the width change are in `Link
training`_.

Credits
-------

Credits are counted in slots, per channel, with 10-bit counters modulo 1024.

The receiver counts ``freed``, the slots of the channel that have left its
master port, and advertises the credit (RX_VC_SLOTS + freed) / 4 modulo 256 in
units of four slots. The credit fields of outgoing flits rotate over the
channels, one channel per flit sent (data or idle, new or replayed), so each
channel's credit is refreshed every NUM_VC flits. A lost or corrupted flit
loses no credit because the next field for that channel is cumulative.

The sender keeps ``sent``, the slots it has placed in flits for the channel,
and ``limit``, four times the last credit received for it. The available
credit is (limit - sent) mod 1024 compared as an unsigned number, and it is
always between 0 and 512. A channel may place n slots while the available
credit is at least n, and credit is taken when a slot enters a flit buffer.
The available credit is zero after reset until the first credit field for the
channel arrives. RX_VC_SLOTS is at least 32, so a fresh link always offers a
whole flit.

For example, at RX_VC_SLOTS = 512 a fresh receiver advertises credit 128, so
limit = 512 and the sender may place 512 slots. After 512 slots sent and 100
freed the credit is (512 + 100) / 4 = 153, limit = 612 and 100 slots are
available.

Packing and arbitration
-----------------------

Packing is done per channel. The kept slots of each accepted word are
placed in the channel's open flit buffer at the next free slot, and a message
that does not fit continues in the channel's next flit buffer. A channel has
at least two flit buffers, so it keeps filling while a finished flit waits.

The last slot received of a message whose TLAST has not arrived is held back
until the next word of that channel shows whether the message ends there.
This keeps the end bit correct when a word with no kept slot and TLAST set
comes later.

A flit buffer becomes eligible for arbitration when it is full, or when it
cannot grow because its port has nothing to add in that cycle or its credit
has run out. An eligible flit that is not full keeps taking slots until it is
granted. The arbiter grants eligible flits round robin over the channels, and
when no channel has one it grants a non-empty open flit in the same order, so
a message under light traffic waits at most one flit time. Under backlog every
granted flit is full. A slot arriving in the cycle its flit is granted goes to
the channel's next flit buffer.

Flit issue
----------

Nothing is sent while the link is not active. While it is active the
sequencer issues a flit whenever the lane adapter can take one, so the lanes
do not run dry. The flits queued between the flit mux and the PHY are limited
to what keeps the PHY from running dry at each width, about four or five at
x4. A longer queue would add to the ack round trip and push the replay loop
past the 128-flit window at a 400 ns round trip.

Restart after a core reset
--------------------------

A side whose core was reset has lost its sequence, replay, reorder and credit
state. It sets the fresh flag in its training words and keeps it set across
failed trainings until it sees fresh_ack in the partner's training words. The
partner restarts when it sees fresh, then advertises E = 0 and sends
fresh_ack. Restarting again while the fresh side still shows fresh does no
harm, because the partner cannot have gone active in between. No start marker
is sent until the fresh side has seen fresh_ack. The partner's units drop
their old state when it enters active, where ``partner_fresh`` pulses together
with ``resume``.

The restarting partner does the following:

- The sender discards its replay buffer contents (counted as transmit fresh
  discards) and starts again from sequence number 0.
- The receiver discards its reorder buffer contents (counted as receive fresh
  discards) and starts again with E = 0.
- The packer empties all flit buffers and drops the rest of any message
  whose TLAST it has not yet accepted, so no tail of a half-sent message can
  reach the fresh side. The port keeps accepting the words of such a message
  and drops them up to and including the one with TLAST. TREADY is low in
  the cycle of the restart. A restart that drops anything is counted once as
  messages dropped at restart and logged.
- The credit manager sets ``sent`` to zero for all channels and packs nothing
  for a channel until that channel's first new credit field arrives. No slot
  is outstanding at that point because the flit buffers are empty. It also
  rebases its receive accounting so that the advertised limit equals
  RX_VC_SLOTS minus the slots its channel buffer holds.
- The unpacker closes any message of the old partner whose end will never
  come. The newest buffered slot of such a message gets the end mark, so the
  message leaves with TLAST on that slot's word. If all received slots of it
  have already left the port, the port sends one word with TKEEP all clear and
  TLAST set. Each truncated message is counted and logged.

Complete messages already in the channel buffers are still delivered.

Training word
=============

Training words are lane words of 256 bits, with byte 0 at bits 7:0.

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Bytes
     - Field
     - Content
   * - 0 to 7
     - sync
     - TS_SYNC = 0x1E78E1875A3CC3A5, little-endian (byte 0 = 0xA5)
   * - 8
     - type
     - 1 lock, 2 config, 3 start
   * - 9
     - lane
     - Physical transmit lane
   * - 10 to 11
     - index
     - Running index, little-endian, equal on all lanes in one column and
       one higher in the next column
   * - 12
     - rx_lane_mask
     - Physical receive lanes this side has locked
   * - 13
     - max_lanes
     - MAX_LANES of the sender
   * - 14
     - num_vc
     - NUM_VC of the sender
   * - 15
     - replay_depth_log2
     - log2 of REPLAY_DEPTH
   * - 16
     - reorder_depth_log2
     - log2 of REORDER_DEPTH
   * - 17
     - flags
     - Bit 0 fresh, bit 1 fresh_ack, bit 2 rx_ready, other bits zero
   * - 18 to 19
     - expected_seq
     - E of the sender's receiver, little-endian, 10 bits used
   * - 20
     - width
     - Link width in lanes
   * - 21 to 27
     - reserved
     - Zero
   * - 28 to 31
     - check
     - CRC-32 of bytes 0 to 27 as ``zlib.crc32`` computes it, little-endian

A word is a valid training word when its sync pattern and check are both
right. While the link is active, a lane word counts as a training word only
inside a flit that failed its CRC, because a payload may hold any bytes,
including a valid training word.

.. include:: interface_training.rst

Clocks and resets
=================

.. list-table::
   :header-rows: 1
   :widths: 10 22 14 54

   * - Domain
     - Clock
     - Reset
     - Holds
   * - core
     - clk_i, 360 MHz
     - rst_ni
     - Everything except the lane side of the lane FIFOs, including the APB
       registers
   * - lane
     - lane_clk_i, 250 MHz
     - lane_rst_ni
     - The PHY ports and the lane side of the lane FIFOs, both directions

Each reset is asserted asynchronously and released through a two-flop
synchronizer in its domain, so the logic behind it leaves reset two rising
edges of its clock after the reset input rises. Each lane FIFO
is emptied on both sides when either side is reset.

No port accepts a transfer while the logic behind it is in reset:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Port
     - Core in reset
     - Lane in reset
   * - s_axis_tready_o
     - low
     - normal operation
   * - m_axis_tvalid_o
     - low
     - normal operation
   * - pready_o
     - low
     - normal operation
   * - irq_o
     - low
     - normal operation
   * - phy_tx_valid_o
     - low
     - low
   * - phy_rx_data_i
     - discarded
     - discarded

A core reset alone loses the messages in flight on that side, returns the
registers and counters to their reset values and makes the next training
fresh, so the partner restarts as described in `Restart after a core reset`_.
After it ends, each slave port keeps TREADY low until its channel has received
a credit field, and a word offered in the first cycle waits for that. An APB
transfer in the first cycle after the reset completes normally.

A lane reset alone empties the lane FIFOs from both sides and sends an active
link through retrain. The core keeps its state, the message ports keep
working within their credit, and no message is lost or repeated. Lane words
that arrive during or right after a lane reset are discarded until the
aligner locks again.

Both resets together act as a core reset.

.. include:: registers.rst

Errors
======

Each error increments a counter, and the serious ones also write an error log
entry and set their interrupt status bit. Counters saturate. `Registers`_ gives
the counter and log layout.

.. list-table::
   :header-rows: 1
   :widths: 18 14 26 18 8 8

   * - Event
     - Detected by
     - Effect
     - Counter
     - Log
     - IRQ
   * - CRC failure
     - CRC checker
     - Flit dropped, loss found from the next good number
     - CRC failures
     - no
     - no
   * - FEC uncorrectable
     - FEC decoder
     - Flit dropped, loss found from the next good number
     - uncorrectable flits
     - no
     - no
   * - FEC correction
     - FEC decoder
     - Flit used with corrected bytes
     - corrected symbols, per symbol
     - no
     - no
   * - Duplicate flit
     - reorder engine
     - Discarded, feedback fields used
     - duplicates
     - no
     - no
   * - Reorder overflow
     - reorder engine
     - Flit dropped, go-back-N NAK for E
     - reorder overflows
     - no
     - no
   * - Number still missing after the re-NAK interval
     - reorder engine
     - NAKed again
     - re-NAKs
     - no
     - no
   * - Ack, NAK or resume number outside the window
     - sequencer
     - Ignored
     - transmit protocol errors
     - yes
     - yes
   * - Good idle flit whose seq is behind E
     - reorder engine
     - Its seq is ignored, its feedback fields are used
     - receive protocol errors
     - yes
     - yes
   * - Channel buffer overflow
     - unpacker
     - Excess slots dropped
     - channel buffer overflows
     - yes
     - yes
   * - Message over 256 bytes
     - packer
     - Carried as received
     - long messages
     - yes
     - yes
   * - Message with no kept slot
     - packer
     - Dropped
     - empty messages
     - yes
     - yes
   * - Replay timeout
     - sequencer
     - Oldest unacknowledged flit resent
     - replay timeouts
     - no
     - no
   * - Replay count over the limit
     - sequencer
     - Retrain
     - replay limit events
     - yes
     - yes
   * - Lock or signal loss on an active lane
     - link training
     - Retrain
     - lock losses
     - yes
     - yes
   * - Bad flits with training words, retrain_bad_flits in a row
     - link training
     - Retrain
     - retrains
     - no
     - no
   * - Training failure at a width above x1
     - link training
     - Next narrower width
     - training failures, degrades
     - yes
     - yes
   * - Training failure at x1
     - link training
     - Link down
     - training failures, link down
     - yes
     - yes
   * - Partner restart, replay contents discarded
     - sequencer
     - Flits discarded
     - transmit fresh discards, per flit
     - yes
     - yes
   * - Partner restart, reorder contents discarded
     - reorder engine
     - Flits discarded
     - receive fresh discards
     - yes
     - yes
   * - Partner restart, message rest dropped at the packer
     - packer
     - Dropped
     - messages dropped at restart
     - yes
     - yes
   * - Partner restart, message truncated at a master port
     - unpacker
     - TLAST forced
     - truncated messages
     - yes
     - yes

A channel buffer overflow and a protocol error cannot happen between two
correct ends, because credits and the window prevent them. They are counted so
that a broken partner shows up.

Contention
==========

The table lists the places where two requests can meet on one address or
resource in the same cycle, and the outcome. Where the table says the order is
free, a checker must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - APB write to a counter in the cycle it increments
     - The write wins and that cycle's increment is lost
   * - APB read of a counter in the cycle it increments
     - Order free. The read returns the value before or after the increment
   * - Counter at its maximum
     - Stays at 0xFFFFFFFF, also when several events arrive in one cycle
   * - Interrupt status bit cleared by a write in the cycle its event occurs
     - The bit stays set
   * - Error log read and a new entry in one cycle
     - Both take effect. The read returns the oldest entry and the new entry
       is kept
   * - NAK and replay timer expiry in one cycle
     - Both are served, in either order. When both name the oldest
       unacknowledged flit it may go out once or twice, and the receiver
       discards a second copy as a duplicate
   * - NAK for a flit that is already queued for replay
     - Order free. The flit may be sent once more, and the receiver discards
       the extra copy as a duplicate
   * - Ack covering a flit that is queued for replay
     - The entry is freed. A replay not yet issued is dropped, and one already
       issued is discarded by the receiver as a duplicate
   * - Ack and NAK in the same received flit
     - The ack is applied first and the NAK is checked against the new window
   * - Ack arriving in the cycle retrain starts
     - The ack is applied. Feedback of flits still in the receive pipeline is
       lost with them, and the resume from the partner's E frees what it
       would have freed
   * - Slot arriving at the packer in the cycle its flit is granted
     - The slot goes to the channel's next flit buffer
   * - Credit taken and credit field received for one channel in one cycle
     - Both take effect
   * - Credit field arriving in the cycle of a partner restart
     - The restart takes effect first and the field counts for the new
       accounting. Any flit received after the flush at retrain start comes
       from the restarted partner
   * - Word offered at a slave port in the cycle of a partner restart
     - Not accepted, because TREADY is low in that cycle
   * - Duplicate of a flit that is being released
     - Discarded as a duplicate, and the released copy is delivered once
   * - Read and write of one RAM row in one cycle
     - Does not occur. The replay RAM is touched at one pipeline stage only,
       and the reorder RAM and channel buffer banks read a row only after it
       was written. The RAM wrappers assert it
   * - Several retrain causes in one cycle
     - One retrain, and each cause is counted
   * - Lane loss during a replay
     - Retrain with the replay state kept. After training the sender resends
       go-back-N from the partner's E at the new width, and nothing is lost
   * - Core and lane reset together
     - Acts as a core reset
