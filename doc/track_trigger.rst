==========================================
Dampier Telescope Track Trigger Datasheet
==========================================

1. Description
==============

A beam telescope stacks several sensor planes along the beam, each read out
by a Dampier-EOC large build in stream mode on a serial link of its own. The
track trigger sits at the DAQ end of those links. For every bunch crossing it
decides whether enough planes have hits on a common road, and if so it issues
a trigger at a fixed latency after that crossing, with an 8-bit ID, to the
devices under test, and sends a trigger record to the DAQ.

Each plane's hits are reduced to a map of 512 bins of 16 x 16 pixels per
crossing. The maps of the crossings still to be decided are kept in a ring
per plane. The decision for crossing *X* widens every plane's map by a road,
counts the planes that agree on each bin, and finds the first bin on which
at least MIN_PLANES planes agree.

Slow control is an APB3 slave with the conventions of the EOC register file.
Everything runs on one clock, ``i_clk`` at 480 MHz, with one synchronous
active-low reset, ``i_rst_n``. The link PHYs are outside the block and
deliver words in the ``i_clk`` domain.

The top level ``dmp_track_trigger`` has one parameter, ``NUM_PLANES``, which
is 6 in the shipped configuration and may be 2 to 8. Proofs and unit tests
run it at 2 or 3.

2. Ports
========

All inputs are sampled and all outputs change on the rising edge of
``i_clk``. *P* is ``NUM_PLANES``. The ports are listed below.

.. table:: Port list

   ============== ===== ======== ==================================================
   Port           Dir   Width    Function
   ============== ===== ======== ==================================================
   i_clk          in    1        480 MHz clock
   i_rst_n        in    1        synchronous reset, active low
   i_plane_valid  in    P        plane word valid, one bit per plane
   i_plane_data   in    P x 32   plane word, in the EOC stream format
   i_plane_ctrl   in    P        plane word is a header or idle word
   i_plane_error  in    P        the PHY could not decode the word
   i_plane_locked in    P        the PHY is locked
   i_bc_rst       in    1        bunch-crossing reset pulse
   i_busy         in    1        DAQ busy, vetoes triggers
   o_trig         out   1        trigger pulse, one cycle
   o_trig_id      out   8        trigger ID, valid with ``o_trig``
   o_valid        out   1        record word valid
   i_ready        in    1        DAQ ready for a record word
   o_data         out   32       record word
   i_psel         in    1        APB select
   i_penable      in    1        APB enable
   i_pwrite       in    1        APB write
   i_paddr        in    20       APB byte address
   i_pwdata       in    32       APB write data
   o_prdata       out   32       APB read data
   o_pready       out   1        APB ready
   o_pslverr      out   1        APB error
   ============== ===== ======== ==================================================

2.1 Plane ports
---------------

A plane word is taken in every cycle with ``i_plane_valid`` high. A link
cannot be stalled, so there is no ready. A plane may send at most one word in
any four consecutive cycles. ``i_plane_locked`` and ``i_plane_error`` are
sampled in every cycle, with or without a word.

2.2 Trigger and record ports
----------------------------

``o_trig`` and ``o_trig_id`` are registered. ``o_trig`` is high for exactly
one cycle per trigger, always in cycle 0 of a crossing.

A record word transfers in a cycle with ``o_valid`` and ``i_ready`` both
high. While ``o_valid`` is high and ``i_ready`` low, ``o_data`` holds. No
idle words are sent. A trigger never waits for the record port.

2.3 APB and reset gating
------------------------

The APB slave follows APB3. ``o_pready`` is high only in an access phase,
and ``o_pslverr`` only with ``o_pready``. Every access is answered in the
fourth cycle of its access phase, after three wait states. The cycles of an
access phase are counted from the first one with ``i_rst_n`` high. The cycle
in which an access is answered (``o_pready`` high) is its completion cycle. A
written value is in force from the cycle after the completion cycle. A write
that acts at once (BC_RST, TRIG_FORCE, ID_CLEAR and counter clears) acts in
its completion cycle, as stated for each.

