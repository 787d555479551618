==========================================
Dampier Module Data Concentrator Datasheet
==========================================

1. Description
==============

The concentrator sits on a detector module beside up to eight sensors, each
read out by a Dampier-EOC large build in triggered mode on a serial link of
its own. It takes the eight chip streams, checks every chip's fragment
against the trigger it belongs to, builds one event per trigger from the
fragments of all enabled chips, and sends the events to the DAQ over one
uplink. The uplink is cut into frames with a CRC, and a frame that is lost
or corrupted is sent again from a replay buffer.

Slow control is an APB3 slave with the conventions of the EOC register file.
Everything runs on one clock, ``i_clk`` at 480 MHz, with one synchronous
active-low reset, ``i_rst_n``. The link PHYs (deserializers, serializer,
clock recovery and line coding) are outside the block and deliver words in
the ``i_clk`` domain.

The top level ``dmp_concentrator`` has one parameter, ``NUM_CHIPS``, which is
8 in the shipped configuration. Proofs and unit tests run it at 2 or 3.

2. Ports
========

All inputs are sampled and all outputs change on the rising edge of
``i_clk``. *N* is ``NUM_CHIPS``. The ports are listed below.

.. table:: Port list

   ============= ===== ======== ==================================================
   Port          Dir   Width    Function
   ============= ===== ======== ==================================================
   i_clk         in    1        480 MHz clock
   i_rst_n       in    1        synchronous reset, active low
   i_chip_valid  in    N        chip word valid, one bit per chip
   i_chip_data   in    N x 32   chip word, in the EOC output format
   i_chip_ctrl   in    N        chip word is a header or idle word
   i_chip_error  in    N        the PHY could not decode the word
   i_chip_locked in    N        the PHY is locked
   i_trig        in    1        trigger strobe
   i_trig_id     in    8        trigger ID, valid with ``i_trig``
   o_valid       out   1        uplink word valid
   i_ready       in    1        serializer ready
   o_data        out   32       uplink word
   o_first       out   1        first word of a frame
   o_last        out   1        last word of a frame
   i_ret_valid   in    1        return word valid
   i_ret_data    in    32       return word from the DAQ
   i_ret_error   in    1        the PHY could not decode the return word
   i_psel        in    1        APB select
   i_penable     in    1        APB enable
   i_pwrite      in    1        APB write
   i_paddr       in    20       APB byte address
   i_pwdata      in    32       APB write data
   o_prdata      out   32       APB read data
   o_pready      out   1        APB ready
   o_pslverr     out   1        APB error
   ============= ===== ======== ==================================================

2.1 Chip ports
--------------

A chip word is taken in every cycle with ``i_chip_valid`` high. A chip link
cannot be stalled, so there is no ready. A chip may send at most one word in
any four consecutive cycles. A 1.28 Gb/s link gives one word in 12 cycles, so
the rule leaves a wide margin. ``i_chip_locked`` and ``i_chip_error`` are
sampled with each word and ``i_chip_locked`` also on its own (section 3.4).

2.2 Uplink
----------

A word transfers in a cycle with ``o_valid`` and ``i_ready`` both high. While
``o_valid`` is high and ``i_ready`` low, ``o_data``, ``o_first`` and
``o_last`` hold. ``o_first`` marks the header word of a frame and ``o_last``
its CRC word. Once ``o_valid`` is high it stays high until its word
transfers. The uplink sends no idle words, so ``o_valid`` is low when no
frame is being sent. Inside a frame ``o_valid`` may be low for at most two
cycles in a row, when framer writes take the replay buffer's port.

2.3 Return port
---------------

A return word is taken in every cycle with ``i_ret_valid`` high. There is no
ready. ``i_ret_error`` marks a word that the PHY could not decode.

2.4 APB and reset gating
------------------------

The APB slave follows APB3. ``o_pready`` is high only in an access phase,
and ``o_pslverr`` only with ``o_pready``. Every access is answered in the
fourth cycle of its access phase, after three wait states. The cycles of an
access phase are counted from the first one with ``i_rst_n`` high.
``o_pslverr`` is raised, and the access has no effect, for an unmapped
address, an address that is not a multiple of 4, and a field value listed as
refused in section 9. Writes to read-only registers are ignored without
error.

``o_valid``, ``o_pready`` and ``o_pslverr`` are gated by ``i_rst_n`` without a
register, so they are low in every cycle with ``i_rst_n`` low.

3. Chip Fragments
=================

3.1 Chip words
--------------

Every chip word is 32 bits, in the format of the EOC output stream. A record
has ``i_chip_ctrl`` low, and a header or idle word has it high. The header
fields are listed below. An idle word is a header of type 0. Idle words are
never stored.

.. table:: Chip header word, i_chip_ctrl = 1

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:30   TYPE       0 idle, 1 stream crossing, 2 trigger crossing,
                      3 timeout
   29:18   BCID       BCID of the crossing (of the trigger for type 3)
   17:10   TRIG_ID    trigger ID
   9:8     WIN_IDX    crossing index within the trigger window
   7:0     FLAGS      reserved bits and the EOC's DROP, TRIG_LOST and
                      OVERFLOW, passed on unchanged
   ======= ========== ================================================

3.2 Fragments
-------------

