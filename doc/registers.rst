Registers
=========

The registers sit on the APB4 port in the core clock domain. Every register is
32 bits wide at a word-aligned byte offset, and the C header ``sw/cll_regs.h``
gives the same offsets, masks and shifts as the tables below.

APB transfers
-------------

A transfer takes no wait state. The block captures the read data and the
slave error at the end of the setup phase and drives them with PREADY high in
the access phase, so a read returns the value the register held during the
setup phase. A write takes effect at the end of the access phase.

PSLVERR is set, and the transfer has no other effect, in these cases:

- the address is not listed in the map or is not a multiple of four,
- the transfer writes a read-only register.

A read with PSLVERR returns zero. PSTRB selects the bytes a write changes, and
a byte with its strobe clear keeps its value, including write-1 bits in that
byte. Reads ignore PSTRB. PPROT is ignored.

PREADY is low while the core is in reset, so no transfer completes then. A
transfer whose setup phase falls in reset completes with one wait state after
the reset ends, and a transfer that starts in the first cycle after reset
completes without one.

Register map
------------

Access types are RO (read only), RW (read and write), W1C (write 1 to clear)
and W1P (write 1 for a one-cycle pulse, reads as zero).

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 14 44

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x434C4C01
     - Block identifier ("CLL") and version 1
   * - 0x004
     - PARAM
     - RO
     - build
     - MAX_LANES and NUM_VC of this build
   * - 0x008
     - DEPTH
     - RO
     - build
     - REPLAY_DEPTH, REORDER_DEPTH and RX_VC_SLOTS of this instance
   * - 0x00C
     - TIME
     - RO
     - 0
     - Core cycles since the end of reset, wrapping at 2^32
   * - 0x010
     - CONTROL
     - RW, W1P
     - 0x00000001
     - Link enable, retrain request, counter clear, lane disables
   * - 0x014
     - REPLAY_TIMEOUT
     - RW
     - 1024
     - Replay timer period in core cycles, bits 15:0. Zero turns the timer
       off
   * - 0x018
     - REPLAY_LIMIT
     - RW
     - 8
     - Counted replays of the oldest unacknowledged flit sent before a
       retrain, bits 7:0. Zero retrains at the first counted replay
   * - 0x01C
     - RENAK_INTERVAL
     - RW
     - 200
     - Re-NAK interval less three flit times of the trained width, in core
       cycles, bits 15:0. Zero turns the re-NAK off
   * - 0x020
     - TRAIN_TIMEOUT
     - RW
     - 100000
     - Core cycles allowed for each training step, bits 19:0
   * - 0x024
     - RETRAIN_BAD_FLITS
     - RW
     - 4
     - Bad flits in a row with training words that start a retrain, bits
       3:0. Zero turns this cause off, but a run of flits made of training
       words only still retrains (see `Retrain`_)
   * - 0x030
     - STATUS
     - RO
     - 0
     - Training state, width, lane lock and reversal
   * - 0x034
     - SEQ_STATUS
     - RO
     - 0x000FFC00
     - Sequence numbers of both directions
   * - 0x040
     - IRQ_STATUS
     - W1C
     - 0
     - Interrupt causes
   * - 0x044
     - IRQ_ENABLE
     - RW
     - 0
     - Interrupt enables, same bits as IRQ_STATUS
   * - 0x048
     - LOG_STATUS
     - RO, W1C
     - 0
     - Error log fill and overflow flag
   * - 0x04C
     - LOG_DATA
     - RO
     - 0
     - Oldest error log entry, removed by the read
   * - 0x100 to 0x18C
     - counters
     - RW
     - 0
     - 36 event counters, see `Counters`_

Unused bits read as zero and ignore writes. Offsets that the table does not
list are unmapped.

The re-NAK interval is RENAK_INTERVAL plus three flit times of the trained
width (5, 9, 18 and 35 core cycles at x8, x4, x2 and x1). The reset values of
RENAK_INTERVAL and REPLAY_TIMEOUT suit the specification's 400 ns round trip
(144 core cycles). For a longer channel whose least round trip is R core
cycles, software sets RENAK_INTERVAL to R + 56 and REPLAY_TIMEOUT to at least
2.25 R + 700. The architecture document
derives both figures in its section Recovery timer settings.

Fields
------

