=================================
Dampier-EOC Microarchitecture
=================================

1. Overview
===========

Each sector has its own capture chain of edge extractor, deskew, word
assembler and latency buffer. The time base, crossing table, event builder
and register file are shared. Everything runs on ``i_clk`` and resets
synchronously on ``i_rst_n``. Types and widths come from ``dmp_pkg``. The
port-level behaviour is specified in the interface datasheet
(doc/interface.rst). This document fixes what passes between the units.

.. code-block:: text

   samples -> extractor -> deskew -> assembler -> latency buffer --+
                  ^                                                |
   time base -----+------------------------------------------------+-> builder -> o_data
      ^   |                                                            ^
      |   +--> crossing table -----------------------------------------+
   regfile (APB) : configuration, offsets, MODE, BC_RST, counters

2. Time base
============

``dmp_timebase`` holds the raw time of the current cycle (``now_t``): the
crossing identity ``xing_t`` (16-bit sequence, slot and slot-wrap bit), the
12-bit BCID and the cycle in crossing. The first cycle after reset is cycle 0
of crossing 0 with BCID 0. ``o_xing_first`` is high in cycle 0 of every
crossing. ``o_marker_valid`` is the same pulse except in the first cycle after
reset, because crossing 0 has no predecessor to close.

The slot counts 0 to 191 in the small build. In the large build it is kept as
``{word, sub}`` with ``sub`` counting 0 to 4, so that five index entries share
one RAM word and no unit divides by five. ``xing_next`` in the package steps
sequence, slot and wrap together, and ``xing_tag`` gives the 6-bit check tag.

A MODE write arriving in crossing *c* sets ``c0 = c + 1``. The broadcast
``mode_bcast_t`` carries the old mode (``cur``), the new one (``nxt``),
``c0`` and ``pending``. ``mode_of(mode, seq)`` gives the mode of any crossing.
The change stays pending until the builder's walk pointer equals ``c0``, that
is until the builder has dealt with crossing ``c0 - 1``. A second MODE write
while pending is refused by the register file.

3. Edge extractor
=================

Samples and ``now`` of the same cycle enter together. All events of raw cycle
*t* leave together, a fixed number of cycles later, in raw order. Per line
the output is ``edge_t`` (valid, multi, bin). The reference line's event
carries ``stamp_t``: crossing, BCID and fine time (cycle x 16 + bin) of the
bin in which the edge was sampled. When raw cycle *t* had
``i_marker_valid``, ``o_marker`` leaves with the events of that cycle, with
bin 0 and the crossing that starts.

``o_stuck`` is the live stuck status per line and ``o_stuck_inc`` the number
of lines that became stuck in the cycle.

4. Deskew
=========

An event entering at cycle *t* with bin *b* on a line with offset *o* leaves
at cycle *t + L + ((b + o) >> 4)* with bin *(b + o) & 15*, where *L* is a
fixed pipeline delay. The reference stamp rides with the line 0 event and the
marker uses the line 0 offset. Two events of one line that would leave in
the same cycle are folded into the earlier one, with multi set.

The offsets of the sector are taken from the register file when ``i_apply``
is high. The time base raises it for every crossing that follows a crossing
of at least four cycles, so that two markers can never swap in the slot
array. The pulse comes ``EXTRACT_LATENCY - 1`` cycles after the crossing
start, so the new offsets act on the edges of the crossing start onward. If any loaded offset differs from the
one in use, ``o_guard`` is high for the 8 output cycles that follow, and the
assembler marks every word whose reference event leaves deskew under it as
merged.

5. Word assembler
=================

A reference event at deskewed time *T* (output cycle x 16 + bin) opens a
window of ``asm_window`` bins either side. A data line contributes a 1 when it
has an event at *T'* with ``|T' - T| <= asm_window``, which needs the previous,
current and next cycles. Parity, merged flags and the counts follow the
interface datasheet.

Words and markers go through one fixed-delay hold long enough for the largest
``merge_dist`` (63 bins), so they leave in deskewed time order, the marker
first on a tie. Per cycle the assembler emits at most one record
(``o_rec_valid``, ``entry_t``) and at most one close (``o_close_valid``,
``o_close_xing``). A close carries the crossing that starts and closes the
one before it. ``o_close_first`` says that the close precedes the record of
the same cycle. Fine time, BCID, check tag and crossing come from the stamp,
never from the time of assembly.