A fragment is what one chip sends for one trigger: type-2 headers with one
TRIG_ID and WIN_IDX 0 to WINDOW - 1, each followed by the records of its
crossing, or a single type-3 header. WINDOW (1 to 4) is a register that must
equal the chips' own window, and each fragment uses the value in force when
it opens. The receiver of a chip applies the rules below to every header.

.. table:: Headers and the open fragment

   ============================================= =================================================
   Header                                        Action
   ============================================= =================================================
   type 2, WIN_IDX 0, no fragment open           opens a fragment
   type 2, the open fragment's TRIG_ID, the next continues the open fragment with a new crossing
   WIN_IDX, below WINDOW
   type 3, the open fragment's TRIG_ID           ends the open fragment and flags it
                                                 CHIP_TIMEOUT, because the chip ends a readout
                                                 cut short by eviction this way
   type 3, another TRIG_ID or no fragment open   closes the open fragment, then forms a fragment
                                                 of its own flagged CHIP_TIMEOUT, closed at once
   type 2, any other                             closes the open fragment, then opens a fragment
                                                 with this header, flagged FORMAT unless its
                                                 WIN_IDX is 0
   type 1                                        closes the open fragment and starts a protocol
                                                 error (section 3.4)
   ============================================= =================================================

A fragment ended or formed by a type-3 header closes at once, and the type-3
header itself is not stored. A type-2 header whose WIN_IDX is 0 always opens
a new fragment, also with the open fragment's TRIG_ID.

A fragment that holds its last window header (WIN_IDX = WINDOW - 1, with the
WINDOW of the fragment) closes after IDLE_CLOSE consecutive idle words
(register, default 16). Each idle word is compared with the IDLE_CLOSE in
force in its cycle at the chip port, and the run counted so far is kept
when IDLE_CLOSE is written. After a write in an idle run, the first idle
word that brings the run to the new value or past it closes the fragment,
so a value at or below the run already counted closes it at the next idle
word. A fragment without its last window header closes
only at a header, a type-3 header or a loss of lock. A source must not send
IDLE_CLOSE idle words inside the last crossing of a trigger. The EOC sends
idle words only when it has nothing ready, so this holds at any link slower
than its output, and the chained test measures the longest idle run inside a
trigger's readout.

3.3 Stored form
---------------

The chip buffer holds each fragment exactly as its chip block will be sent.
The first word of a fragment is reserved when the fragment opens. Each
type-2 header is given the next word as it arrives, followed by the records
of its crossing. When the crossing ends (at the next header, at a close or
at a loss of lock), the header is written there as it arrived, with the
crossing's record count (0 to 255) in place of TRIG_ID. When the fragment
closes, the reserved word is written with the fields below, and a descriptor
of the fragment (its TRIG_ID and its length in words) enters the chip's
descriptor queue of 16 entries. The merge's reads of a chip buffer wait
while its receiver writes, so no word is read before it is written.

.. table:: Reserved first word of a stored fragment

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:30   FIRST_WIN  WIN_IDX of the first header
   29:25   reserved   0
   24:16   FLAGS      receiver flags (section 5.3)
   15:4    BCID       BCID of the first header
   3:1     CROSSINGS  number of type-2 headers stored, 0 to 4
   0       reserved   0
   ======= ========== ================================================

A crossing holds at most 255 records. Further records of that crossing are
dropped and flag the fragment TRUNCATED, and the stored count stays 255.
Note that a fragment holds at most 256 words, its reserved word and first
header included, so a crossing of more than 254 records meets a full buffer
before this limit and the fragment is dropped whole (section 3.5). A type-3
fragment has no crossings. Its reserved word carries the type-3 header's
BCID and FIRST_WIN 0.

3.4 Resync, lock and errors
---------------------------

After reset, after a loss of lock, after the chip is enabled and after a
flush (section 4.5), the receiver discards every word up to the next type-2
or type-3 header, which is then taken by the rules of section 3.2. The
discarded words, idle words excepted, are counted as resync discards.

A word with ``i_chip_error`` is dropped, counted as a decode error and flags
the open fragment CORRUPT. A word that arrives fewer than four cycles after
the previous word of the same chip that passed this check is dropped and
counted as a rate error, and nothing else is done with it. Words ignored
while the chip is disabled, unlocked or flushed do not pass the rate check
and do not restart its gap, and a disable does not clear it, so the first
word after the chip is enabled again is checked against the last word that
passed before. A word is
counted once, by the first of the rate check, the decode check, resync and
the protocol rules that drops it. A word dropped for a decode error ends a
run of idle words, and a word dropped by the rate check does not.

A type-1 (stream) header is a protocol error. It and every record after it
are discarded and counted as protocol errors, up to the next type-2 or type-3
header. A record that arrives with no fragment open is discarded and counted
as a protocol error too.

While ``i_chip_locked`` is low, the chip's words are ignored and not
counted. When it falls, the open fragment closes at once, flagged LINK, and
the receiver resyncs when it rises again.

While the chip is disabled (CTRL.ENABLE low or its CHIP_EN bit low) its words
are ignored and not counted, and an open fragment is discarded without a
descriptor and without a count. FORMAT and TRUNCATED are counted when a
fragment closes, so a fragment discarded this way steps neither, even when
it opened with a WIN_IDX other than 0 or was being dropped. A CTRL write
answered in cycle *w* applies to the words at the chip port from cycle
*w* + 1.

3.5 Full buffer and descriptor queue
------------------------------------

