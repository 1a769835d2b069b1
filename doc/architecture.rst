======================
Caddis-LL architecture
======================

Caddis-LL sits between NUM_VC AXI4-Stream message channels and a PHY of
MAX_LANES lanes. On transmit we pack messages into 256-byte flits, give each
data flit a sequence number, keep it in a replay buffer, add a CRC-64 and four
Reed-Solomon codewords, and stripe the flit over the lanes through
asynchronous FIFOs. On receive we deskew the lanes, rebuild the flits, correct
what the FEC can, let the CRC decide whether a flit is good, put good flits
back in sequence and unpack them onto the master ports. Acks, NAKs and
credits ride in the link control word of each flit going the other way, so
feedback costs no link bandwidth.

The formats and the protocol are fixed in the interface specification. This
page explains how the units produce them.

Block diagram
=============

::

     s_axis[NUM_VC]                                   m_axis[NUM_VC]
          |                                                 ^
          v                                                 |
  +---------------+ avail/take +----------------+ freed +-----------------+
  | cll_tx_packer |<---------->| cll_credit_mgr |<------| cll_rx_unpacker |
  +---------------+            +----------------+       |  channel bufs   |
          | flit                  ^ credit field        +-----------------+
          v                       | and feedback                 ^
  +---------------+               |                     +-----------------+
  |  cll_tx_seq   |<--------------+---------------------| cll_rx_reorder  |
  |  replay RAM   |    ack, NAK queue, feedback         |   reorder RAM   |
  +---------------+                                     +-----------------+
          | beats                                                ^
          v                                                      |
  +---------------+                                     +-----------------+
  | cll_crc64_gen |                                     |  cll_rx_decode  |
  +---------------+                                     | fec_dec crc_chk |
          |                                             +-----------------+
          v                                                      ^
  +---------------+                                     +-----------------+
  |  cll_fec_enc  |                                     |cll_lane_destripe|
  +---------------+                                     +-----------------+
          |                                                      ^
          v                                             +-----------------+
  +-------------------+ training  +-----------+   ts    | cll_rx_aligner  |
  |cll_lane_adapter_tx|<----------| cll_ltssm |<--------+-----------------+
  |    lane FIFOs     |           +-----------+                  ^
  +-------------------+                                 +-------------------+
          |                                             |cll_lane_adapter_rx|
          v                                             |    lane FIFOs     |
     phy_tx[MAX_LANES]                                  +-------------------+
                                                                 ^
     cll_regs: APB4, configuration, counters,                    |
     error log and interrupt                            phy_rx[MAX_LANES]

Units
=====

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - cll_tx_packer
     - One packing lane per channel that shifts the kept slots of each word
       into that channel's flit buffers, messages spanning flits, and the
       per-flit round robin over the channels
   * - cll_credit_mgr
     - Transmit credit per channel from the partner's cumulative credit,
       receive buffer accounting, and the rotating credit field
   * - cll_tx_seq
     - Flit mux (replay, new, idle), sequence numbers, replay RAM, ack
       retirement, selective and go-back-N replay, replay timer and count, LCW
       fill
   * - cll_crc64_gen, cll_crc64_chk
     - CRC-64 over one beat a cycle, accumulated over the beats of a flit
   * - cll_fec_enc
     - Parity of the four codewords, accumulated over the beats
   * - cll_rx_decode
     - Receive decode section. It wraps cll_fec_dec (syndromes, pipelined
       two-error Peterson solver, parallel Chien search, Forney correction,
       uncorrectable flag) and cll_crc64_chk, and attaches the LCW and status
       to each beat
   * - cll_lane_adapter_tx
     - Striping, logical to physical lane map, transmit lane FIFOs
   * - cll_lane_adapter_rx
     - Receive lane FIFOs into the core clock
   * - cll_rx_aligner
     - Training word lock per lane, deskew of up to 16 words, flit boundary
   * - cll_lane_destripe
     - Physical to logical lane map and beat assembly
   * - cll_ltssm
     - Training, parameter exchange, active, retrain, width degrade, and the
       link control broadcast to the other units
   * - cll_rx_reorder
     - Sequence check, duplicate discard, NAK and re-NAK generation, reorder
       RAM, in-order release, ack value
   * - cll_rx_unpacker
     - Channel buffers, message words onto the master ports, freed and used
       slot counts
   * - cll_regs
     - APB4 registers, counters, error log and interrupt

Shared types, field widths and states are in ``cll_pkg``, and the GF(2^8) and
CRC functions in ``cll_gf_pkg``. RAMs, synchronizers and clock gates are
only used through the ``cll_ram_sp``, ``cll_ram_1r1w``, ``cll_sync`` and
``cll_clock_gate`` wrappers, so that synthesis can map them to the PDK's cells
and macros.

Transmit path
=============