.. list-table::
   :header-rows: 1
   :widths: 20 12 12 56

   * - Register
     - Bits
     - Name
     - Meaning
   * - PARAM
     - 7:0
     - MAX_LANES
     - Lanes of the build (2, 4 or 8)
   * - PARAM
     - 15:8
     - NUM_VC
     - Channels of the build (2 to 8)
   * - DEPTH
     - 9:0
     - REPLAY
     - REPLAY_DEPTH in flits
   * - DEPTH
     - 19:10
     - REORDER
     - REORDER_DEPTH in flits
   * - DEPTH
     - 29:20
     - RX_VC_SLOTS
     - Receive buffer of each channel in slots
   * - CONTROL
     - 0
     - LINK_ENABLE
     - RW. Clearing it returns link training to its reset state from any
       state and holds it there. This raises no event, so a link taken down
       this way does not count as link down
   * - CONTROL
     - 1
     - RETRAIN
     - W1P. Requests a retrain of an active link. In any other state the
       request is ignored and not kept
   * - CONTROL
     - 2
     - CLEAR_COUNTERS
     - W1P. Clears every counter
   * - CONTROL
     - 15:8
     - LANE_DISABLE
     - RW. One bit per physical lane. A set bit keeps that lane out of
       training, and the lane sends nothing. Set in lock or configure on a
       lane that the training took in, it sends training through retrain
       with no failure, and the lane sends training words until the link is
       next active. Set in active, it goes quiet once its lane FIFO has
       drained, and the partner then retrains with the lock loss event. Bits
       at and above MAX_LANES read as zero
   * - STATUS
     - 2:0
     - STATE
     - Training state: 0 reset, 1 detect, 2 lock, 3 configure, 4 active,
       5 retrain, 6 down
   * - STATUS
     - 5:4
     - WIDTH_LOG2
     - The link runs on 2^WIDTH_LOG2 lanes
   * - STATUS
     - 6
     - LANES_REVERSED
     - The partner's lanes arrive in reverse order
   * - STATUS
     - 15:8
     - LANE_LOCKED
     - One bit per physical receive lane. A bit is set once the aligner has
       taken four good training words with consecutive indices on the lane.
       It is cleared only when the aligner restarts, which happens on
       entering lock, when lock or configure restarts it on the partner's
       words, and at every flush (retrain, down and LINK_ENABLE cleared).
       Lanes left out of training (set in LANE_DISABLE, not up in detect, or
       dropped in lock) follow the same rule. Such a lane reads 1 once it has
       carried four of the partner's training words since the last restart,
       and keeps reading 1 in active, where it carries nothing. The field
       therefore does not show which lanes the link uses
   * - SEQ_STATUS
     - 9:0
     - TX_NEXT
     - Sequence number the sender assigns to its next new flit
   * - SEQ_STATUS
     - 19:10
     - TX_ACKED
     - Last sequence number acknowledged by the partner
   * - SEQ_STATUS
     - 29:20
     - RX_EXPECTED
     - E, the next sequence number the receiver expects
   * - LOG_STATUS
     - 3:0
     - COUNT
     - RO. Entries in the error log, 0 to 8
   * - LOG_STATUS
     - 8
     - OVERFLOW
     - W1C. An entry was dropped because the log was full

STATUS and SEQ_STATUS lag the units by one core cycle, so a read of SEQ_STATUS
set up in the first cycle after reset returns 0. From the next cycle TX_ACKED
reads 1023, as the ack field does after reset.

Interrupt
---------

An event sets its bit in IRQ_STATUS, and the bit stays set until software
writes 1 to it. The interrupt output is high while any bit is set in both
IRQ_STATUS and IRQ_ENABLE. IRQ_ENABLE does not stop a bit from being set.

A bit is set two core cycles after the unit reports its event, as a counter
is, so a read whose setup phase is at least two cycles after the report sees
it, and the interrupt output rises in that cycle. ERROR follows the report
of the event and not the log write, so it is also set by a repeat that the
log merges. LOG_OVERFLOW follows the drop instead and is seen from the same
cycle as LOG_STATUS.OVERFLOW (see `Error log`_). LINK_UP is set two cycles
after the training state enters active, one cycle after STATUS shows active.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set by
   * - 0
     - ERROR
     - Any event that the error log records, also when the log drops it
   * - 1
     - LOG_OVERFLOW
     - An entry dropped because the log was full
   * - 2
     - LINK_DOWN
     - Training failed at x1 and the link went down
   * - 3
     - RETRAIN
     - A retrain started from active
   * - 4
     - DEGRADE
     - The link dropped to a narrower width
   * - 5
     - PARTNER_FRESH
     - The partner restarted after a core reset and the link resumed fresh
   * - 6
     - LINK_UP
     - The training state entered active

Error log
---------

