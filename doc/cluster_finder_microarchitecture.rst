=========================================
Dampier Cluster Finder Microarchitecture
=========================================

1. Overview
===========

The cluster finder is a chain of five units behind one input buffer, with a
register file beside it. Records pass from the input to a table of three
banks, where links and clusters are formed as they are written. The walk
splits each closed bank into items, the encoder turns pieces into words or
falls back to records, and the output unit merges the items with the queued
headers. Everything runs on ``i_clk`` and resets synchronously on
``i_rst_n``. Types, widths and addresses come from ``dmp_cf_pkg``. The
port-level behaviour is specified in the cluster finder datasheet
(doc/cluster_finder.rst). This document fixes what passes between the units.

.. code-block:: text

   i_data -> input --records--> table --banks--> walk --records--> encode --words--+
               |                                                                   v
               +------------------------headers (tagged)------------------------> output -> o_data
   regfile (APB) : CTRL, STATUS, counters                                                   o_kind

The units and their files are listed below.

.. table:: Units

   ================== ====================== ===================================================
   Unit               File                   Function
   ================== ====================== ===================================================
   input              dmp_cf_input.sv        two-word buffer, load tracking, CTRL capture, close
   table              dmp_cf_table.sv        three banks, compare on write, membership merge
   walk               dmp_cf_walk.sv         item and piece pick, handover one record a cycle
   encode             dmp_cf_encode.sv       two frames, word generation, fallback, queues
   output             dmp_cf_output.sv       header queue, item order, output buffer
   regfile            dmp_cf_regfile.sv      APB slave, CTRL, STATUS, counters
   ================== ====================== ===================================================

2. Input
========

Two slots form a shift register whose head drives the table and the header
queue from flops. A word that transfers in cycle *t* is at the head in
*t* + 1. ``o_ready`` is registered from the slot state and is low only while
both slots are full.

Loads are tracked on the port side as words transfer. A record that opens a
load takes ``i_cfg`` of its transfer cycle, and every buffered record carries
its load's value, so the CTRL value of a load does not depend on how long its
words wait. The 32nd record of a load is marked last, and a header or idle
word behind an open load is marked as closing it. A closing word pulses
``o_close`` in its first cycle at the head, whatever the state of the header
queue, and a header then waits at the head for queue room. Each header
carries its tag, the number of loads closed at the port up to and including
the one it closes, modulo 64. The width of 6 bits is derived in the package
from the input, bank and encoder depths, as the datasheet's header queue
section explains.

3. Table
========

Each bank holds 32 records with a raw flag, a linkable flag (not raw and not
repeated), and the pairs of membership and frame adjacency. Only pairs
*i* < *j* are stored, so membership is symmetric by construction and the
frame bits below the diagonal are 0.

A write takes two cycles in flight and one per record in throughput. In the
write cycle the new record is compared with every entry of the filling bank.
The bank select is one-hot, and *D* ± 1, GROW ± 1 and FINE ± TIME_WIN are
formed once per record, so each comparator is a set of equality and
magnitude tests against the stored fields. Positions carry a spare bit so
that *D* + 1 at 255 and *D* - 1 at 0 match nothing. The record, its flags
and its frame column are stored and the link vector is registered. In the
merge cycle the union of the linked clusters is formed from the registered
links and every pair inside it is set. The pairs of a new entry with later
entries are cleared at its write, so a merge only ever sets bits.

A load closed by ``i_close`` shows as closed in the next cycle, and a load
closed by its 32nd record one cycle later, after that record's merge. Closed
banks are kept in close order, and the walk sees the oldest two.

4. Walk
=======

The walk works one piece ahead of the handover. The pick stage takes the
lowest entry not yet in an item, by a parallel prefix OR, and its piece as
member & frame & remaining. A bank's first piece starts at entry 0 without a
pick. A one-piece queue feeds the send stage, which hands over the lowest
remaining record of the piece being sent, through an output register. When
the walk is empty, a bank that starts hands entry 0 straight over, so a
third closed load behind the two that the table shows costs no bubble.

A load closed by ``i_close`` in cycle *T* offers its first record in *T* + 2,
and one closed by its 32nd record written in *T* offers it in *T* + 3. From
the input port that is 3 and 4 cycles, against 6 in the datasheet, as
measured by ``make test`` (cf_table_s1 and cf_table_s2, which print the worst
case of each kind of close).

5. Encoder
==========

Two frames alternate. Each holds a 72-bit pixel map of 6 by 12 pixels around
the group of the piece's first record, the lowest FINE, the first record's
*D* and GROW and the record count. One frame is built from the walk's
records while the generator works on the other.

The generator makes one word per cycle. The anchor is the lowest set bit of
the map in row-major order, found by a prefix OR, and the MAP bits and the
cleared pixels are fixed neighbour taps of the anchor. The column and row
additions run in the following stage, off the loop. Generation stops at word
*R* + 1, which decides the fallback. A raw item, and a piece without a hit
pixel, take one generator cycle and leave as records.

Three 16-entry queues hold the records of every item as they arrive, the
words behind a base pointer that a fallback rewinds, and one decision per
item. The output register reads the words or the records as the item's
decision says, and a piece sent as words drops its records with its last
word. Every queued word and decision belongs to an item whose records are
still queued, so only the record queue has flow control.

6. Output
=========

Headers wait in a FIFO of {tag, word}, ``HDR_QUEUE_DEPTH`` entries deep (16
from the package, a parameter so that a proof can shrink it). A count of
finished loads steps when a word marked as the end of its load enters the
output buffer, and the head header is due when the count equals its tag.

The output buffer is a port register with a spare register behind it. The
buffer takes a word in every cycle in which the spare is empty, the due
header first, then an encoder word. The port register loads the spare if it
holds a word, else the word taken in that cycle, else an idle word, whenever
it is empty or its word transfers. A word taken while the port stalls goes to
the spare. The encoder's ready and the header pop therefore come from flops,
and ``i_ready`` drives only the enables of the port register and the spare's
valid flag, besides the output counter events. One word per cycle passes in
steady state. After a stall the spare drains first, and the encoder waits
one cycle. The drain rate of cf_target_drain is 471.0 M words/s with the
buffer, measured by ``make test``.

7. Register File
================

The register file uses the EOC's access pipeline, ``dmp_apb_access``. An access phase is taken
once, decoded and read in the next cycle, refused or selected in the one
after, and answered in the fourth cycle of the access phase. CTRL drives
``o_cfg`` from its register, written at the end of the answering cycle.
