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
- A longer message is carried as received. It is counted and logged as a
  long message, reported in the cycle in which the word that carries its
  17th kept slot is accepted.
- A word with no kept slot and TLAST set ends the open message of that
  channel, even when it arrives many flit times after the message's last kept
  slot.
- A message with no kept slot at all (a word with no kept slot and TLAST set
  while no message is open) is dropped, counted and logged as an empty
  message.
- A word with no kept slot and TLAST clear is accepted and does nothing.
  Neither it nor the word of an empty message holds back the channel's open
  flit (see `Packing and arbitration`_).
- TDATA of null slots is ignored.
- TREADY of a channel is high when the channel's available credit covers the
  kept slots of the offered word (0 to 4) and its flit buffers have room for
  the slots the word places. It is computed from TKEEP and TLAST and never
  from TVALID, so it can change while TVALID is low.
- TREADY is low while the core is in reset and in the cycle of a partner
  restart. It is high while the rest of a message dropped at a partner restart
  is discarded (see `Restart after a core reset`_).

On the master ports:

- TKEEP marks one to four whole slots, always starting at slot 0.
- A word never holds slots of two messages, and TLAST is set on the word that
  carries the last slot of a message.
- The slots of a message arrive in the order they were sent. Every word
  carries exactly four slots except the last word of a message, which carries
  one to four, so the division into words may differ from the one at the slave
  port. A word waits until its four slots or the message end have arrived.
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
replayed, gets current ack, NAK and credit fields when it is sent, and its CRC
and parity cover the fields as sent.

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
     - Last sequence number released to the unpacker by this side's
       receiver, 1023 after reset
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
"a is d ahead of b" means d = (a - b) mod 1024, and a number 512 to 1023 ahead
is called 1 to 512 behind. Each new data flit takes the next number. Idle
flits carry the next number without using it and are not stored or replayed,
so a receiver sees a lost data flit from the idle flits that follow it even
when traffic stops.

The sender keeps each data flit it has sent until an ack covers it. These are
the unacknowledged flits. A new data flit is sent only while there are fewer
than REPLAY_DEPTH of them, and REPLAY_DEPTH is at most 256, so the window
always stays below 512. The replay buffer entry of a flit is seq mod
REPLAY_DEPTH. The receiver treats a number equal to its E as the expected
flit, a number 1 to 511 ahead of E as a later flit, and a number 1 to 512
behind E as old. Because the window is below half the sequence space, a stale
replay is never taken for a new number.

Acknowledgement
---------------

The ack field is cumulative. It names the last number the receiver has
released to the unpacker, covers that flit and all earlier ones, and is 1023
after reset. It lags the receiver's E while stored flits wait for release, and
we keep it that way because it holds the partner's window inside the reorder
buffer. Because the field is cumulative, a lost or corrupted flit loses no
acknowledgement.

The sender measures each received ack against its last acknowledged number:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Ack ahead of the last acknowledged number by
     - Action
   * - 0
     - Nothing
   * - 1 to the number of unacknowledged flits
     - The covered flits are retired and their entries freed
   * - More, up to 511 (a number not yet sent)
     - Ignored and counted as a transmit protocol error
   * - 512 to 1023 (1 to 512 behind)
     - Ignored without a count

Acks behind the window are normal after a retrain. On resume the sender frees
every entry below the partner's E at once, while the partner's ack still names
its last released flit until its releases catch up.

The sender uses the ack, NAK and credit fields of each good flit it receives,
data or idle, duplicate or not. When one flit carries both an ack and a NAK,
the ack is applied first and the NAK is measured against the window that is
left.

NAK and replay
--------------

A NAK is carried when nak_seq differs from ack. With nak_gbn at 0 the sender
resends that one flit (a selective NAK). With nak_gbn at 1 it resends that
flit and all later ones it has sent, in order (go-back-N). A go-back-N NAK
that arrives during a go-back-N restarts it from the new number, and a
go-back-N whose next flit an ack has covered continues from the oldest
unacknowledged flit.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - nak_seq, after the ack is applied
     - Action
   * - An unacknowledged flit
     - A selective NAK enters the sender's NAK FIFO, unless the resend filter
       drops it (see `Resend filter`_). A go-back-N NAK starts a go-back-N
       from that flit
   * - The next number to be sent, or further ahead up to 511 ahead of the
       oldest unacknowledged flit
     - A selective NAK is ignored without a count, because the NAK of a
       failed flit can name a number that has not been sent yet (see `NAK of
       a failed flit`_). A go-back-N NAK for the next number asks for nothing
       and is ignored without a count. A go-back-N NAK further ahead is
       ignored and counted as a transmit protocol error
   * - 1 to 512 behind the oldest unacknowledged flit
     - Ignored without a count

The NAK FIFO holds four selective NAKs. A selective NAK that finds it full is
dropped, and the receiver's re-NAK asks again later. A NAK that reaches the
head of the FIFO after an ack has covered its flit is removed without a
resend, and its flit slot goes to the next source.

A resent flit keeps its sequence number, slot map and payload, and gets
current ack, NAK and credit fields. Once per flit slot the sender sends the
first of these that is waiting:

1. the flit at the head of the NAK FIFO,
2. a timer replay of the oldest unacknowledged flit,
3. the next flit of a go-back-N,
4. a new data flit, if the packer offers one and the window has room,
5. an idle flit.

Resend filter
~~~~~~~~~~~~~

The receiver sends each first NAK twice (see `NAK order and copy`_), and when
both arrive the second must not cost a second resend. The sender therefore
keeps the sequence numbers of the flits it resent in its last W issue slots,
whatever the cause of the resend (a selective NAK, the replay timer, a
go-back-N or the go-back-N of a resume). An issue slot is every flit the
sequencer issues, new, resent or idle. A selective NAK whose number is among
them is ignored. It does not enter the NAK FIFO and is not counted as a
protocol error, but it is still counted as a received NAK (TX_NAKS_RECEIVED).
A go-back-N NAK is never filtered. The window W depends on the trained width:
12 issue slots at x1, 14 at x2, 16 at x4 and 20 at x8. A NAK arriving in a
cycle is compared with the W flits issued before that cycle, so a resend
issued in the same cycle does not filter it. The record is emptied at
resume, because the flush of the retrain may have dropped the resends it
holds. A NAK dropped by the filter is the same as a lost NAK to every other
rule.

The window has to be longer than the copy's spacing and its jitter and
shorter than the round trip. The copy leaves the receiver at most 10 outgoing
flits after the first NAK (11 at x8), and both directions run at the same
width, so it arrives at most 10 flit times (11 at x8) after the first NAK did,
rounded up to whole core cycles, plus a cycle of clock phase. The resend
leaves at least one cycle after the first NAK arrived, so the copy arrives at
most ceil(10 flit times) cycles after the resend, or ceil(11 flit times) at
x8. A re-NAK that answers a resend comes at least one round trip after it,
and so does a renewal, counted from the resend that caused it. With the
specification's 400 ns round trip (144 core cycles, from a flit's last lane
word at the sender's PHY transmit port to the last lane word of the answering
flit at its PHY receive port), and at least 17 more cycles in the sender from
the issue to its transmit port and from its receive port to the sequencer,
that is at least 161 cycles. In core cycles, with flit times in parentheses:

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - Width
     - Flit time
     - Copy's latest arrival after the resend
     - The same with the copy's flit corrected by the FEC
     - Window of W issue slots
     - Least round trip after the resend
   * - x8
     - 1.44
     - 16 (11.1)
     - 24 (16.7)
     - 28.8 (20)
     - 161 (111.8)
   * - x4
     - 2.88
     - 29 (10.1)
     - 38 (13.2)
     - 46.1 (16)
     - 161 (55.9)
   * - x2
     - 5.76
     - 58 (10.1)
     - 67 (11.6)
     - 80.6 (14)
     - 161 (28.0)
   * - x1
     - 11.52
     - 116 (10.1)
     - 125 (10.9)
     - 138.2 (12)
     - 161 (14.0)

The window lies between the copy's latest arrival and the least round trip
at every width, and at x1 the round trip leaves it 23 cycles, two flit
times. The x1 flit is longer than the x4 flit
that the 144 cycles were measured with, so the real round trip there is
longer still. A shorter channel moves the last column down. Below about
337 ns of round trip at x1, 177 ns at x2 or 81 ns at x4, a renewal can arrive inside the
window and be dropped. It is then a lost NAK, the re-NAK counter repeats it
I + 1 to 1.25 I + 3.75 cycles later (see `Re-NAK and replay timer`_), and
only that time is lost. A re-NAK follows the last NAK of its number by more
than I, so at the reset value of renak_interval it arrives long after the
window of the resend it answers. It is dropped only when its number was
resent for another cause within the window, or when I is below the window
plus the sender's turnaround, as with renak_interval 1 to 4.