The chip buffer holds 256 words. A fragment is stored only if, when its
first header arrives, the descriptor queue holds fewer than 15 entries
(counting the entry of a fragment that the same header closes), and only if
the buffer has room for each of its words as it arrives. The first header
needs room for two words, the reserved word and itself. Otherwise the
fragment is dropped whole, never word by word, because the payload is
described by counts: the write position returns to the fragment's start and
the rest of the fragment is discarded. A dropped fragment steps the
TRUNCATED count once.

A dropped fragment leaves a drop entry in the descriptor queue in place of
its descriptor, with its TRIG_ID. The entry is written when the fragment
closes, in the cycle after the word or condition that closes it is at the
chip port, and one cycle later for a type-3 fragment formed of its own. The
merge sees it in the cycle after it is written. If the last entry of the
queue is already a drop entry and is not at the head, that entry takes the
new TRIG_ID instead. A drop entry at the head is never changed, because the
merge may be deciding on it. The sixteenth entry of the queue is kept for
drop entries, so a drop always finds room. A drop entry stands for every
fragment of the chip dropped since the entry before it, up to the one with
its TRIG_ID. A dropped fragment whose TRIG_ID is not queued in the trigger
queue (section 4.1) in the cycle its entry would be written leaves no entry
and changes none, because the merge would find that entry stale and the
triggers of the drops before it would lose their TRUNCATED flag. Nothing
ever stalls a chip link.

4. Triggers and Events
======================

4.1 Trigger queue
-----------------

Every trigger at ``i_trig`` while CTRL.ENABLE is high enters a queue of 64
expected triggers, in order, with its arrival cycle, and its ID is marked in
a 256-bit map of queued IDs. A trigger that finds the queue full, or whose
ID is already queued, is lost. It steps the lost-trigger count and sets
TRIG_LOST in the event of the next trigger that is accepted. Triggers while
CTRL.ENABLE is low are ignored and not counted.

Each accepted trigger gives exactly one event, and events leave in trigger
order. An event is built in the cycle after its last payload word is passed
to the framer. It leaves the queue at the end of that cycle, and its ID's
mark is clear from the next cycle on.

4.2 Deadline
------------

The deadline of a trigger accepted in cycle *t* passes in cycle
*t* + EVENT_TIMEOUT (register, in cycles, default 9,600 or 20 us), with the
EVENT_TIMEOUT in force in cycle *t*. It is kept per queued trigger and is
exact to the cycle, however long the event waits behind a stalled uplink.

The default covers the longest wait that an EOC in triggered mode causes by
its own queue. An EOC holds 16 triggers that wait for their windows and 8 in
readout (EOC datasheet, section Triggered mode), so the readout of an
accepted trigger can come after 23 others. At the EOC's rated traffic of
80 M words/s in each of four sectors and a window of 3 crossings, a readout
holds 24 records and 3 headers on average, and a 1.28 Gb/s chip link
carries one word in 12 cycles. The last word of the 24th readout then
arrives 24 x 27 x 12 = 7,776 cycles after the trigger. IDLE_CLOSE (16 idle
words, 192 cycles) and the receiver (4 cycles) bring its descriptor to
7,972 cycles. The 576 records of the 24 readouts are Poisson distributed,
and five standard deviations (120 records, 1,440 cycles) give 9,412 cycles,
which the default rounds up to 9,600. It is within the 15-bit range of the
register and of the deadline stamp, which therefore keeps its width.

Note that the merge builds one event at a time, so a chip that sends no
fragment holds every later event for EVENT_TIMEOUT. At the rated load the
other chips deliver about 20 fragments each in 9,600 cycles, more than a
256-word chip buffer holds, and fragments dropped whole meanwhile are
flagged TRUNCATED (section 3.5). A lower EVENT_TIMEOUT trades LATE blocks
during an EOC backlog for fewer drops when a chip goes silent.

4.3 Classification
------------------

Events are built one at a time, in trigger order. The event at the head of
the queue, with expected ID *T*, samples CHIP_EN in the cycle it starts,
which is the cycle after the previous event was built, or the cycle after
its trigger was accepted into an empty queue. For each enabled chip the
merge looks at the head of the chip's descriptor queue, with trigger ID *F*,
and classifies it by the map of queued IDs, not by modulo arithmetic. The
cases are applied in the order of the table.

.. table:: Decision for one chip

   ============================================= =================================================
   Head of the chip's descriptor queue           Action
   ============================================= =================================================
   descriptor, *F* not queued (stale: its        discarded without reading its words, counted as
   trigger was lost here or its event built)     stale, and the chip's block in this event is
                                                 flagged STALE; the next entry is examined
   drop entry, *F* not queued                    discarded without a count; the next entry is
                                                 examined
   descriptor, *F* = *T*                         the fragment becomes the chip's block
   descriptor, *F* queued, *F* != *T* (the chip  empty block flagged MISSING, counted as missing;
   lost trigger *T*)                             the descriptor stays
   drop entry, *F* = *T*                         empty block flagged TRUNCATED; the entry leaves
   drop entry, *F* queued, *F* != *T*            empty block flagged TRUNCATED; the entry stays
   none, chip down                               empty block flagged LINK, without waiting
   none, deadline passed                         empty block flagged LATE, counted as late
   none, deadline not passed                     the merge waits
   ============================================= =================================================

The event header and the blocks are sent once every enabled chip has a
decision. A fragment that closes after its event's LATE decision is stale
when it is examined. A fragment whose descriptor reaches the queue before
its event is decided is taken, even after the deadline.