Each channel has its own packing lane. A lane takes one AXI word a cycle from
its port, drops the null slots and places the kept ones at the next free slot
of the channel's open flit buffer. The buffer is written as a per-slot mux
(slot k of the buffer takes word slot k minus the fill level) rather than a
wide barrel shift, to keep it to a few gate levels at 360 MHz. Credit is taken
when the word is accepted, for all its kept slots. With four lanes the packer
can take four words a cycle, which keeps a channel of 16-byte messages (one
slot per word) filling whole flits while the others run. The newest slot of a
message whose TLAST has not arrived waits in a one-slot hold register in the
lane until the next word, because a later empty word with TLAST must still be
able to set its end bit. A lane can therefore place five slots in one cycle,
and every slot in a flit buffer already has its final end bit.

A flit buffer joins the round robin when it is full or when its lane accepted
no word in a cycle (port idle or out of credit). A lane that waits only for
buffer room does not close its flit, because it still has slots to add. The
grant is registered and re-decided in the cycle the granted flit is taken, and
the flit keeps taking slots until then. Under backlog this means each flit
taken is full, and under light traffic a message waits at most one flit time.

The sequencer chooses, once per flit slot, the head of its selective NAK FIFO,
then a timer replay of the oldest flit, then the next go-back-N flit, then a
new flit if the window has room, and otherwise an idle flit. The NAK FIFO is
4 deep and drops a NAK when full, because the receiver's re-NAK will repeat
it. A new flit is written into the replay RAM one beat a cycle as it goes out
(stage A), and a replayed flit is read from it. The RAM is touched at this one
stage only, so a single-port RAM is enough. The LCW is filled in stage B from
the reorder engine's ack, its NAK head and the credit manager's rotating credit
field. A flush stops both stages, except that a new flit finishes its RAM
writes so that its entry is whole for the go-back-N after the retrain. The CRC
generator and FEC encoder then fill bytes 232 to 255 of the last beat, and the
lane adapter stripes the beats into the lane FIFOs.

The transmit lane adapter holds TX_FLIT_CREDITS flits (3, or 5 at
MAX_LANES = 8) in an input buffer and moves a whole flit into the lane FIFOs
only when every lane FIFO holds fewer than 6 words. The threshold is the same
at every width, and at x4 it bounds the queue after the flit mux to 7 lane
words per lane (3.5 flits) plus the 3 flits of the input buffer.

Receive path
============

The receive lane FIFOs bring each lane's words into the core clock. The
aligner locks each lane on training words, measures the skew from the running
index and delays early lanes by up to 16 words, then finds the first flit word
after the start marker and counts columns per flit from there. The destriper
applies the lane map and assembles beats.

In the decode section the CRC checker runs on the raw beats alongside the
syndrome computation. When all 16 syndromes of a flit are zero the raw CRC
result stands and the flit takes the short path, and its first beat leaves 2
cycles after its last beat arrived, unless an older flit is still being
corrected, in which case it waits behind it. A flit with errors goes through
the solver, Chien search and Forney correction and leaves 9 cycles plus one
flit's beats after its last beat (11 cycles at MAX_LANES = 4). We check its
corrected CRC by running the error pattern alone through a second CRC checker
and adding the raw residue, which works because the CRC is linear, so the raw
beats are never read back for the check. Flits leave in arrival order, and a
flit's first beat leaves only once its status is known. On a flush the section
drops every flit that has not started to leave and finishes the one that has,
so the reorder engine never sees a flit cut short and does not react to the
flush itself. Bad flits are passed
on with good at 0 for counting and for the training state machine, and no unit
uses their fields. An uncorrectable flit gets no correction in any codeword
and reports only the uncorrectable flag.

The raw beats wait in a beat buffer and the flit records in a record queue.
A flit's last beat leaves within 7 + 2 x beats-per-flit cycles of arriving,
the last beats of consecutive flits are at least one flit's worth of cycles
apart, and the output drains a beat every cycle. From this the worst case is
9, 13 and 19 beats at MAX_LANES = 8, 4 and 2, held in buffers of 16, 16 and
32 beats, and 8, 5 and 4 records, held in queues of 16, 8 and 8.

The reorder engine passes a good in-order flit straight to the unpacker when
nothing is buffered, and otherwise stores it and releases the run that became
complete. It classifies a flit on its first beat but changes E, the stored
bits and the NAK state only on the last beat. The reorder RAM takes one beat
written and one beat read every cycle.

For NAKs, every reorder entry has a due, a NAKed and an aged bit, and one
interval counter serves all entries. A NAKed entry is marked aged at the first
tick and becomes due again at the second. A wrapping priority tree finds the
oldest due entry after E, and the result is registered as the NAK head. The
head is held back for one cycle after every pop so that a popped number is not
offered twice, and a head whose flit has arrived in the meantime is dropped.

