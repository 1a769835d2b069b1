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
  |  replay RAM   |    acks and NAKs received           |   reorder RAM   |
  +---------------+                                     +-----------------+
          | beats                                                ^
          v                                                      |
  +---------------+                                     +-----------------+
  | cll_crc64_gen |                                     |  cll_rx_decode  |
  |  cll_fec_enc  |                                     | fec_dec crc_chk |
  +---------------+                                     +-----------------+
          |                                                      ^
          v                                             +-----------------+
  +----------------+  ack, NAK head and credit field    |cll_lane_destripe|
  |cll_tx_ctrl_fill|<-- from cll_rx_reorder and         +-----------------+
  +----------------+    cll_credit_mgr                           ^
          |                                             +-----------------+
          v                                             | cll_rx_aligner  |
  +-------------------+ training  +-----------+   ts    |                 |
  |cll_lane_adapter_tx|<----------| cll_ltssm |<--------+-----------------+
  |  room, lane FIFOs |           +-----------+                  ^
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
       retirement, selective and go-back-N replay, replay timer and count
   * - cll_crc64_gen, cll_crc64_chk
     - CRC-64 over one beat a cycle, accumulated over the beats of a flit
   * - cll_fec_enc
     - Parity of the four codewords, accumulated over the beats, beside the
       CRC generator
   * - cll_tx_ctrl_fill
     - Ack, NAK and credit fields written into the last beat, with the CRC
       and parity corrected for them
   * - cll_rx_decode
     - Receive decode section. It wraps cll_fec_dec (syndromes, pipelined
       two-error Peterson solver, parallel Chien search, Forney correction,
       uncorrectable flag) and cll_crc64_chk, and attaches the LCW and status
       to each beat
   * - cll_lane_adapter_tx
     - Issue room, striping, logical to physical lane map, transmit lane
       FIFOs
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

These are the units that ``cll_link`` instantiates. Several of them are
split into modules of their own. The packer has one ``cll_tx_pack_lane`` per
channel, and the unpacker one ``cll_rx_unpack_vc`` per channel. The FEC
decoder is built from ``cll_fec_syndrome``, ``cll_fec_solver``,
``cll_fec_chien``, ``cll_fec_forney`` and ``cll_fec_err_beat``. The reorder
engine keeps its NAK state in ``cll_rx_reorder_nak``, the copies of first
NAKs in ``cll_rx_reorder_copy``, and finds set bits with
``cll_rx_reorder_first``. Link training keeps its steps in ``cll_ltssm`` and
splits off the partner words and lane selection (``cll_ltssm_select``), the
retrain causes (``cll_ltssm_causes``) and the PHY reset handshakes
(``cll_ltssm_phy_reset``). It also uses ``cll_ltssm_ts_gen``,
``cll_ltssm_ts_crc`` (also used by the aligner) and ``cll_ltssm_lane_map``,
the aligner keeps one ``cll_rx_deskew`` buffer per lane, and the registers
keep the error log in ``cll_regs_log``. Both lane adapters
use one ``cll_async_fifo`` per physical lane. In the transmit lane adapter
the logic on the core clock (beat buffer, lane roles, column mover and room
budget) is ``cll_lane_tx_core``, and the lockstep pop and the PHY output
register on the lane clock are ``cll_lane_tx_phy``, so the adapter itself
only connects these two to its lane FIFOs.

Shared types, field widths and states are in ``cll_pkg``, and the GF(2^8) and
CRC functions in ``cll_gf_pkg``. RAMs and synchronizers are only used through
the ``cll_ram_sp``, ``cll_ram_1r1w``, ``cll_sync`` and ``cll_rst_sync``
wrappers, so that synthesis can map them to the PDK's cells and macros. For
synthesis the RAM wrappers build any array of 4,096 bits or more from the
PDK's RAM macros (``cll_ram_macro_sp`` and ``cll_ram_macro_1r1w``). No unit gates
its clock, so the ``cll_clock_gate`` wrapper is not instantiated.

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
no word in a cycle (port idle or out of credit). A word with no kept slot
counts as no word here unless it ends a message whose held slot it places,
so a source that sends null words instead of dropping TVALID cannot keep its
part-filled flit out of the round robin. A lane that waits only for buffer
room does not close its flit, because it still has slots to add. The
grant is registered and re-decided in the cycle the granted flit is taken, and
the flit keeps taking slots until then. Under backlog this means each flit
taken is full, and under light traffic a message waits at most one flit time.

None of the packer's logic depends on MAX_LANES, because it works in slots,
AXI words and whole flits, and it hands the sequencer a whole flit in one
cycle at every width.

The sequencer chooses, once per flit slot in which the lane adapter has room,
the head of its selective NAK FIFO, then a timer replay of the oldest flit,
then the next go-back-N flit, then a new flit if the window has room, and
otherwise an idle flit. The NAK FIFO is 4 deep and drops a NAK when full,
because the receiver's re-NAK will repeat it. A selective NAK for a number
resent in the last 12 to 20 issued flits, by the trained width, does not enter it (see `Recovery timer
settings`_). A new flit is written into the
replay RAM one beat a cycle as it goes out (stage A), and a replayed flit is
read from it. The RAM is touched at this one stage only, so a single-port RAM
is enough. Stage B takes the RAM data or the new flit and writes the control
word of an idle flit, and its beat goes out without a register. The ack, NAK and credit fields leave the sequencer at
zero, and the replay RAM keeps them that way. A flush stops both stages,
except that a new flit finishes its RAM writes so that its entry is whole for
the go-back-N after the retrain. The sequencer takes the acks and NAKs of
received flits straight from the reorder engine's registered feedback
output.