A chip is down for the merge in a cycle in which ``i_chip_locked`` was low
in the cycle before, no fragment is open in its receiver and no descriptor
is on its way to its queue. Let ``i_chip_locked`` fall in cycle *t*. If no
fragment is open, the chip is down from cycle *t* + 1. If the loss closes a
fragment, or a type-3 header taken in cycle *t* - 1 forms one, the chip is
down from cycle *t* + 2, which is also the cycle in which that fragment's
descriptor reaches the queue. The descriptor is examined before the lock,
so the fragment closed by the loss, flagged LINK, becomes the chip's block
of the event that waits on it. A fragment closed by a word in cycle *t* - 1
is in the queue in cycle *t* + 1 and is taken the same way. The chip stays
down while ``i_chip_locked`` is low and is up again from the cycle after it
rises.

4.4 BCID reference
------------------

The window start of a block with type-2 headers is the BCID of its first
header minus its FIRST_WIN, modulo 4,096. The event's reference is the window
start of its first block, in chip order, that holds type-2 headers. Every
later block with type-2 headers and another window start is flagged BCID.
Type-3 and empty blocks are never the reference and never flagged BCID.

4.5 Chip enable
---------------

A chip whose CHIP_EN bit was low in the sample of an event gets no block in
that event. In the cycle after such an event starts, the chip's receiver
returns to resync, its open fragment is discarded, and its buffer and
descriptor queue are emptied, without counts. A chip enabled again resyncs
and its first event may find it MISSING, LATE or STALE, as the table gives.

4.6 ID aliasing
---------------

IDs repeat every 256 triggers. A fragment whose trigger left the queue 256
or more triggers earlier is taken for a newer trigger with the same ID. The
merge discards stale fragments at every event, so this needs a chip to keep
a fragment through more than 192 triggers lost here in a row (the queue
holds 64). The BCID flag then marks the block. This is a limit of the
block (section 12).

5. Payload Format
=================

5.1 Event
---------

The merge produces a stream of 32-bit payload words that describes itself by
counts, because records and headers cannot be told apart in 32 bits. An
event is an event header, then one block per enabled chip in chip order.

.. table:: Event header

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:28   MARKER     0xE
   27:20   TRIG_ID    trigger ID *T*
   19      TRIG_LOST  a trigger was lost before this one was accepted
   18:11   EMPTY      bit c set when chip c's block holds no fragment
                      (MISSING, LINK, LATE or a drop entry); 0 for a
                      type-3 block and for a disabled chip
   10:4    reserved   0
   3:0     BLOCKS     number of chip blocks, 0 to 8
   ======= ========== ================================================

5.2 Chip block
--------------

A block is a chip header, then, for each crossing of the fragment, the
chip's type-2 header with its TRIG_ID field replaced by the crossing's record
count, then that crossing's records, unchanged and in arrival order. An empty
block is its chip header alone, with BCID 0 and CROSSINGS 0. A type-3
fragment gives a block of the chip header alone, with CROSSINGS 0, the
type-3 header's BCID and CHIP_TIMEOUT.

.. table:: Chip header

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:28   MARKER     0xC
   27:25   CHIP       chip index
   24:16   FLAGS      block flags (section 5.3)
   15:4    BCID       BCID of the first header of the fragment
   3:1     CROSSINGS  number of crossings in the block, 0 to 4
   0       reserved   0
   ======= ========== ================================================

5.3 Block flags
---------------

The flags are listed below. The receiver sets TRUNCATED (records over 255),
FORMAT, CORRUPT, CHIP_TIMEOUT and LINK in the stored fragment. The merge sets
STALE, MISSING, LATE, TRUNCATED (drop entry), LINK (no lock) and BCID.

.. table:: Block flags, FLAGS bit

   === ============= =============================================================
   Bit Flag          Set when
   === ============= =============================================================
   0   STALE         a stale fragment of this chip was discarded while this event
                     was decided
   1   MISSING       the chip's next fragment belongs to a later trigger
   2   LATE          the deadline passed with no fragment
   3   LINK          the chip was down at the decision, or the fragment
                     closed at a loss of lock
   4   TRUNCATED     records over 255 in a crossing were dropped, or the
                     fragment may have been dropped whole (drop entry)
   5   BCID          the window start differs from the event's reference
   6   FORMAT        the fragment opened with a WIN_IDX other than 0
   7   CORRUPT       a word of the fragment had a decode error
   8   CHIP_TIMEOUT  the fragment is or ends with a type-3 header
   === ============= =============================================================

6. Uplink
=========

6.1 Frames
----------

The framer cuts the payload into frames of a header word, 1 to 30 payload
words and a CRC word. A frame closes at FRAME_MAX payload words (register, 1
to 30) or when the merge has offered no word for FLUSH consecutive cycles
(register, default 16).

.. table:: Frame header

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:28   MARKER     0xA
   27      RESTART    1 for a RESTART frame
   26:13   reserved   0
   12:8    LENGTH     payload words, 0 for a RESTART frame
   7:0     SEQ        sequence number
   ======= ========== ================================================

The CRC word is the CRC-32 with polynomial 0x04C11DB7, initial value
0xFFFFFFFF, no reflection and no final inversion, over the header and the
payload words, each word taken from bit 31 down to bit 0.

6.2 Return words
----------------

