=====================================
Dampier-EOC Interface Datasheet
=====================================

1. Description
==============

Dampier-EOC is the synchronous readout periphery of a monolithic pixel
sensor. It takes the oversampled outputs of up to four 24-line hit buses,
finds and deskews the leading edges, rebuilds every hit word, stamps it with
bunch-crossing ID and fine time, and sends it to a serializer, either as a
continuous stream or trigger-matched from a latency buffer. Slow control is
an APB3 slave. Everything runs on one clock, ``i_clk`` at 480 MHz, with one
synchronous active-low reset, ``i_rst_n``.

Two builds are shipped, selected by the top-level parameter ``BUILD``. No
other parameter set elaborates.

.. table:: Builds

   ====================== ============== ==============
   Parameter              BUILD_LARGE    BUILD_SMALL
   ====================== ============== ==============
   sectors                4              1
   ring entries, sector   2,048          512
   index depth, crossings 640            192
   maximum latency        512            128
   output width           32             16, two beats
   ====================== ============== ==============

2. Ports
========

All inputs are sampled and all outputs change on the rising edge of
``i_clk``. *S* is the number of sectors.

.. table:: Port list

   ============= ===== ================ ==================================================
   Port          Dir   Width            Function
   ============= ===== ================ ==================================================
   i_clk         in    1                480 MHz clock
   i_rst_n       in    1                synchronous reset, active low
   i_samp_p      in    S x 24 x 8       P-side sample vectors, [sector][line][sample]
   i_samp_n      in    S x 24 x 8       N-side sample vectors, half a bin after P
   i_bc_rst      in    1                bunch-crossing reset pulse
   i_trig        in    1                trigger strobe
   i_trig_id     in    8                trigger ID, valid with i_trig
   o_data        out   32 (16 small)    output word or beat
   o_ctrl        out   1                word is a header or idle word
   o_first       out   1                first beat of a word (always 1 in the large build)
   o_valid       out   1                output valid
   i_ready       in    1                serializer ready
   o_inj         out   1                injection pulse to the matrix
   i_psel        in    1                APB select
   i_penable     in    1                APB enable
   i_pwrite      in    1                APB write
   i_paddr       in    20               APB byte address
   i_pwdata      in    32               APB write data
   o_prdata      out   32               APB read data
   o_pready      out   1                APB ready
   o_pslverr     out   1                APB error
   ============= ===== ================ ==================================================

2.1 Output handshake
--------------------

A beat transfers in a cycle with ``o_valid`` and ``i_ready`` both high. While
``o_valid`` is high and ``i_ready`` low, ``o_data``, ``o_ctrl`` and
``o_first`` hold. ``o_valid`` is low while ``i_rst_n`` is low and in the
first cycle after reset, and high in every later cycle, because idle words
fill every cycle with nothing else to send. ``i_ready`` may stay low for any
number of cycles, and the rules of sections 6 to 8 hold for a stall of any
length.

``o_valid``, ``o_pready``, ``o_pslverr`` and ``o_inj`` are gated by
``i_rst_n`` without a register, so they are already low in the first cycle
of a reset. The reset input therefore has a combinational path to these four
outputs, which the layout must time from input to output.

In the small build each 32-bit word leaves as two beats: bits 31:16 with
``o_first`` high, then bits 15:0 with ``o_first`` low, both with the word's
``o_ctrl``. A transferred first beat is followed by the second beat of its
word, and a transferred second beat by the first beat of the next word. The
first beat after reset is always a first beat, so a serializer can realign
after a reset of either side. In the large build ``o_first`` is always high.

2.2 APB
-------

The slave follows APB3. ``o_pready`` is high only in an access phase, and
``o_pslverr`` only with ``o_pready``. Both are low during reset. The cycles
of an access phase are counted from the first one with ``i_rst_n`` high, so
an access whose setup phase spans the end of reset is answered normally.

Every access is answered in the fourth cycle of its access phase, after
three wait states, except a read in the CAL_HIST window (0x10000 to
0x1FFFF). Such a read is answered after at least three wait states, and at
the latest in the eighth cycle of its access phase in which CAL_STAT.BUSY is
low. During a calibration it also waits for a free cycle of the histogram RAM
(section 9.5).