The window grows with the width because the FEC decoder delays a corrected
flit by 9 core cycles more than a clean one (8 at MAX_LANES 8 and 11 at
MAX_LANES 2), and a copy whose flit was corrected, while the first NAK's was
not, must still fall inside it. A 12-slot window at every width would miss
such a copy at x4 and x8. At x1 the window cannot grow further, because the
round trip leaves it only 23 cycles.

The window does not cover two cases. At x8 a copy can arrive before the
resend of its first NAK has left, when the first NAK's flit was corrected and
the resend waits behind other NAKs in the NAK FIFO. The sender then resends
the flit once more. In the second case a renewal names a number whose own
resend left after the resend that caused the renewal, and it arrives less
than a round trip after the resend of its number (see `Re-NAK and replay
timer`_). At x2 to x8 it arrives after the window and costs one more resend,
and at x1 it can fall inside the window and is then a lost NAK. Neither case
loses data. The receiver discards the extra resends as duplicates, and they
count toward the replay limit only under the rule of `Re-NAK and replay
timer`_.

Receiver and reorder buffer
---------------------------

A flit that fails the CRC or is uncorrectable is dropped whole, link control
included, and counted. Its loss is NAKed at once as described in `NAK of a
failed flit`_, and it also shows up through the sequence numbers of later good
flits.

The receiver keeps E, the next expected number, and R, the oldest number not
yet released to the unpacker. R equals E when the reorder buffer holds nothing
and no release is under way, and E is at most REORDER_DEPTH ahead of R.
Stored flits sit at entry seq mod REORDER_DEPTH. A good data flit with
sequence number s is handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Action
   * - s = E, nothing stored from E on, and either R = E or R = E - 1 with
       flit E - 1 complete and its release started or able to start
     - Pass the flit to the unpacker after every beat of the earlier flits,
       and advance E and R past it on its last beat
   * - s = E in any other case, and s less than REORDER_DEPTH ahead of R
     - Store the flit, advance E past it and the stored successors that follow
       it without a gap, and release them in order after the flits already
       being released
   * - s is 1 to 511 ahead of E and less than REORDER_DEPTH ahead of R
     - Store the flit unless that number is already stored, in which case
       discard it as a duplicate. Queue a NAK for each number from E to s-1
       that is neither stored nor already NAKed
   * - s is 0 to 511 ahead of E and at least REORDER_DEPTH ahead of R
     - Drop the flit and queue a go-back-N NAK for E, unless one for the same
       E was sent recently (see `Re-NAK and replay timer`_). This is a reorder
       overflow
   * - s is 1 to 512 behind E
     - Discard as a duplicate

Note the second and fourth rows. A flit numbered E is stored only while it is
less than REORDER_DEPTH ahead of R, because otherwise its entry still holds
flit R, which is waiting for release.

A passed flit never overtakes a released one. When flit E passes behind the
release of flit E - 1, its beats wait in a skid of BEATS_PER_FLIT + 1 beats
and reach the unpacker after the last released beat, and the beats of later
passed flits queue behind them. The skid starts no new release while it holds
beats, and once nothing is stored it drains one beat in every core cycle
without a passed beat at the input. The receiver is then back on the direct
path, where the first beat of a flit leaves the engine in the cycle after it
arrives. Under backlog at x4 most flits leave such a cycle, because a flit
takes two beats every 2.88 core cycles.

A flit is classified on its first beat, but E, the stored entries and the NAK
state change only on its last beat. The go-back-N NAK of a reorder overflow is
queued on the first beat. A flush never reaches the reorder engine, because
the decode section finishes any flit it has started to emit (see `Retrain and
resume`_). Only a partner restart drops a flit in progress here, and the
restart clears the receive state in any case.

A good idle flit whose seq is 1 to 511 ahead of E shows that the numbers from
E to seq-1 were sent. The receiver queues a NAK for those below the smaller of
seq and R + REORDER_DEPTH that are neither stored nor already NAKed. Numbers
beyond the window are NAKed by a later flit once the window has moved. A good
idle flit whose seq is behind E is a receive protocol error, and its feedback
fields are still used.

NAK of a failed flit
~~~~~~~~~~~~~~~~~~~~

A failed flit most often is the next new data flit, so the receiver NAKs a
number at once instead of waiting for the next good flit to show the gap. For
this it keeps two more numbers:

- F, the NAK front, is the lowest number at or after E that is neither stored
  nor NAKed. Every number from E to F-1 is stored or NAKed, no number from F
  on is stored or NAKed, and F is at most R + REORDER_DEPTH.
- S, the sent bound, is one past the highest number that good flits have
  shown to be sent. A good data flit s raises S to s + 1, and a good idle
  flit raises S to its seq, each when the new value is 0 to 511 ahead of E
  and further ahead than S.

The receiver also notes whether the last good data flit raised S, which
shows that the sender was sending new data rather than resending. This note
is cleared at every resume.

A flit fails when it fails the CRC or is uncorrectable. A failed flit queues a
NAK for F and advances F by one when all of the following hold:

- the link is active and the flit holds no training word,
- the last good data flit raised S,
- F is less than REORDER_DEPTH ahead of R, taken before any release in the
  same cycle.

One failed flit queues at most one such NAK. Otherwise it queues nothing. The
second condition keeps a failed resend in a long go-back-N from naming a
number the sender has not reached.

Flits arrive in the order they were sent, so every flit sent before the
failed one has normally arrived already, good or failed. F then names the
failed flit itself when that flit was new data and every failed flit since
the last good idle flit was new data too. Otherwise F names a number that the
sender had not yet sent when it sent the failed flit. Such a NAK does no
harm:

- If the sender has not sent F by the time the NAK arrives, it ignores the
  NAK (see `NAK and replay`_).
- If it has, it resends the flit. The receiver discards the copy as a
  duplicate when the first one arrived good.
- If flit F arrives good before the NAK leaves, the NAK is withheld like any
  other.

Because the receiver counts F as NAKed, a real loss of that number is not
NAKed again by a later good flit, and only the re-NAK or the replay timer
would recover it. Two rules bound this:

- After each good idle flit, and at every resume, the receiver clears the
  NAK state of the numbers from S to F-1, if F is ahead of S, and moves F
  back to S. The range can be a whole window (F - S = REORDER_DEPTH), and
  then every entry is cleared. No flit from S onward had been sent when the
  idle left, and after a resume the go-back-N from E resends every flit that
  was sent, so a later good flit NAKs again whichever of them goes missing.
- At every resume, every number that is NAKed and still missing is due for
  a NAK again at once. A failed copy in the go-back-N after the resume queues
  no NAK, so a NAK or replay lost before the retrain would otherwise wait for
  the re-NAK. The clear of S to F-1 at a resume happens in the first cycle
  from the resume on in which no flit reaches the reorder engine, so a number
  from S on that a failed flit had NAKed can leave once more before the clear
  takes it. Each extra copy that this costs is discarded as a duplicate.
- The failed flit NAKs only while the link is active and only when it holds
  no training word, so the garbage around a retrain does not run F up to the
  window end.

For example, with E = R = S = F = 200 and the sender under backlog, flits 200
to 202 fail. Each failed flit queues one NAK, for 200, 201 and 202, and F
moves to 203. Flit 203 arrives good, is stored, and raises S to 204. The three
NAKs leave on the next three outgoing flits, without waiting for flit 203.

In a second example the sender has stopped at a full window and sends idle
flits carrying seq 200, with E = R = S = F = 200. One idle fails and queues a
NAK for 200, and F moves to 201. The sender ignores that NAK because it has
not sent flit 200. After the next good idle S is still 200, so the NAK state
of 200 is cleared and F returns to 200. If flit 200 is later sent and lost, the next
good flit NAKs it at once.

NAK order and copy
~~~~~~~~~~~~~~~~~~

The receiver sends at most one NAK per outgoing flit, that is per flit whose
link control word it fills, data or idle, new or resent. On each outgoing flit
it sends the first of these that is waiting:

1. a go-back-N NAK, which names E as it stands when the flit is sent,
2. a ripe copy of a first NAK (see below),
3. the lowest number at or after E that is due for a NAK.