The DAQ end returns ACK(*s*), meaning that every frame up to *s* arrived,
NAK(*s*), meaning that *s* is the next frame it expects and that it saw a
frame lost or corrupted, and the RESTART acknowledgement. The reserved bits
of a return word, and the SEQ of a RESTART acknowledgement, are ignored.

.. table:: Return word

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:30   TYPE       0 ACK, 1 NAK, 2 RESTART acknowledgement, 3 reserved
   29:16   reserved   0
   15:8    SEQ        sequence number (0 in a RESTART acknowledgement)
   7:0     CRC        CRC-8 of bits 31:8, polynomial 0x07, initial value 0,
                      no reflection, from bit 31 down
   ======= ========== ================================================

6.3 Sender
----------

Every frame is written to a replay buffer slot (SEQ mod 64) before it is
sent. At most LINK_WINDOW frames (register, 1 to 63, default 32) are
unacknowledged. The sender handles return words as listed below.

.. table:: Return words at the sender

   ============================================= =================================================
   Event                                         Action
   ============================================= =================================================
   ACK(*s*), *s* among the unacknowledged frames frames up to *s* are released
   NAK(*s*), *s* among the unacknowledged frames frames before *s* are released; the frame on the
   or the next to send                           wire finishes, and sending rewinds to *s*
   ACK or NAK outside that range, a RESTART      ignored and counted
   acknowledgement once the link is up, type 3,
   a bad CRC, or ``i_ret_error``
   no release for REPLAY_TIMEOUT cycles while    sending rewinds to the oldest unacknowledged
   frames are unacknowledged                     frame, counted as a timeout
   REPLAY_LIMIT rewinds in a row without a       STATUS.LINK_FAIL is set, and set again by every
   release                                       further rewind without a release; retry goes on
   ============================================= =================================================

A frame is unacknowledged from the cycle after the one in which the sender
starts to read it for the first time until it is released. An ACK may
release the frame being sent, or frames behind the send pointer during a
replay. The frame on the wire then finishes, and sending goes on with the
oldest frame still unacknowledged. The replay timer runs while frames are
unacknowledged and restarts at every release and every rewind. A timeout,
and a NAK that releases no frame, count as rewinds toward REPLAY_LIMIT, and
any release clears the count.

The link is rated for a round trip of up to 1,000 cycles. REPLAY_TIMEOUT
must exceed the longest time between releases on a working link, which is
the round trip plus the time the DAQ end may hold an ACK, up to ACK_INTERVAL
frames (section 6.4). Eight frames of 32 words take 384 cycles on the rated
uplink, ready in two cycles of three, so releases come at most 1,384 cycles
apart. The default of 2,000 cycles adds about 45% for return words queued at
the DAQ end, and it bounds the stall after a lost NAK, which only a timeout
ends, to about 4 us.

After reset the sender sends nothing for RESTART_QUIET cycles (register,
which must exceed the round trip of the link), so that no frame or return
word from before the reset is still in flight. The round trip is taken from
a RESTART frame leaving the uplink port to its acknowledgement arriving at
the return port. ACK_DELAY need not be added, because the receiver drops a
pending ACK at a RESTART frame, so a delayed ACK always arrives ahead of the
acknowledgement and is ignored. Every return word in the quiet time is
ignored and counted, a RESTART acknowledgement included. The sender then
sends a RESTART frame (SEQ 0, no payload) and sends it again every
REPLAY_TIMEOUT + 2 cycles, later while the uplink holds its words, until a
RESTART acknowledgement arrives. Every other return word meanwhile is
ignored and counted. Data frames follow from SEQ 1 and never carry RESTART.

A frame slot is written only after its previous frame is released and the
sender has read that frame's last row. The header of a frame is kept in
registers and written with its last row, and the sender reads no frame
before its header is written. Stale acknowledgements cannot be mistaken for
new ones in steady state, because the return link keeps order, SEQ has 256
values and at most 63 frames are outstanding.

The framer takes one payload word a cycle inside a frame, and none in the
cycle after a frame closes, in which it places the CRC word. The sender sends
one word a cycle. A framer write to the replay buffer delays a read of the
sender by one cycle, and only then can a frame miss a cycle on the uplink.
While the sender has nothing else to send and the window is open, the header
of a frame is offered on the uplink 5 cycles after the cycle in which its
last payload word is taken when the frame closes at FRAME_MAX, and FLUSH + 5
cycles after it when the frame closes by FLUSH (make test, mc_link_latency).

6.4 Receiver at the DAQ
-----------------------

The DAQ end must follow the rules below, and the testbench's receiver does.
ACK_INTERVAL and ACK_DELAY are its own settings (8 frames and 64 cycles in
the testbench).

* A good frame whose SEQ is the expected one is delivered, and the expected
  SEQ steps. An ACK is returned at least every ACK_INTERVAL delivered frames,
  and once no frame has arrived for ACK_DELAY cycles after a delivery not yet
  acknowledged. A corrupted or cut frame counts as an arrival. A NAK
  acknowledges the frames before it, so the ACK_INTERVAL and ACK_DELAY
  counts start again after it.
* A good frame behind the expected SEQ (a frame sent again) is answered with
  ACK(expected - 1) and not delivered. A frame is behind when
  (expected - SEQ) mod 256 is 1 to 128, and ahead when it is 129 to 255.