``o_pslverr`` is raised, and the access has no effect, for an unmapped
address, for a MODE write while a mode change is pending, and for a field
value listed as refused in section 10. Writes to read-only registers are
ignored without error.

3. Sampling and Line Map
========================

For every line and every cycle the samplers deliver eight P samples and
eight N samples, bit 0 earliest. The P leg falls on a hit, so it is
inverted. Bin 2k of the cycle is ``~i_samp_p[k]`` and bin 2k+1 is
``i_samp_n[k]``, so a cycle holds 16 bins of 130.2 ps.

The line map is the same in every sector.

.. table:: Line map

   ======== ==============================
   Line     Signal
   ======== ==============================
   0        reference strobe
   1 to 12  group address bits 0 to 11
   13 to 20 pixel pattern bits 0 to 7
   21       parity A, odd parity of the group address
   22       parity B, even parity of pattern and flag
   23       flag
   ======== ==============================

Parity A is good when the XOR of the 12 address bits and parity A is 1.
Parity B is good when the XOR of the 8 pattern bits, the flag and parity B
is 0. The calibration word (group 0xFFF, pattern 0xFF, flag 1) therefore
drives all 24 lines. A pixel is identified by sector, group and pattern bit.

4. Time Base
============

A crossing is 12 cycles (192 bins). The first cycle after reset is cycle 0
of crossing 0, BCID 0. Each cycle steps the cycle counter and cycle 11 is
followed by cycle 0 of the next crossing, whose BCID is one higher (12 bits,
wrapping). The crossing sequence number (16 bits, wrapping) steps at every
crossing start and is cleared only by reset. Fine time is cycle x 16 + bin,
0 to 191.

A bunch-crossing reset is a one-cycle pulse on ``i_bc_rst`` or a write to
BC_RST, which acts in the cycle in which its access completes (``o_pready``
high). The cycle after the pulse is cycle 0 of a new crossing with BCID 0.
The crossing that was running is cut short and closed normally, and the
sequence number steps as at any crossing start. A pulse on ``i_bc_rst`` and a
BC_RST write in the same cycle make one reset. Triggers, MODE writes and
edges in the cycle of the pulse belong to the crossing that is cut short.

5. Capture
==========

Rules in this section are stated on the bins of each line, numbered
continuously from the first cycle after reset (bin *g* is bin *g mod 16* of
cycle *g div 16*).

5.1 Leading edges
-----------------

A leading edge is found at bin *g* when the line is low at *g - 1* and high
from *g* for MIN_WIDTH bins (EXT_CFG, 1 to 15, a value of 0 acts as 1). The
bin before the first cycle after reset counts as high. At most one edge per
line and cycle is kept, the earliest. When a cycle holds more than one
qualified edge of a line, the kept edge carries the multi flag.

5.2 Stuck lines
---------------

A cycle in which all 16 bins of a line are high is a high cycle. A line
becomes stuck at the end of its (STUCK_LIMIT + 1)-th consecutive high cycle,
and stays stuck until the end of the first cycle that has a low bin. Edges
that fall in a cycle that began with the line stuck are dropped. The
stuck-line count of the sector steps once per episode and line, and
STUCK_STAT shows the live status.

5.3 Deskew
----------

Every line, the reference included, has an offset *o* of 0 to 63 bins
(CAL_OFS). An edge at bin *g* takes the deskewed time *g + o*. Two edges of
one line whose deskewed times fall in the same 16-bin cycle are folded into
the earlier, which carries the multi flag. A CAL_OFS value takes effect at
the start of the next crossing, or, after crossings shortened below four
cycles by bunch-crossing resets, at the first crossing start that follows a
crossing of at least four cycles. When any offset of a sector changes, words of
that sector whose reference edge leaves deskew within the following 8 cycles
are marked merged, because edges in flight may leave out of order. A
reference model should accept either merged value for words within 16 cycles
of the crossing start at which an offset changed.

5.4 Word assembly
-----------------