``o_trig``, ``o_valid``, ``o_pready`` and ``o_pslverr`` are gated by
``i_rst_n`` without a register, so they are low in every cycle with
``i_rst_n`` low. While ``i_rst_n`` is low, plane words, ``i_bc_rst`` and
``i_busy`` are ignored.

3. Time Base
============

The block counts crossings with the EOC's rules. A crossing is 12 cycles,
numbered 0 to 11. The first cycle after reset is cycle 0 of crossing 0, BCID
0, and cycle 11 is followed by cycle 0 of the next crossing, whose BCID is
one higher (12 bits, wrapping). In this datasheet *N* is the BCID of the
current cycle and crossing arithmetic is modulo 4,096. A difference of two
BCIDs is read as a signed number from -2,048 to 2,047.

A bunch-crossing reset is a one-cycle pulse on ``i_bc_rst`` or a write to
BC_RST, which acts in its completion cycle. Both in one cycle make one reset.
The cycle after the reset is cycle 0 of a new crossing with BCID 0. The
crossing that was running is cut short (section 9).

When a plane's EOC and the block see the same ``i_bc_rst`` in the same cycle,
the BCID of the plane's crossing headers equals the block's BCID of that
crossing. A board whose reset reaches a plane late is corrected by the
plane's signed crossing offset OFS_BC, which is added to every header BCID of
the plane.

4. Plane Intake
===============

4.1 Plane words
---------------

Every plane word is 32 bits, in the format of the EOC stream. A record has
``i_plane_ctrl`` low and a header or idle word has it high. An idle word is a
header of type 0.

.. table:: Record word, i_plane_ctrl = 0

   ======= ======== ==================================================
   Bits    Field    Content
   ======= ======== ==================================================
   31:30   SECTOR   sector 0 to 3
   29:24   DCOL     double column within the sector
   23:18   GROW     group row
   17:10   PATTERN  pixel pattern
   9       FLAG     flag line, ignored
   8:1     FINE     fine time, ignored
   0       ERROR    parity, merged or stuck
   ======= ======== ==================================================

.. table:: Header word, i_plane_ctrl = 1

   ======= ========== ================================================
   Bits    Field      Content
   ======= ========== ================================================
   31:30   TYPE       0 idle, 1 stream crossing, 2 trigger crossing,
                      3 timeout
   29:18   BCID       BCID of the crossing
   17:3    (other)    ignored
   2       DROP       counted
   1       TRIG_LOST  ignored
   0       OVERFLOW   counted
   ======= ========== ================================================

4.2 Action cycle
----------------

A receiver acts on a word in its action cycle, three cycles after the word is
at the port: a word at the port in cycle *t* acts in cycle *t* + 3. Every rule
of this section, the counter steps included, is stated in action cycles. The
plane offsets (OFS_COL, OFS_ROW, OFS_BC) and CTRL.USE_ERROR that apply to a word are those in force in
cycle *t* + 1. Everything else that a word meets (PLANE_EN, the crossing
counter, the hold, the decisions and the settings they use) is taken in its
action cycle. ``i_plane_locked`` and ``i_plane_error`` are taken with the
word, in cycle *t*, and act in cycle *t* + 3 like the word.

4.3 Word checks
---------------

Each word passes the checks below in this order. A word is counted once, by
the first check that drops it, and a dropped word has no other effect.

.. table:: Word checks

   ===================================== ============================== ===================
   Case                                  Outcome                        Counter
   ===================================== ============================== ===================
   ``i_plane_locked`` low                ignored                        none
   plane disabled (PLANE_EN bit low)     ignored                        none
   fewer than 4 cycles after the         dropped                        RATE
   previous word that passed this check
   ``i_plane_error`` high                dropped                        DECODE
   hold (section 9), or the cycle of a   discarded                      RESYNC, idle words
   bunch-crossing reset                                                 not counted
   idle word                             ignored                        none
   ===================================== ============================== ===================

Only words that are not ignored enter the rate check, idle words included. The first such word
after reset always passes it. The history of the rate check is kept across a
disable, a loss of lock and a bunch-crossing reset.