NAK of a failed flit
--------------------

The decode section passes a failed flit on in arrival order with good at 0,
and the reorder engine sees its status on the first beat. When the rule of
the interface specification allows it, the engine marks the NAK front F due
at once and moves it on by one. In the RTL F is ``nak_hi_q``, the register
that already bounds the numbers marked for a NAK. The sent bound S
(``sent_q``) and the new-data note (``new_data_q``) sit beside it. The mark is
a single entry, so it uses the existing range decode of the NAK tracker with
a count of one.

A new NAK must reach the control fill in the cycle after it is known. The
head register normally lags the due bits by one cycle, because the priority
tree reads the registered bits. When no entry is due, nothing older can be
ahead of a new mark, so the tracker loads the first marked number straight
into the head register. The failed flit's NAK, and the first NAK of a gap
found by a good flit, are therefore on ``nak_o`` one cycle after the beat
that showed them. The fast path is off in a re-NAK tick, a resume and a
forget, so the lowest due number still goes first.

Every update of F is one compare against the registered F. A stored flit
ahead of E moves F to s + 1 when s is at or past F, an idle flit moves it to
its seq or the window end, and a failed flit moves it by one. When E moves,
F follows only if it equalled E, because the run of stored flits that E
passes ends at or below F. This keeps the modulo compares of the update in
parallel rather than in series behind the window end and the run finder.

Pulling F back to S clears the due, NAKed and aged bits of a range of
entries. This is a second range decode of the same shape as the mark, 128
compares of a 7-bit offset against an 8-bit count at the default depth, so a
whole window (F - S = REORDER_DEPTH) clears every entry. It runs on the last
beat of a good idle flit and in the first quiet cycle of a resume, never in
the same cycle as a mark, and it takes F and S from registers.

The same decode serves the renewal of NAKs below a resend: a good data flit
m below S turns the NAKed entries from E to m-1 due again. A resend is a data
flit and a pull-back follows an idle flit or a quiet cycle, so the two never
meet.

At resume the tracker also turns every NAKed entry due again, and it keeps
the E of the last go-back-N NAK sent, with an aged bit on the re-NAK tick, to
send one go-back-N NAK per E and re-NAK period.

For example, E = R = 300 and S = F = 305, with 301 to 304 stored and 300
NAKed. Flits 305 and 306 fail. On the first beat of each, 305 and then 306
are marked due and F moves to 307, and both NAKs can leave before flit 307
has even arrived. Before this change flit 307 would have marked them, a burst
later.

The unpacker writes a flit's slots into the buffer of its channel and reads
message words of four slots, or fewer at a message end. A channel whose buffer
is empty and whose master port is ready passes slots straight from the
incoming beat to the output register, which the latency target needs. That
word appears 2 cycles after the beat that carries it. A word whose slots span
two beats or two flits goes through the RAM and takes 4 cycles.

Beat stream
===========

Units pass flits as beats of 256 bits per physical lane, 1,024 bits at the
default build, with first and last markers and a valid but no ready. The beat
holds the same bytes at all link widths, so only the lane adapter and the
destriper know the width. The transmit path after the flit mux never stalls,
and the receive path never pushes back on the PHY. Instead, the sequencer
issues a flit only when it holds a lane credit. It starts with TX_FLIT_CREDITS
(3, or 5 at MAX_LANES = 8), and the lane adapter returns one each time it has
moved a whole flit from its input buffer into the lane FIFOs. Where a receive
unit can fall behind (a corrected flit, a reorder release), it holds flits in
a small elastic buffer and catches up with the core's headroom.

Latency
=======

The target is at most 12 core cycles from the last lane word of a clean flit
at the PHY receive port to its first message word on a master port, at x4. We
budget 10.

.. list-table::
   :header-rows: 1
   :widths: 80 20

   * - Step
     - Core cycles
   * - Lane FIFO, pointer synchronizer and read, at the worst clock phase
     - 4
   * - Deskew and destriping
     - 1
   * - Last beat into the syndromes and the raw CRC
     - 1
   * - Zero-syndrome check, CRC compare, LCW decode
     - 1
   * - Reorder decision and pass-through
     - 1
   * - Slot extraction into the channel buffer bypass
     - 1
   * - Master port register
     - 1
   * - Total (2 cycles spare against the target)
     - 10

The budget only holds because the CRC runs beside the syndromes on the raw
beats. Checking it after the decoder would put four steps in series for a
clean flit.