* A corrupted frame, or one ahead of the expected SEQ, is discarded. The
  first such frame after reset, a delivery or a RESTART frame is answered
  with NAK(expected), and no further NAK is returned until the expected frame
  arrives.
* A good RESTART frame is answered with a RESTART acknowledgement. The
  expected SEQ becomes 1, the NAK hold and any pending ACK are dropped, and
  nothing is delivered, so a repeated RESTART is harmless.

6.5 Protocol models
-------------------

The rules of sections 6.3 and 6.4 and the send pipeline were model-checked in
Murphi before the RTL was written, and ``make model`` checks both models with
rumur, outside CI. The message model holds the sender, the DAQ receiver, a
forward channel that loses and corrupts frames and a return channel that
loses words, at a window of 2 and a SEQ range of 4. It resets the sender with
frames and return words of the old start still in flight, and takes the
quiet time as a wait until both channels are empty. The pipeline model runs
the framer, the replay buffer port and the send pipeline cycle by cycle, at 3
slots of 2 rows of 2 words, with ACK, NAK and timeout in any cycle. Both check
that every frame is delivered once, in order and with its own data, that no
slot is written while unacknowledged or read, the window, and progress. The
results are given below.

.. table:: Protocol models, from make model

   ================ ================================================ ========== ======
   Model            Checks                                           States     Result
   ================ ================================================ ========== ======
   uplink_messages  delivery and order, stale words after reset,     670,924    pass
                    window, progress once faults end
   uplink_pipeline  slot ownership, words of each frame, header      129,107    pass
                    after rows, window, stalls, progress
   ================ ================================================ ========== ======

The models found the cases below, and each rule above that they concern was
set to match. Each case is also a directed test of the framer and link
testbench, as listed after the cases.

* Duplicate tail. With the last ACKs lost and no further traffic, the sender
  replays frames that were already delivered. Only the ACK(expected - 1) for
  a frame behind the expected SEQ releases them. Without it the link retries
  for ever. ACK_DELAY is not needed for progress.
* Stale RESTART acknowledgement. A RESTART sent again before a reset leaves a
  second acknowledgement in flight. If the new RESTART is lost, that
  acknowledgement completes the new handshake, and an ACK from before the
  reset then meets the new frames. The quiet time must therefore cover the
  round trip of a RESTART.
* Behind and ahead. With a SEQ range equal to the window, a frame ahead was
  taken as behind, and its ACK released a lost frame. The receiver splits the
  256 values at 128, which keeps the two apart at any window up to 63.
* RESTART acknowledgement once up. A repeated RESTART is answered twice, so
  the second acknowledgement arrives in the data phase. It is ignored and
  counted.
* Pending ACK at a RESTART. A receiver that kept its pending ACK over a
  RESTART returned ACK(0) after the acknowledgement. The sender ignores it,
  but dropping it keeps every word of the old start ahead of the
  acknowledgement.
* Slot of a frame sent again. An ACK can release a frame whose later rows are
  still to be read, and freeing the slot at the release let the framer
  overwrite them. A slot is free only once its frame is released and its last
  row has been read.
* Next frame in the commit cycle. The framer may take the first word of its
  next frame in the cycle in which it writes the header of the current one,
  but only on the free check of the next slot.
* Output bypass. Without passing the first word of a landing row straight to
  the output, every row of a frame cost a cycle. With it, a frame goes out at
  one word a cycle and misses a cycle only after a framer write took the
  port. The sender never waits more than 3 cycles with work and room at the
  output.
* ACK during a replay. When an ACK releases frames behind the send pointer,
  the pointer moves up to the oldest unacknowledged frame. Left behind, it
  sent released frames again.

The directed tests of these cases are listed below.

.. table:: Tests of the model cases, in make test

   ================================= ==========================================
   Case                              Tests
   ================================= ==========================================
   Duplicate tail                    mc_link_duplicate_tail
   Stale RESTART acknowledgement     mc_link_stale_restart,
                                     mc_link_reset_in_flight
   Behind and ahead                  mc_link_seq_wrap
   RESTART acknowledgement once up   mc_link_restart_ack_up
   Pending ACK at a RESTART          mc_link_pending_ack
   Slot of a frame sent again        mc_link_slot_reread
   Next frame in the commit cycle    mc_link_buffer_full
   Output bypass                     mc_link_rate, and the gap check of every
                                     mc_link test
   ACK during a replay               mc_link_ack_in_replay
   ================================= ==========================================

7. Latency
==========

A fragment's descriptor is visible to the merge at most 4 cycles after the
cycle in which the word or condition that closes it is seen at the chip port
(the next header, the last idle word of IDLE_CLOSE, the type-3 header, or
``i_chip_locked`` low). The latency of the uplink is given in section 6.3.

The latencies of a chip's receiver and buffer are listed below. A cycle
counts from the cycle in which the word or condition is at the chip port,
or in which the read is taken.

.. table:: Receiver and chip buffer latencies

   ================================================ ========================
   From                                             To, cycles later
   ================================================ ========================
   word or condition that closes a fragment         descriptor visible, 2
   header that closes a fragment and forms a        second descriptor
   type-3 fragment                                  visible, 3
   chip word                                        counter event, 2
   chip buffer read taken                           read data valid, 1
   ================================================ ========================