4.4 Receiver modes
------------------

A word that passes the checks is taken by the receiver's mode, which is one of
RESYNC, TAKE, LATE and PROTOCOL. Apart from its mode, the receiver holds an
open map with its crossing, which may be valid while the mode is any of the
four.

.. table:: Words by mode

   =================== ========================================= =================
   Word                Outcome                                   Counter
   =================== ========================================= =================
   type-1 header       closes the open map (section 4.6) and     HEADERS, LATE_MAPS
                       is checked as in section 4.5, in any mode or SPAN_MAPS
   type-2 or type-3    mode PROTOCOL from any mode, open map     PROTOCOL
   header              kept
   record in TAKE      bins ORed into the open map (4.7)         RECORDS
   record in RESYNC    discarded                                 RESYNC
   record in LATE      discarded                                 LATE_RECORDS
   record in PROTOCOL  discarded                                 PROTOCOL
   =================== ========================================= =================

After reset the mode is RESYNC. The mode also becomes RESYNC, with the open
map kept, in the action cycle of a cycle with ``i_plane_locked`` low, and
RESYNC with the open map and the snapshot cleared while the plane is
disabled and at a bunch-crossing reset. A receiver whose open map is
retired while the mode is TAKE goes to LATE (section 4.6).

4.5 Crossing headers
--------------------

A type-1 header with BCID *B* names crossing *b* = *B* + OFS_BC. With *N* the
BCID of its action cycle, and TRIG_DELAY and WINDOW those of the decision
bundle of that crossing (section 6.1), it is checked as follows. Here both
differences are taken modulo 4,096, as numbers from 0 to 4,095.

.. table:: Header outcomes

   ======================================== ============== =========================
   Condition                                Name           Outcome
   ======================================== ============== =========================
   *b* - *N* from 17 to 2,048               out of span    mode LATE, SPAN_MAPS
   *N* - *b* from TRIG_DELAY - WINDOW + 1   late           mode LATE, LATE_MAPS
   to 2,047
   otherwise                                accepted       open map of *b*, cleared,
                                                           mode TAKE, HEADERS
   ======================================== ============== =========================

The late condition holds once the first decision that reads crossing *b* has
started, because the decision of *X* reads *X* to *X* + WINDOW - 1. An accepted
header whose OVERFLOW or DROP bit is set also steps FLAGGED, and its crossing
is used as received. A header is counted in HEADERS only when accepted.

4.6 Close and retirement
------------------------

A type-1 header closes the open map in its action cycle, whatever its own
outcome. A valid open map with at least one bin set becomes the snapshot,
which waits for its write into the ring (section 5.2). An empty open map is
not written. The open map is then invalid until the header is accepted.

An open map or snapshot is retired, so that no decision takes it and its
close writes nothing, in cycle 0 of crossing *N* in two cases:

* a decision of *X* starts in that cycle and the map's crossing is *X*,
  because that is the last decision to read it;
* the map's crossing is *N* - 97, older than any decision can read because
  TRIG_DELAY is at most 96, so that a map left open through a quiet beam, or
  never decided after TRIG_DELAY was lowered, can neither be written into
  the slot of a live crossing nor come round 4,096 crossings later.

A record that acts in the cycle of its crossing's retirement or later is
late. The retirement of the open map in mode TAKE sets mode LATE, so the
records up to the next type-1 header are counted in LATE_RECORDS. A close of a
retired map writes nothing and is not counted.

4.7 Records to bins
-------------------

The matrix is 512 columns by 256 rows. The double column of a record is *D*
= 64 SECTOR + DCOL, and pattern bit *k* is the pixel at column 2 *D* + *k*\[2\]
and row 4 GROW + *k*\[1:0\]. Each pixel of a set pattern bit is moved by the
plane's pixel offsets to column 2 *D* + *k*\[2\] + OFS_COL and row 4 GROW +
*k*\[1:0\] + OFS_ROW. A pixel outside columns 0 to 511 or rows 0 to 255 after
the move is dropped, never wrapped.