After each NAK, copies included, the next one is held back for one core
cycle. At MAX_LANES 8 two flits can leave in consecutive cycles, and the
second of them then carries no NAK. In steady running this happens only at
x8, because at the narrower widths the lanes pace the flits at least two
cycles apart. A number whose flit has arrived in the meantime is not NAKed.

A NAK lost on the way back would cost the sender a wait of at least one
re-NAK interval, and errors come in bursts in both directions. The receiver
therefore sends each first NAK of a number twice. A NAK gets a copy when it
is selective, is not itself a copy and is not counted as a re-NAK. The first
NAK of a number gets one, including a NAK made due at a resume, while a
renewal and a re-NAK from the counter do not. When the NAK is sent, its
number and the count of outgoing flits at that moment go into a copy queue of
8 entries. A NAK that finds the queue full gets no copy.

Counting the flit that carried the first NAK as flit 0, the copy at the head
of the queue is ripe on outgoing flits 9 and 10, and at x8 on flits 9, 10 and
11. It leaves on the first of them that it wins under the order above, and a
copy that has not left by its last ripe flit is dropped. The third flit at x8
is needed because of the hold. When the first NAKs of a burst go out on
flits next to each other, their copies do too, and at x8 the copy of the
NAK before can take flit 9 while the hold after it takes flit 10. With flits 9
and 10 alone, a burst of three or more failed flits would lose copies that
way at many clock phases. At least eight outgoing flits lie between a NAK
and its copy, so one burst of up to eight lost flits cannot take both. A copy
is also dropped unsent when, as it comes up, its number no longer waits on
its NAK, that is when its flit has been stored or passed, its NAK state has
been cleared (see `NAK of a failed flit`_), or it is due for a NAK again and
that NAK goes out instead. The queue is emptied at resume and at a partner
restart.

The copy looks exactly like the first NAK on the wire (nak_seq names the
number, nak_gbn is 0). It restarts the number's re-NAK age like every NAK sent
(see `Re-NAK and replay timer`_), because when the first NAK was lost, it is
the copy that the resend answers. Copies are counted in no register, neither
as NAKs sent nor as re-NAKs. When the first NAK got through, the sender's
resend filter drops the copy (see `Resend filter`_), so the copy costs a NAK
field and no resend.

For example, at x4 under backlog flits 200 to 202 fail, and their first NAKs
leave on outgoing flits k, k+1 and k+2. Their copies leave on flits k+9,
k+10 and k+11, ahead of any first NAK that is due then. If flits k to k+7 are
lost on the way back, the sender gets the three copies and resends 200 to
202 some 26 to 29 core cycles later than they would have gone for the first
NAKs, instead of waiting for the re-NAK.

Because a ripe copy goes ahead of every due number, the first NAKs of a long
burst can wait behind the copies of its first numbers. For example, at x4
flits 200 to 211 fail in one burst and their numbers become due one flit
time apart. The first NAKs of 200 to 208 leave on outgoing flits k to k+8,
and 208 finds the copy queue full and gets no copy. The copies of 200 to 207
take flits k+9 to k+16, so the first NAKs of 209 to 211 leave on flits k+17
to k+19, 8 flit times late. Every burst of 10 or more failed flits delays
the first NAKs of its last numbers in this way, by up to 8 flit times.

Re-NAK and replay timer
-----------------------

The receiver NAKs a number again when it is still missing one re-NAK interval
after its last NAK. In core cycles the interval is

.. code-block:: text

   I = renak_interval + three flit times of the trained width

where renak_interval is register RENAK_INTERVAL and the three flit times,
rounded up, are 5 cycles at x8, 9 at x4, 18 at x2 and 35 at x1. The NAK's
flit, the resend's flit and the resend's wait for a flit slot all grow as the
link narrows, and the three flit times cover that growth, so one register
value serves every width. A renak_interval of zero turns the re-NAK off.

One counter serves all numbers and ticks every quarter interval,
Q = ceil(I / 4) core cycles. It fires when its count is at least Q - 1 and
then restarts from zero. Each number that is NAKed and still missing has an
age of 0 to 4. Every NAK sent of the number (the first NAK, its copy, a
renewal or a re-NAK) sets the age to 0, and a tick in the cycle in which that
NAK is sent does not count. The next four ticks raise the age to 1 to 4, and
the fifth makes the number due for a NAK again. Whatever the phase of the
counter, the number is therefore due again 4Q + 1 to 5Q cycles after the
cycle in which its last NAK was sent, which is no earlier than I + 1 and no
later than 1.25 I + 3.75 cycles. It reaches the NAK output two cycles after
the fifth tick and then waits for an outgoing flit under the order of `NAK
order and copy`_. Such a NAK is a re-NAK. It is counted (RX_RENAKS) and gets
no copy.

At the reset value of RENAK_INTERVAL the figures are:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Width
     - I (cycles)
     - Q (cycles)
     - Due again after the last NAK (cycles)
   * - x8
     - 205
     - 52
     - 209 to 260
   * - x4
     - 209
     - 53
     - 213 to 265
   * - x2
     - 218
     - 55
     - 221 to 275
   * - x1
     - 235
     - 59
     - 237 to 295

For example, at x4 a number whose first NAK leaves in cycle 1,000 and whose
copy leaves in cycle 1,029 is due again between cycles 1,242 and 1,294, on
the NAK output 2 cycles later, and NAKed on the next outgoing flit that has
nothing ahead of it.

The interval should be at least the time from a NAK leaving the receiver to
its resend arriving back, so that the re-NAK does not come before the resend.
The architecture document derives the reset value of 200 from the
specification's 400 ns round trip and gives the setting for a longer channel
(section Recovery timer settings). Other values behave as follows:

- renak_interval 0: the counter does not tick and every age stands still.
  Nothing is re-NAKed, the go-back-N record below stands until E moves, and
  the interval no longer spaces the resends that count toward the replay
  limit. Ages already counted go on from where they stood when a non-zero
  value is written.
- renak_interval 1 to 4: I is the three flit times plus 1 to 4 cycles (6 to 9
  cycles at x8, 10 to 13 at x4, 19 to 22 at x2, 36 to 39 at x1) and Q is 2 to
  10. A missing number is NAKed again about every I cycles, long before its
  resend can return, and its copy is dropped because the number is due again
  before the copy is ripe. renak_interval 4 at x8 is the exception. The
  number is then due 13 to 15 cycles after its first NAK and the copy is
  ripe from 12 or 13 cycles on, so the copy can leave first and restart the
  age. The sender's resend filter drops the re-NAKs that
  arrive within W issue slots of the last resend of the number, so the
  number is resent about once every W flit slots until the first resend
  arrives, and each of these resends counts toward the replay limit. A single
  loss can then reach the default limit of 8 within one round trip,
  especially at x8, and start a retrain, which loses nothing. Any value
  below the NAK-to-resend time behaves like this to a lesser degree.
- renak_interval 65,535, the 16-bit maximum: I is 65,540 cycles at x8 to
  65,570 at x1 and Q is 16,385 to 16,393. Every count compared against I,
  here and in the replay count, reaches these values.

A value written mid-run takes effect at the next tick. If the counter already
stands at or beyond the new Q - 1, it ticks in the next cycle, and otherwise
it counts on to the new Q - 1. Ages keep the ticks they have counted, so a
number NAKed before the write becomes due at its fifth tick with the earlier
ticks at the old spacing, and the window above holds for every NAK sent
after the first tick at the new value. The trained width changes only
through a retrain, and I takes the new width's three flit times from the
resume. The resume makes every NAKed number due at once, so every age then
restarts from a NAK sent at the new width.

A replay can also show sooner that a NAK or a replay was lost. A good data
flit m that is 1 to 511 ahead of E and below S is a resend, because a flit
from m on was seen before it. The sender resends in the order in which it
took the NAKs, and NAKs are sent lowest number first, so a number from E to
m-1 that was NAKed and is still missing has most likely lost its NAK or its
replay. It is due for a NAK again at once, and this counts as a re-NAK and
gets no copy. For example, with 3 and 5 NAKed, the replay of 5 arriving while
3 is still missing NAKs 3 again. A re-NAK tick between the two NAKs can
reverse their order, which then costs one extra copy of the flit that the
receiver discards.