The error log is a FIFO of eight entries for the serious events. Reading
LOG_DATA returns the oldest entry and removes it. A read of an empty log
returns zero and removes nothing. When several serious events occur in one
cycle, they are written one per cycle in the order of their codes, and lower
channel numbers first within a code. An event that occurs again before its
earlier occurrence has been written is merged with it, as described below,
and the counters still count both. An entry that finds the log full is
dropped, sets LOG_STATUS.OVERFLOW and raises IRQ_STATUS.LOG_OVERFLOW. The
oldest entries are kept.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Name
     - Meaning
   * - 4:0
     - CODE
     - Event code from the table below, zero for an empty log
   * - 7:5
     - CHANNEL
     - Channel of a buffer overflow or truncated message, zero otherwise
   * - 31:8
     - TIME
     - TIME bits 23:0 in the cycle the entry was written

Counting the cycle in which the unit reports an event as cycle 0, its entry
is written in cycle 2, or later when other entries are waiting. The entry
carries the TIME of its write cycle, which is the value that a read of TIME
set up in that cycle returns, and a read whose setup phase is in the cycle
after the write cycle finds it in the log. A dropped entry sets
LOG_STATUS.OVERFLOW at the end of its write cycle, so the flag is seen from
the next cycle, cycle 3 when nothing was waiting.

An entry stands for every report of its event, meaning the same code and
channel, up to its own TIME. A repeat reported in any cycle up to and
including the write cycle is merged into the entry, and a repeat reported
later makes a new entry. For example, with nothing else waiting, repeats
reported in cycles 1 and 2 merge into the entry written in cycle 2, while a
repeat reported in cycle 3 makes a second entry, written in cycle 5. A
merged entry that finds the log full is dropped once, not once per report.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Code
     - Event
   * - 1
     - Replay count of the oldest unacknowledged flit over REPLAY_LIMIT
   * - 2
     - Transmit protocol error (ack, NAK or resume number outside the window)
   * - 3
     - Replay buffer discarded at a partner restart
   * - 4
     - Message with no kept slot dropped at a slave port
   * - 5
     - Message over 256 bytes at a slave port
   * - 6
     - Messages or the rest of a message dropped at a partner restart
   * - 7
     - Receive protocol error
   * - 8
     - Reorder buffer discarded at a partner restart
   * - 9
     - Receive channel buffer overflow (with channel)
   * - 10
     - Message truncated at a master port after a partner restart (with channel)
   * - 11
     - Training failure
   * - 12
     - Link down
   * - 13
     - Lock or signal loss on an active lane

Counters
--------