The replay count takes a resend of the oldest flit only while a registered
flag is open, or when it is a timer replay. Each resend taken restarts an age
counter, which stops at its maximum, and closes the flag. The flag opens again
once the age is at least the re-NAK interval I (``renak_interval`` plus three
flit times of the trained width), or at once when the ack moves or at resume.
The counter must reach the largest I, 65,570 cycles at x1, so it is 17 bits
wide. With ``renak_interval`` at zero the flag never closes. A second flag
marks the go-back-N that a resume started, until the pass ends or a go-back-N
NAK starts a new one. While it is set a resend taken restarts the counter and
closes the first flag as usual, but the count does not move. The partner NAKs
every missing number again at its own resume, and after a limit retrain the
resend that reached the limit never left, so nothing resent during the pass
shows a failed copy. Because both flags are registers, the limit compare sees
nothing new on the issue path.

The interval rule matters at a REORDER_DEPTH 32 receiver facing a 128-flit
window. There the oldest flit can be resent within one round trip for its
first NAK, for the one renewal of that NAK by a resend, for a go-back-N NAK
and by the go-back-N pass itself, and none of these shows that a copy of it
failed.

The CRC generator and the FEC encoder take each beat from stage B side by
side, the encoder reading the still empty CRC bytes as zero. The control fill stage
(``cll_tx_ctrl_fill``) then writes the ack, NAK and credit fields into the last
beat, adds the parity of the CRC bytes, and corrects the CRC and parity by the
contribution of the fields, as described in `Late link control fill`_. It
reads the reorder engine's ack and NAK head and the credit manager's credit
field without a register in between, and the lane adapter writes the beat
into the lane FIFOs in the same cycle.

The transmit lane adapter offers the sequencer room for a flit while, on every
lane, the FIFO fill seen through the read pointer synchronizer plus the lane
words issued but not yet written is at most TX_LOOP_WORDS (6, or 8 at
MAX_LANES = 2). A flit issued against that room is written as it arrives, so
no flit waits behind another one, and the queue after the flit mux is at most
6 lane words per lane plus the flit itself (4 flits at x4). `Transmit queue`_
derives the figure. Every column is written to every lane FIFO with a send
bit, which is clear on the lanes outside the width and on the lanes that
training silences (those set in ``lane_disable``, except one disabled during
lock or configure, which sends training words until active). A lane disabled in active therefore goes quiet once the words
ahead of the first clear column have left, and the partner loses deskew on it
and retrains.

Receive path
============

The receive lane FIFOs bring each lane's words into the core clock. The
aligner locks each lane on training words, measures the skew from the running
index and delays early lanes by up to 16 words, then finds the first flit word
after the start marker and counts columns per flit from there. Link training
lets it take a marker only in configure after rx_ready is set, or in active,
so a marker that the partner started on our words from before a restart or a
retrain frames nothing. The destriper applies the lane map and assembles
beats.

Each lane's deskew buffer (``cll_rx_deskew``) holds 20 words, the 16 of the
skew limit and 4 more for words that reach the core a cycle apart through
separate lane FIFOs. The words wait in a ``cll_ram_1r1w`` of 32 rows (its
macro build takes only a power-of-two depth), whose read data comes a cycle
after the address. To keep that cycle out of the
latency, we refill the RAM's read register as soon as its word leaves, so it
holds the oldest word the RAM has, and a word that arrives with nothing
older stored goes to a capture register instead of the RAM. The head of a
lane is the capture register, else the read register, else the arriving word
itself. A column therefore leaves in the cycle its last word arrives. For
example, when lane 0 runs two words ahead of lane 1, lane 0's first word
waits in the capture register and its second goes to the RAM and is read in
the next cycle, so both are at the head when lane 1's matching words arrive.

The rules, per lane and per cycle, are these. Whether an arriving word may
go to the capture register is judged after this cycle's departure: it does
when no other word would be left in the lane, and goes to the RAM otherwise.
A read is issued whenever the RAM holds a word written in an earlier cycle
and the read register is empty or its word leaves now, and the read register
counts as loaded from the next cycle. The count of 20 words includes the
capture and read registers, the pointers run modulo 32, and a read never
meets the row being written because at most 20 rows are in use (the wrapper
asserts it, since the macro returns undefined data then). Bit 256 of a row
marks a training word. A flush or a restart of lock empties every lane,
registers, pointers and count alike, in one cycle. The aligner
compares the low byte of the running indices as a signed difference, so the
compare is unaffected by the index wrapping.

In active the same room absorbs a gap in one lane's valid. A lane of the
width whose buffer is full and which gets another word with no column leaving
has lost its partner lanes, so the aligner clears ``deskewed`` and the flit
framing. Link training treats a low ``deskewed`` in active as a retrain cause
and raises the lock loss event with it. Only this overrun lowers ``deskewed``
in active, because the flush and the aligner restart come from training and
are raised only on the way out of active or before it is entered.

Each flit column also carries two training marks from the aligner, one set
when any lane of the width holds a training word and one when every lane
does. The destriper and the decode section combine them over the flit, and
link training counts bad flits with the first mark against
``retrain_bad_flits`` and bad flits with the second on a separate counter
that retrains at 16. That second count catches a partner that went back
through training after its marker even when ``retrain_bad_flits`` is 0.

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
complete. A flit that arrives while the flit before it is still being read out
passes too, and its beats wait in a skid of BEATS_PER_FLIT + 1 beats until the
release is out. The skid drains in the gaps between flits. Without it each flit
under backlog would find the previous one in release, and the engine would
never get back to the direct path. It classifies a flit on its first beat but changes E, the stored
bits and the NAK state only on the last beat. The reorder RAM takes one beat
written and one beat read every cycle.