Memories
========

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Memory
     - Default size
     - Organization
   * - Replay buffer
     - 128 flits, 32 KiB
     - ``cll_ram_sp``, one beat per row, one access a cycle
   * - Reorder buffer
     - 128 flits, 32 KiB
     - ``cll_ram_1r1w``, one beat per row, a beat written and a beat read
       every cycle
   * - Channel buffers
     - 4 x 512 slots, 32 KiB
     - ``cll_ram_1r1w`` banks of 128 bits per channel, bank = slot index mod
       B, where B is the payload slots of a beat rounded up to a power of two
       (8 at the default)
   * - Packer flit buffers
     - two or more per channel, 14 slots each
     - flops
   * - Transmit lane FIFOs
     - 16 words per lane, below 6 before each flit is added (at most 7 at
       x4)
     - flops, gray-coded pointers through ``cll_sync``
   * - Receive lane FIFOs
     - 8 words per lane, at most 6 used
     - flops, gray-coded pointers through ``cll_sync``
   * - Deskew buffers
     - 20 words per lane
     - flops
   * - Decode beat buffer
     - 16 beats at MAX_LANES = 4
     - ``cll_ram_1r1w``, sizes per MAX_LANES in `Receive path`_
   * - Decode record queue
     - 8 records at MAX_LANES = 4
     - flops

The banks let a beat's slots go to distinct banks in one cycle while a word's
four slots come out of four banks, so one channel can run at the full line
rate at each MAX_LANES.

Clocks and resets
=================

The core domain (``clk_i``, 360 MHz) holds everything except the lane side of
the lane FIFOs, and the APB port runs on it. The lane domain (``lane_clk_i``,
250 MHz) holds the PHY ports. ``cll_link`` synchronizes both resets with
``cll_rst_sync`` and hands the released resets to the units. PHY lock, signal
detect and reset acknowledge pass through ``cll_sync`` into the core, and the
core sees a lane reset through a synchronizer as well, which the training
state machine treats as a retrain cause. A lane FIFO is emptied on both
sides when either side is reset, so no stale word crosses.

A lane reset costs a retrain and nothing else. A core reset loses what that
side had in flight and makes the next training fresh, and the partner then
restarts its state so the two ends agree again.

Flow control and rates
======================

.. list-table::
   :header-rows: 1
   :widths: 16 22 22 40

   * - Width
     - Flit time
     - Core cycles
     - Flit rate
   * - x4
     - 8 ns
     - 2.88
     - 125 M flits/s
   * - x2
     - 16 ns
     - 5.76
     - 62.5 M flits/s
   * - x1
     - 32 ns
     - 11.52
     - 31.25 M flits/s

The core datapath moves 1,024 bits a cycle at 360 MHz, 368.6 Gb/s against
256 Gb/s on the line at x4, so the core can handle a flit every 2 cycles while
the line brings one every 2.88. We use this headroom in three places: the
transmit path waits for lane FIFO space instead of stalling, the receive path
drains its elastic buffers after a corrected flit, and the reorder buffer
empties after a replay while new flits keep arriving.

The replay loop sets the window. A 400 ns round trip is 50 flits at x4, and
recovering one lost flit takes about two round trips plus the pipelines at
both ends, which by hand comes close to the 128-flit window. That is why the
flits queued between the mux and the PHY are kept to what avoids underrun
(at most 6.5 flits at x4) instead of the full lane FIFOs, and why the receive
pipeline is kept short. The goodput test shows that this is not yet enough.
The loop from a loss to its ack comes out longer than the window, and the
verification plan lists the measured cause among its known issues.

Credits are cumulative and counted in slots. The receiver advertises
(RX_VC_SLOTS + freed) / 4 modulo 256, one channel per flit in rotation, and
the sender compares limit minus sent as an unsigned number between 0 and 512.
A corrupted flit costs nothing beyond a short delay because the next field
for the same channel carries the full count.

Parameters and scaling
======================

MAX_LANES and NUM_VC are set as macros because they change the shared struct
widths. REPLAY_DEPTH, REORDER_DEPTH and RX_VC_SLOTS are parameters of
``cll_link``. The core beat is 256 bits per lane, so the flit rate the core
can handle scales with MAX_LANES.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 16 36

   * - MAX_LANES
     - Beat bits
     - Beats per flit
     - Banks B
     - Core against line, at full width
   * - 2
     - 512
     - 4
     - 4
     - a flit every 4 cycles against one every 5.76
   * - 4
     - 1,024
     - 2
     - 8
     - a flit every 2 cycles against one every 2.88
   * - 8
     - 2,048
     - 1
     - 16
     - a flit every cycle against one every 1.44

At MAX_LANES = 8 a whole flit is one beat and each receive unit must take a
flit per cycle, which is why the reorder RAM and channel banks are 1R1W.
NUM_VC goes from 2 to 8, limited by the 3-bit channel fields of the LCW.
REPLAY_DEPTH and REORDER_DEPTH go from 32 to 256 and must stay below half the
sequence space. RX_VC_SLOTS goes from 32 to 512, because the available credit
must fit between 0 and 512 and a fresh link must offer a whole flit.