A chip buffer takes a read in a cycle in which its receiver does not write,
no skip is waiting and a word of a handed-over fragment is unread. A
receiver writes at most three words for a chip word and two for a loss of
lock, one a cycle, from the second cycle after it. A skip moves the read
position in the first cycle without a receiver write. A flush applies from
its own cycle, and a chip word seen in the cycle before a flush is discarded
without a count.

A word of a taken fragment is free from the cycle after its read is taken,
and a word of a stale fragment from the cycle after the skip moves the read
position past it. A chip word at the port in cycle *c* is checked for room
in cycle *c* + 1, so it finds free every word read or skipped up to cycle
*c*.

The merge examines every enabled chip in each cycle from the cycle after an
event starts until the chip is decided. A decision in a cycle uses the
descriptor at the head of the chip's queue, whether the chip is down
(section 4.3) and the deadline of that cycle. A chip whose stale fragment or
drop entry is discarded is examined again two cycles later. The merge takes
chip buffer data on its read valid, so a longer buffer read latency costs
throughput only. The latencies of the trigger queue and the merge are listed
below.

.. table:: Trigger queue and merge latencies

   ================================================ ========================
   From                                             To, cycles later
   ================================================ ========================
   trigger accepted into an empty queue             event start, 1
   event start                                      first decision, 1
   last decision of an event                        event header offered to
                                                    the framer, 2
   event's last payload word passed to the framer   event built, 1
   event built                                      next event start, 1
   ================================================ ========================

With every fragment already queued, the event header is offered to the
framer four cycles after a trigger accepted into an empty queue.

8. Counters
===========

Each chip has ten 16-bit counters and the link has seven 32-bit counters.
They saturate at their largest value, and any write clears one. A read of a
counter or of STATUS returns the value held in the second cycle of its
access phase. A counter holds an event from a fixed cycle after it, listed
below, so a read counts exactly the events held by that cycle.
STATUS.LOCKED is ``i_chip_locked`` in the second cycle of the access phase.

.. table:: First cycle in which a counter holds its event

   ============================================ ================= ==========
   Event, in cycle *c*                          Counters          Held from
   ============================================ ================= ==========
   chip word at the chip port                   DECODE, RATE,     *c* + 3
                                                RESYNC, PROTOCOL
   word or condition at the chip port that      FRAGMENTS,        *c* + 3
   closes a fragment                            TRUNCATED, FORMAT
   type-3 header at the chip port that forms a  FRAGMENTS or      *c* + 4
   fragment of its own                          TRUNCATED
   merge step that discards a stale fragment    STALE, MISSING,   *c* + 2
   or decides MISSING or LATE (section 7)       LATE
   trigger at ``i_trig``                        TRIG_LOST         *c* + 1
   return word at the return port               NAKS,             *c* + 2
                                                BAD_RETURNS,
                                                IGNORED
   rewind by timeout or RESTART repeat          TIMEOUTS          *c* + 1
   sender starts to read a frame                FRAMES, REPLAYS   *c* + 1
   ============================================ ================= ==========

The sender starts to read a frame two cycles before its header is offered
on the uplink when no earlier word waits at the output, and earlier while
``i_ready`` holds such words, so FRAMES and REPLAYS are not tied to a cycle
at the port. A timeout rewind comes in the REPLAY_TIMEOUT-th cycle of a run
of cycles with frames unacknowledged. A return word at the return port in
cycle *c* that releases or rewinds starts a new run in cycle *c* + 2, a
timeout starts one in the cycle after it, and a RESTART repeat in the cycle
after the second word of its frame is passed on.

.. table:: Chip counters, CHIP_COUNT[c][f]

   === ============ =========================================================
   f   Name         Event
   === ============ =========================================================
   0   FRAGMENTS    fragment stored, at its descriptor
   1   STALE        stale fragment discarded by the merge
   2   MISSING      block flagged MISSING
   3   LATE         block flagged LATE
   4   TRUNCATED    fragment dropped whole, or closed with records dropped
                    over 255 in a crossing
   5   FORMAT       fragment flagged FORMAT, stored or dropped
   6   DECODE       word dropped for ``i_chip_error``
   7   RATE         word dropped by the rate check
   8   RESYNC       word discarded in resync, idle words not counted
   9   PROTOCOL     type-1 header, record after it, or record with no
                    fragment open
   === ============ =========================================================

.. table:: Link counters, LINK_COUNT[f]

   === ============ =========================================================
   f   Name         Event
   === ============ =========================================================
   0   FRAMES       data frame sent for the first time
   1   REPLAYS      frame sent again, RESTART repeats included
   2   NAKS         NAK accepted
   3   TIMEOUTS     rewind or RESTART repeat by REPLAY_TIMEOUT
   4   BAD_RETURNS  return word with a bad CRC or ``i_ret_error``
   5   IGNORED      good return word outside the accepted range, of type 3,
                    or other than the RESTART acknowledgement while it is
                    awaited
   6   TRIG_LOST    trigger lost on a full queue or a queued ID
   === ============ =========================================================

9. Register Map
===============

Registers are 32 bits wide at byte addresses. Unlisted addresses, chip
counters of chips at or above ``NUM_CHIPS``, and addresses that are not a
multiple of 4 answer with ``o_pslverr``.

