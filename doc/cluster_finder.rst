=====================================
Dampier Cluster Finder Datasheet
=====================================

1. Description
==============

The cluster finder compresses the record stream of a Dampier-EOC large build,
or of any source of the same 32-bit format. It merges the records of one
crossing whose groups touch, across group and sector boundaries, and encodes
each merged set as cluster words of one anchor pixel and a map of seven
neighbours. It never loses or adds a hit pixel, passes headers through in
input order, and never sends more data words than it received records.

Raw records and cluster words cannot be told apart in 32 bits, so every
output word carries a 2-bit kind, and the link behind the block must carry
both kind bits with every word. Slow control is an APB3 slave with the
conventions of the EOC register file. Everything runs on one clock,
``i_clk`` at 480 MHz, with one synchronous active-low reset, ``i_rst_n``.

2. Ports
========

All inputs are sampled and all outputs change on the rising edge of
``i_clk``. The ports are listed below.

.. table:: Port list

   ============= ===== ===== ==================================================
   Port          Dir   Width Function
   ============= ===== ===== ==================================================
   i_clk         in    1     480 MHz clock
   i_rst_n       in    1     synchronous reset, active low
   i_valid       in    1     input word valid (the EOC's ``o_valid``)
   o_ready       out   1     input ready (to the EOC's ``i_ready``)
   i_data        in    32    input word (the EOC's ``o_data``)
   i_ctrl        in    1     input word is a header or idle word (the EOC's ``o_ctrl``)
   o_valid       out   1     output valid
   i_ready       in    1     output ready
   o_data        out   32    output word
   o_kind        out   2     output word kind, section 4.3
   i_psel        in    1     APB select
   i_penable     in    1     APB enable
   i_pwrite      in    1     APB write
   i_paddr       in    20    APB byte address
   i_pwdata      in    32    APB write data
   o_prdata      out   32    APB read data
   o_pready      out   1     APB ready
   o_pslverr     out   1     APB error
   ============= ===== ===== ==================================================

2.1 Handshakes
--------------

A word transfers at either stream port in a cycle with valid and ready both
high. At the output, while ``o_valid`` is high and ``i_ready`` low,
``o_data`` and ``o_kind`` hold. ``o_valid`` is low while ``i_rst_n`` is low
and in the first cycle after reset, and high in every later cycle, because
idle words fill every cycle with nothing else to send. ``o_valid`` and
``o_ready`` are gated by ``i_rst_n`` without a register, so they are already
low in the first cycle of a reset.

``o_data`` and ``o_kind`` come from a register, and a spare register behind
it takes the one word that the block offers in a cycle in which the output
stalls. ``i_ready`` therefore reaches register enables only. While the output
is stalled the block holds at most one word besides the one shown.

The input holds up to two words that have transferred but not yet entered
the table or the header queue. ``o_ready`` is low while it holds two. A
record waits there while no bank can take it (section 6.1), and a header
while the header queue is full (section 6.2). ``o_ready`` does not depend on
``i_valid``, ``i_data`` or ``i_ctrl`` in the same cycle.

2.2 APB
-------

The slave follows APB3. ``o_pready`` is high only in an access phase, and
``o_pslverr`` only with ``o_pready``. Both are low during reset. Every access
is answered in the fourth cycle of its access phase, after three wait states.
The cycles of an access phase are counted from the first one with
``i_rst_n`` high, so an access whose setup phase spans the end of reset is
answered normally. ``o_pslverr`` is raised, and the access has no effect, for
an unmapped address or a refused field value (section 8). Writes to read-only
registers are ignored without error.

3. Geometry
===========

The matrix is 512 columns by 256 rows. Sector *s* holds columns 128 *s* to
128 *s* + 127. A group is 2 columns by 4 rows, addressed by GROUP =
{DCOL[5:0], GROW[5:0]} within its sector. The double column of a group is
*D* = 64 SECTOR + DCOL, from 0 to 255, and pattern bit *b* of its record is
the pixel at column 2 *D* + *b*\[2\] and row 4 GROW + *b*\[1:0\].

Two groups are adjacent when their *D* differ by at most 1 and their GROW
differ by at most 1. A group is adjacent to itself. Nothing wraps at the
matrix edge: *D* 0 and 255 are not adjacent, nor are GROW 0 and 63.

4. Word Formats
===============

4.1 Input words
---------------

``i_ctrl`` is 0 for a record and 1 for a header or idle word. The record
word is that of the EOC.

.. table:: Record word, i_ctrl = 0

   ======= ======== ==================================================
   Bits    Field    Content
   ======= ======== ==================================================
   31:30   SECTOR   sector 0 to 3
   29:24   DCOL     double column within the sector
   23:18   GROW     group row
   17:10   PATTERN  pixel pattern
   9       FLAG     flag line
   8:1     FINE     fine time, 0 to 191 from the EOC
   0       ERROR    parity, merged or stuck
   ======= ======== ==================================================

A word with ``i_ctrl`` high and TYPE (bits 31:30) 0 is an idle word, and is
consumed. Every other word with ``i_ctrl`` high is a header and is sent
unchanged. The header fields are those of the EOC datasheet and are not
interpreted here.

4.2 Cluster word
----------------

A cluster word gives an anchor pixel (*c*, *r*), the lowest FINE of its
piece, and the hits of seven pixels around the anchor. The anchor is always
hit.

.. table:: Cluster word, o_kind = 2

   ======= ======== ==================================================
   Bits    Field    Content
   ======= ======== ==================================================
   31:23   COLUMN   anchor column *c*, 0 to 511
   22:15   ROW      anchor row *r*, 0 to 255
   14:7    FINE     lowest FINE of the records of the piece
   6:0     MAP      hits of the neighbours below
   ======= ======== ==================================================

MAP bit *k* is set when the pixel in row *k* of the table below is hit.
Pixels outside the matrix are never hit.

.. table:: MAP bits

   ===== ================
   Bit   Pixel
   ===== ================
   0     (*c* + 1, *r*)
   1     (*c* - 1, *r* + 1)
   2     (*c*, *r* + 1)
   3     (*c* + 1, *r* + 1)
   4     (*c* - 1, *r* + 2)
   5     (*c*, *r* + 2)
   6     (*c* + 1, *r* + 2)
   ===== ================

4.3 Output kinds
----------------

``o_kind`` tells how ``o_data`` is read. Bit 0 equals the EOC's ``o_ctrl``
for records, headers and idle words, and bit 1 marks a cluster word.

.. table:: Output kinds

   ====== ============== ====================================================
   o_kind Name           o_data
   ====== ============== ====================================================
   0      record         an input record, unchanged
   1      control        an input header, unchanged, or an idle word (all 0)
   2      cluster        a cluster word
   3      none           never sent
   ====== ============== ====================================================

5. Clustering
=============

The output is a function of the sequence of input words and of the CTRL
value that each load captures (section 6.4) and of nothing else. Idle output
words may appear anywhere between the words below.

5.1 Segments and loads
----------------------

The records between two consecutive non-record words form a segment. A
segment is cut into loads of at most 32 records, in order. A load is opened
by its first record and closed by the header or idle word that ends its
segment, or by its 32nd record. Each load is clustered alone. A header that
follows a load closed by its 32nd record, or that follows another header or
an idle word, closes no records.

Entries of a load are numbered 0 to 31 in input order.

5.2 Raw entries
---------------

An entry is raw when its record has ERROR or FLAG set, and every entry of a
load that captured ENABLE = 0 is raw. A raw entry links to nothing and is
sent unchanged as a record.

5.3 Links and clusters
----------------------

Two entries *i* and *j* of one load are linked when neither is raw nor
repeated (section 5.4), their groups are adjacent, and their fine times are
close. Fine times are close when TIME_WIN is 191, or when
\|FINE\ :sub:`i` - FINE\ :sub:`j`\| <= TIME_WIN, with TIME_WIN from the CTRL
value of the load. A cluster is a set of entries connected by links. An
entry without links is a cluster of its own.

5.4 Repeated groups
-------------------

An entry that is not raw and whose *D* and GROW equal those of an earlier
entry of its load that is not raw is repeated. It links to nothing, so that
a pixel hit twice is never merged into one word. It forms a piece of its
own. Note that only the first entry of a group in a load can take part in
links, so a cluster holds at most one entry of each group.

5.5 Pieces
----------

A cluster leaves in pieces. The entries of a load are taken in order, and
each entry not yet sent starts an item:

* A raw entry is an item of its own and is sent as a record.
* Any other entry *f* starts a piece. Its frame is the 3 by 3 block of groups
  adjacent to the group of *f*. The piece holds *f* and every entry of the
  cluster of *f* that is not yet sent and whose group is adjacent to that of
  *f*. Entries of the cluster outside the frame stay for later pieces.

A piece holds at most nine entries, one for each group of its frame.

5.6 Words and fallback
----------------------

The hit pixels of a piece are the union of its records' patterns. They are
encoded as follows:

1. The anchor is the first hit pixel in row-major order, with the lowest row
   and, within it, the lowest column.
2. A cluster word is made for the anchor with the MAP bits of section 4.2,
   each set when its pixel is hit and not yet covered by an earlier word of
   the piece.
3. The anchor and the hit pixels of its MAP are cleared, and steps 1 to 3
   repeat until no hit pixel is left.

Every word of the piece carries the lowest FINE of its records. A piece of
*R* records that needs 1 <= *W* <= *R* words is sent as its *W* words in the
order they were made. A piece with *W* > *R* falls back: its *R* records are
sent unchanged, as records, in entry order, and no word of it is sent. A piece
whose records hold no hit pixel (PATTERN 0, so *W* = 0) falls back too, so
that no record disappears. A piece never sends some words and then its
records.

A single record with PATTERN 0x09 or 0x81, for example, needs two words and
falls back. Two entries in one piece, *D* 10 and 11 at GROW 5, PATTERN 0x03
and 0x01 and FINE 50 and 90, give the pixels (20, 20), (20, 21) and (22, 20)
and the two words 0x0A0A1904 and 0x0B0A1900.

5.7 Order
---------

Within a load, items leave in the order of the entries that start them. A
raw entry leaves at its own place and a piece at the place of its first
entry. The closing header of a load, if any, leaves after the last item of
the load. Loads and headers leave in input order.

6. Flow and Timing
==================

6.1 Banks
---------

Loads are collected in three banks of 32 entries. One bank fills while a
second waits and a third is drained by the walk, which hands the entries over
to the encoder one per cycle. A record waits at the input while no bank is
filling with room and no bank is free. A bank is free again in the cycle
after the walk has handed over its last entry, before its words leave.

When a bank is written, the new record is compared with every valid entry of
the bank, and its links, repeat and frame adjacency are recorded in that
cycle. The walk picks each piece by priority over the stored vectors, so the
cost of a load is one cycle per entry, and in steady state there is no idle
cycle between pieces or between loads.

With back-to-back crossings of Poisson size (mean 8 records), one header
each, particles of one to four pixels (single pixels 25%, pairs 35%, lines
of three or L shapes 20%, squares of four 20%) at uniform places, as the
testbench's traffic model draws them, and the output ready low on 10% of
cycles, the input took 471.0 M words/s (0.9813 words per cycle) against the
360 M words/s of the EOC's rated stream, measured by ``make test``
(cf_target_drain).

6.2 Header queue
----------------

Headers wait in a queue of 16 entries, each tagged with the loads ahead of
it. A header leaves once every load closed before it has left. A header
waits at the input while the queue is full, and its load is closed even so.
Idle input words take no queue entry.

Loads are numbered as their closing words transfer at the input port, and a
header's tag is the number of loads closed up to and including its own,
modulo 64. A header is due when the count of loads whose last word has
entered the output buffer equals its tag. A load that is closed but not yet
counted keeps at least one record in one of the places below, each of which
holds records of one load only.

.. table:: Places that hold a closed load

   =============================== ========
   Place                           At most
   =============================== ========
   input buffer                    2
   banks                           3
   encoder record queue            16
   encoder output register         1
   total                           22
   =============================== ========

At most 22 loads are therefore in flight behind any queued header, and a tag
never leads the count by more than 22. That is under half the range of the
tag, so the equality test is unambiguous. The header queue holds no records,
so its depth does not enter the bound. The tag width (``LOAD_SEQ_W`` in the
package) is derived from these depths as the smallest width whose half range
exceeds the total, so it grows with them.

6.3 Latency
-----------

The walk hands the first entry of a load to the encoder at most 6 cycles
after the later of two events: the transfer of the load's closing word at
the input port, and the handover of the last entry of the load before it.
This holds while the encoder takes every entry offered. The unit test of the
table and walk measured at most 3 cycles after a closing header or idle word
and 4 after a 32nd record, counted from the input port (``make test``,
cf_table_s1 and cf_table_s2).

The encoder keeps two frames. A piece of *R* records and *W* words occupies
its frame for *R* + min(*W*, *R* + 1) cycles, so single-record pieces of one
word go at one a cycle and a fallback costs one further cycle.

6.4 Configuration capture
-------------------------

A load uses the ENABLE and TIME_WIN of the CTRL value in force in the cycle
its first record transfers at the input port, and keeps them for the whole
load. A CTRL write is in force from the cycle after the one in which its
access is answered with ``o_pready``. A record that transfers in that
answering cycle still sees the old value. A write never changes a load that
has opened.

7. Counters
===========

Nine 32-bit counters count the events below. They saturate at 0xFFFFFFFF,
and any write clears one. Output counts step when the word transfers at the
output port. A read of a counter or of STATUS returns the value held in the
second cycle of its access phase. It counts the events up to and including
the first cycle of the access phase, and none of the three cycles after.

.. table:: Counters

   === ============ =========================================================
   f   Name         Event
   === ============ =========================================================
   0   RECORDS      record transferred at the input
   1   HEADERS      header transferred at the input (idle words are not counted)
   2   CLUSTERS     cluster word transferred at the output
   3   RAW_ERROR    record sent because ERROR or FLAG is set, in a load with
                    ENABLE = 1
   4   RAW_DISABLED record sent of a load that captured ENABLE = 0
   5   RAW_FALLBACK record sent by the fallback of its piece
   6   PIECES       piece formed, counted once whether it falls back or not
   7   LOADS_CUT    load closed by its 32nd record
   8   STALLS       cycle with ``i_valid`` high and ``o_ready`` low, out of reset
   === ============ =========================================================

8. Register Map
===============

Registers are 32 bits wide at byte addresses. Unlisted addresses, and
addresses that are not a multiple of 4, answer with ``o_pslverr``.

.. table:: Register map

   ========= ================= ====== ===========
   Name      Address           Access Reset
   ========= ================= ====== ===========
   ID        0x00000           RO     0x44434C46
   CTRL      0x00004           RW     0x0000_BF01
   STATUS    0x00008           RO     0
   COUNT[f]  0x00010 + 4 f     RW     0
   ========= ================= ====== ===========

The fields are listed below. Bits not listed read 0 and ignore writes.

.. table:: Register fields

   ======== ====== =========== ===================================================
   Register Bits   Field       Function
   ======== ====== =========== ===================================================
   CTRL     0      ENABLE      1 clusters loads, 0 sends every record raw (1)
   CTRL     15:8   TIME_WIN    fine-time window of a link, 0 to 191; others
                               refused (191)
   STATUS   0      LOAD_OPEN   a load has records and is not closed
   STATUS   5:4    BANKS       banks filling, waiting or draining
   STATUS   8      ENCODE_BUSY the encoder holds records or words not yet sent
   STATUS   20:16  HDR_LEVEL   headers in the queue
   COUNT    31:0   COUNT       saturating count, any write clears
   ======== ====== =========== ===================================================

*f* of COUNT runs from 0 to 8 (section 7). COUNT[9] and above are unmapped.
After every input word has left, and with no word offered, STATUS reads 0.
While words are in flight the values of its fields are not tied to a cycle
at the ports.

9. Reset
========

While ``i_rst_n`` is low no port accepts a transfer: ``o_ready``,
``o_valid``, ``o_pready`` and ``o_pslverr`` are low, and the stream and APB
inputs are ignored. Reset empties the input, the banks, the encoder, the
header queue and the output buffer, returns CTRL to its reset value and
clears the counters. A word offered in the first cycle after reset is taken
if ``o_ready`` is high, and it opens a new segment.

10. Concurrent Requests
=======================

Where two requests meet on one register or resource in the same cycle, the
outcome is as follows.

.. table:: Outcomes of concurrent requests

   ============================================= =================================================
   Requests                                      Outcome
   ============================================= =================================================
   counter step and counter clear                cleared, then the step of that cycle counted
   CTRL write answered in the cycle a load's     the load uses the old value
   first record transfers
   CTRL write while a load is open               the load keeps its value, the next load takes
                                                 the new one
   CTRL write while records wait at the input    each load uses the value at the transfer of its
                                                 first record, whatever the wait
   ============================================= =================================================

11. Limits
==========

The clustering rules assume the EOC's record order, in which the records of
one crossing form one segment. Other sources are accepted, and every rule
above holds for them too. A TIME_WIN below 191 separates the records of one
particle when the matrix arbiter spaces them by more than the window. The
arbiter spaces the words of one sector bus at least 5 ns (38 bins) apart,
which is why TIME_WIN defaults to 191.