This renewal by a resend is taken once per missing number. The receiver marks
a number as renewed when a resend makes its NAK due, and later resends leave a
renewed number alone. The mark is cleared when the number's flit is stored or
passed, when its NAK state is cleared (see `NAK of a failed flit`_), at
every resume and at a partner restart. A re-NAK from the counter leaves it
set. The receiver needs this because a go-back-N pass is also a run of
resends below S, and the link control word has no room to tell its copies
from a selective resend. When flit X is missing while a go-back-N passes,
after a reorder overflow or an earlier go-back-N NAK, every copy above X would
otherwise make the NAK of X due again, and X would be NAKed and resent on
nearly every outgoing flit until a copy arrived. None of those copies shows
that a resend of X failed. Where the two rules disagree, that is, a resend
arrives above a renewed number that is still missing, the once-only rule
decides and nothing is queued for that number.

A renewal reaches the sender at least one round trip after the resend that
caused it, but the renewed number's own resend may have left later. Take a
lower number X whose first NAK was lost while the first NAK of a higher
number m got through. The sender resends m at once and X only for the copy
of its NAK, up to 9 flit times later (10 at x8). When the resend of m arrives, X is
still missing and is renewed, so the renewal reaches the sender up to 9 flit
times less than a round trip after the resend of X. At the specification's
round trip that is 57 cycles or more at x1, which can fall inside the
138-cycle window of the resend filter. The filter then drops the renewal,
which is a lost NAK to every other rule, and the re-NAK recovers X if its
resend fails too. At x2 to x8 the renewal arrives after the window (at least
109 cycles after the resend of X at x2, against 80.6) and costs one more
resend of X, which the receiver discards as a duplicate when the resend for
the copy got through. Either way the one renewal of X is spent.

Recovery does not depend on the renewal. If the resend that a renewal asked
for is lost as well, the number is NAKed again by the re-NAK counter I + 1 to
1.25 I + 3.75 cycles after the renewal, and with renak_interval at zero the
sender's replay timer resends it once it is the oldest unacknowledged flit.
With renak_interval and replay_timeout both at zero nothing recovers a resend
or a NAK that is lost when no later good flit shows the loss, for example
when the resend of flit 100 and its renewed resend both fail while flits 101
to 131 wait in a 32-flit reorder buffer. At least one of the two must be
non-zero while the link carries traffic. A resume makes every NAKed number
due again and clears the renewed marks, so the go-back-N after a retrain may
renew each missing number once more.

This bounds the selective NAKs of one number. Take a number X that stays
missing from its first NAK at time t0 until its flit arrives, with no resume,
partner restart or clearing of its NAK state in between, and with
renak_interval and the width unchanged. Every selective NAK of X sent in the
span from t0 to t0 + T is the first one, its copy, the one renewal, or a
re-NAK from the counter. Consecutive re-NAKs are more than I apart, and the
first comes more than I after t0, so X is NAKed selectively at most
3 + floor(T / I) times in that span (at most 3 with re-NAK off). For a
longer channel, with renak_interval set as the architecture document gives,
I grows with the round trip and the bound keeps this form. Go-back-N NAKs that
name X are bounded separately by the record described next.

A go-back-N NAK follows the same timing. The receiver records the E that its
last go-back-N NAK named when the flit carrying it was taken, and while that
record stands a reorder overflow for the same E queues no go-back-N NAK,
however many flits it drops. A go-back-N NAK already queued and not yet sent
absorbs further requests, and it is dropped unsent at resume, because the
resume starts a go-back-N from E of its own. The record has an age of its own, set to 0 when the
go-back-N NAK is sent and counted on the same ticks as a number's age, and
it lapses at the fifth tick, 4Q + 1 to 5Q cycles after that NAK. It is
dropped at once when E moves, at resume and at a partner restart. With
renak_interval at zero it stands until E moves, and a lost go-back-N NAK is
then recovered by idle flits and the replay timer. A NAK taken by a flit that
a flush then drops counts as sent. Without this rule every dropped flit
restarts the sender's go-back-N and resends its oldest flit. Go-back-N NAKs
get no copy and are never filtered by the sender.

The sender's replay timer (register REPLAY_TIMEOUT, in core cycles) counts
while the link is active and any flit is unacknowledged. It restarts when the
ack moves, when the oldest unacknowledged flit is resent for any reason, at
each expiry and at resume. When replay_timeout cycles pass without a restart,
a replay timeout is counted and a resend of the oldest unacknowledged flit
alone is scheduled. An ack that moves after the expiry cycle and before the
resend goes out cancels it. An ack that moves in the expiry cycle itself
does not, and the replay goes out for the oldest flit left after that ack.
When that ack leaves no flit unacknowledged, the replay stays scheduled and
goes out for the next new flit once that flit has been sent. A resend of the
oldest flit for another reason does not cancel a scheduled replay either, so
it still goes out. Zero turns the timer off. The timer is the backstop for a
link on which nothing comes back. For example, when one lane keeps its lock
but corrupts every flit from the first one after training, no data flit
arrives good, so no failed flit is NAKed and there is nothing to re-NAK. The
timer then resends the oldest flit, and the replay limit starts the retrain
that leaves the lane out. With replay_timeout at zero nothing starts that
retrain and the link stalls until software requests one, so the timer must
be on while the link carries traffic. The timeout must be longer than the
latest re-NAK of a lost flit at x1 plus the loop, so that the timer never
fires in a recovery that the re-NAK handles, and the architecture document
derives the reset value of 1,024 that way.

At the reset values it is therefore the re-NAK, not the timer, that
recovers a replayed flit corrupted again while its NAK is lost. Every resend
of the flit restarts the timer, and the next re-NAK comes long before the
timeout. The timer recovers that case only with renak_interval at zero, or
when the re-NAKs of the flit are lost as well until the timer fires, so a
test of recovery by the timer must set one of these conditions.

The sender counts the resends of the oldest unacknowledged flit, whatever
their cause, but at most one per re-NAK interval I. A resend of the oldest
flit qualifies when it is a timer replay, when it is the first such resend
since the ack moved or since a resume, or when at least I + 2 core cycles have
passed since the last qualifying resend (the 2 cycles are the age counter and
the flag that hold the interval). A qualifying resend restarts the interval
and counts, except during the go-back-N of a resume described next. The age is
compared as at least I and stops at a maximum above the largest I, so a lower
renak_interval written mid-run takes effect at once. The count is cleared when
the ack moves, at resume and at a core reset. With ``renak_interval`` at zero
every resend of the oldest flit qualifies.

No resend counts while the go-back-N that a resume started is under way,
whatever its cause (a selective NAK, a renewal or a timer replay), but a
qualifying resend still restarts the interval. The partner makes every
NAKed number due again at its own resume, and a resend for such a NAK shows
no failed copy. The pass ends once it has resent the last flit sent before
the retrain, or when the ack covers every flit sent, and a resume that finds
nothing to resend starts no pass. A go-back-N NAK that arrives during the
pass starts a new go-back-N whose resends count as usual, and counting also
resumes once the pass ends.

A counted resend made while the count is at least register ``replay_limit``
clears the count and starts a retrain, so a limit lowered below the count
takes effect at the next counted resend. The retrain's flush drops that resend
before it reaches the PHY port, so the wire carries replay_limit counted
resends of the flit before the retrain (none at a limit of 0), besides any
resends that the interval kept from counting. The go-back-N of the resume then
sends the flit again. The replay buffer and sequence state are kept across the
retrain. At the default limit of 8, the ninth counted resend of one flit
starts the retrain, and eight counted resends have reached the wire by then.

A replay_limit of 0 retrains at the first counted resend of the oldest flit.
For example, when new data flit 20 arrives uncorrectable and is the oldest
flit once the ack of 19 arrives, its resend for the NAK starts the retrain
and is dropped. The partner then advertises an E of 20 and NAKs 20 again at
its resume. The go-back-N of our resume delivers flit 20, and a resend for
that NAK made during the pass is not counted, so one retrain recovers the
loss. When the pass is short, the NAK can arrive after it has ended and
before the ack of 20, and its resend then costs one more retrain if it comes
I + 2 cycles or more after the pass's resend of 20, which restarted the
interval. That needs a renak_interval well below the round trip, as at 0. The
pass sent 20 ahead of that resend, so the partner holds 20 by the second
resume and names it in no further NAK, unless the second retrain's flush
drops that copy before it leaves the lane FIFOs.