6. Latency buffer
=================

Write side
----------
Records enter a two-entry write queue and are written at the write pointer of
a ``RING_DEPTH`` x 38 ring in a single-port RAM. Writes win the port. A record
that finds the ring full is dropped, steps ``o_overflow_inc`` and sets the
overflow bit of the crossing being written. A record whose crossing is in off
mode (``mode_of``) is discarded silently, which frees it as it is written.
At a close the write pointer becomes the start of the next crossing and the
index entry of the closed crossing is written. ``o_wm`` is the sequence of the
last closed crossing (0xFFFF after reset).

Index
-----
The large build packs five 12-bit entries per word of a 128 x 64 RAM, filled
in slot order through a holding register that also answers reads of entries
not yet written. The small build keeps 192 entries in flops. The same packing
serves the crossing table (``dmp_slot_store``), which the time base writes
with the BCID at cycle 0 of every crossing.

Read side
---------
Requests (``read_req_t``: crossing and keep bit) are accepted in order on
``i_rq_valid``/``o_rq_ready``. Each accepted request yields exactly one
descriptor (``read_desc_t``: crossing, count, overflow bit, evicted) in
request order, followed in the readout FIFO (16 entries) by exactly ``count``
records of that crossing in ring order. A descriptor may leave before its
records. A crossing already evicted answers with count 0 and evicted set.
With keep low (stream mode) records are freed as they enter the readout
FIFO. ``o_live`` is the oldest crossing not yet freed or evicted.

Freeing and eviction
--------------------
The buffer keeps one bit per index slot that records whether the crossing
was written in stream mode, because ``mode_of`` no longer tells once a mode
change has committed. A stream crossing is freed as its records are copied
with keep low. A triggered or off crossing is freed once it is closed, the
watermark has reached *c + latency + window - 1* (current TRG_CFG), it lies
before the matcher's hold (``i_hold_valid``, ``i_hold_seq``) and no request
waits. Frees share the lookup pipeline with requests at the lowest priority.

Crossing *c* is evicted when the watermark reaches *c + INDEX_DEPTH - 8*. The
records of an evicted stream crossing not yet copied are dropped, added to
``o_overflow_inc`` and reported by an ``o_evict_drop`` pulse. A triggered
crossing is evicted silently, and the matcher sees ``o_live`` move.

The sequence compare ``seq_ge`` holds only for crossings less than 32,768
apart, and a request can wait in the FIFO through an output stall of any
length. The head and tail of the FIFO therefore keep the far bit of the
event builder (section 8), set from the live crossing, and a far head is
answered as evicted.

``o_live`` can move past a crossing whose copy is still pending. The physical
free pointer (``dmp_lb_copy``) therefore stops at the first record that a
queued or active copy still has to read, and waits while a lookup is in
flight, so no record is overwritten before it is copied. A descriptor's
records are always delivered.

Modules
-------
The buffer is built from the three modules in the table below. The top level
instantiates only ``dmp_latency_buffer``, which holds the other two, and its
ports are those described above.

.. table:: Latency buffer modules

   ========================  ======================================================
   Module                    Contents
   ========================  ======================================================
   ``dmp_latency_buffer``    input registers, write side and write queue, index,
                             lookup pipeline and result, descriptor FIFO, ring
                             and counters
   ``dmp_lb_request``        request FIFO, stream bit of every index slot,
                             registered checks of the live crossing, and the
                             selection and issue of lookups
   ``dmp_lb_copy``           copy jobs, readout FIFO and physical free pointer
   ========================  ======================================================

``dmp_lb_request`` issues at most one lookup (``lookup_op_t``) a cycle into
the pipeline of ``dmp_latency_buffer`` and owns ``o_live`` and
``o_rq_ready``. It takes the watermark and the close of the crossing being
written from the write side, and a room signal that the buffer derives from
the descriptor and job FIFO levels and the lookups in flight. The claim stays
in the lookup result, where ``dmp_lb_copy`` reads it.

7. Trigger Matcher
==================