A bin is 16 x 16 pixels. The bin of pixel (*c*, *r*) has bin column *c* / 16
and bin row *r* / 16, and bin index 32 x bin row + bin column, from 0 to 511.
A record sets, in its action cycle, the bins of all its moved pixels in the
open map (at most four). A record with ERROR set sets no bin unless
CTRL.USE_ERROR is 1. FLAG and FINE are ignored. A record is counted in RECORDS
whether or not it sets a bin.

5. Map Ring
===========

5.1 Slots and valid bits
------------------------

Each plane has a ring of 128 slots on one 256 x 256 single-port SRAM macro.
Slot *s* holds the map of a crossing with BCID *b*, *s* = *b* mod 128, as two
rows at addresses 2 *s* (bin rows 0 to 7) and 2 *s* + 1 (bin rows 8 to 15). A
valid bit per slot is kept in flops. The valid bit of slot *s* is cleared:

* in cycle 0 of every crossing *N*, for *s* = (*N* + 16) mod 128, in every
  plane, enabled or not;
* in cycle 2 of a decision of *X*, for the slot of *X*, after its last read,
  in every plane, enabled or not;
* in the cycle of a bunch-crossing reset, for every slot;
* by reset.

The live span, from the oldest crossing a decision can still read (*N* -
TRIG_DELAY) to the newest that a plane may open (*N* + 16), is at most 113
crossings, so a slot never holds a crossing 128 away from another live one.

5.2 Port schedule
-----------------

Each crossing's 12 cycles share the macro's one port by a fixed schedule.

.. table:: Port schedule

   ======= ======================================================
   Cycle   Use
   ======= ======================================================
   0       read *X* row 0
   1       read *X* + 1 row 0 (WINDOW 2)
   2       read *X* row 1
   3       read *X* + 1 row 1 (WINDOW 2)
   4 to 11 snapshot writes
   ======= ======================================================

A snapshot made in cycle *E* writes its row 0 in the first write cycle after
*E* and its row 1 in the next write cycle, and the slot's valid bit is set
with the second write. The snapshot is then free. A close with a non-empty
map needs an accepted header and a record after it, so two such closes of
one plane are at least 8 cycles apart. The write completes within 6 cycles
of its close (a close in cycle 11 writes in cycles 4 and 5 of the next
crossing), so a snapshot is always free before the next one is made. A
snapshot that is retired or cleared before its second write writes no more
rows, and the valid bit stays clear. A write already made for a plane that is
then disabled stands. A slot holds each row as last written and its valid
bit only gates the read, so a second map of one crossing (a repeated header)
replaces the rows one at a time.

6. Decision
===========

6.1 Decision bundle
-------------------

In cycle 11 of every crossing the block captures the decision bundle for the
next crossing: TRIG_DELAY, WINDOW, PLANE_EN, ROAD_X, ROAD_Y and MIN_PLANES as
in force in that cycle. A write completed in cycle 10 or earlier of crossing
*S* - 1 is therefore used from crossing *S*, and a write completed in cycle
11 from crossing *S* + 1. The bundle's TRIG_DELAY and WINDOW also set the
late check of section 4.5 during its crossing.

A reset and a bunch-crossing reset capture the bundle of crossing 0 in their
own cycle, without a decision.

The decision of crossing *X* = *S* - TRIG_DELAY starts in cycle 0 of crossing
*S* of the block's count. A decision starts in every crossing from crossing 1
after reset, and from crossing 2 TRIG_DELAY + WINDOW after a bunch-crossing
reset (section 9). After reset the first decisions read crossings from before
crossing 0, whose maps are all empty.

6.2 Window maps
---------------

For each plane enabled in the bundle, the decision takes the map of each
crossing *c* from *X* to *X* + WINDOW - 1 as it stands at the start of cycle
0: the OR of the open map if it is valid and of crossing *c*, the snapshot if
it is valid and of crossing *c*, and ring slot *c* mod 128 if its valid bit is
set. A crossing that no plane sent gives an empty map. A word that acts in
cycle 0 or later is not seen by this decision. The window map of the plane is
the OR of its crossings' maps. Disabled planes give empty window maps.