The interval keeps resends that answer one loss from using up the limit.
Within one round trip the oldest flit can be resent for its first NAK, for
the renewal of that NAK, for a go-back-N NAK and by the go-back-N that passes
it, and none of these shows that a copy of it failed. A flit that keeps
failing is still NAKed by the re-NAK counter I + 3 to 1.25 I + 6 cycles after
its last NAK, plus the wait for an outgoing flit, and each of these resends
normally counts. At the reset values the ninth counted resend, and with it
the retrain, comes nine to eleven intervals after the first NAK (about 1,850
to 2,300 cycles at x4).

Retrain and resume
------------------

Retrain keeps the sequence, replay, reorder, NAK and credit state of both
sides. When it starts, the lane FIFOs, the transmit pipeline after the flit
mux and the receive pipeline up to the reorder engine are emptied, so flits in
those places are lost and their feedback with them. There are two exceptions.
A flit that has started to leave the decode section is finished and handled
by the reorder engine like any other flit, because its first beats may
already have reached the unpacker. A new data flit that the flush stops on
its way out keeps its sequence number, and its replay entry is still written
whole, so the go-back-N after resume sends it.

During configure each side advertises its E. On entering active each sender
clears its NAK FIFO, any scheduled timer replay and the replay count. If the
partner's E names an unacknowledged flit or the next number, the sender frees
every replay entry below it and resends go-back-N from it. Otherwise the
partner's E is ignored and counted as a transmit protocol error. No message is
lost or repeated across a retrain.

The message ports take no part in a retrain. A slave port keeps accepting
words within its credit and flit buffer room, and because nothing is sent
until the link is active again, its TREADY falls once the flit buffers are
full. A master port keeps delivering the flits that the reorder engine
releases, and a word on offer stays on offer, unchanged, until TREADY takes
it.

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
loses no credit because the next field for that channel is cumulative. A
received credit field whose credit_vc is not below NUM_VC is ignored.

The sender keeps ``sent``, the slots it has taken credit for on the channel,
and ``limit``, four times the last credit received for it. The available
credit is (limit - sent) mod 1024 compared as an unsigned number, and it is
always between 0 and 512. Credit is taken when a word is accepted at the slave
port, for all its kept slots (0 to 4), including a slot that is held back as
described in `Packing and arbitration`_. The words that the port drops after
a partner restart take no credit. The available credit is zero after
reset until the first credit field for the channel arrives. RX_VC_SLOTS is at
least 32, so a fresh link always offers a whole flit.

For example, at RX_VC_SLOTS = 512 a fresh receiver advertises credit 128, so
limit = 512 and the sender may place 512 slots. After 512 slots sent and 100
freed the credit is (512 + 100) / 4 = 153, limit = 612 and 100 slots are
available.

Packing and arbitration
-----------------------

Packing is done per channel. The kept slots of each accepted word are placed
in the channel's open flit buffer at the next free slot, and a message that
does not fit continues in the channel's next flit buffer. A channel has at
least two flit buffers, so it keeps filling while a finished flit waits.

The newest slot of a message whose TLAST has not arrived is held back until
the next word of that channel shows whether the message ends there. This keeps
the end bit correct when a word with no kept slot and TLAST set comes later,
and every slot in a flit buffer already carries its final end bit. A channel
can therefore place up to five slots in one cycle (the held slot and four from
the word).

A flit buffer becomes eligible for arbitration when it is full, or from the
cycle after one in which its channel accepts no word because the port offers
none or the credit does not cover it. A word with no kept slot counts as none
here unless it ends a message that has slots, because only then does it add
a slot (the held one). Waiting for flit buffer room does not make a buffer
eligible. For example, a channel that takes a 2-slot message with TLAST and
then a word with no kept slot and TLAST clear in every cycle has an eligible
flit from the cycle after the first such word, while a 6-slot message sent
as two words without TLAST leaves 5 slots eligible in the same way and keeps
the sixth back until its TLAST word.

The arbiter grants a flit round robin over the channels among the eligible
flits, searching in increasing channel number from the channel after the
last one granted (channel 0 first after reset), and when no channel has one
it grants a non-empty open flit in the same order. It decides whenever no
flit is granted and again in the cycle the granted flit is taken, so flits
can be taken back to back. An eligible flit is therefore taken at the latest
after the flit already on offer and one flit of each other channel. A granted
flit stays on offer and keeps taking slots until the sequencer takes it. Under
backlog every flit taken is full. Under light traffic a message waits at most
one flit time, counted from the cycle its flit becomes eligible to the cycle
the sequencer takes it. From a message's last word to its flit at the PHY port
the delay also holds the lane FIFO crossing and any flits of other channels
taken before it, so it varies by more than a flit time. If the open flit on
offer is taken, the slots of that cycle go to the channel's next flit buffer.

Flit issue
----------

Nothing is sent while the link is not active. While it is active the
sequencer issues a flit whenever the lane FIFOs have room for it, so the lanes
do not run dry. A flit has room when, on every lane, the FIFO fill as the core
sees it plus the lane words of flits issued but not yet written is at most
TX_LOOP_WORDS (6, or 8 at MAX_LANES 2). At x4 the queue between the flit mux
and the PHY is therefore at most 8 lane words per lane (4 flits), and under
backlog a flit leaves every flit time at every width. A longer queue would add to the replay
turnaround and push the replay loop past the 128-flit window at a 400 ns round
trip.

The ack, NAK and credit fields of a flit are written as its last beat enters
the lane FIFOs, so a new ack or NAK leaves in the first flit whose last beat
is written after the receiver has it, and the credit field rotates with the
flits written. A flit that a flush drops takes its NAK with it, and the
receiver's re-NAK repeats that NAK.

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

- The sender discards its replay buffer contents and starts again from
  sequence number 0. The discarded flits are counted as transmit fresh
  discards, at most 255 for one restart.
- The receiver discards its reorder buffer contents (counted as receive fresh
  discards) and starts again with E, R, F and S at 0, no NAK state, no
  go-back-N record and the new-data note of `NAK of a failed flit`_ cleared.
- The packer empties all flit buffers and drops the rest of any message
  whose TLAST it has not yet accepted, so no tail of a half-sent message can
  reach the fresh side. The port keeps accepting the words of such a message
  and drops them up to and including the one with TLAST. These words take no
  credit. In the cycle of the restart TREADY is low and the packer offers no
  flit. A restart that drops anything, the rest of a message or whole
  messages waiting in the flit buffers, is counted once as messages dropped
  at restart and logged.
- The credit manager sets ``sent`` to zero for all channels and packs nothing
  for a channel until that channel's first new credit field arrives. A credit
  field that arrives in the cycle of the restart is dropped, and the channel
  waits for its next one. No slot is outstanding at that point because the
  flit buffers are empty. The credit manager also rebases its receive
  accounting so that the advertised limit equals RX_VC_SLOTS minus the slots
  its channel buffer holds.
- The unpacker delivers everything it has received and drops nothing. It
  closes any message of the old partner whose end will never come. The cut
  covers the beats received up to and including the cycle of the restart,
  plus the rest of a flit then in progress, and takes effect at the next flit
  boundary, at least 2 cycles after the restart. The newest received slot of
  each open message gets the end mark, so the message leaves with TLAST on
  that slot's word. A word already on offer at the master port is never
  changed, so if that slot is in the word on offer, or all the message's
  slots have already left the port, the port sends one word with TKEEP all
  clear and TLAST set after it. Each truncated message is counted and logged.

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
right. Once the partner's start marker has arrived, a lane word counts as a
training word only inside a flit that failed its CRC, because a payload may
hold any bytes, including a valid training word. Before that, training words
are recognised on every lane being trained, in active as well (see
`Retrain`_).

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

A side of a lane FIFO sees a reset of the other domain through synchronizers
on its own clock. It enters that reset two or three of its clock edges after
the reset input falls and leaves it four or five edges after the other domain
leaves its reset, so a reset never changes logic of the other domain between
that domain's clock edges. A word written after a read side reset asserts
but before the write side sees it is dropped with the rest, and the read
side can still deliver words in the edges before it sees a write side
reset.

Before a lane FIFO moves words again, its two sides agree across the
crossing that it is empty. After the last domain to be reset leaves its
reset, or after the core empties the FIFO at the start of a retrain, the
core side of the FIFO accepts or offers words by its 22nd core clock edge
and the lane side by its 15th lane clock edge (about 61 ns at the clocks
above).

Each reset input must be held low for at least two cycles of the slower
clock (8 ns at the clocks above). The core samples the lane reset through a
synchronizer to start the retrain, so a lane reset pulse shorter than a core
clock period can fall between two core clock edges. The lane side then
empties its FIFOs while the core never retrains, and the link stops carrying
flits.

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
     - low from the fourth lane clock edge after the reset asserts until the
       core has left reset, also for a shorter reset
     - low
   * - phy_rst_req_o
     - low from the second lane clock edge of the reset
     - low
   * - phy_rx_data_i
     - discarded
     - discarded