For NAKs, every reorder entry has a due bit, a NAKed bit and an age of 3
bits, and one counter serves all entries with a tick every quarter of the
re-NAK interval. Sending a NAK, or its copy, clears the entry's due bit and
age and sets NAKed. The ticks after it raise the age, and the fifth makes the
entry due again. A wrapping priority tree finds the oldest due entry after E,
and the result is registered as the NAK head. The head is held back for one
cycle after every pop so that a popped number is not offered twice, and a
head whose flit has arrived in the meantime is dropped. A head or a ripe copy
whose flit ends in the current cycle is withheld. We match that flit on its
seq rather than on the entry it fills, because the fill waits for the flit's
class, which depends on R, while the NAK output feeds the control fill of the
outgoing flit in the same cycle. A number that is due or waits on its NAK is
inside the window and free, so its good flit always fills it.

Each NAK sent that is neither a re-NAK, a go-back-N NAK nor a copy is pushed
into the copy queue with the outgoing flit count, which advances on every
flit whose link control the control fill writes (``flit_sent_i``). The head
of the queue wins the NAK output ahead of the due entries on the 9th and 10th
outgoing flit after its NAK, and it is dropped after the 10th, or at once when
its entry is no longer NAKed and waiting. As before, no register sits
between the engine's NAK output and the control fill, so the copy adds no
receive latency.

NAK of a failed flit
--------------------

The decode section passes a failed flit on in arrival order with good at 0,
and the reorder engine sees its status on the first beat. When the rule of
the interface specification allows it, the engine marks the NAK front F due
at once and moves it on by one. In the RTL F is ``nak_hi_q``, the register
that already bounds the numbers marked for a NAK. The sent bound S
(``sent_q``) and the new-data note (``new_data_q``) sit beside it. The mark is
the single entry at F.

A new NAK must reach the control fill in the cycle after it is known. The
head register normally lags the due bits by one cycle, because the priority
tree reads the registered bits. When no entry is due, nothing older can be
ahead of a new mark, so the tracker loads the first marked number straight
into the head register. The failed flit's NAK, and the first NAK of a gap
found by a good flit, are therefore on ``nak_o`` one cycle after the beat
that showed them. The fast path is off in a re-NAK tick, a resume, a forget
and a renewal, so the lowest due number still goes first.

Every update of F is one compare against the registered F. A stored flit
ahead of E moves F to s + 1 when s is at or past F, an idle flit moves it to
its seq or the window end, and a failed flit moves it by one. When E moves,
F follows only if it equalled E, because the run of stored flits that E
passes ends at or below F. This keeps the modulo compares of the update in
parallel rather than in series behind the window end and the run finder.

The range that a flit marks always starts at F, and there are three kinds of
range. A stored flit ahead of F and an idle flit inside the window mark F to
seq - 1, an idle flit beyond the window marks F to the window end, and a
failed flit marks F alone. We decode all three side by side from F, the
flit's seq and R, and the kind of range picks one vector at the end. At
MAX_LANES 8 a flit is classified and committed in the same cycle, so the kind
is known late, and with one decode behind the choice of range end the mark
was the engine's worst path.

Pulling F back to S clears the due and NAKed bits and the ages of a range of
entries. This is a range decode of its own in the NAK tracker, 128 compares
of a 7-bit offset against an 8-bit count at the default depth, so a
whole window (F - S = REORDER_DEPTH) clears every entry. It runs on the last
beat of a good idle flit and in the first quiet cycle of a resume, never in
the same cycle as a mark, and it takes F and S from registers.

The same decode serves the renewal of NAKs below a resend. A good data flit m
below S turns the NAKed entries from E to m-1 due again, but only those that
no resend has renewed before. Each entry has a renewed bit for this. The
renewal sets it, and it is cleared when the entry is filled by a stored or a
passed flit, when a pull-back clears the entry's NAK state, at resume and at
a partner restart. A re-NAK
tick leaves it set. We need the bit because a go-back-N pass is a run of
resends as well. With flit X missing during the pass, every copy above X
would otherwise renew the NAK of X, and X would be NAKed and resent on nearly
every outgoing flit. With the bit, X is renewed once and after that only the
re-NAK counter NAKs it again. A resend is a data flit and a pull-back follows
an idle flit or a quiet cycle, so the two never meet.

At resume the tracker also turns every NAKed entry due again and empties the
copy queue. It keeps the E of the last go-back-N NAK sent, with an age of its
own on the same ticks, to send one go-back-N NAK per E and re-NAK interval.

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
issues a flit only when the lane adapter has room for all its lane words in
the lane FIFOs, counting the flits already between the mux and the FIFOs.
Where a receive
unit can fall behind (a corrected flit, a reorder release), it holds flits in
a small elastic buffer and catches up with the core's headroom.

Latency
=======

The target is at most 12 core cycles from the last lane word of a clean flit
at the PHY receive port to its first message word on a master port, at x4. We
budget 10. The latency test starts at the lane clock edge at which the PHY
receive port samples the flit's last word on its latest lane and stops at the
core clock edge from which the master port offers the message's first word,
one edge before its transfer with TREADY high. It counts the core clock edges
after the start up to and including the stop, so a part cycle counts as a
whole one.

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