6.3 Coincidence
---------------

Each plane's window map is dilated: a bin of bin row *r* and bin column *c*
is set in the dilated map when any bin with bin row within ROAD_Y of *r* and
bin column within ROAD_X of *c* is set. Nothing wraps at the matrix edge.

A bin is coincident when at least MIN_PLANES planes have it set in their
dilated maps. The decision is positive when any bin is coincident. It also
gives the number of coincident bins, saturating at 255, the first coincident
bin (lowest bin index, so lowest bin row, then lowest bin column), and the
mask of planes whose dilated map has the first bin set. A negative decision
gives a count, first bin and mask of 0. The result is ready in cycle 11 of
crossing *S*.

7. Trigger Issue
================

7.1 Issue checks
----------------

In cycle 11 of every crossing *S* the block makes its issue checks. The
candidate is the positive decision of crossing *S*, if one started in cycle 0
of *S*, or a pending force (section 7.3). A positive decision steps POSITIVE.
A candidate goes through the checks below, in this order, with the values in
force in cycle 11 and ``i_busy`` at the port in that cycle, and is counted
once.

.. table:: Issue checks

   ======================================= =============== ===============
   Condition                               Outcome         Counter
   ======================================= =============== ===============
   CTRL.ENABLE is 0                        no trigger      none
   ``i_busy`` is high                      vetoed          VETOED
   dead-time counter is not 0              suppressed      SUPPRESSED
   otherwise                               issued          ISSUED, and
                                                           FORCED if forced
   ======================================= =============== ===============

An issued trigger gives ``o_trig`` high and ``o_trig_id`` in cycle 0 of
crossing *S* + 1. The latency from crossing *X* to its trigger is therefore
exactly TRIG_DELAY + 1 crossings, and an EOC in triggered mode whose LATENCY is
TRIG_DELAY + 1 reads a window that starts at *X*.

7.2 Dead time
-------------

The dead time is kept as a counter of crossings, never as a BCID difference,
because BCIDs repeat every 4,096 crossings. An issued trigger loads the
counter with DEADTIME. In every cycle 11, after the checks, a counter that
is not 0 and was not loaded in that check steps down by one. With TRIG_DELAY
unchanged a candidate of crossing *X* is therefore suppressed when *X* minus
the crossing of the last issued trigger is between 1 and DEADTIME. DEADTIME
0 turns the dead time off. A bunch-crossing reset and reset clear the
counter.

With WINDOW 2, a track whose hits all lie in crossing *Y* makes the decisions
of *Y* - 1 and *Y* positive. A DEADTIME of at least 1 then issues only the
first, so most tracks are triggered on the crossing before their own, and a
device under test must read a trigger window of at least two crossings.

7.3 Forced triggers and IDs
---------------------------

A write to TRIG_FORCE sets a pending force from its completion cycle on. The
force is the candidate of the next cycle 11 after that, even without a
decision, is marked forced, and is consumed by that check whatever its
outcome. Two forces before one check make one candidate. A forced candidate
with a positive decision is one trigger, marked forced, with the decision's
count, first bin and mask.

The trigger ID is an 8-bit counter. An issued trigger takes its value, and
the counter steps by one at the end of the check cycle. Reset and a write to
CTRL with ID_CLEAR set clear it at the end of the write's completion cycle,
and the clear wins over a step in the same cycle. The first trigger after
reset has ID 0.

8. Trigger Records
==================

Every issued trigger writes a record of two words into a FIFO of 16 records in
the cycle of its ``o_trig``. A record leaves when its second word transfers.

.. table:: Record word 0

   ======= ============ ==================================================
   Bits    Field        Content
   ======= ============ ==================================================
   31      FIRST        1
   30      FORCED       the trigger was forced
   29      RECORD_LOST  a record was dropped since the previous record
   28      (reserved)   0
   27:20   TRIG_ID      trigger ID
   19:8    BCID         crossing *X* of the check's decision bundle
   7:0     (reserved)   0
   ======= ============ ==================================================