A core reset alone loses the messages in flight on that side, returns the
registers and counters to their reset values and makes the next training
fresh, so the partner restarts as described in `Restart after a core reset`_.
After it ends, a slave port keeps TREADY low for a word with kept slots until
its channel has received a credit field, so a word offered in the first cycle
waits for that. A word with no kept slot needs no credit. An APB transfer in
the first cycle after the reset completes normally.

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
     - Flit dropped, NAK of the NAK front while active
     - CRC failures
     - no
     - no
   * - FEC uncorrectable
     - FEC decoder
     - Flit dropped, NAK of the NAK front while active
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
     - Flit dropped, go-back-N NAK for E once per E and re-NAK period
     - reorder overflows
     - no
     - no
   * - Number still missing at the fifth quarter-interval tick after its
       last NAK, or below a resend that arrives (once per missing number
       until its renewed mark is cleared)
     - reorder engine
     - NAKed again
     - re-NAKs
     - no
     - no
   * - Ack naming a number not yet sent, go-back-N NAK beyond the sender's
       next number, or partner E outside the window at resume
     - sequencer
     - Ignored
     - transmit protocol errors
     - yes
     - yes
   * - Ack or NAK 1 to 512 behind the window, selective NAK for a number not
       yet sent or resent in the last W issue slots, go-back-N NAK for the
       next number
     - sequencer
     - Ignored, a selective NAK still counted as a received NAK
     - none
     - no
     - no
   * - Good idle flit whose seq is behind E
     - reorder engine
     - Its seq is ignored, its feedback fields are used
     - receive protocol errors
     - yes
     - yes
   * - Channel buffer overflow
     - unpacker
     - Slots beyond the free space dropped
     - channel buffer overflows, per beat that lost slots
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
   * - Lock or signal loss on an active lane, or a lane of the width
       losing deskew in active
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
   * - Bad flits made of training words only, 16 in a row
     - link training
     - Retrain
     - retrains
     - no
     - no
   * - Training failure at a width above x1
     - link training
     - Next narrower width
     - training failures (a degrade only once the link enters active at a
       narrower width)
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
   * - Partner restart, message rest or waiting flits dropped at the packer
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

A flit that the FEC decoder flags uncorrectable has no correction applied to
any of its codewords, and it is counted once, as uncorrectable and not as a
CRC failure. Corrected symbols are counted whenever correction changed
symbols, also when the flit then fails the CRC.

The packer reports an empty message, a long message and a restart drop as one
event each per cycle, so the same event on two channels in one cycle is
counted once.

A channel buffer overflow and a protocol error cannot happen between two
correct ends, because credits and the window prevent them. They are counted so
that a broken partner shows up.

Contention
==========

The table lists the places where two requests can meet on one address or
resource in the same cycle, and the outcome. Where the table says the order is
free, a checker must accept either outcome. Register accesses that meet events
are given in `When requests meet`_.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Selective NAK and replay timer expiry in one cycle
     - The NAK's resend goes first and the timer replay of the oldest
       unacknowledged flit follows. When the NAK names the oldest flit, it
       goes out twice and the receiver discards the second copy as a
       duplicate
   * - NAK for a flit that is already queued for replay
     - Order free. The flit may be sent once more, and the receiver discards
       the extra copy as a duplicate
   * - Selective NAK arriving while the NAK FIFO is full
     - The NAK is dropped. The receiver's re-NAK repeats it
   * - Selective NAK arriving in the cycle the full NAK FIFO sends or removes
       its head
     - The NAK is taken, because the head leaves first
   * - Ack covering a flit that is queued for replay
     - The entry is freed. A NAK FIFO entry for it is removed without a
       resend, a go-back-N continues from the oldest unacknowledged flit, and
       a scheduled timer replay is cancelled. A copy already sent is
       discarded by the receiver as a duplicate
   * - Ack moving in the cycle the replay timer expires
     - The ack is applied and the timer replay still goes out, for the oldest
       flit left after the ack. When the ack leaves no flit unacknowledged,
       the replay goes out for the next new flit once that flit has been
       sent
   * - Ack and NAK in the same received flit
     - The ack is applied first and the NAK is measured against the new
       window
   * - Ack or NAK received in the cycle of resume
     - The resume decides. The last acknowledged number and the go-back-N
       start come from the partner's E, a selective NAK of that cycle is
       dropped with the rest of the NAK FIFO, and a go-back-N NAK of that
       cycle is replaced by the go-back-N of the resume. Nothing is lost,
       because a correct partner's ack never passes the E it advertised.
       When the partner's E is refused as outside the window, the ack and a
       go-back-N NAK of that cycle are applied as usual, and a selective NAK
       is still dropped
   * - Ack arriving in the cycle retrain starts
     - The ack is applied. Feedback of flits still in the receive pipeline is
       lost with them, and the resume from the partner's E frees what it
       would have freed
   * - Flit arriving for a number that is at the head of the receiver's NAK
       queue
     - The NAK is withheld and the flit is used
   * - Re-NAK tick, resume or pop in the cycle a new number is marked for a
       NAK with nothing else due
     - The lowest due number still goes first. The new mark reaches the NAK
       output a cycle later than it would alone
   * - Go-back-N NAK, ripe copy and due numbers waiting for one outgoing flit
     - The go-back-N NAK is sent. The copy tries again on its next ripe flit
       and is dropped if it cannot leave by flit 10 after its first NAK (11
       at x8). A ripe copy goes ahead of every due number
   * - Copy ripe on a flit that leaves in the cycle after a NAK (MAX_LANES 8)
     - The one-cycle hold applies, so the copy waits for the next flit and is
       dropped if that is past its last ripe flit (flit 10, or 11 at x8)
   * - First NAK sent while the copy queue holds 8 entries
     - The NAK gets no copy. When the head of the queue is dropped unsent in
       the same cycle, the order is free and the NAK may get a copy
   * - Copy ripe in the cycle its number's flit arrives, or in the cycle a
       resend renews the number
     - The copy is dropped, as the NAK of an arriving flit is withheld. A
       renewed number is NAKed as a re-NAK in its place
   * - Re-NAK tick in the cycle a NAK or a copy of the number is sent
     - The tick does not count for that number, whose age is 0 after the
       cycle
   * - RENAK_INTERVAL written in the cycle of a tick
     - The tick of that cycle uses the old value, and the next tick is
       judged against the new Q
   * - Selective NAK arriving in the cycle its number is resent
     - Not filtered, because the resend enters the record at the end of its
       cycle. The NAK enters the NAK FIFO, the flit may go out once more, and
       the receiver discards the extra copy
   * - Failed flit in the cycle a release moves R
     - The window check of the failed flit's NAK uses R before the release
   * - Reorder overflow in the cycle its go-back-N NAK is taken
     - The request is absorbed by the NAK being sent
   * - NAK taken by an outgoing flit in the cycle a good idle flit or a
       resume clears its number's NAK state
     - The NAK is sent. The sender ignores it if it has not sent the flit,
       and otherwise sends one extra copy that the receiver discards
   * - Slot arriving at the packer in the cycle its flit is taken
     - The slot goes to the channel's next flit buffer
   * - Credit taken and credit field received for one channel in one cycle
     - Both take effect
   * - Credit field arriving in the cycle of a partner restart
     - The field is dropped, and the channel waits for its next credit field.
       Any flit received after the flush at retrain start comes from the
       restarted partner
   * - Word offered at a slave port in the cycle of a partner restart
     - Not accepted, because TREADY is low in that cycle
   * - Empty or long messages ending on two channels in one cycle
     - Both are handled, and the event is counted and logged once
   * - Word leaving a master port in the cycle a beat of the same channel
       arrives at the unpacker
     - The slots of the leaving word are free in time for the arriving beat
   * - Beat arriving at a channel buffer with too little free space
     - The slots that fit are kept, in order, the rest of that beat is
       dropped, and one channel buffer overflow is counted for the beat
   * - Duplicate of a flit that is being released
     - Discarded as a duplicate, and the released copy is delivered once
   * - Read and write of one RAM row in one cycle
     - Does not occur. The replay RAM is touched at one pipeline stage only,
       and the reorder RAM and channel buffer banks read a row only after it
       was written. The RAM wrappers assert it
   * - Several retrain causes in one cycle
     - One retrain. The retrain counter moves once, and so does the counter
       of each kind of cause that has one, so lock or signal loss on several
       lanes in one cycle counts as one lock loss
   * - Flush while a flit is leaving the decode section
     - The decode section finishes the flit and the reorder engine handles
       it as usual, because its first beats may already have reached the
       unpacker. Flits in the decode section that have not started to leave
       are dropped
   * - Lane loss during a replay
     - Retrain with the replay state kept. After training the sender resends
       go-back-N from the partner's E at the new width, and nothing is lost
   * - Core and lane reset together
     - Acts as a core reset