The latency test (``make test``, link) measured at most 12 cycles and a mean
of 9.02 over 2,512 clean flits at clock phases drawn from the seed. The worst
case therefore reaches the target and uses the two cycles the budget keeps
spare. Which steps take the extra cycles at the worst phases has not been
traced.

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
       (8 at the default). A bank holds 64 rows at the default and 32 rows
       (4,096 bits) at MAX_LANES = 8, and synthesis builds both from macros
   * - Packer flit buffers
     - two or more per channel, 14 slots each
     - flops
   * - Transmit lane FIFOs
     - 16 words per lane, at most TX_LOOP_WORDS plus the lane words of one
       flit (8 at x4)
     - flops, gray-coded pointers through ``cll_sync``
   * - Receive lane FIFOs
     - 8 words per lane, at most 6 used
     - flops, gray-coded pointers through ``cll_sync``
   * - Deskew buffers
     - 20 words per lane
     - ``cll_ram_1r1w`` of 32 rows per lane, behind a capture register and
       the RAM's read register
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
250 MHz) holds the PHY ports. ``cll_link_sync``, at the top of ``cll_link``,
synchronizes both resets with ``cll_rst_sync`` and hands the released resets
to the units. PHY lock, signal
detect and reset acknowledge pass through ``cll_sync`` into the core, and the
core sees a lane reset through a synchronizer as well, which the training
state machine treats as a retrain cause. The acknowledge's synchronizer resets
to high, so after a core reset detect raises no request until the PHY's own
value has come through, and the acknowledge of a request that the reset
withdrew is never taken for the answer to a new one. A lane FIFO is emptied on
both sides when either side is reset, so no stale word crosses. Each half
takes the other side's reset through a reset synchronizer followed by a
two-flop synchronizer on its own clock, so the logic of one domain that its
own reset does not reach, such as the sequencer's issue decision behind the
transmit FIFO's fill, only ever sees the FIFO change at its own clock edges.

A reset raises the half's clear request at once, at any phase of its clock,
but its Gray pointer must not jump to zero in the same instant, or the other
half's synchronizer could show the jump an edge before the request. The
pointers therefore take the half's reset through a reset synchronizer and
then a one-bit ``cll_sync`` on the half's own clock, and are zeroed at the
second or third clock edge after the reset asserts. The ``cll_sync`` samples
the synchronizer's output rather than the reset, so the design's reset tree
drives asynchronous pins only. The pointers leave that reset four edges after
the half's reset ends, long before the handshake lets a word move. A flush zeroes the pointer one edge after the half has
seen its own hold, which gives the same spacing. Because the request has by
then been stable on the crossing wires for a full clock period, the other
half's synchronizer shows it no later than any bit of the jump, even when
some pointer bits resolve an edge apart, and that half is already holding
when it could see a torn pointer. A half withdraws its request and
acknowledges the other's only with its own pointer at zero, so neither half
leaves its hold before the other pointer has settled at zero.

For example, when the lane reset of a receive FIFO asserts, the lane side
raises its request at once and zeroes its write pointer two or three lane
clock edges later. The core side has been holding since it saw the request,
and it resumes only after the lane side has withdrawn it. At power-up the
pointer reset is unknown for its first two edges, but every reset is held
for at least two cycles of the slower clock, so the pointers are zero before
either half leaves its reset. The write side reports a fill of zero while it
holds, and each side takes or offers a word again one cycle after its hold
ends. The handshake spends most of its time in synchronizer stages, and the
interface specification bounds it in Clocks and resets.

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
recovering one lost flit takes two round trips plus the turnarounds at the
sender, which must fit in the 128-flit window. `Recovery loop`_ gives the
budget.

Credits are cumulative and counted in slots. The receiver advertises
(RX_VC_SLOTS + freed) / 4 modulo 256, one channel per flit in rotation, and
the sender compares limit minus sent as an unsigned number between 0 and 512.
A corrupted flit costs nothing beyond a short delay because the next field
for the same channel carries the full count.

Recovery loop
=============

A flit lost on the line keeps its replay entry until the ack for its replay
comes back, and the sender goes on issuing new flits in the meantime. If the
loop from the loss to that ack takes longer than the window, the sender runs
out of entries and stalls. At x4 the window is 128 flit times, 368.6 core
cycles, counted from the lost flit's issue at the flit mux.

We follow one lost flit L from A to B at x4 and count in core cycles
(2.78 ns, a lane word is 1.44 cycles and a flit time 2.88). The round trip is
the one the goodput test measures, from a flit's last lane word at A's PHY
transmit port to the last lane word, at A's PHY receive port, of the flit
that acks it. It holds both channel delays, the lane skew of the outward
direction and B's ack turnaround. The test sets the channel so that the least round trip is 400 to
408 ns, so a shorter turnaround at B is paid back with a longer channel and
does not shorten the loop. The loop only gets shorter where it leaves the two
round trips: the lost flit's way out of A, B's reaction to the loss, A's
replay turnaround and A's handling of the ack.

.. list-table::
   :header-rows: 1
   :widths: 40 11 11 38

   * - Step
     - Before
     - After
     - Change
   * - L from the flit mux to its last lane word at A's PHY
     - 18
     - 10
     - Queue sized from the synchronizer latency, no sequencer output
       register, CRC and FEC side by side
   * - Round trip of L to the NAK at A's PHY receive port
     - 145
     - 145
     - Set to 402 ns by the test in both cases
   * - B's reaction to the loss
     - 14
     - 10
     - B NAKs on the failed flit itself instead of the first good flit after
       the burst (4.5 flit times on average). A failed flit leaves the decode
       section 9 cycles later than a clean one. This is the receive side's
       change
   * - Replay turnaround at A, to the replay's last lane word
     - 26
     - 20
     - Measured first word plus one lane word, see below
   * - Round trip of the replay to the ack at A's PHY receive port
     - 148
     - 148
     - Round trip plus about 3 cycles for B to store the replay and read it
       back for release
   * - A's receive path and ack retirement, until a new flit can issue
     - 10
     - 9
     - No feedback register in the sequencer
   * - Loop
     - 361
     - 342
     - Against 368.6 for the window