A reference edge at deskewed time *R* opens a window of ASM_WINDOW bins
either side. A data line reads 1 when it has an edge at *D* with
``|D - R| <= ASM_WINDOW``, else 0. The record takes group, pattern and flag
from lines 1 to 23 and stamps fine time, BCID and crossing from the raw bin
of the reference edge (*g*, not *R*). A word whose data lines land in the
next crossing, or whose reference edge is in bin 191, keeps the crossing of
its reference edge.

The error bits of a record are set as follows.

.. table:: Record error bits

   ========== ================================================================
   Bit        Set when
   ========== ================================================================
   parity     parity A or parity B is bad
   merged     the reference or a collected edge carries the multi flag
   merged     a data line has two edges inside the window
   merged     another reference edge lies closer than MERGE_DIST bins
   merged     a data edge lies at ``ASM_WINDOW < |D - R| <= MERGE_DIST``
   merged     a collected edge lies at ``|D - R| > SPREAD``
   merged     the deskew guard of section 5.3 is active
   stuck      a line of the sector is stuck at the reference edge
   ========== ================================================================

The stuck bit is sampled inside the capture pipeline, so a reference model
should accept either value for words within 16 cycles of the start or end of
an episode. The merged rule on SPREAD catches two words inside one window
whose references fused into one edge, for example group 0x007 and group 0x019
with the same pattern 8 bins apart, which would otherwise read as a clean
group 0x01F.

A data edge with no reference edge within MERGE_DIST bins (``|D - R| <=
MERGE_DIST``) is an orphan. The first orphan opens a group, and later
orphans at most MERGE_DIST bins after it join it. Each group steps the
lost-word count once. Under a stuck reference line every word sent is
therefore counted as lost.

A lower reference offset in a new crossing can move that crossing's start
ahead of the last words of the crossing before it. A word whose deskewed
reference time is at or after the deskewed start of the next crossing (its
first bin plus the reference offset in force there) is late. It is dropped
and counted as a lost word, so every record that leaves is filed under the
crossing of its reference edge.

The parity and merged counts step once per record that leaves the assembler
with that bit set, whether it is then stored, dropped or sent. Records leave
the assembler in deskewed time order, each held MERGE_DIST bins at least,
and the crossing-start marker travels through the same hold, so a record is
always written under the crossing of its reference edge.

6. Latency Buffer
=================

Each sector stores its records in a ring of RING_DEPTH entries in crossing
order, with an index over INDEX_DEPTH crossings. A record arriving with the
ring full is dropped, the overflow count steps, and the overflow bit of its
crossing is set. The assembler is never stalled.

In stream mode a record is freed when it is copied towards the output. In
triggered mode crossing *c* is freed once its sector has closed crossing
*c + LATENCY + WINDOW - 1* and no queued or active trigger needs *c*, with
the TRG_CFG values in force. Frees are carried out one crossing at a time
in cycles that the buffer's lookups leave, in crossing order. In off mode
records are not stored.

The space of a triggered crossing is returned after its rule is met with a
free lag of at most 7 records. The rule is met in the cycle in which the
buffer receives the close of crossing *c + LATENCY + WINDOW - 1*, or the hold
that releases *c*. The ring pointer that frees *c* moves at most 8 cycles
later, after the input and watermark registers, the free check, an index
prefetch, the two-cycle index read, the claim and the pointer register. The
sector writes at most one record per cycle, so at most 7 records of later
crossings are checked against a ring that still holds *c*. The figure holds
while no read request or copy is pending in the buffer, every older crossing
has been freed, TRG_CFG is unchanged and no other close arrives in those 8
cycles, which the 12-cycle crossing ensures. Requests go ahead of frees, and a stalled request
stops them.

A crossing is evicted, whatever the mode, once the sector has closed crossing
*c + INDEX_DEPTH - 8*. In stream mode its records not yet sent are dropped,
added to the overflow count, and the next header leaving the block carries
the drop flag. Under a stalled output at rated traffic in stream mode the
index is therefore the limit, at 632 crossings (15.8 us) in the large build
and 184 crossings (4.6 us) in the small build.