Protocol model
==============

The ack, NAK, selective replay, go-back-N and timer protocol of one link
direction is model-checked with rumur (``make model``, model in
``dv/model/cll_protocol.m``). The model is cut to the smallest size at which
requests collide and wraps the sequence numbers:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Item
     - Model size
   * - Sequence numbers
     - 3 bits, starting at 6
   * - Replay buffer and window
     - 4 entries, at most 3 unacknowledged (below half of 8)
   * - Reorder buffer
     - 2 entries
   * - Data items sent
     - 3 (numbers 6, 7 and 0, so they still wrap)
   * - Forward channel
     - 2 flits
   * - Feedback channel
     - 1 flit. The receiver sends a feedback flit only once the sender has
       taken the one before or it was lost
   * - Flits lost or failed
     - 2 in total. A forward flit is lost unseen or arrives failed, and a
       feedback flit is lost, in the channel or as it leaves with a NAK copy
   * - Losses of a renewed number
     - 1 more. A resend of a number whose NAK a resend has renewed is lost
       unseen or arrives failed, or a selective NAK of that number is lost
   * - Lane faults
     - 1. Either a lane failure that retrains at once, or a lane that keeps
       its lock and fails every forward flit until the replay limit
       retrains. The second comes before any other loss and uses up the
       loss budget
   * - Replay limit
     - 1, so the second counted resend of a flit retrains, any number of
       times
   * - Sender NAK FIFO
     - 1 entry
   * - NAK copy queue
     - 1 entry
   * - NAKs ignored by the resend filter
     - Any number, outside the loss budget

It checks that the items are delivered exactly in the order 0, 1, 2 and so on,
that a duplicate carries the payload already stored for its number, that no
freed entry is replayed and no live entry overwritten, that every
unacknowledged flit is held, that E and the NAK range stay inside the reorder
window, that E never passes the sender, that ack and go-back-N NAK never name
a number not yet sent, and that the resume point lies inside the window. For
the NAK of a failed flit it also checks that the sent bound lies between E and
the sender's next number, that every number from E to F-1 is stored or NAKed,
and that no number from F to the window end is stored or carries NAK state.
For the NAK copy it checks that every selective NAK sent, a copy included,
names a number from E to F-1 that is not stored, and that no number is due for
a NAK while it waits on one already sent. It holds the new-data note, the
pull-back at idle flits and at resume, the renewal of NAKs at resume and below
a resend, the NAK copy, the resend filter, and the go-back-N record with its
re-NAK expiry. The liveness property is that from every reachable state a
state can be reached in which all items are delivered and acknowledged.

The replay count follows `Re-NAK and replay timer`_. A timer replay of the
oldest flit qualifies, and so does the first resend after the ack moves or a
resume. Any other resend of the oldest flit qualifies only if the count
interval has ended since the last qualifying resend. A qualifying resend
restarts the interval, and it counts unless the go-back-N that a resume
started is under way. The interval is only read at a resend, so the model
chooses at each such resend whether it has ended.
Choosing that it always has stands for RENAK_INTERVAL 0. While the lane fails
every forward flit, no flit gets through and the lane fault is spent, so only
the replay limit can retrain. On that lane the timer expires only while the
receiver holds no NAK of the oldest flit, as when RENAK_INTERVAL is well below
REPLAY_TIMEOUT and every re-NAK resend restarts the timer (row LR2-4 of the
design review). The liveness property then checks that the count interval
never keeps a flit that fails on every copy from reaching the limit.

For the NAK copy each reorder entry notes whether its due NAK is a first NAK.
That holds for the NAK of a failed flit, a NAK that a later flit queues for a
gap, and every NAK made due at resume. Sending such a NAK puts its number
in the copy queue, and when the queue is full that number gets no copy. The
model has no flit count, so the copy at the head of the queue comes up once,
on any later feedback flit, and then goes out ahead of the due numbers. It is
dropped instead when a go-back-N NAK takes that flit, which stands for a copy
that misses both its flits, or when a resend or a re-NAK tick has made its
number due again, and then the due NAK goes out by the usual order. A copy
can therefore follow a renewal or a re-NAK of its number that went out
before it came up. The copy of a number whose flit is stored or passed, or
whose NAK state is cleared, is dropped at once, where the receiver drops it
as it comes up, and the queue is emptied at resume. A copy restarts the
re-NAK age of its number, is not a re-NAK and gets no copy of its own. The
flit that carries it can be lost like any feedback flit.

The resend filter has no time in the model either. For each unacknowledged
flit the sender model keeps whether the flit was resent after the receiver
sent the first NAK of its number, and it may ignore or take any selective NAK
in its window that names such a flit. This is the filter's rule without its
window of 12 to 20 issue slots. An ignored NAK is a lost NAK to the rest of
the protocol and uses no loss budget, so delivery, the invariants and the
liveness property are checked with any number of ignored NAKs. The model lets
the filter ignore any selective NAK that meets this rule, a renewal or a re-
NAK as well as a copy, as can happen on a channel shorter than the
specification's round trip.

The renewal of a NAK by a resend is taken once per number, as in `Re-NAK and
replay timer`_. Each reorder entry carries the renewed mark. A resend sets it
when it makes the NAK of that number due, and a later resend then leaves the
number alone. The mark is cleared when the flit is stored or passed, when the
pull-back clears the NAK state and at resume, and a re-NAK tick leaves it set.
Because the model has no time, we check the bound on selective NAKs as a
count. From its first NAK a number may be NAKed selectively three times (the
first NAK, its copy and the one renewal), plus once for each re-NAK tick that
makes it due again, until its flit arrives, its NAK state is cleared or a
resume, and an assertion fails on any further selective NAK of it. Go-back-N
NAKs are not counted. The re-NAK age is modeled as before. The first free
re-NAK tick after a NAK marks the number and the second makes it due, so the
ticks stand for the interval and not for the quarter ticks of the age count.
Two invariants keep the mark on numbers that are NAKed, still missing and
below the sent bound. The second shows that the pull-back, which clears only
numbers from S on, never meets a renewed number.

A renewal in the model takes both general losses, one for the flit and one
for the resend of it that would have arrived ahead of the resend above it. A
first run with only those two losses never lost a resend or a NAK of a
renewed number, so the model keeps the extra loss of the table above for that
case. The run fails unless each of these is reached at least once (rumur
cover statements):

- a resend above a renewed number that is still missing, which queues
  nothing,
- the same while the sender is in a go-back-N,
- a re-NAK tick that makes a renewed number due,
- a resend of a renewed number lost unseen, also while the sender is in a
  go-back-N, and one that arrives failed,
- a selective NAK of a renewed number lost,
- a NAK copy sent, one sent after a renewal of its number, and one lost as
  it leaves,
- a NAK copy dropped as it comes up, behind a go-back-N NAK and because its
  number is due again,
- a first NAK that finds the copy queue full,
- a selective NAK ignored by the resend filter.

The liveness property therefore covers a renewal whose resend is lost again
during a go-back-N pass and a renewal whose NAK is lost. The search finds no
counterexample against the once-only rule, the NAK copy or the filter.
Deliberate faults of the copy and the filter, applied to copies of the model,
and their results are in the Protocol model section of the verification plan.