.. table:: Register map

   ================= ========================== ====== ===========
   Name              Address                    Access Reset
   ================= ========================== ====== ===========
   ID                0x00000                    RO     0x444D4443
   CTRL              0x00004                    RW     0x0000_FF00
   WINDOW            0x00008                    RW     3
   IDLE_CLOSE        0x0000C                    RW     16
   EVENT_TIMEOUT     0x00010                    RW     9600
   FRAME_MAX         0x00014                    RW     30
   FLUSH             0x00018                    RW     16
   LINK_WINDOW       0x0001C                    RW     32
   REPLAY_TIMEOUT    0x00020                    RW     2000
   REPLAY_LIMIT      0x00024                    RW     8
   RESTART_QUIET     0x00028                    RW     2048
   STATUS            0x0002C                    RW1C   0
   LINK_COUNT[f]     0x00080 + 4 f              RW     0
   CHIP_COUNT[c][f]  0x00100 + 0x40 c + 4 f     RW     0
   ================= ========================== ====== ===========

The fields are listed below. Bits not listed read 0 and ignore writes. A
refused value answers with ``o_pslverr`` and leaves the register unchanged.

.. table:: Register fields

   ============== ====== ============== ==================================================
   Register       Bits   Field          Function
   ============== ====== ============== ==================================================
   CTRL           0      ENABLE         1 takes chip words and triggers (0)
   CTRL           15:8   CHIP_EN        chip c enabled when bit c is set (0xFF)
   WINDOW         2:0    WINDOW         crossings per trigger, 1 to 4; others refused
   IDLE_CLOSE     7:0    IDLE_CLOSE     idle words that close a complete fragment,
                                        1 to 255; 0 refused
   EVENT_TIMEOUT  14:0   EVENT_TIMEOUT  deadline after a trigger in cycles, 1 to
                                        32,767; 0 refused
   FRAME_MAX      4:0    FRAME_MAX      payload words per frame, 1 to 30; others
                                        refused
   FLUSH          7:0    FLUSH          idle cycles that close a frame, 1 to 255; 0
                                        refused
   LINK_WINDOW    5:0    LINK_WINDOW    unacknowledged frames, 1 to 63; 0 refused
   REPLAY_TIMEOUT 15:0   REPLAY_TIMEOUT cycles without a release before a rewind, 1 to
                                        65,535; 0 refused
   REPLAY_LIMIT   7:0    REPLAY_LIMIT   rewinds in a row before LINK_FAIL, 1 to 255;
                                        0 refused
   RESTART_QUIET  15:0   RESTART_QUIET  quiet cycles after reset, 1 to 65,535; 0
                                        refused
   STATUS         0      LINK_FAIL      set by REPLAY_LIMIT rewinds in a row, cleared
                                        by writing 1
   STATUS         1      LINK_UP        a RESTART acknowledgement was taken since reset
   STATUS         14:8   TRIG_LEVEL     triggers in the queue, 0 to 64
   STATUS         21:16  UNACKED        unacknowledged data frames
   STATUS         31:24  LOCKED         ``i_chip_locked``, one bit per chip
   LINK_COUNT     31:0   COUNT          saturating count, any write clears
   CHIP_COUNT     15:0   COUNT          saturating count, any write clears
   ============== ====== ============== ==================================================

*f* of LINK_COUNT runs from 0 to 6 and of CHIP_COUNT from 0 to 9 (section
8). Higher *f* are unmapped. A write is in force from the cycle after the
one in which its access is answered with ``o_pready``.

The link settings act on running state. A lower LINK_WINDOW holds new frames
until fewer than it are unacknowledged. A new REPLAY_TIMEOUT or RESTART_QUIET
applies to the running timer from the cycle after the write. A frame closes
at the first payload word that brings it to the FRAME_MAX in force, or past
it, and FLUSH is compared with the idle cycles counted so far.

10. Reset
=========

While ``i_rst_n`` is low no port accepts anything. Chip words, triggers and
return words are ignored, and ``o_valid``, ``o_pready`` and ``o_pslverr`` are
low. Reset empties the receivers, buffers, descriptor queues, the trigger
queue, the merge, the framer and the replay buffer, returns every register
to its reset value and clears the counters. Every receiver starts in resync,
and the sender starts its quiet time (section 6.3). A frame cut by a reset
ends without its CRC word, and the DAQ end treats it as corrupted. A chip
word, trigger,
return word or APB access in the first cycle after reset is taken by the
rules above.

11. Concurrent Requests
=======================

Where two requests meet on one register or resource in the same cycle, the
outcome is as follows.

.. table:: Outcomes of concurrent requests

   ============================================= =================================================
   Requests                                      Outcome
   ============================================= =================================================
   trigger, and the head event built             the trigger sees the queue and the map before the
                                                 event leaves, so it is lost on a full queue or
                                                 on the leaving event's ID
   CHIP_EN write answered in the cycle an event  the event uses the old value
   starts
   WINDOW write answered in the cycle a fragment the fragment uses the old value
   opens
   counter step and counter clear                an event held from the answering cycle is
                                                 cleared, and one held from the cycle after it
                                                 counts
   STATUS.LINK_FAIL set and cleared              set
   receiver write and merge read of one chip     the receiver writes, the read waits
   buffer
   descriptor entering and leaving one queue     both take place
   ============================================= =================================================

12. Limits
==========

A fragment kept by a chip through more than 192 triggers lost here in a row
is taken for a newer trigger with the same ID (section 4.6). A chip that
drops a fragment here and also misses a trigger before the drop entry leaves
gets TRUNCATED rather than MISSING for that trigger, because a drop entry
cannot tell which fragments it stands for.