7. Output Stream
================

7.1 Word formats
----------------

Every output word is 32 bits. ``o_ctrl`` is 0 for a record and 1 for a header
or idle word.

.. table:: Record word, o_ctrl = 0

   ======= ======== ==================================================
   Bits    Field    Content
   ======= ======== ==================================================
   31:30   SECTOR   sector 0 to 3
   29:18   GROUP    group address
   17:10   PATTERN  pixel pattern
   9       FLAG     flag line
   8:1     FINE     fine time of the reference edge, 0 to 191
   0       ERROR    parity, merged or stuck
   ======= ======== ==================================================

.. table:: Header and idle word, o_ctrl = 1

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:30   TYPE       0 idle, 1 crossing, 2 trigger crossing, 3 timeout
   29:18   BCID       BCID of the crossing (of the trigger for a timeout)
   17:10   TRIG_ID    trigger ID, 0 in stream mode
   9:8     WIN_IDX    crossing index within the trigger window
   7:3     reserved   0
   2       DROP       records were dropped unsent since the previous header
   1       TRIG_LOST  a trigger was lost on a full queue since the previous header
   0       OVERFLOW   this crossing lost records to a full ring, 0 in a
                      type-3 header
   ======= ========== ================================================

An idle word is all zero with ``o_ctrl`` high.

7.2 Stream mode
---------------

The block walks every closed crossing in sequence order. A crossing with at
least one record in any sector, or with its overflow bit set in any sector,
gets a header of type 1 followed by its records, sector 0 first, then by
reference time within each sector. The header carries the crossing's BCID as
the time base counted it, TRIG_ID and WIN_IDX zero, OVERFLOW from any sector,
and DROP. Crossings without records or overflow send nothing. Every record
leaves exactly once, or is counted in the overflow count.

7.3 Triggered mode
------------------

A trigger sampled in a cycle of crossing *S* queues *S*, its ID and the BCID
of *S*, when the mode of crossing *S* is triggered. Its window is crossings
*S - LATENCY* to *S - LATENCY + WINDOW - 1*, with the TRG_CFG values at the
trigger. Triggers are served in arrival order once the last window crossing
is closed in every sector. A served trigger sends, for each window crossing
in order, a header of type 2 (BCID of that crossing, TRIG_ID, WIN_IDX 0 to
WINDOW - 1, OVERFLOW of that crossing) followed by that crossing's records,
sector 0 first. Overlapping windows send a shared record once per trigger.

A trigger whose first window crossing is already freed or evicted when it is
served, or whose window is evicted while it waits, sends one header of type
3 with the BCID of *S* and its ID, and no records. So does a trigger whose
window starts before the first crossing of triggered mode. If a window
crossing of a trigger whose readout has begun is evicted before its own
header leaves, the crossings before it are sent as usual, the rest of the
trigger's records are discarded and it ends with one type 3 header. A window
crossing whose header has already left sends all its records, which the
buffer keeps until they are copied. For these rules a header has left once
it enters the output queue, which holds four words behind the word at
``o_data``, so up to four words formed after ``i_ready`` falls count as left
before the stall ends. Each case steps the late-trigger count.

The queue holds 16 triggers that wait for their windows. A trigger leaves
the queue when it is served, and up to eight served triggers can be in
readout at once. A trigger that finds the queue full is lost, steps the
late-trigger count, and sets TRIG_LOST on the next header.

A readout stalled by the serializer keeps the ring records it still has to
copy, and the free pointer cannot pass them. A long stall in triggered mode
can therefore fill the ring before the index span is reached. The records
that then arrive are dropped and counted as overflow.

8. Modes
========

MODE selects off, stream or triggered. A MODE write in crossing *c* takes
effect from crossing *c0 = c + 1*. Crossings before *c0* are finished in the
old mode and crossings from *c0* on are handled in the new one, in every unit
and whatever the output backlog. Records of stream crossings before *c0* are
still sent, or dropped by eviction and counted. Triggered-mode contents
before *c0* are freed without error when leaving triggered mode. Triggers
still queued when the output side has finished crossing *c0 - 1* are
discarded without a header and counted as late triggers. The change is
pending until the output side has finished crossing *c0 - 1*. MODE.PENDING
shows it, and a MODE write while pending is refused with ``o_pslverr``. In
off mode capture and counting go on and only idle words are sent. The mode
after reset is off.