The replay turnarounds are the goodput test's measurements at seed 1, and the
other steps are counted from the RTL, stage by stage, and rounded. Before the change
the goodput test ran with a 431.5 ns round trip, which added another 21
cycles and put the loop at 382 against the window. The margin after the
change looks like 9 flit times, but the round trip as the test measures it
takes the earliest lane of the return direction, while A can act only once
the latest lane has arrived. The lane skew of the return direction (8 words,
or 11.5 cycles, at seed 1 and up to 16 words) therefore comes on top of each
round trip, and at seed 1 it takes most of the margin.

The goodput test also measures the loop itself, from the first lane word of
the lost flit at A's transmit port to the arrival of the freeing ack at A's
receive port. That span leaves out the first and last rows of the table. At
seed 1 and a least round trip of 402 ns it measured as follows (core cycles,
minimum, mean and maximum over the run):

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Measurement
     - Before
     - Transmit change
     - Both changes
   * - Ack or NAK turnaround at A
     - 24.5, 48.4, 156.9
     - 15.8, 40.6, 148.3
     - 15.8, 37.3, 148.3
   * - Ack or NAK turnaround at B
     - 24.5, 45.0, 156.9
     - 17.3, 41.4, 146.9
     - 17.3, 36.0, 144.0
   * - Replay turnaround at A
     - 24.5, 24.5, 24.5
     - 18.7, 18.7, 18.7
     - 18.7, 18.7, 18.7
   * - Loss to freeing ack, A to B
     - 358.5, 372.0, 378.7
     - 352.8, 366.3, 393.1
     - 349.9, 350.1, 361.4
   * - Goodput (target 97%)
     - 98.42%
     - 98.65%
     - 98.97%

The before column is the same test run on the RTL before these changes, the
middle column with the transmit change alone, and the last column on the
design as it ships, where the receiver also NAKs a failed flit at once. Over
seeds 1 to 5 (``make test``, link_goodput and link_goodput_s2 to s5) the
shipped design gives 98.97%, 98.98%, 98.59%, 98.94% and 99.00%, where seeds 2
to 4 were below 97% before. Those runs had the earlier re-NAK, one to two
intervals of 512 cycles after the NAK, so a single re-NAK wait in a run
stalled the sender for most of 512 to 1,024 cycles of the 60,000 measured,
which cost up to 0.9% to 1.7% of goodput. The mean turnarounds include flits whose ack waits
behind corrupted flits. At seed 1 the measured mean loop (350.1 cycles) is 27
cycles longer than the steps counted for the same span (323 cycles). The lane
skew of the return direction, 11.5 cycles at seed 1, is paid once in each of
the two round trips and accounts for 23 of them.

The lost flits of a burst of up to nine flits are NAKed and replayed one flit
time apart, like the flits that follow them, so such a burst adds replays but
no stall. A longer burst can stall the sender. The copies of the first NAKs
become ripe nine outgoing flits after them and go ahead of every due number,
so in a burst of 10 or more flits at x4 the first NAKs of the last numbers
wait behind up to 8 copies (the interface specification gives an example in
NAK order and copy). Their loop grows by up to 8 flit times, or 23 cycles,
from 342 to 365 counted cycles against the window of 368.6, and from 350 to
373 at the measured mean, so the sender can stall for about that long. We
keep the order anyway. A copy that loses its flit is dropped, and a first NAK
lost without its copy waits more than 200 cycles for the re-NAK, against
these 23. The goodput test models bursts of 1 to 8 flits, so it does not
measure this stall.

A loss in the other direction costs more than the loop. When a NAK is
carried in a corrupted flit, its copy 9 or 10 outgoing flits later asks
again, and the resend follows about 29 cycles late at x4. When a replay is
corrupted again, the receiver NAKs the number again at once if the replay of
a higher number arrives first, because that replay shows the earlier replay
was lost. Otherwise the re-NAK repeats it, one to 1.25 re-NAK intervals after
its last NAK, and the sender stalls for most of that time. `Recovery timer
settings`_ gives the interval.

Turnarounds
-----------

Each end turns a received flit into feedback, and the sender turns a NAK into
a replay. Both pass through the same transmit queue. The counted steps after
the change, in core cycles at x4 and at the mean of the lane FIFO wait, are:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Turnaround
     - Step
     - Cycles
   * - Ack or NAK: last lane word received to the first lane word of the
       flit that carries it
     - Receive path to the reorder engine outputs
     - 8
   * -
     - Wait for the next flit's last beat at the control fill
     - 1.5
   * -
     - Lane FIFO and write pointer synchronizer, from the first beat
     - 4
   * - Replay: last lane word of the NAK's flit received to the first lane
       word of the replay
     - Receive path into the sequencer
     - 8
   * -
     - NAK FIFO and wait for a flit slot
     - 2.5
   * -
     - Flit mux to the lane FIFO write
     - 4
   * -
     - Lane FIFO and write pointer synchronizer
     - 5

The measured minima are a few cycles above these sums, because the receive
path depends on the lane skew and the clock phases.

Transmit queue
--------------

Before the change the sequencer held three flit credits and the lane adapter
moved a whole flit from its input buffer into the lane FIFOs while every FIFO
held fewer than 6 words. The link control word was filled in stage B of the
sequencer, so an ack or NAK waited behind the CRC and FEC stages, the input
buffer and the lane FIFOs.