Every counter is 32 bits and saturates at 0xFFFFFFFF. A write loads the
counter with the written bytes, so writing zero clears it, and
CONTROL.CLEAR_COUNTERS clears them all. A counter shows an event two core cycles
after the unit reports it, so a read whose setup phase is at least two cycles
after the event sees it. Counters at offset 0x100 + 4 * index:

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 52

   * - Index
     - Offset
     - Name
     - Counts
   * - 0
     - 0x100
     - TX_DATA_FLITS
     - New data flits sent
   * - 1
     - 0x104
     - TX_IDLE_FLITS
     - Idle flits sent
   * - 2
     - 0x108
     - TX_REPLAY_FLITS
     - Flits resent from the replay buffer
   * - 3
     - 0x10C
     - TX_SLOTS
     - Payload slots in new data flits sent
   * - 4
     - 0x110
     - TX_NAKS_RECEIVED
     - Selective NAKs received
   * - 5
     - 0x114
     - TX_GBN_RECEIVED
     - Go-back-N NAKs received
   * - 6
     - 0x118
     - TX_REPLAY_TIMEOUTS
     - Replay timer expiries
   * - 7
     - 0x11C
     - TX_PROTOCOL_ERRORS
     - Ack, NAK or resume numbers outside the window
   * - 8
     - 0x120
     - TX_REPLAY_LIMIT
     - Replay count over REPLAY_LIMIT
   * - 9
     - 0x124
     - TX_FRESH_DISCARDS
     - Flits discarded from the replay buffer at partner restarts
   * - 10
     - 0x128
     - TX_CREDIT_STALLS
     - Cycles in which a slave port had TVALID high and too little credit
       for the kept slots of its word, summed over channels. The first
       cycle after reset, the cycle of a partner restart and the words of a
       discarded message tail are not counted
   * - 11
     - 0x12C
     - TX_EMPTY_MESSAGES
     - Messages with no kept slot, dropped
   * - 12
     - 0x130
     - TX_LONG_MESSAGES
     - Messages over 256 bytes
   * - 13
     - 0x134
     - TX_FRESH_DROPPED
     - Partner restarts that dropped whole messages or the rest of a message at
       the packer
   * - 14
     - 0x138
     - RX_FLITS
     - Flits out of the decode section, good or bad
   * - 15
     - 0x13C
     - RX_CRC_FAILURES
     - Flits that failed the CRC
   * - 16
     - 0x140
     - RX_UNCORRECTABLE
     - Flits the FEC decoder flagged uncorrectable
   * - 17
     - 0x144
     - RX_CORRECTED_SYMBOLS
     - Symbols corrected by the FEC decoder
   * - 18
     - 0x148
     - RX_GOOD_FLITS
     - Good flits, duplicates included
   * - 19
     - 0x14C
     - RX_DATA_FLITS
     - Good data flits
   * - 20
     - 0x150
     - RX_IDLE_FLITS
     - Good idle flits
   * - 21
     - 0x154
     - RX_DUPLICATES
     - Duplicate flits discarded
   * - 22
     - 0x158
     - RX_REORDER_OVERFLOWS
     - Flits beyond the reorder buffer, answered with go-back-N
   * - 23
     - 0x15C
     - RX_NAKS_SENT
     - NAKs placed in outgoing flits, go-back-N NAKs and re-NAKs included
       and copies not, also when a flush then drops the flit
   * - 24
     - 0x160
     - RX_RENAKS
     - Numbers NAKed again, after the re-NAK interval or because a resend
       overtook them, each counted when its repeated NAK is sent
   * - 25
     - 0x164
     - RX_PROTOCOL_ERRORS
     - Receive protocol errors
   * - 26
     - 0x168
     - RX_FRESH_DISCARDS
     - Partner restarts that discarded the reorder buffer
   * - 27
     - 0x16C
     - RX_BUFFER_OVERFLOWS
     - Beats that lost slots to a full channel buffer, summed over channels
   * - 28
     - 0x170
     - RX_TRUNCATED
     - Messages truncated at partner restarts, summed over channels
   * - 29
     - 0x174
     - RX_MESSAGES
     - Message ends (TLAST transfers) at the master ports, summed over channels
   * - 30
     - 0x178
     - LT_RETRAINS
     - Retrains started from active. The pass through retrain after a
       failed training step or a lane loss in training is not counted
   * - 31
     - 0x17C
     - LT_DEGRADES
     - Drops to a narrower width
   * - 32
     - 0x180
     - LT_LINK_DOWN
     - Entries to the down state
   * - 33
     - 0x184
     - LT_TRAIN_FAILURES
     - Training failures at any width
   * - 34
     - 0x188
     - LT_LOCK_LOSSES
     - Lock or signal losses on active lanes, and deskew losses of a lane of
       the width in active
   * - 35
     - 0x18C
     - LT_PARTNER_FRESH
     - Partner restarts after a core reset

A sent flit is counted in TX_DATA_FLITS, TX_IDLE_FLITS or TX_REPLAY_FLITS when
the sequencer sends its last beat, so a flit that the retrain's flush drops
after that still counts. A new data flit stopped inside the sequencer by the
flush counts only as a replay, when its go-back-N resend leaves.

When requests meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - APB write to a counter in the cycle the counter increments
     - The write wins and that increment is lost
   * - CLEAR_COUNTERS in the cycle a counter increments
     - The clear wins
   * - APB read of a counter in the cycle it increments
     - The read returns the value held in the setup phase
   * - Several events for one counter in one cycle
     - All are added, up to 0xFFFFFFFF
   * - W1C of an IRQ_STATUS bit whose access phase ends on the edge that
       sets the bit (cycle 1 of its event, or the write cycle of the dropped
       entry for LOG_OVERFLOW)
     - The bit stays set
   * - W1C of LOG_STATUS.OVERFLOW whose access phase is the write cycle of a
       dropped entry
     - The flag stays set
   * - LOG_DATA read and a new entry
     - The read returns the oldest entry of its setup phase and removes it
       at the end of its access phase. A full log keeps an entry written in
       the access phase, because the read makes room, and drops one written
       in the setup phase. A read that finds the log empty in its setup
       phase returns zero and removes nothing, even when an entry is written
       during the read
   * - An event reported again up to the write cycle of its pending entry
     - Merged into that entry, see `Error log`_
   * - CONTROL write with LINK_ENABLE 0 and RETRAIN 1
     - Training goes to its reset state, and the retrain request is ignored
       with no retrain event
   * - RETRAIN written while the training state is not active
     - Ignored. The request acts in the cycle after the write and is not
       kept for a later entry to active