9. Injection and Calibration
============================

9.1 Injection train
-------------------

A write of INJ_CTRL with START set launches a train of COUNT pulses on
``o_inj``. INJ_CFG is taken at the START, so a write of INJ_CFG during a
train acts on the next one. With the write completing in cycle *W*
(``o_pready`` high), pulse *k* (0 to COUNT - 1) holds ``o_inj`` high in the
WIDTH cycles from *W + 1 + k PERIOD*. INJ_STAT.BUSY is 1 from cycle *W + 1*
to the last high cycle of the last pulse, and DONE is 1 from the cycle after
it. SENT steps in the first cycle of every pulse. START clears DONE and SENT
in cycle *W + 1*.

The special cases are listed below.

.. table:: Injection control cases

   ================================== ==============================================
   Case                               Outcome
   ================================== ==============================================
   COUNT = 0                          no pulse, BUSY stays 0, DONE is 1 from *W + 1*
   START while a train runs           ignored, as is START during a calibration
   STOP while a train runs            no pulse starts after cycle *W*, a pulse high
                                      in *W* completes its WIDTH cycles, then DONE
   STOP with no train running         ignored, as is STOP during a calibration
   START and STOP in one write        STOP if a train runs, else START
   INJ_CFG WIDTH = 0 or WIDTH >=      write refused with ``o_pslverr``, INJ_CFG
   PERIOD                             keeps its value
   ================================== ==============================================

9.2 Calibration sequence
------------------------

A write of CAL_CTRL with START set, completing in cycle *W*, is refused when
PULSES is 0 or INJ_CFG.PERIOD is under 256. A refused START sets
CAL_STAT.REFUSED, clears DONE and changes nothing else, and the write itself
completes without ``o_pslverr``. It is ignored, with
no effect at all, while a calibration or an injection train runs. An accepted
START sets BUSY and clears DONE, REFUSED, RANGE, EMPTY, SKIPS, CAL_RANGE and
CAL_EMPTY in cycle *W + 1*. It then runs these steps:

1. The histograms are cleared in HIST_WORDS cycles (1,564 in the large build,
   391 in the small build). CAL_HIST reads 0 from cycle *W + 1*.
2. PULSES pulses are fired with the INJ_CFG values taken at the START, the
   first rising in cycle *P1 = W + 1 + HIST_WORDS* and pulse *k* in
   *P1 + k PERIOD*. INJ_STAT shows this train as one started by a write
   completing in cycle *P1 - 1*.
3. Reference edges sampled from cycle *P1* to cycle *PL + PERIOD - 16*, with
   *PL* the first cycle of the last pulse, are booked or skipped. The words
   must reach the samplers within that span.
4. Once the increments of the last booked word are written, the offset pass
   computes a result for every data line of every sector, reading each line's
   17 histogram words once. CAL_RANGE, CAL_EMPTY and their CAL_STAT bits are
   reported with and without MANUAL. Before DONE they may show part of the
   result.
5. Without MANUAL the results are loaded into CAL_OFS in the first cycle of a
   crossing (cycle in crossing 0) after the pass. BUSY falls and DONE rises in
   the cycle after the load, or after the pass with MANUAL set. The pass time
   is not part of the interface, so software polls CAL_STAT.DONE.

Cycle numbers refer to the cycle in which a sample vector is at ``i_samp_p``
and ``i_samp_n``. Edges are those of section 5.1, at most one per line and
cycle, and the histograms use raw bins *g*, before deskew.

9.3 Booking and histograms
--------------------------

A reference edge of step 3 at bin *g* is booked when no other reference edge
of its sector lies at *g'* with ``|g' - g| <= 64``, whether or not that one
falls in the span, and when it carries no multi flag. Each sector holds up to
two booked words awaiting their histogram updates, and a reference edge that
finds its sector's two places taken is not booked either. Every reference
edge of step 3 that is not booked steps CAL_STAT.SKIPS (all sectors, saturating
at 65,535).