.. table:: Record word 1

   ======= ============ ==================================================
   Bits    Field        Content
   ======= ============ ==================================================
   31      FIRST        0
   30:23   MASK         bit *p* set when plane *p* has the first bin set
   22:15   COUNT        coincident bins, saturating at 255
   14:9    (reserved)   0
   8:0     FIRST_BIN    first coincident bin, bin row in 8:5, column in 4:0
   ======= ============ ==================================================

The BCID is *X* = *S* - TRIG_DELAY of the bundle of the crossing *S* whose
cycle 11 made the check, also for a forced trigger without a decision. In
crossing 0 the bundle is the one captured in the cycle of the reset or
bunch-crossing reset (after reset with the reset values, so *X* is 4,056),
with no decision.

When the FIFO holds 16 records, the record of a new trigger is dropped and
counted in RECORDS_LOST, and the next record that enters the FIFO has
RECORD_LOST set. The trigger itself is issued as usual.

9. Bunch-Crossing Reset and Hold
================================

In the cycle a bunch-crossing reset acts, the crossing counter restarts, the
valid bits of every ring, every open map and snapshot, and the dead-time
counter are cleared, and every receiver goes to RESYNC. The decision of the
crossing that is cut short is abandoned. No issue check is made in the reset
cycle, even when it is a cycle 11. A trigger whose ``o_trig`` is high in the
reset cycle goes out. A pending force is kept.

With TRIG_DELAY and WINDOW in force in the reset cycle, the hold lasts from
the reset cycle to the end of crossing *H* - 1 of the new count, *H* =
TRIG_DELAY + WINDOW. Every plane word that acts in the hold is discarded and
counted as a resync discard, and the receivers then resync at their next
type-1 header. Words of crossings from before the reset can still be in the
planes' pipelines and links. The hold lets them pass as long as the stream
latency stays below TRIG_DELAY crossings, the same condition under which no
map is late.

Decisions restart with crossing *H*, whose words all act after the hold, so
its decision starts in cycle 0 of crossing *R* = *H* + TRIG_DELAY = 2
TRIG_DELAY + WINDOW. No decision starts in crossings 0 to *R* - 1, and the
first trigger of a decision can come in cycle 0 of crossing *R* + 1. Forced
triggers are not held back. STATUS.HOLD is high
during the hold. A second bunch-crossing reset starts the hold again.

10. Settings Changes
====================

A setting changes at a stated cycle, and the block's state is never
inconsistent around it. Which decision first uses each setting is listed
below.

.. table:: Setting changes

   =================== ===================================================
   Setting             First use
   =================== ===================================================
   TRIG_DELAY, WINDOW  decision bundle (6.1), so from the crossing after
                       the next cycle 11
   PLANE_EN            words acting from the cycle after the write, and
                       the decision bundle
   ROAD_X, ROAD_Y,     decision bundle
   MIN_PLANES
   OFS_COL, OFS_ROW,   words at the port from the write's completion cycle
   OFS_BC, USE_ERROR   on (in force in *t* + 1)
   ENABLE, DEADTIME    issue checks from the next cycle 11
   =================== ===================================================

A lower TRIG_DELAY makes the decided crossing jump forward, so the crossings
in between are never decided, and their ring slots are cleared by time
(section 5.1). A higher TRIG_DELAY makes it step back, so the crossings in
between are decided twice. The second decision sees the maps that remain: a
ring slot cleared by the first, and open maps and snapshots not yet retired.
Either way every trigger is issued exactly TRIG_DELAY + 1 crossings after its
crossing, with the TRIG_DELAY of the bundle that decided it. The dead time
counts crossings of the block, so around such a change it follows the issue
crossings rather than the decided ones.

11. Registers
=============

11.1 Register map
-----------------

Registers are 32 bits wide at byte addresses. Unlisted addresses, plane
registers of planes at or above ``NUM_PLANES`` and addresses that are not a
multiple of 4 answer with ``o_pslverr``. Writes to read-only registers are
ignored without error. The register map is listed below.