Each break below was applied to a copy of the model and run with the options
of ``make model`` on two threads. These runs were made before the NAK copy
and the resend filter were added, with two flits in each channel. The first
three breaks were run again on the current model on three threads and fail
the same checks, after 405,322, 600,277 and 122,325 states in one run each.
The other three have not been run again.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Break
     - Result
   * - A resend renews every NAKed missing number below it, as before the
       once-only rule
     - Bound assertion after 366,230 states. Flit 6 is lost, 7 is stored and
       0 overflows, and in the go-back-N the copy of 6 is lost again. The
       copies of 7 and 0 each renew 6, so 6 is NAKed a third time
   * - A re-NAK tick clears the renewed mark
     - Bound assertion after 1,968,444 states
   * - The mark stays set when the flit is stored
     - Invariant on the renewed mark after 94,839 states
   * - A re-NAK tick skips a renewed number, with the replay timer and the
       failing lane taken out
     - Liveness failure. The sender drops the renewed NAK of 7 at its full
       NAK FIFO, and 7 is never NAKed again. The same copy without the skip
       finds no error (1,711,837 states)
   * - The mark stays set at resume
     - No error (5,134,218 states). The mark only withholds NAKs, which
       re-NAK ticks and the timer make up for, so the model cannot show that
       the clear at resume is needed
   * - The mark stays set when the pull-back clears the NAK state
     - Not run. A renewed number is always below S (see the invariants
       above), so the pull-back never meets one and the copy would behave
       exactly as the model

A first copy of the fourth break kept the failing lane. It failed only on
the missed cover point for a re-NAK tick of a renewed number, and with that
cover point removed its liveness failure was the stall described next, so
the failing lane was taken out of both copies of that row.

A copy with the replay timer taken out and nothing else changed fails the
liveness property. A lane that keeps its lock fails every forward flit from
the start, before any data flit has arrived good. Because the new-data note
is clear, no failed flit queues a NAK, nothing is NAKed for the re-NAK to
repeat, and the sender resends nothing. The replay count never reaches the
limit and the link never retrains. We have found no rule in this
specification that retrains the link in that case, so with REPLAY_TIMEOUT at
zero such a lane would stall the link for as long as it keeps its lock. No
top-level test covers this case yet.

The model leaves out the reverse data direction (feedback flits carry no
data), credits, core reset and the fresh restart, the one-cycle hold of the
NAK head after each NAK, and the training-word and link-active conditions of
the failed-flit NAK (a flit lost unseen stands for them). It has no training
and no lane widths. A retrain is one step that empties both channels and the
NAK FIFO and resumes from the receiver's E, so the configure step, its
re-choice and the width change are not checked. It has no timer values either.
Timer expiry (outside the failing lane), re-NAK ticks and the end of a count
interval are free choices, so the model cannot show that the interval keeps a
go-back-N from using up the replay limit, which holds only for an interval
longer than the round trip. The sequencer bench case ``replay_limit_spacing``
checks that resends within one interval do not count. The model sends three
items. With four, as before the NAK of a failed flit was added, it ran past
five minutes on two threads. The sender NAK FIFO holds one NAK, so two
selective resends never wait together, and a selective NAK that arrives while
one waits is dropped and left to the re-NAK. With two entries and the extra
loss the run explored 7,228,668 states in 401 s on two threads with packed
states. Only three losses are checked, and the third only on a renewed
number.

The feedback channel holds one flit, so two feedback flits are never in
flight together. A NAK and its copy never travel at once, and the receiver
sends its next feedback flit only after the sender has taken the last one or
it was lost. With two flits, the first model with the NAK copy and the filter
ran past five minutes (see the verification plan).

For the NAK copy and the resend filter the model leaves out every timing
rule: the ripe flits 9 and 10, the filter's window of 12 to 20 issue slots,
the quarter tick and the age count of 3 bits. The copy queue holds one entry
instead of eight. Because the model drops the copy of a stored, passed or
cleared number at once, such a copy never holds the queue entry and keeps no
later first NAK from getting a copy. A copy misses its flits in the model
only behind a go-back-N NAK. One that misses them for another reason, such
as the hold after a NAK, is a lost copy to the rest of the protocol, which
the model covers only within its loss budget. The model therefore cannot
show that the filter ignores the copy of a NAK that the sender has already
answered, or that it lets a renewal or a re-NAK through at the
specification's round trip. Both depend on flit times, which the model does
not have.

Rumur uses every hardware thread unless MODEL_THREADS is set, and
``make model`` generates the checker with unpacked states, which trades
memory for speed. The run figures are in the verification plan.

The invariant search finds no counterexample against the model as written.
One-line variants of the model make the delivery order, duplicate payload,
window and liveness checks fail, and the variants led to the rules below.
Each counterexample has a directed test. These variants were run on earlier
versions of the model, with a two-entry NAK FIFO and without the renewed
mark, and have not been run again since.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Variant and what it found
     - Rule taken
     - Directed test
   * - Pass-through whenever s = E. The replay of a missing flit passed
       through, E moved by one and the stored successor was never released,
       so a later flit met a stale entry
     - Pass-through only when R = E with nothing stored and no release in
       flight. Otherwise the flit is stored and E moves past every stored
       successor
     - reorder unit test ``dr1_gap_then_replay``. Top-level lost_tail and
       lost_flit_run
   * - A window of 4 at 3-bit numbers, half the space. The receiver took a
       stale replay for a new number
     - The window is at most REPLAY_DEPTH and below 512, and the receiver
       treats a number as ahead of E only when it is 1 to 511 ahead
     - Top-level window_wrap, which fills A's 128-flit window across the
       wrap while B's ack stalls, and stale_replay_wrap, whose replay behind
       E across 1023 to 0 is discarded as old
   * - Neither replay timer nor re-NAK. After a lost NAK the flit stayed
       missing forever
     - Both are kept. Re-NAK alone recovers every loss while flits flow, and
       the timer is the backstop for a link that returns nothing
     - reorder unit tests ``nak_list_and_renak`` and ``random_lost_naks``.
       Top-level replay_timer, nak_train_lost and nak_train_copies_lost
   * - A stale ack behind the window counted as an error. After a retrain
       the partner's ack lags the E it advertised, so such acks are normal
     - An ack or NAK 1 to 512 behind the window is ignored without a count
     - Top-level regs_top, which forges an ack 100 behind the window in
       flight and expects no count. Top-level ack_behind_resume at MAX_LANES
       2 with REORDER_DEPTH 256, where B's first ack after resume is behind
       the E it advertised and no protocol error is counted. In the default
       build B releases its stored run before training ends, so there its
       first ack after resume is not behind the window
   * - A flit s = E stored while E - R = REORDER_DEPTH. It overwrote flit R,
       which was still waiting, and a flit was delivered out of order
     - s = E is stored only while it is less than REORDER_DEPTH ahead of R,
       and otherwise dropped with a go-back-N NAK
     - reorder unit tests ``overflow_go_back_n`` and ``random_overflow``.
       Top-level reorder_overflow
   * - A sender that counts a selective NAK ahead of its next number as an
       error. Flit 6 arrives, its timer replay fails, and the failed flit
       NAKs 7, which the sender has not sent
     - A selective NAK for the next number or beyond is ignored without a
       count
     - reorder unit test ``early_nak_burst`` for the NAK, and sequencer unit
       test ``nak_past_next_number`` for the sender's side
   * - The NAK of a failed flit without the window check. F passed
       R + REORDER_DEPTH and the NAK range left the reorder window
     - A failed flit NAKs F only while F is less than REORDER_DEPTH ahead of R
     - reorder unit test ``early_nak_gated``
   * - Moving F back to S without clearing the NAK state. A failed flit
       NAKs F, a retrain moves F back to S, and the entry keeps its due bit
       beyond the NAK front
     - The NAK state from S to F-1 is cleared whenever F moves back
     - reorder unit tests ``early_nak_idle_resync``, ``early_nak_resume`` and
       ``full_pull_back``

A variant that sends a go-back-N NAK for every dropped flit, without the
record, found no error in the first 60 s of its search, which was not run to
the end. The model does not count resends toward a retrain as a fault. The
record is kept because each such NAK restarts the sender's go-back-N and
resends its oldest flit (reorder unit test ``gbn_once_per_e``,
top-level reorder_overflow).

Four more variants passed, and the rules they touch were settled as follows:

- An ack of E - 1 instead of R - 1 is also safe. We keep R - 1, the last
  number released, because it holds the partner's window inside the reorder
  buffer while releases lag.
- Resuming from the sender's own oldest unacknowledged flit, ignoring the
  advertised E, is also safe because the receiver discards duplicates. We
  resume from the partner's E, which saves resending flits the receiver
  already holds.
- Dropping a reorder overflow without a go-back-N NAK is also safe, because
  idle and later flits NAK the missing numbers once the window moves and
  re-NAK repeats them. The go-back-N NAK is kept because it recovers sooner.
- A replay window equal to the reorder depth is safe. Reorder overflow still
  occurs with equal depths after a retrain, because the sender frees entries
  below the partner's E while the partner's R lags, so the overflow path is
  needed at every setting of the depths.