For a booked reference at *g* and each data line *l* (1 to 23), the earliest
edge of line *l* at *g_l* with ``|g_l - g| <= 64`` is paired with it. With
*d = g_l - g*, the pair steps CAL_HIST[s][l][b] with *b = d + 31* for
``-31 <= d <= 32``, *b* = 64 for *d < -31* and *b* = 65 for *d > 32*. A line
without such an edge is not counted for that reference, and one edge can pair
with two booked references. Counts saturate at 255.

9.4 Offset pass
---------------

For each data line the total *T* is the sum of its 66 counts. A line with
*T* = 0 is empty: its bit is set in CAL_EMPTY[s] and its offset is kept. For
any other line the median *m* is the first count, taken in the order 64,
0 to 63, 65, at which twice the running sum reaches *T*. The result is set as
follows, where *o_ref* is CAL_OFS[s][0] during the pass.

.. table:: Offset results

   ================================= ================ ==================
   Median *m*                        Result           Line in CAL_RANGE
   ================================= ================ ==================
   64 (early)                        63               set
   65 (late)                         0                set
   0 to 63, *o_ref + 31 - m* < 0     0                set
   0 to 63, *o_ref + 31 - m* > 63    63               set
   0 to 63, otherwise                *o_ref + 31 - m* clear
   ================================= ================ ==================

The load writes every non-empty data line's result as an APB write of
CAL_OFS in the same cycle would, so deskew applies it at the next crossing
start as in section 5.3. The reference line and empty lines keep their
offsets. CAL_OFS[s][0] must not be written while a calibration runs.

9.5 Histogram reads
-------------------

CAL_HIST can be read at any time, during and after a calibration. During a
calibration a read waits for a free cycle of the histogram RAM. The
increments of one booked word hold the RAM for up to 46 cycles, and those of
the next booked word follow at once, so a read can wait for as long as booked
words keep arriving. The offset pass holds the RAM for 17 cycles per line.
Reset clears the histograms like a START.

10. Register Map
================

Registers are 32 bits wide at byte addresses. Unlisted addresses, addresses
that are not a multiple of 4, and sector-indexed registers beyond the
build's sectors answer with ``o_pslverr``.

.. table:: Register map

   ================= ================================== ====== ===========
   Name              Address                            Access Reset
   ================= ================================== ====== ===========
   ID                0x00000                            RO     0x44454F43
   BUILD             0x00004                            RO     see below
   MODE              0x00008                            RW     0
   BC_RST            0x0000C                            WO     n/a
   TRG_CFG           0x00010                            RW     0x0001_0064
   ASM_CFG           0x00014                            RW     0x0000_204C
   EXT_CFG           0x00018                            RW     0x03C0_0004
   INJ_CFG           0x0001C                            RW     0x01E0_0008
   INJ_CTRL          0x00020                            RW     0
   INJ_STAT          0x00024                            RO     0
   CAL_CTRL          0x00028                            RW     0
   CAL_STAT          0x0002C                            RO     0
   CAL_RANGE[s]      0x00030 + 4 s                      RO     0
   STUCK_STAT[s]     0x00040 + 4 s                      RO     0
   CAL_EMPTY[s]      0x00050 + 4 s                      RO     0
   ERR_CNT[s][f]     0x00100 + 0x20 s + 4 f             RW     0
   CAL_OFS[s][l]     0x00400 + 0x80 s + 4 l             RW     32
   CAL_HIST[s][l][b] 0x10000 + 0x4000 s + 0x200 l + 4 b RO     0
   ================= ================================== ====== ===========

The fields are listed below. Bits not listed read 0 and ignore writes.