.. table:: Register map

   ================= ========================== ====== ===========
   Name              Address                    Access Reset
   ================= ========================== ====== ===========
   ID                0x00000                    RO     0x44545447
   CTRL              0x00004                    RW     see fields
   COINC             0x00008                    RW     see fields
   TRIG_DELAY        0x0000C                    RW     40
   DEADTIME          0x00010                    RW     1
   TRIG_FORCE        0x00014                    WO     0
   BC_RST            0x00018                    WO     0
   STATUS            0x0001C                    RO     see fields
   TRIG_COUNT[f]     0x00040 + 4 f              RW     0
   OFS_COL[p]        0x00100 + 0x40 p           RW     0
   OFS_ROW[p]        0x00104 + 0x40 p           RW     0
   OFS_BC[p]         0x00108 + 0x40 p           RW     0
   PLANE_COUNT[p][f] 0x00110 + 0x40 p + 4 f     RW     0
   ================= ========================== ====== ===========

The fields are listed below. Bits not listed read 0 and ignore writes. A
refused value answers with ``o_pslverr`` and leaves the whole register
unchanged.

.. table:: Register fields

   ============ ====== ============ ==================================================
   Register     Bits   Field        Function
   ============ ====== ============ ==================================================
   CTRL         0      ENABLE       1 issues triggers (0)
   CTRL         1      USE_ERROR    1 uses records with ERROR set (0)
   CTRL         2      ID_CLEAR     1 clears the trigger ID, reads 0
   CTRL         15:8   PLANE_EN     plane *p* enabled when bit *p* is set (1 for
                                    every plane below ``NUM_PLANES``); bits of
                                    absent planes read 0 and ignore writes
   COINC        3:0    MIN_PLANES   planes for a coincidence, 1 to ``NUM_PLANES``
                                    (``NUM_PLANES``); others refused
   COINC        9:8    ROAD_X       bin columns of the road, 0 to 2 (1); 3 refused
   COINC        13:12  ROAD_Y       bin rows of the road, 0 to 2 (1); 3 refused
   COINC        17:16  WINDOW       crossings per decision, 1 or 2 (2); others
                                    refused
   TRIG_DELAY   6:0    TRIG_DELAY   crossings from a crossing to its decision, 2
                                    to 96; others refused
   DEADTIME     7:0    DEADTIME     crossings of dead time, 0 turns it off
   TRIG_FORCE   31:0   (any)        a write forces one trigger
   BC_RST       31:0   (any)        a write is a bunch-crossing reset
   STATUS       7:0    LOCKED       ``i_plane_locked``, one bit per plane
   STATUS       8      HOLD         the hold after a bunch-crossing reset runs
   STATUS       20:16  FIFO_LEVEL   records in the FIFO, 0 to 16
   OFS_COL      9:0    OFS_COL      signed column offset, -512 to 511
   OFS_ROW      8:0    OFS_ROW      signed row offset, -256 to 255
   OFS_BC       5:0    OFS_BC       signed crossing offset, -32 to 31
   TRIG_COUNT   31:0   COUNT        saturating count, any write clears
   PLANE_COUNT  31:0   COUNT        saturating count, any write clears
   ============ ====== ============ ==================================================

The offsets read back sign-extended to 32 bits, and a write takes the field
bits and ignores the rest. *f* of TRIG_COUNT runs from 0 to 5 and of
PLANE_COUNT from 0 to 9 (section 11.2). Higher *f* are unmapped.

11.2 Counters
-------------

Every counter is 32 bits and saturates at 0xFFFFFFFF. Any write clears it in
its completion cycle, and an event stepping in that cycle is not counted. A
read of a counter counts the events that step up to and including the first
cycle of its access phase, and none of the three cycles after.
A read of STATUS returns the state of the first cycle of its access phase:
LOCKED is ``i_plane_locked`` at the port in that cycle, HOLD is high when that
cycle is in the hold (the reset cycle included), and FIFO_LEVEL is the number
of records in the FIFO at the start of that cycle, before a record enters or
leaves in it. Reads of TRIG_FORCE and BC_RST return 0 without
error.