Now the lane adapter has no queue of its own. It offers the sequencer room
for a flit when, on every lane, the FIFO fill seen through the read pointer
synchronizer plus the lane words of flits issued but not yet written is at
most TX_LOOP_WORDS. A flit issued against that room is written into the lane
FIFOs as it arrives, and at full width no beat waits. The limit on the lane
words held or in flight is therefore the flit's own words C plus
TX_LOOP_WORDS.

The limit must keep a word in every lane FIFO at every pop. A pop at a lane
edge reaches the core's second synchronizer flop at most 2 core cycles later.
The sequencer decides in the following cycle, but may wait up to
BEATS_PER_FLIT - 1 cycles for its flit slot. The flit's first beat passes
stage A, then stage B together with the CRC and FEC stage, and the control
fill writes it into the lane FIFO at the end of the fourth cycle counted from
the decision. The write pointer reaches the first lane synchronizer flop
within 4 ns, and the word pops 8 ns later. At MAX_LANES 4 (2 beats per flit)
this is at most (2 + 1 + 4) x 2.78 + 12 = 31.5 ns, so the refill freed by a
pop can be popped 7 lane cycles later at the latest. At each pop the 6 words
popped in the 7 lane cycles before it may still be waiting for their refills,
and up to C - 1 words of room may be unused because they do not make up a
flit. One word must remain, so the limit must be at least 6 + (C - 1) + 1,
that is TX_LOOP_WORDS = 6. The same count gives 9 lane cycles and 8 words at
MAX_LANES 2, and 7 lane cycles and 6 words at MAX_LANES 8. Every term is taken
at its worst clock phase, so the count is an upper bound.

.. list-table::
   :header-rows: 1
   :widths: 20 16 16 16 16 16

   * - MAX_LANES
     - TX_LOOP_WORDS
     - x8
     - x4
     - x2
     - x1
   * - 2
     - 8
     -
     -
     - 12
     - 16
   * - 4
     - 6
     -
     - 8
     - 10
     - 14
   * - 8
     - 6
     - 7
     - 8
     - 10
     - 14

The table gives the limit C + TX_LOOP_WORDS at each width, which is also the
most a lane FIFO of 16 words can hold. At narrow widths a beat takes several
core cycles to write, so the adapter keeps a buffer of two flits of beats for
the rest of the flits being written. Under backlog the line still gets a lane
word every lane cycle, because the core writes a column per core cycle
against a pop every 1.44 cycles.

Late link control fill
----------------------

The sequencer leaves the ack, nak_seq, nak_gbn, credit_vc and credit fields
at zero, and the replay buffer stores them that way. The CRC generator and
the FEC encoder take the same beats side by side, the encoder reading the CRC
bytes as zero. A fill stage between them and the lane adapter writes the
feedback fields into the last beat of each flit as it enters the adapter,
and corrects the CRC and parity by their contribution. Both codes are linear
over GF(2), and the CRC's initial value and final XOR cancel in a difference,
so the correction is a constant XOR matrix from the 32 feedback bits to the
64 CRC bits and 128 parity bits, together with the matrix that adds the
parity of the CRC bytes. The matrices are built by constant functions in
``cll_gf_pkg``. Each corrected bit is an XOR of at most 49 inputs, about six
gate levels.

The fill stage reads the reorder engine's ack and NAK head and the credit
manager's credit field directly, with no register in between, and pops the
NAK and takes the credit field as the flit's last beat passes. A new ack or
NAK therefore leaves in the first flit whose last beat reaches the fill stage
after it is known. At full width that beat is written to the lane FIFOs in
the same cycle.

Special cases
-------------

A flush drops the beats in the pipeline and the fill stage together. A NAK that was popped into a flit which the flush then drops is
lost, and the receiver's re-NAK repeats it, which is also how a NAK lost on
the line is recovered. If a lane FIFO cannot take a column, which only
happens while a lane is in reset or a FIFO is being cleared, the adapter
drops the rest of the flits in flight and offers no room until the flush of
the retrain that follows. Nothing sent in this state reaches the PHY, and
the go-back-N after resume resends the dropped data flits. The fill stage
holds no state, and the adapter's count of lane words in flight restarts at
zero with the flush.

Training words wait instead. The adapter writes a training column only in a
cycle in which every lane FIFO has room, and link training advances its word
index and start marker only on such a write, so it holds the column until the
FIFOs take it. After a lane reset, training can reach lock up to about 17
core cycles before the transmit lane FIFOs restart, and its first TS_LOCK
columns are then only delayed. No column is lost, and a start marker always
leaves whole.

The receiver may NAK a number at or beyond the sender's next sequence number,
because it NAKs on a failed flit before it knows what that flit was. The
sender ignores such a selective NAK: it is not replayed, it changes neither
the timer nor the replay count and frees no entry. It is not a protocol
error, since it is normal operation, and like every selective NAK it is
counted in TX_NAKS_RECEIVED.

Traced goodput misses
---------------------

We traced two goodput runs of the design before the NAK copy and the resend
filter, link_goodput and link_goodput_s4 of ``make test``, with the
testbench's flit log. With ``TB_DEBUG`` set, the goodput tests print every flit at both
transmit ports with its kind, sequence number, ack and NAK, when it reaches
the partner and whether the channel failed it.