``dmp_trigger_matcher`` samples ``i_trig`` with the crossing of its cycle and
the TRG_CFG values of that cycle, and computes the window start crossing
(sequence, slot and wrap) in a four-stage pipeline. In the large build the
latency is split into whole index words and a remainder by a constant
multiply (x 205 >> 10, exact below 1,024), so the slot subtraction needs one
borrow and no divide. Triggers queue in arrival order, 16 deep. A trigger on
a full queue is lost and pulses ``o_trig_lost``.

The head is released as a ``trig_job_t`` once its last window crossing is
closed in every sector, or at once with ``timeout`` set when its window start
is gone (before ``o_live`` of any sector). Each entry keeps a sticky
timed-out bit, checked by 16 comparators shared between the queue and the
active list on alternate cycles, so a trigger waiting through a sequence wrap
never matches newer crossings. A released trigger stays in an 8-entry active
list until the builder's ``o_job_done``.

``o_hold_seq`` is the oldest window start still needed by a queued or active
trigger, from a pipelined minimum tree plus two registers that cover every
trigger from the second cycle after it is sampled. When triggered mode
commits away, queued triggers are discarded and counted as late.

8. Event Builder
================

The builder walks crossings in sequence order from crossing 0. Crossing *c*
is taken when it is closed in every sector, and its mode is ``mode_of`` at
*c*. In stream mode the walk requests *c* from every sector and the crossing
table in one cycle and pushes one crossing job. In off and triggered mode the
walk advances without requests. A stream crossing already evicted in every
sector is passed without a request, so the walk stays within a few crossings
of the live crossings however long the output stalls. ``o_walk_seq`` is the
next crossing to deal with and commits a pending mode change.

A trigger job expands into one crossing job per window crossing (keep high,
header always sent, type 2 with TRIG_ID and WIN_IDX), or into one type 3 job
when it timed out. Triggers are taken only while the walk is in a triggered
crossing, so their output follows every stream crossing before the mode
boundary. After a change out of triggered mode the walk issues no stream
request until every trigger taken has been sent (``o_job_done``), because a
stream request frees the triggered crossings that it skips. A window
crossing found evicted, at its descriptor or again before its header leaves,
cuts the trigger short: later records of that trigger are popped and
discarded, one type 3 header ends it and the late count steps.

The trigger being expanded, every queued job and every gathered job can wait
behind a stalled output for longer than ``seq_ge`` covers. Each keeps a
sticky far bit, set while the top four sequence bits of the live crossing of
sector 0 lead its own by 2 to 7, that is by 4,097 to 32,767 crossings. A far
crossing is evicted in every sector, so the bit is ORed into the eviction
checks. A far window crossing is pushed without a request and cuts its
trigger short like an evicted one.

Descriptors of all sectors are gathered per job, the overflow bits ORed and
the sticky DROP and TRIG_LOST flags added. The emitter sends one word per
cycle, the header and then the records sector by sector, into a 4-entry
output queue whose registered count alone gates the readout pops, so no pop
waits on ``i_ready``. Idle words fill every cycle with nothing to send. The
small build sends each word as two 16-bit beats, high half first, with
``o_first`` on the first.

9. Injection and Calibration
============================

``dmp_inj_cal`` holds the pulse generator, the calibration sequence and the
status registers. A calibration clears the histogram RAM, fires the pulse
train, books reference edges in ``dmp_ic_book`` (one per sector), updates the
histograms in ``dmp_ic_hist`` and runs the offset pass in ``dmp_ic_offset``.

``dmp_ic_book`` keeps a nine-cycle view of the raw extractor events, so a
reference edge is tested against every other reference within 64 bins, and
each data line's earliest edge within 64 bins is paired with it. Each sector
queues at most two booked words. The histogram RAM (``dmp_ram_sp``, four
8-bit counts per word, 17 words per line) alternates read and write cycles
of a read-modify-write, with one-word forwarding for back-to-back updates of
the same word. The offset pass streams each line's 17 words once, about 90
cycles per line, and the load writes CAL_OFS in a crossing's first cycle.

10. Register File
=================

APB3 slave with a registered response, so every access has at least one wait
state. It holds the configuration (``cfg_t``), CAL_OFS, the counters and the
status registers, and turns BC_RST and MODE writes into one-cycle strobes in
the cycle of ``o_pready``. The access pipeline (capture, decode, select,
answer and reset gating) is ``dmp_apb_access``, which the companion blocks'
register files share. The EOC holds its select stage while a CAL_HIST read
waits for the histogram RAM.