.. table:: Plane counters, PLANE_COUNT[p][f]

   === ============= =================================================== ==================
   f   Name          Event                                               Step cycle
   === ============= =================================================== ==================
   0   HEADERS       type-1 header accepted                              action cycle
   1   RECORDS       record taken in mode TAKE                           action cycle
   2   LATE_RECORDS  record discarded in mode LATE                       action cycle
   3   LATE_MAPS     type-1 header late                                  action cycle
   4   SPAN_MAPS     type-1 header out of span                           action cycle
   5   PROTOCOL      type-2 or type-3 header, record in mode PROTOCOL    action cycle
   6   DECODE        word with ``i_plane_error``                         action cycle
   7   RATE          word fewer than 4 cycles after the previous one     action cycle
   8   RESYNC        non-idle word discarded in RESYNC, in the hold or   action cycle
                     in the cycle of a bunch-crossing reset
   9   FLAGGED       accepted header with OVERFLOW or DROP set           action cycle
   === ============= =================================================== ==================

.. table:: Trigger counters, TRIG_COUNT[f]

   === ============= =================================================== ==================
   f   Name          Event                                               Step cycle
   === ============= =================================================== ==================
   0   POSITIVE      positive decision                                   cycle 11
   1   ISSUED        trigger issued                                      cycle 11
   2   FORCED        forced trigger issued                               cycle 11
   3   VETOED        candidate vetoed by ``i_busy``                      cycle 11
   4   SUPPRESSED    candidate suppressed by the dead time               cycle 11
   5   RECORDS_LOST  record dropped at a full FIFO                       cycle 0, with
                                                                         ``o_trig``
   === ============= =================================================== ==================

12. Reset
=========

In every cycle with ``i_rst_n`` low the block is in reset. The crossing
counter, the modes, the open maps, snapshots, valid bits, dead-time counter,
trigger ID, record FIFO, pending force, every register and every counter
return to their reset values. The ring contents are not cleared, because
every slot is invalid. The first cycle after reset is cycle 0 of crossing 0,
and a word, a bunch-crossing reset or an APB access may arrive in it.

13. Concurrent Requests
=======================

Where two requests meet on one resource in one cycle, the outcome is listed
below.

.. table:: Requests in one cycle

   =============================================== ===================================================
   Requests                                        Outcome
   =============================================== ===================================================
   ``i_bc_rst`` and a BC_RST write                 one bunch-crossing reset
   bunch-crossing reset and an issue check         no check; the decision is abandoned
   bunch-crossing reset and a snapshot write       the write is lost, every valid bit cleared
   decision start and a record of its crossing X   the record is late
   decision start and a type-1 header closing X    the close writes nothing; the header is checked
   time clear of slot *N* + 16 and a write         cannot meet: writes use cycles 4 to 11
   decision read and a snapshot write              cannot meet: the port schedule separates them
   ID_CLEAR write and an issued trigger            the trigger keeps its ID, the counter is 0 after
   counter clear and a counter event               the event is not counted
   TRIG_FORCE write and a cycle 11                 the force waits for the next cycle 11
   full FIFO and a new record                      the record is dropped and counted
   record leaving and a record entering at 16      the new record is dropped: the level is taken
                                                   before the leaving word transfers
   plane disabled and its snapshot's second write  the write stands and sets the valid bit
   =============================================== ===================================================

14. Limits
==========

The stated behaviour holds under the conditions below.

* A plane's words, from its EOC's output to the action cycle here, arrive
  within TRIG_DELAY - WINDOW crossings of their crossing. Later maps are late
  and counted, never used.
* A plane opens crossings at most 16 ahead of the block's count. OFS_BC must
  keep the planes' headers within that.
* TRIG_DELAY of at most 96 keeps the live span at most 113 crossings of the
  ring's 128 slots.
* Plane words are at most one in four cycles. Faster words are dropped and
  counted.
* TRIG_DELAY is not raised during the hold after a bunch-crossing reset. The
  restart crossing *R* is fixed in the reset cycle, so a higher TRIG_DELAY
  makes the first decisions read crossings before *H*, whose words the hold
  discarded. Such decisions are made by the stated rules, but they see only
  the maps that arrived after the hold.