.. table:: Register fields

   ============= ======= ============ ==================================================
   Register      Bits    Field        Function
   ============= ======= ============ ==================================================
   BUILD         0       SMALL        1 in the small build
   BUILD         7:4     SECTORS      number of sectors
   BUILD         15:8    OUT_WIDTH    output width in bits
   BUILD         31:16   RING_DEPTH   ring entries per sector
   MODE          1:0     MODE         0 off, 1 stream, 2 triggered; 3 is refused.
                                      Reads the value last written, also while PENDING
   MODE          8       PENDING      RO, a mode change is pending
   BC_RST        any     n/a          a write resets the bunch-crossing counter, reads 0
   TRG_CFG       9:0     LATENCY      1 to maximum latency; others refused
   TRG_CFG       18:16   WINDOW       1 to 4; others refused
   ASM_CFG       3:0     WINDOW       assembly window, bins either side (12)
   ASM_CFG       7:4     SPREAD       largest clean distance of a collected edge (4)
   ASM_CFG       13:8    MERGE_DIST   merge distance in bins (32)
   EXT_CFG       3:0     MIN_WIDTH    minimum pulse width in bins (4)
   EXT_CFG       31:16   STUCK_LIMIT  high cycles before a line is stuck (960)
   INJ_CFG       15:0    WIDTH        pulse width in cycles, 1 to PERIOD - 1; others refused (8)
   INJ_CFG       31:16   PERIOD       pulse period in cycles (480)
   INJ_CTRL      0       START        W, starts a train of COUNT pulses
   INJ_CTRL      1       STOP         W, ends the train after the current pulse
   INJ_CTRL      31:16   COUNT        number of pulses
   INJ_STAT      0       BUSY         a train is running
   INJ_STAT      1       DONE         the last train has finished
   INJ_STAT      31:16   SENT         pulses sent in the last train
   CAL_CTRL      0       START        W, starts a calibration
   CAL_CTRL      1       MANUAL       1 leaves the offsets alone (auto = 0)
   CAL_CTRL      15:8    PULSES       number of pulses, 1 to 255
   CAL_STAT      0       BUSY         calibration running
   CAL_STAT      1       DONE         results valid
   CAL_STAT      2       REFUSED      the last START was refused (PERIOD or PULSES)
   CAL_STAT      3       RANGE        a line is out of range, see CAL_RANGE
   CAL_STAT      4       EMPTY        a line had no edges, see CAL_EMPTY
   CAL_STAT      31:16   SKIPS        reference edges not booked
   CAL_RANGE     23:1    LINES        data lines out of range
   STUCK_STAT    23:0    LINES        lines stuck now
   CAL_EMPTY     23:1    LINES        data lines without edges
   ERR_CNT       31:0    COUNT        saturating count, any write clears
   CAL_OFS       5:0     OFFSET       deskew offset in bins
   CAL_HIST      7:0     COUNT        bin count, saturating at 255
   ============= ======= ============ ==================================================

The counter index *f* of ERR_CNT is 0 merged, 1 parity, 2 overflow,
3 stuck-line, 4 late-trigger and 5 lost-word. The late-trigger count is one
counter for the block, shown and cleared through every sector's block.
CAL_HIST is indexed by data line *l* (1 to 23) and bin *b*: 0 to 63 count
edges at line time minus reference time equal to *b - 31*, 64 counts earlier
edges and 65 later ones. Line 0, lines above 23 and bins above 65 are
unmapped. START and STOP read 0, and COUNT, MANUAL and PULSES read the value
last written, whether or not the START was acted on.

A read returns the value held in the second cycle of its access phase, a
CAL_HIST read excepted (section 9.5). A count holds its event from the cycle
listed below, counted from the event at the ports in cycle *c*. For an edge,
*c* is the cycle in which its sample vector is at ``i_samp_p`` and
``i_samp_n``, and *k* is (*b* + *o*) div 16, from 0 to 4, with *b* the bin of
the edge in that cycle and *o* the offset in force for its line.