At seed 1 goodput was 96.25% of error-free. In the 60,000-cycle window A
sent 20,053 new data flits, 202 replays and 578 idle flits, against 20,833
new data flits in the error-free run, so the replays cost about 1% and two
stalls of a full window the rest. In the first, A's flits 853 to 857 were
lost in one burst. B NAKed them on five flits in a row, and the fifth, with
the NAK of 857, was the first of two corrupted flits from B. The replays of
853 to 856 arrived, but none is above 857, so none renewed its NAK, and 857
waited for the re-NAK, which B sent 2.68 us after the first NAK. A's window
was full 1.06 us after the loss, and A sent 331 idle flits before the ack
of the replay came back, 3.66 us after the loss. The second stall is the
same case. A's flits 388 to 390 were lost, the NAKs of 389 and 390 rode in
the first two flits of a seven-flit corrupted burst from B, the replay of
388 renewed neither, and the re-NAKs came 1.98 us after the first NAKs, so
A sent 247 idle flits. Both waits are within the one to two RENAK_INTERVAL
periods (512 cycles, 1.42 us) that the earlier re-NAK allowed. In both the
copies of the lost NAKs would have left in good B flits. The 98.87% measured
before the release's changes to link training and to the harness came from
another draw of the error bursts, because those changes moved the runs of
every seed.

At seed 4 goodput was 98.86%, but the errored run's least round trip was
410 ns. The test then searched the channel delays for each run on its own.
At the error-free run's delays (133.783 ns from A to B and 135.566 ns back,
least round trip 402.000 ns) the first 8,000 cycles of the errored run
measured 410.000 ns, so the search moved the delays. It then alternated
between 394 and 410 ns, stopped after its six trials, and the full run went
ahead at 129.783 and 143.566 ns, where it measured 410 ns again. At the
error-free run's delays the errored run's acks leave one flit time later at
both ends for the whole run. The least ack turnaround is 48 ns at B and 44
ns at A, against 40 and 36 ns without errors. The shift starts with the
first recovery, when A's flits 0 to 3 are lost as the backlog starts and
acked at 2.99 us, and idle flits from A in later stalls do not end it. The
replay turnaround at A stays at 52 ns, as at seed 1, so the transmit queue
holds no extra flit, and the extra flit time lies between the arrival of a
flit and its ack at the control fill. We have not found which stage holds
it.

The design with the NAK copy and the resend filter shows the same shift in
the errored runs of goodput and duplex_goodput at seeds 1 to 40, at both
ends except at seeds 10 and 33, where one end keeps its error-free
turnaround. At seed 1, for example, the least round trip is 402 ns over the 244
flits acked before the first recovery and 410 ns after it, so the test's
least round trip catches the shift only where no flit is acked before it.
That happened at seeds 4, 8, 18, 21 and 31 of goodput and 4 and 34 of
duplex_goodput, which failed their round trip check. No run of the design
fell below 97%.

The stage was the reorder engine. A flit equal to E passed straight through
only when nothing was stored and no release was under way. Under backlog at
x4 a flit arrives every 2.88 cycles, while a stored flit takes its write,
two release reads and a cycle of read data, so after the first recovery
every flit E found the release of E-1 under way and was stored too. In the
errored run at seed 4, 6,233 flits numbered E were stored, and 5,580 of them
found E-1 written and its read starting. Each paid the store and release,
and the ack, which names the last released flit, trailed by a flit. The
engine now lets E pass behind the release of E-1 and holds its beats in a
skid until the release is out (see the reorder engine above), so the
receiver is back on the pass-through path a few flits after the last
release. With it the errored runs at seeds 1 and 4 leave their acks as the
error-free runs do (least ack turnarounds 36 and 40 ns) at a least round
trip of 402 ns, and every goodput and duplex_goodput run of seeds 2 to 40
passes its round trip check (``make soak``).

Recovery timer settings
=======================

Two losses cost more than the loop: a NAK lost on the way back and a resend
lost again. The NAK copy that follows each first NAK covers the first. It
leaves 9 or 10 outgoing flits after the NAK (9 to 11 at x8), so a burst of up
to eight flits cannot take both, and the sender's resend filter drops it
when the first NAK got through. The second is left to the re-NAK, and the sender stalls for most of
the wait. The re-NAK interval should therefore be as short as it can be
without firing before the resend could have come back. A re-NAK that comes
too early costs one extra copy of the flit, which the receiver discards, and
at most one counted replay per interval, while one that comes late stalls
the sender. The replay timer is the backstop for a link on which nothing
comes back, and it should stay clear of every recovery that the re-NAK
handles, because a timer replay counts toward the replay limit whatever the
interval.

In the receiver the aged bit of each reorder entry is now an age of 3 bits,
and the interval counter ticks every quarter interval, Q = ceil(I / 4)
cycles, so the re-NAK comes I + 1 to 1.25 I + 3.75 cycles after the last NAK
at any phase of the counter instead of one to two intervals. The interval I
is the register value plus three flit times of the trained width, taken from
``renak_cycles()`` in ``cll_pkg``, 17 bits wide. The go-back-N record has an
age of the same kind. The copy queue holds 8 entries of a number and an
outgoing flit count, which advances on every flit whose link control the
control fill writes. The last flit on which a copy may leave comes from
``nak_copy_latest()`` in ``cll_pkg``, which gives 10, or 11 at x8, where the
one-cycle hold after a NAK can take a flit. The sender keeps a shift register
of the sequence numbers of its last 20 issued flits with a resent flag each, and compares a received
selective NAK with the newest 12, 14, 16 or 20 entries at x1, x2, x4 or x8
before the NAK FIFO. The interface
specification (sections NAK order and copy, Resend filter and Re-NAK and
replay timer) gives the rules.

Re-NAK interval
---------------

The interval must cover the time from a NAK leaving B's control fill to its
resend arriving at B's reorder engine. The round trip of the specification,
as the goodput test measures it, already holds both channel delays, the lane
skew of the outward direction and B's own path from its receive port through
the reorder engine and the control fill to its transmit port, which is the
resend's way in and the NAK's way out. It also holds B's wait for a flit slot,
which the NAK-to-resend time does not, and we leave that in as margin. At x4
in core cycles:

.. list-table::
   :header-rows: 1
   :widths: 64 18 18

   * - Step
     - Least
     - Most
   * - Round trip, 400 ns, which the goodput test holds at 400 to 408 ns
     - 144
     - 147
   * - Replay turnaround at A, from the NAK's last lane word to the replay's
       last lane word (measured first word 18.7, plus one lane word)
     - 20
     - 20
   * - Lane skew of the return direction (11.5 at seed 1, 16 words at most),
       which the round trip does not hold because it ends at the earliest lane
     - 11.5
     - 23
   * - FEC correction of the NAK's flit at A and of the resend at B, 9 each
     - 0
     - 18
   * - NAK to resend
     - 175.5
     - 208

The reset value of RENAK_INTERVAL is 200. With the three flit times I is 209
at x4 and Q is 53, so the number is due again no earlier than 4Q + 1 = 213
cycles after its last NAK and reaches the NAK output 2 cycles after that. The
margin over the worst sum is 5 cycles. At a narrower width the NAK's flit,
the resend's flit and the resend's wait for a flit slot each grow by the
difference in flit time, and the three flit times in I grow by the same
amount, so the margin holds:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Width
     - Most NAK to resend
     - I
     - Earliest due (4Q + 1)
   * - x8
     - 204
     - 205
     - 209
   * - x4
     - 208
     - 209
     - 213
   * - x2
     - 217
     - 218
     - 221
   * - x1
     - 234
     - 235
     - 237

The x8 row takes the x4 turnarounds with the shorter flits of x8, because
only a MAX_LANES 8 build runs at x8 and its turnarounds were not counted
apart. Before this change the
interval did not grow with the flit time, and a fixed interval of about 208
cycles made the re-NAK fire before the resend at x1, where the two flits and
the slot wait add 17 to 26 cycles.

The margin was computed at MAX_LANES 4. A MAX_LANES 2 build takes 11 cycles
for an FEC correction instead of 9, so its most NAK-to-resend time is 238
cycles at x1 and 221 at x2, against the re-NAK's earliest arrival at the NAK
output of 239 and 223 cycles. That leaves about one cycle at x1 and two at
x2, and the deeper transmit queue of that build (TX_LOOP_WORDS 8 against 6,
up to two lane words or 2.9 cycles) is not yet counted. When both
corrections and the deeper queue meet, a re-NAK of a number whose resend
answers a copy, a renewal or a re-NAK can leave just before that resend
arrives. It costs one duplicate, which the receiver discards, and one
counted replay.

Replay timer
------------

The timer restarts whenever the oldest flit is resent and whenever the ack
moves, so the longest time it must wait in a recovery that the re-NAK
handles runs from a new flit's issue at A, through the loss of that flit, the
loss of both its first NAK and the copy, to the issue of the resend that the
re-NAK asks for. The narrowest width gives the longest time. At x1 with
RENAK_INTERVAL at 200 (I = 235, Q = 59), in core cycles:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Most
   * - Issue of the flit to the issue of the resend for B's first NAK: the
       x4 steps of `Recovery loop`_ (10 out of A, the 408 ns round trip, 10
       for B's reaction to a failed flit, 10 from the NAK's arrival to the
       resend's issue), the return lane skew of 23 and one FEC correction of
       9, plus 8.6 cycles each at x1 for the flit, B's slot wait, the NAK's
       flit and A's slot wait
     - 244
   * - Copy, 10 outgoing flits after the first NAK
     - 116
   * - Fifth tick after the copy and 2 cycles to the NAK output, 5Q + 2
     - 297
   * - Wait for an outgoing flit
     - 12
   * - Without further waits
     - 669
   * - First NAK from the first good flit after a burst of 8 failed flits,
       when B cannot NAK on the failed flit (during a go-back-N)
     - 92
   * - First NAK and re-NAK each behind 7 other NAKs of the same burst
     - 161
   * - Longest
     - 922

The reset value of REPLAY_TIMEOUT is 1,024, which leaves 102 cycles, about 9
flit times at x1, above the longest case. At x4 the same sum is 571 cycles.

A flit that keeps failing is resent for its first NAK and then re-NAKed 215
to about 270 cycles after each NAK at x4 (I + 3 to 1.25 I + 6 plus the wait
for a flit). Each of these resends counts, because they are more than I + 2
cycles apart, and each restarts the timer, which therefore does not fire. At
the default REPLAY_LIMIT of 8 the ninth counted resend, after eight re-NAKs,
starts the retrain about 1,850 to 2,300 cycles after the first NAK, nine to
eleven intervals, or 5.1 to 6.4 us.

Longer channels
---------------

Only the round trip in these sums depends on the channel. For a channel
whose round trip, measured as the goodput test does, is R core cycles at x4
(R = 144 for 400 ns), software sets

.. code-block:: text

   RENAK_INTERVAL = R + 56
   REPLAY_TIMEOUT = 2.25 R + 700 or more

The first keeps the margin of the re-NAK interval at 2 cycles or more against
a NAK-to-resend time of R + 64, including the test's 3 cycles of tolerance
on R. The second follows from the x1 sum above, where the loop grows with R
and 5Q + 2 grows with 1.25 R, for a longest case of at most 2.25 R + 601,
and keeps about 100 cycles of margin. At R = 144 the two give the reset
values. The bound on the selective NAKs of one number, 3 + floor(T / I), keeps
its form with the longer I. A channel with a shorter round trip can keep the
reset values, and the re-NAK then waits longer than it must. Below about
337 ns at x1, 177 ns at x2 and 81 ns at x4, the sender's resend filter can
also drop a renewal, which the re-NAK then repeats.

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