.. table:: Cycle from which a count holds its event

   ============================================ ============== ==================
   Event, in cycle *c*                          Count          Held from
   ============================================ ============== ==================
   sample vector of the (STUCK_LIMIT + 1)-th    stuck-line     *c* + 5
   consecutive high cycle of a line
   reference edge of a record that leaves the   merged, parity *c* + 14 + *k*
   assembler
   reference edge of a late word                lost-word      *c* + 14 + *k*
   reference edge of a record dropped on a full overflow       *c* + 16 + *k*
   ring
   first orphan of a group                      lost-word      *c* + 18 + *k*
   trigger at ``i_trig`` lost on a full queue   late-trigger   *c* + 6
   type-3 header first at ``o_data``            late-trigger   *c* at the latest
   reference edge of step 3 of section 9.2      SKIPS          *c* + 12
   skipped for a neighbour or the multi flag
   reference edge of step 3 that finds its      SKIPS          *c* + 13
   sector's two places taken
   ============================================ ============== ==================

A type-3 header can wait behind the output after its late trigger is
counted, so that row is a bound. Records dropped at an eviction and triggers
discarded at a mode change are not counted in a cycle tied to the ports.

11. Reset
=========

While ``i_rst_n`` is low no port accepts a transfer: ``o_valid``,
``o_pready`` and ``o_inj`` are low, and ``i_trig``, ``i_bc_rst``, the APB
inputs and the sample vectors are ignored. Reset clears every register to
its reset value, the counters to 0, the rings, indexes, queues and FIFOs, and
starts crossing 0 in the first cycle after reset. A reset between the two
beats of a small-build word discards the word, and the first beat after
reset is marked by ``o_first``. Outputs are undefined before the first
reset.

12. Errors
==========

Each error case and its outcome is listed below.

.. table:: Error handling

   ============================================= ======================== ============== ============
   Case                                          Action                   Count          Flag
   ============================================= ======================== ============== ============
   pulse shorter than MIN_WIDTH                  edge ignored             none           none
   two edges of one line within a cycle          earlier kept             merged, once   record error
   two reference edges closer than MERGE_DIST    both words kept          merged         record error
   data edge outside the window near a reference word kept                merged         record error
   collected edge beyond SPREAD                  word kept                merged         record error
   data edges with no reference                  none                     lost word      none
   parity mismatch                               word kept                parity         record error
   line high over STUCK_LIMIT cycles             edges dropped            stuck-line     record error
   ring full                                     newest record dropped    overflow       OVERFLOW
   crossing evicted in stream mode               unsent records dropped   overflow       DROP
   trigger queue full                            trigger lost             late-trigger   TRIG_LOST
   trigger window freed or evicted               timeout header           late-trigger   type 3
   calibration line out of range                 offset saturated         none           CAL_RANGE
   calibration line empty                        offset kept              none           CAL_EMPTY
   calibration pulse period too short            calibration refused      none           CAL_STAT
   calibration reference with a close neighbour  not booked               SKIPS          none
   ============================================= ======================== ============== ============

13. Concurrent Requests
=======================

Where two requests meet on one register or resource in the same cycle, the
outcome is as follows.

.. table:: Outcomes of concurrent requests

   ============================================= =================================================
   Requests                                      Outcome
   ============================================= =================================================
   counter step and counter clear                cleared, then the step of that cycle counted
   i_bc_rst and BC_RST write                     one bunch-crossing reset
   BC reset and trigger, MODE write or edge      they belong to the crossing cut short
   MODE write and trigger                        the trigger follows the mode of its crossing *S*,
                                                 which is before *c0*
   TRG_CFG write and trigger                     the trigger uses the old values
   TRG_CFG write while triggers are queued       queued triggers keep their windows
   CAL_OFS write and calibration load            the APB value wins for that line
   CAL_HIST read and histogram update            order free, the read returns the count before or
                                                 after the update
   INJ_CTRL START while a train runs             ignored
   CAL_CTRL START while a calibration or train   ignored
   runs
   ASM_CFG or EXT_CFG write under traffic        words in flight may use either value
   ============================================= =================================================

14. Limits
==========

Words on one bus must be at least 5 ns apart, the rated spacing, for the
exactly-once guarantee of stream mode. At a pulse period of 480 cycles an
analog scan may inject at most 64 groups per sector per pulse, because the
output carries 432 words per period. More than that overflows by design and
is counted. Calibration needs a pulse period of at least 256 cycles.
