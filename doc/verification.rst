==================================
Dampier-EOC Verification Plan
==================================

1. Testbench
============

The top-level testbench (``tb``) instantiates ``dmp_eoc`` in the large build,
or in the small build when compiled with ``DMP_SMALL_BUILD``. It is written in
plain SystemVerilog classes and runs in the simulator of record and in
Verilator. Expected values come from the transaction-level reference model and
its scoreboard (``dmp_model_pkg``), which are written from the interface
datasheet and never from the RTL.

All stimulus is placed on an integer time grid. Testbench cycle *n* holds bins
16 *n* to 16 *n* + 15, and bin *g* samples at *g* x 3125 / 24 ps. Inputs of a
cycle are driven at the falling clock edge inside it and outputs are read at
the rising edge that ends it, so no input races the design. Every random
draw comes from the testbench's own generator, seeded by ``+seed``, so both
simulators see the same stimulus.

The components are listed below.

.. table:: Testbench components

   ================ ============================================================
   Component        Function
   ================ ============================================================
   matrix model     turns hits and injected groups into pulses on the 24 lines
                    of each sector, with the line map and parity senses of the
                    interface datasheet
   sampler model    drives ``i_samp_p`` and ``i_samp_n`` every cycle from the
                    pulses, bin 2k as ~P[k] and bin 2k+1 as N[k]
   serializer sink  random backpressure, stalls, handshake checks, beat
                    pairing in the small build
   APB model        APB3 reads and writes with idle cycles between accesses
   trigger source   ``i_trig`` and ``i_trig_id`` in chosen cycles
   BC reset driver  ``i_bc_rst`` pulses in chosen cycles
   reset control    ``i_rst_n`` low for chosen cycle ranges
   ================ ============================================================

1.1 Matrix and sampler models
-----------------------------

Each line has a skew drawn once per run, 0 to 3 ns. Every pulse is 1 to 4 ns
wide, and each edge carries Gaussian jitter of 60 ps rms, rounded to whole
picoseconds. Random traffic is Poisson at 80 M words/s per sector. An arbiter
per sector keeps words at least 5 ns apart and keeps random words clear of
directed ones. Every jittered pulse is passed to the reference model. For each
word the jitter-free arrival of its reference edge (word time plus the
reference line's skew) is kept for the timing target.

The deskew offset of each line is computed from its skew as 32 minus the skew
in whole bins, so that the deskewed edges of one word line up. The offsets are
loaded through APB before traffic starts.

1.2 Serializer sink
-------------------

``i_ready`` is low on 10% of cycles by default, and can be held low for a
stall. The sink checks the rules below and passes every accepted word other
than an idle word to the scoreboard. In the small build the two beats are
joined into one 32-bit word first, and a word split by a reset is discarded.

.. table:: Output checks

   ============================================== ======================================
   Rule                                           Cycles checked
   ============================================== ======================================
   ``o_valid`` low                                every reset cycle after the first
   ``o_valid`` high                               from the second cycle after reset
   data, ``o_ctrl``, ``o_first`` hold             while ``o_valid`` and not ``i_ready``
   ``o_first`` high                               every valid cycle, large build
   first beat, then second beat, same ``o_ctrl``  every accepted beat, small build
   no unknown output                              every valid cycle
   ============================================== ======================================

1.3 APB model
-------------

Every access has a one-cycle setup phase and an access phase that lasts until
``o_pready``. An access that completes without a wait state, or that has no
``o_pready`` after 2,000 cycles, is an error. A CAL_HIST read during a
calibration has no bound while CAL_STAT.BUSY is high, so ``cal_hist_wait``
raises the limit to 20,000 cycles for its read. Every completed write without
``o_pslverr`` is reported to the reference model with the cycle of
``o_pready``, and a BC_RST write is also reported as a BC reset. MODE is
written only after MODE.PENDING has cleared.

1.4 Reference model
-------------------

The model predicts every record from the jittered pulses and every header
from the crossing sequence, the MODE and TRG_CFG writes and the triggers.
In triggered mode it applies the rules below, which are taken from the
interface datasheet.

.. table:: Triggered-mode rules of the model

   ============================== ==============================================
   Case                           Prediction
   ============================== ==============================================
   trigger in a crossing that is  ignored
   not in triggered mode
   16 earlier triggers whose      trigger lost, late-trigger count steps,
   windows are still open         TRIG_LOST expected
   first window crossing not in   one type 3 header, late-trigger count steps
   triggered mode, or freed under
   the TRG_CFG of an earlier
   crossing
   otherwise                      type 2 header and records for each window
                                  crossing, in order
   ============================== ==============================================

Output timing is not modelled, so some outcomes are judged against the
cycles of the words seen. A type 3 header in place of an expected readout,
or after part of it, is accepted only from 64 cycles before the first window
crossing is evicted (the start of crossing *first* + INDEX_DEPTH - 7), and
then steps the expected late-trigger count. TRIG_LOST must appear on a
header that leaves after the lost trigger and no later than the first
header leaving 64 cycles after it, not counting the cycles of a stall set by
the test, and every TRIG_LOST must cover a lost trigger.

In an exact run two more outcomes are accepted for a trigger that sends no
word. A trigger of a crossing before a change out of triggered mode may
still be queued when the output side finishes crossing *c0* - 1, and is then
discarded. Triggers are served in arrival order, so once one trigger is
discarded, every later trigger before the same change must be discarded
too. The datasheet does not bound how long a trigger waits to be served
behind a stalled output, so a trigger that arrives while 16 earlier
triggers have sent no word may find the queue full, and is then lost and
needs TRIG_LOST. Each of these steps the expected late-trigger count. The overflow count of a triggered run is bounded by ring
simulations in which a crossing is freed at the close of crossing
*c* + LATENCY + WINDOW - 1. The low bound frees it before the first record
of the next crossing. The high bound frees it seven records later, the free
lag of section 6 of the interface datasheet (``FREE_LAG_RECORDS``), and in
lossy runs also lets every trigger hold the ring. A trigger holds from its
arrival until its last word leaves the port, and its end is freed with the
same lag. While it holds, no crossing up to the end of its window is freed,
because a readout stalled by the serializer keeps its records and read
requests go ahead of frees.

With ``set_lossy`` the scoreboard accepts missing records. A crossing that
lost records must then carry OVERFLOW on its header, unless its header left
after the crossing was evicted, in which case a later header must carry
DROP. A timeout header in place of a readout, or after part of it, is
accepted as in an exact run, and the records it leaves unsent are not
counted as missing. A crossing skipped between two headers with OVERFLOW may
have lost all its records to the full ring before eviction and needs no
DROP. The overflow count must equal the records missing in stream mode, and
in triggered mode lie between the records missing (or the low bound, if
higher) and the high bound.

1.5 End of a test
-----------------

A test ends by stopping traffic and waiting until the output has carried no
word other than idle words for 2,000 cycles. The ERR_CNT counters of every
sector are then read and passed to the scoreboard, and the scoreboard compares
everything. The last line is ``TEST PASSED`` only when the scoreboard, the
testbench checks and the assertions found no error. A watchdog ends a run
after ``+max_cycles`` cycles (default 2,000,000) with ``TEST FAILED``.

2. Tests
========

A test is selected with ``+test=NAME`` and runs in both builds unless
stated. Every test keeps ``i_ready`` low on 10% of cycles. The stream-mode
tests are listed first.

.. table:: Top-level tests

   ========== ====================================================================
   Test       Stimulus and coverage
   ========== ====================================================================
   lines      one pulse on one line at a time, for every line of every sector,
              no skew and no jitter: a lone reference edge gives a record with a
              parity error, a lone data line a lost word
   fine_time  reference edges at fine times 0, 1, 15, 16, 95, 96, 160 to 191,
              and pairs with one edge in bin 191 and the next in bin 0 of the
              following crossing (other sectors) or 40 bins later (small build),
              checking header BCIDs and crossing membership
   straddle   reference skew 0, data line skews 1.5 to 3 ns with offsets loaded,
              reference edges at fine times 150 to 191, so data lines are
              sampled in the next crossing
   bc_reset   rated random traffic with an ``i_bc_rst`` pulse, a BC_RST write,
              a pulse and a write in the same cycle, and pulses in the last and
              first cycle of a crossing
   random     rated random traffic, 3 ns skews, 60 ps jitter, offsets from the
              skews, 20,000 words (large) or 6,000 words (small)
   reset      reset in mid-traffic; in the first cycle after it a trigger, an
              ``i_bc_rst`` pulse, reference edges in every sector, and a MODE
              write whose setup phase lies in the last reset cycle; offsets
              reloaded under traffic; then a reset in the cycle after the first
              beat (small) or the word (large) of a record is accepted
   stall      ``i_ready`` held low for 20 us (large) or 6 us (small) at rated
              traffic, past the index limit, with the scoreboard accepting a
              missing record only if it is counted as overflow
   mode       MODE off, stream, off, stream under rated traffic
   ========== ====================================================================

The tests below cover the corner cases of the requirements, triggered mode
and ring overflow. Rated traffic means Poisson words at 80 M words/s per
sector, and dense traffic means words every 5 ns on every sector.

.. table:: Corner-case and triggered-mode tests

   ================== ============================================================
   Test               Stimulus and checks
   ================== ============================================================
   merge_pairs        word pairs 5 to 30 bins apart with fused reference pulses
                      (4 ns), then with separate ones (1 ns), and groups 0x007
                      and 0x019 with pattern 0x01 8 bins apart; every record
                      must be merged in the model and match exactly
   stuck_lines        reference line of sector 0 high for 10 us under traffic,
                      the lost-word count must step once per word sent; then
                      a data line of another sector high for 10 us, the
                      stuck-line count must step once
   ring_full          stream mode, dense traffic, ``i_ready`` low for 120
                      crossings (small) or 480 (large); lossy, every crossing
                      that lost records to the full ring needs OVERFLOW on its
                      header, and at least one such header must be seen
   trig_latency       LATENCY 1 to 4 with WINDOW 1 to 4, triggers in the last
                      and first cycle of a crossing, reference edges at fine
                      times 160 to 191 in window crossings
   trig_overlap       LATENCY 40, WINDOW 4, windows overlapping by one to three
                      crossings and two triggers in one crossing
   trig_queue_full    LATENCY 1, WINDOW 4, twenty triggers in consecutive cycles
                      whose windows are still open, twice; the late-trigger
                      count must step by 4 each time
   trig_burst         LATENCY 128, WINDOW 4, bursts of 16 triggers in
                      consecutive cycles; no timeout header may appear
   trig_bc_reset      LATENCY 30, WINDOW 3, triggers at 4 MHz, ``i_bc_rst``
                      pulses and a BC_RST write, a trigger in the cycle of a
                      pulse, pulses in the last and first cycle of a crossing
   trig_mode          LATENCY 8, WINDOW 2, triggers at 4 MHz throughout, MODE
                      off, stream, triggered, off, triggered, stream, off,
                      stream; the writes into triggered and into off fall in an
                      output stall of 500 cycles, so a stream backlog spans
                      *c0*
   trig_stall_timeout LATENCY 20, WINDOW 3, four triggers queued during an
                      output stall 100 crossings (small) or 150 crossings
                      (large) past the index depth; the last must end with a
                      timeout header. Lossy, with triggers every three
                      crossings whose windows cover the last 60 crossings of
                      the stall and the first three after it. The stalled
                      readout keeps its records, so the small ring fills, and
                      every window crossing that lost records needs OVERFLOW,
                      at least one such header must be seen (small), and the
                      overflow count must lie within the bounds of section 1.4
   trig_evict_readout LATENCY 20, WINDOW 4, dense window crossings, the output
                      stalled past the index depth right after the trigger's
                      first header; the readout must end with a timeout header
   trig_lone_timeout  LATENCY 20, WINDOW 2, rated traffic, a trigger whose
                      window starts before triggered mode, three readouts,
                      then LATENCY 40 and a trigger whose window was freed
                      under LATENCY 20. No trigger follows either one, and
                      each type 3 header must be predicted by the model and
                      leave within 64 cycles of its trigger (the trigger
                      tolerance of section 1.4)
   trig_long_gap      LATENCY 20, WINDOW 3, sparse traffic (1 M words/s per
                      sector) with rated traffic around two triggers in
                      crossings 29,990 and 65,990, so 36,000 crossings pass
                      between them and the 16-bit sequence number wraps; then
                      Poisson triggers, all read out exactly
   trig_overflow      LATENCY 512 (large) or 128 (small), WINDOW 2, dense
                      traffic, four triggers after the ring has filled; lossy,
                      OVERFLOW on every window crossing that lost records
   late_trigger       dense traffic with LATENCY 480 (large) or 110 (small),
                      WINDOW 3, so the ring overflows; a trigger, then LATENCY
                      512 or 128 with WINDOW 4 and a trigger whose window is
                      freed, which must end with a timeout header, then a
                      trigger under the new values
   trig_mode_backlog  LATENCY 2, WINDOW 3, rated traffic, no skew, ``i_ready``
                      low for 40 crossings from crossing 13, twelve triggers
                      7 cycles apart from its third cycle (windows in
                      crossings 11 to 19), and MODE stream written in crossing
                      25, so *c0* = 26 and every window lies before it. No
                      timeout header may appear, each trigger must be read out
                      whole or discarded as in section 1.4, and the stream
                      crossings from 26 on must follow exactly
   trig_off_backlog   the same with MODE off written in crossing 25
   trig_stall_wrap    small build, LATENCY 10, WINDOW 3, rated traffic, no
                      skew, ``i_ready`` low for 33,000 crossings from crossing
                      30, twenty triggers 3 to 9 cycles apart from its third
                      cycle, words stopped 8 crossings into the stall and
                      resumed after it, then four triggers. Every window is
                      evicted during the stall. The first trigger may send
                      the crossings whose headers are among the first five
                      words after ``i_ready`` falls, whole, and ends with one
                      type 3 header unless all three were. Every later
                      trigger of the stall must send one type 3 header and
                      no records, or from the 17th on be lost on a full
                      queue as in section 1.4; the later triggers are read
                      out exactly
   stall_wrap         small build, stream mode, rated traffic, no skew,
                      ``i_ready`` low for 33,000 crossings from crossing 30,
                      words in the first 40 crossings of the stall and after
                      it; lossy, the evicted crossings must be counted and
                      flagged, a header with DROP must be seen, and the output
                      must end with every crossing of the resumed words as
                      predicted
   ================== ============================================================

The regression runs every test with seed 1 and ``random`` with seeds 1, 2 and
3, in both builds and in both simulators, from a random initial state in the
simulator of record. ``trig_long_gap`` runs 792,000 cycles. It takes
about 20 s (small) and 70 s (large) in the simulator of record, and 41 s
(small) and 180 s of CPU time (large) in Verilator, so the large build runs
in the simulator of record only. ``trig_stall_wrap`` and ``stall_wrap`` run
in the small build only, and ``cal_hist_wait`` in the large build only.

3. Targets
==========

The target tests run in the large build only and fail in the small build.
Each prints one line ``TARGET name figure pass|miss``, and a miss fails the
test. A test marked ``xfail=NAME`` in the test list is known to miss the
named targets, and is reported as an expected failure only while those
misses are its only failure. They are listed below.

.. table:: Target tests

   ============= ===================================== ============================
   Test          Stimulus                              Lines printed
   ============= ===================================== ============================
   target_stream stream mode, rated traffic on four    stream_words_lost,
                 sectors, 10^6 words (``+words``),     fine_time_within_one_bin,
                 seeds 1, 2 and 3                      bcid_error_rate
   target_trig   LATENCY 400, WINDOW 3, rated traffic, trig_matched_lost
                 Poisson triggers at 4 MHz, at least
                 2,000 triggers (``+triggers``)
   ============= ===================================== ============================

The stream figure is the words sent less the records received, plus the
overflow counts. The timing figures follow the jitter-free truth of the
matrix model. Each word is paired with the record of the same sector, group,
pattern and flag whose timestamp (crossing start cycle x 16 + fine time) is
nearest its truth bin. Fine time is within one bin when the two differ by at
most one bin. A BCID error is a record whose crossing differs from the
crossing of its truth bin, whatever its fine time. A word without a record
counts against both figures. The triggered figure is the number of timeout
headers plus scoreboard errors, so a lost matched record also shows there.

The results of ``make test`` in the simulator of record are given below, for
seeds 1, 2 and 3 of the stream run and seed 1 of the triggered run.

.. table:: Measured targets

   ======================== ========= ========= ========= =========
   Figure                   Required  Seed 1    Seed 2    Seed 3
   ======================== ========= ========= ========= =========
   stream_words_lost        0         0         0         0
   fine_time_within_one_bin 99.5%     99.510%   99.526%   99.511%
   bcid_error_rate          1e-4      1.86e-3   1.89e-3   1.99e-3
   trig_matched_lost        0         0
   ======================== ========= ========= ========= =========

The stream runs carried 1,000,522, 1,000,282 and 1,000,357 words, and the
triggered run 2,006 triggers. The BCID error rate misses its target on every
seed, so the three stream runs fail. Their BCID errors are records under
another crossing than their truth (1,865, 1,894 and 1,987), and no word was
without a record. The share of words more than one bin off is close to the
limit (0.49% against 0.5%), and one standard error of the share over 10^6
words is about 0.007%, so seeds 1 and 3 meet the fine-time target by less
than two standard errors.

4. Cover Points
===============

Each run prints the cover points below as ``cover:`` lines, and the tests
named against each are the ones meant to reach it.

.. table:: Cover points

   ================ ==================================================== ===========
   Cover point      Counted when                                         Test
   ================ ==================================================== ===========
   record_error     a record with the error bit is accepted              lines
   fine_0           a record with fine time 0 is accepted                fine_time
   fine_191         a record with fine time 191 is accepted              fine_time
   fine_160_190     a record with fine time 160 to 190 is accepted       fine_time
   longest_hold     longest run of cycles with ``o_valid`` held unready  stall
   resets           ``i_rst_n`` asserted                                 reset
   split_word_reset a reset falls between the two beats of a word        reset
   bc_resets        a BC reset reaches the design                        bc_reset
   bc_with_write    ``i_bc_rst`` and a BC_RST write in one cycle         bc_reset
   triggers         a trigger out of reset                               reset
   trigger_headers  a type 2 header is accepted                          trig_latency
   timeout_headers  a type 3 header is accepted                          trig_stall_timeout
   apb_refused      an access answered with ``o_pslverr``                none yet
   apb_wait_cycles  an access cycle without ``o_pready``                 every test
   ================ ==================================================== ===========

5. Injection and Calibration Tests
==================================

These tests drive the injection and calibration engine and the register file
through the ports only. An injection responder answers every rising edge of
``o_inj`` with the words chosen for the test, 20 cycles later, the words of
one sector 5 ns apart. The calibration word (group 0xFFF, pattern 0xFF, flag
1) drives all 24 lines of a sector.

Expected results come from the calibration predictor (``dmp_cal_model``),
which is part of the reference model package. It takes the jittered pulses
of the matrix model, finds the raw leading edges of every line, books the
reference edges of the booking span and fills the 66 counts of every data
line, then runs the offset pass. It predicts CAL_HIST, CAL_STAT, CAL_RANGE,
CAL_EMPTY and CAL_OFS, and hands the loaded offsets to the reference model,
which then predicts the stream. In these tests the offsets come from the
calibration, not from the modelled skews. The predictor does not model the
two places per sector for booked words awaiting their updates, so only
``cal_hist_wait`` books more than two words per sector and pulse, and it
bounds its counts with SKIPS instead.

The tests are listed below. Each runs in both builds except
``cal_hist_wait``, which runs in the large build.

.. table:: Injection, calibration and register tests

   ============= ===============================================================
   Test          Stimulus and checks
   ============= ===============================================================
   cal_daily     INJ_CFG with WIDTH 8 and PERIOD 480, one INJ_CTRL write with
                 START and COUNT 90; the cycle and width of every pulse and
                 INJ_STAT. Then CAL_CTRL START with PULSES 90 and the
                 automatic load: every bin of six lines (parity lines
                 included) in every sector, CAL_OFS, CAL_STAT, CAL_RANGE and
                 CAL_EMPTY. The same with MANUAL set, leaving CAL_OFS alone,
                 then 4,000 (large) or 1,500 (small) rated words streamed
   cal_skew      data lines up to 23 bins either side of the reference, both
                 parity lines at the extremes; no line out of range, and every
                 streamed word rebuilt exactly
   cal_range     lines 36 bins late and 34 bins early, and reference offsets
                 of 20, 32 and 45 with lines whose result passes 0 or 63;
                 CAL_RANGE and saturated offsets, then a stream run in which
                 every word is rebuilt, flagged or counted
   cal_two_words two calibration words 5 ns apart on sectors 0 and 2 (large)
                 or on odd pulses (small); both words skipped, SKIPS, and
                 histograms holding the single words only
   cal_booking   two calibration words per sector and pulse, reference edges
                 63, 64, 65 and 80 bins apart in turn, no jitter; every bin of
                 every line, so a second reference pairing with the first
                 word's edges is checked too
   cal_refused   INJ_CFG WIDTH refusals, CAL_CTRL START with PERIOD 255 and
                 with PULSES 0, a calibration at PERIOD 256, a refused START
                 that keeps the results, START during a calibration or a
                 train, COUNT 0, STOP in a train, START and STOP in one write
   inj_cases     INJ_CFG written during a train (acts on the next), INJ_STAT
                 in mid-train, STOP during a calibration (ignored)
   cal_reset     reset during the pulses of a calibration, a CAL_STAT read
                 whose setup phase lies in the last reset cycle, reset values
                 of the results and histograms, no further pulse; then a
                 calibration in stream mode and a stream run
   cal_regs      reset values, read-back of every field, writes to read-only
                 registers, refused values, unmapped addresses and sectors
                 beyond the build; CAL_HIST reads during a calibration; a
                 CAL_OFS write in the cycle of the calibration load; ERR_CNT
                 clears while the counters step under traffic
   analog_scan   after calibration, 1,024 groups with pattern 0xFF (8,192
                 pixels), 64 groups per sector per pulse at PERIOD 480 and 90
                 pulses each, hits counted from error-free records
   scan_overflow 150 groups per sector per pulse (large) or 190 (small), 90
                 pulses; the records missing must equal the overflow and
                 lost-word counts
   integrity     after calibration, 10^5 rated words (``+words``) with 3 ns
                 skews and 60 ps jitter, which runs in about a minute
   cal_hist_wait INJ_CFG with WIDTH 6 and PERIOD 256, CAL_CTRL START with
                 PULSES 8, three calibration words per sector 10, 22 and 34
                 cycles after each pulse, no skew and no jitter, and a read
                 of CAL_HIST[0][5][31] from 100 cycles after the first pulse.
                 The read must be answered, between the final count less the
                 words sampled in the 450 cycles before its answer and the
                 count of the words sampled before it. Bin 31 must read alike
                 on every data line of a sector, the words missing from the
                 final counts of all sectors must equal SKIPS beyond the
                 prediction, and each read after the calibration must be
                 answered by its eighth access cycle. CAL_STAT without SKIPS,
                 CAL_RANGE, CAL_EMPTY and CAL_OFS as predicted
   ============= ===============================================================

In a stream run a record belongs to a word of its sector whose jitter-free
reference bin lies within two bins of the record's time (crossing from the
header BCID, times 192, plus fine time). An error-free record must rebuild
such a word exactly. A word without an exact copy must have a record with the
error bit within 32 bins, or is missing, and the missing words may not exceed
the overflow and lost-word counts.

A CAL_HIST read during a calibration may return the count before or after an
update in flight. It is accepted between the predicted counts of the words
booked 450 cycles before its setup phase and of those booked before its
access phase completed. The cycle of the calibration load depends on the
length of the offset pass, so cal_regs measures it. Two calibrations of 8
pulses start at the same cycle in a crossing while CAL_STAT is polled back to
back, and a third places a CAL_OFS write on the measured cycle, up to four
times until both fall in one cycle. On a tie the APB value must win, and
otherwise the later of the two.

The target lines of these tests are ``TARGET analog_scan`` and ``TARGET
integrity``. The results of one run (seed 1) are given below, the same in
both builds and both simulators.

.. table:: Measured calibration targets

   ============ ============================== ========= ========
   Figure       Counted as                     Required  Measured
   ============ ============================== ========= ========
   analog_scan  pixels within 5% of 90 hits    99.9%     100.000%
   integrity    words rebuilt exactly          99.99%    100.000%
   ============ ============================== ========= ========

6. Gate-level Run
=================

``make gatelevel`` runs top-level tests on the synthesized netlist of the
large build in the simulator of record. The netlist written by ``make synth``
is reused while it is newer than the RTL, the SDC and the synthesis script,
and is otherwise synthesized again first. The target is not part of CI. The
tools' commands are described in the tools folder.

The testbench of section 1 is used unchanged. A shell in ``dv/gl`` takes the
place of ``dmp_eoc``, so that the testbench's BUILD parameter still binds,
and holds the netlist, whose top is renamed ``dmp_eoc_netlist`` in the build
folder. The standard cells run on the RVT cell models of the ASAP7 platform
with their specify blocks off, so the run is zero-delay and checks function
only. The SRAM macros run on their own models in ``rtl/macros``. The RTL and
the checkers that are bound into the buffer copy unit and the trigger
matcher are left out, because those units are absent from the flat netlist.
The testbench reads the ports only, so nothing else is excluded.

6.1 Unknown values
------------------

No random start state is given, so every register and SRAM word starts
unknown. A monitor in the shell samples the ports just before each rising
edge. A cycle is in reset when the edge that ends it samples ``i_rst_n`` low.
The checks are listed below, and each failure is an error.

.. table:: Gate-level checks

   ============================== ================================================
   Cycles                         Check
   ============================== ================================================
   the first cycle of the run     at least one output bit unknown, which shows
                                  that the run started from X
   in reset, from the first       ``o_valid``, ``o_pready``, ``o_pslverr`` and
                                  ``o_inj`` are 0 (interface datasheet, sections
                                  2 and 11)
   from the first after reset     ``o_valid``, ``o_ctrl``, ``o_first``,
                                  ``o_inj``, ``o_pready`` and ``o_pslverr`` are
                                  0 or 1, never X or Z
   after reset, ``o_valid`` high  ``o_data`` has no X or Z bit
   after reset, APB read answered ``o_prdata`` has no X or Z bit
   ============================== ================================================

The datasheet states no reset value for ``o_ctrl`` and ``o_first``, so
unknown values of these in reset are counted but not failed.

6.2 Tests
---------

The tests are taken from the top-level test list with their default lengths
and are listed below. A run passes only with an exit status of 0, a ``TEST
PASSED`` line, no error line, no scoreboard error, at least the listed number
of records compared by the scoreboard, records from each of the four
sectors, and a clean summary of every check of section 6.1. A crash, a
missing netlist, a missing summary line or a run past 1,200 s fails.

.. table:: Gate-level tests

   ================ ===================================== ============
   Test             Stimulus and length                   Records, min
   ================ ===================================== ============
   gl_target_stream stream, rated traffic on four         1,000,000
                    sectors, 10^6 words
   gl_target_trig   triggered, LATENCY 400, WINDOW 3,     40,000
                    2,000 triggers at 4 MHz
   gl_random_s1     stream, random traffic, 20,000 words  20,000
   gl_random_s2     the same with seed 2                  20,000
   gl_trig_latency  triggered, LATENCY and WINDOW 1 to 4  1,000
   gl_trig_burst    triggered, 16 triggers in a row,      1,000
                    three times
   gl_reset         stream, two resets under traffic      1,000
   ================ ===================================== ============

6.3 Results
-----------

The results below are from one run of ``make gatelevel SIGNOFF_BLOCKS=eoc
JOBS=2`` on the RTL of this release, with the netlist of ``make synth``
(212,240 cells, 43,538 registers and ten SRAM macros). Times are wall-clock
seconds with two runs at once, and every scoreboard compared in exact mode.

.. table:: Gate-level results

   ================ ====== ========= ======= ============ ====================
   Test             Time   Records   Headers Cycles after Records by sector
                                             reset
   ================ ====== ========= ======= ============ ====================
   gl_target_stream 392    1,000,522 124,893 1,501,851    250,484 / 250,287 /
                                                          250,162 / 249,589
   gl_target_trig   67     48,532    6,018   249,159      12,168 / 12,168 /
                                                          11,945 / 12,251
   gl_random_s1     12     20,001    2,509   32,942       4,930 / 5,055 /
                                                          4,983 / 5,033
   gl_random_s2     11     20,036    2,500   32,868       4,947 / 5,011 /
                                                          5,022 / 5,056
   gl_trig_latency  4      1,170     120     7,831        287 / 301 / 299 / 283
   gl_trig_burst    5      1,316     192     7,666        352 / 354 / 354 / 256
   gl_reset         5      3,417     428     8,663        861 / 817 / 863 / 876
   ================ ====== ========= ======= ============ ====================

Six tests passed. gl_target_stream is marked ``xfail=bcid_error_rate`` in
its list and ended as XFAIL. Its scoreboard found no error and its other
target lines passed (0 words lost, 99.510% within one bin), so its only
failure was the BCID error rate of 1.86e-3 against 1e-4. The target lines
matched the RTL run of section 3. No control output was unknown after reset.
``o_valid``, ``o_pready``, ``o_pslverr`` and ``o_inj`` were 0 in every reset
cycle (17 a run, 53 in gl_reset, whose three resets include two under
traffic). ``o_ctrl`` was unknown in the first reset cycle only, and no output
word or APB read carried an unknown bit. The target took 393 s.

The gate-level tests of the cluster finder and the concentrator (sections
7.6 and 8.7) were run by ``make gatelevel JOBS=2`` on the RTL with the shared
APB access module of the register files, and neither block has changed
since.

Two faults planted in copies of an earlier netlist of the large build were
run once each. An output inverter of ``o_data`` replaced by a buffer failed
gl_random_s1 in the scoreboard, and ``o_pslverr`` driven from a register
without reset failed the unknown-value checks in every cycle in and after
reset.

The small build and timed (SDF) simulation are not run at gate level. The
cluster finder's gate-level run is described in section 7.6.

7. Cluster Finder
=================

7.1 Testbench
-------------

The cluster finder's top-level testbench (``tb_cluster_finder`` in
``dv/cf``) instantiates ``dmp_cluster_finder`` alone. Like the EOC's, it is
written in plain classes, runs in both simulators, and draws every random
value from its own generator seeded by ``+seed``. Expected values come from
its transaction-level reference model, written from the cluster finder
datasheet. The components are listed below.

.. table:: Cluster finder testbench components

   ================ ============================================================
   Component        Function
   ================ ============================================================
   traffic model    particles at uniform positions with 1 to 4 pixels (25, 35,
                    20 and 20%) in compact shapes, returned as pixels and as the
                    groups they touch (``dmp_cf_traffic.svh``)
   stream source    EOC-format words: crossing, trigger and timeout headers
                    with DROP, TRIG_LOST and OVERFLOW, idle words inside and
                    between segments, records of each crossing sector by
                    sector, particle records serialized at least 5 ns apart
                    so that some fall into the next crossing, random records,
                    and records with ERROR or FLAG
   reference model  predicts every non-idle output word, with its kind, and
                    every counter, from the input words as they transfer and
                    the CTRL value in force in each transfer cycle
   scoreboard       compares every output word exactly, and checks the
                    lossless rule on its own between headers: the hit pixels
                    out equal those in, raw records leave unchanged, and
                    headers leave in input order
   sink             random backpressure and stalls, ``o_data`` and ``o_kind``
                    held while not ready, ``o_valid`` from the second cycle
                    after reset
   APB model        reads and writes with an exact setup cycle, so that a CTRL
                    write can be answered in a chosen cycle
   ================ ============================================================

Counters are read under traffic and checked against the model's count after
the first cycle of the access phase. PIECES and LOADS_CUT and the exact
STATUS are checked when the block is quiet. At the end of every test the
block is drained, STATUS must read 0, and every counter is compared.

7.2 Tests
---------

The tests are listed below. Each runs in the simulator of record and in
Verilator, except the rated target, which runs in the simulator of record
only.

.. table:: Cluster finder tests

   ===================== ==========================================================
   Test                  Stimulus
   ===================== ==========================================================
   cf_table_s1, _s2      unit test of the table and walk: random loads of 1 to 32
                         records, dense groups, repeats, raw records, ENABLE 0,
                         TIME_WIN 0 to 191, all three banks busy, resets in
                         mid-load, and the handover latency bound
   cf_encode_s1, _s2     unit test of the encoder: pieces of 1 to 9 records,
                         frames at every matrix edge, back-to-back single
                         records with 0x09 and 0x81, one piece a cycle
   cf_random_s1 to _s3   rated and unpaced streams with every header type, raw
                         records, output stalls, CTRL writes and counter clears
   cf_idle_inside        idle words inside segments
   cf_loads              loads of 31, 32, 33 and 100 records
   cf_headers            back-to-back headers and bursts against a stalled
                         output, with the header queue full
   cf_repeats            repeated groups in one load
   cf_boundaries         clusters across the sector boundaries (*D* 63 and 64,
                         127 and 128, 191 and 192) and at every matrix edge
   cf_long               clusters longer than a frame, cut into pieces
   cf_fallback           back-to-back single records with 0x09 and 0x81, and
                         pieces that fall back
   cf_ctrl               ENABLE and TIME_WIN writes answered in the cycle of a
                         load's first record, in the cycle before and after, and
                         in mid-load, under backpressure
   cf_registers          reset values, refused TIME_WIN, unmapped addresses
   cf_reset              resets in mid-traffic and with a full header queue, then
                         an APB access and an input word in the first cycle after
   cf_counter_reads      counter reads under traffic against their sample cycle
   cf_rated_ctrl         the rated stream, 10^5 records, output ready low on 10%
                         of cycles and stalls of 20 to 300 cycles, with CTRL
                         written after each quarter (TIME_WIN 64, ENABLE 0, reset
                         value), also run at gate level (section 7.6)
   cf_target_rated       10^6 records of the traffic model at TIME_WIN 191
   cf_target_drain       back-to-back crossings of Poisson size (mean 8), one
                         header each, no idles, output ready low on 10% of cycles
   cf_chained_short      chained testbench, 20,000 records, 1% with FLAG
   cf_target_chained     chained testbench, 10^6 records
   ===================== ==========================================================

7.3 Chained testbench
---------------------

The chained testbench (``tb_chain`` in ``dv/chain``) connects the EOC large
build to the cluster finder. It reuses the EOC's matrix, sampler, APB model,
reference model and scoreboard unchanged, and drives the matrix with the
traffic model at 80 M records/s per sector. The EOC's sink takes the cluster
finder's ``o_ready``, and the backpressure of 10% is applied at the cluster
finder's output. The EOC's own scoreboard checks that it drops nothing. For
every crossing, the hit pixels leaving the cluster finder must equal those of
the records the EOC sent, raw records must leave unchanged, and headers must
leave in the EOC's order. Because the output carries no load boundaries, the
comparison is made crossing by crossing.

7.4 Targets
-----------

The target tests print ``TARGET name: figure (limit) MET`` or ``MISSED``, and
a miss fails the test. The results in the simulator of record, seed 1, are
listed below.

.. table:: Cluster finder targets

   ============ ======================= ============================================
   Target       Test                    Result
   ============ ======================= ============================================
   Lossless     every test, and         0 errors over 1,000,003 records
                cf_target_rated
   Compression  cf_target_rated         0.7803 data words per record (limit 0.85)
   Drain rate   cf_target_drain         471.0 M words/s, 0.981 words per cycle
                                        (limit 360 M words/s)
   Chained      cf_target_chained       1,000,043 records, 0 lost by the EOC,
                                        0 pixel mismatches, 0.7915 data words per
                                        record
   ============ ======================= ============================================

7.5 Cover Points
----------------

The cluster finder's runs print the cover points below as ``cover:`` lines,
and the coverage run checks them with those of section 4. The bank and
header queue points are counted by a checker bound into the RTL top level
(``dv/cf/dmp_cf_cover.sv``), the others by the environment.

.. table:: Cluster finder cover points

   ====================== ===================================================== ==========
   Cover point            Counted when                                          Test
   ====================== ===================================================== ==========
   cf_bank_full           a bank is written with the 32nd record of a load      cf_loads
   cf_banks_all_busy      a cycle with all three banks filling, waiting or      cf_loads
                          draining
   cf_header_queue_full   a cycle with 16 headers in the header queue           cf_headers
   cf_fallback_piece      a piece falls back to its records                     cf_fallback
   cf_repeated_group      an entry repeats the group of an earlier entry        cf_repeats
   cf_frame_overflow      a cluster reaches past the frame of its first piece   cf_long
                          and leaves in two or more pieces
   cf_open_at_ctrl_answer a load's first record transfers in the cycle in       cf_ctrl
                          which a CTRL write is answered
   cf_reset_in_load       a reset starts while a load is open at the input      cf_reset
   ====================== ===================================================== ==========

7.6 Gate-level Run
------------------

``make gatelevel`` also runs the cluster finder's testbench on the netlist
of the ``cf`` run of ``make synth``, and ``SIGNOFF_BLOCKS=cf`` runs it
alone. A shell in ``dv/gl`` takes the place of ``dmp_cluster_finder`` and
holds the netlist, whose top is renamed ``dmp_cluster_finder_netlist``,
with a monitor of its own. The cells run as in section 6, without delays,
and every register starts unknown. The checkers bound into RTL units are
left out, because those units are absent from the flat netlist. The
testbench keeps all of its own checks, among them ``o_valid`` low in the
first cycle after reset.

The monitor applies the checks of section 6.1 to the cluster finder's ports,
as listed below.

.. table:: Cluster finder gate-level checks

   ============================== ================================================
   Cycles                         Check
   ============================== ================================================
   the first cycle of the run     at least one output bit unknown
   in reset, from the first       ``o_valid``, ``o_ready``, ``o_pready`` and
                                  ``o_pslverr`` are 0 (cluster finder datasheet,
                                  sections 2 and 9)
   from the first after reset     ``o_valid``, ``o_kind``, ``o_ready``,
                                  ``o_pready`` and ``o_pslverr`` are 0 or 1
   after reset, ``o_valid`` high  ``o_data`` has no X or Z bit
   after reset, APB read answered ``o_prdata`` has no X or Z bit
   ============================== ================================================

The datasheet states no reset value for ``o_kind``, so unknown values of it
in reset are counted but not failed. The test is listed below. A run passes
only with the conditions of section 6.2, the listed number of records
checked by the scoreboard, and both control and cluster words sent.

.. table:: Cluster finder gate-level test

   ================ ===================================== ============
   Test             Stimulus and length                   Records, min
   ================ ===================================== ============
   gl_cf_rated_ctrl the rated stream with CTRL changes,   100,000
                    as cf_rated_ctrl in section 7.2,
                    10^5 records
   ================ ===================================== ============

One run of ``make gatelevel SIGNOFF_BLOCKS=cf`` on a netlist of 41,580
cells and 9,508 registers passed in 30 s. The scoreboard checked 100,000
records with no error, and the output carried 24,993 records, 12,417
headers and 58,444 cluster words in 149,439 cycles after reset. No control
output was unknown after reset, ``o_valid``, ``o_ready``, ``o_pready`` and
``o_pslverr`` were 0 in all nine reset cycles, and ``o_kind`` was unknown in
the first reset cycle only.

Three faults planted in copies of that netlist were run once each.
``o_ready`` without its reset gate failed the reset-value check in every
reset cycle. An output inverter of ``o_data[5]`` replaced by a buffer failed
in the scoreboard. The register of ``o_kind[0]`` fed from its own output
failed the unknown-value check on every edge after reset.

The run covers one seed and the reset at the start of the test. A reset
under traffic (cf_reset) is not run at gate level.

8. Module Data Concentrator
===========================

8.1 Testbench
-------------

The concentrator's top-level testbench (``tb_concentrator`` in ``dv/mc``)
instantiates ``dmp_concentrator`` with eight chips. Like the others it is
written in plain classes, runs in both simulators and draws every random
value from its own generator seeded by ``+seed``. Expected values come from
one transaction-level reference model, written from the concentrator
datasheet, which sees only the ports: the chip words, triggers and register
accesses of each cycle, and the frames on the uplink. The components are
listed below.

.. table:: Concentrator testbench components

   ================ ============================================================
   Component        Function
   ================ ============================================================
   chip source      one per link, an EOC in triggered mode: a readout starts
                    24 to 120 cycles after its trigger and after the readout
                    before it, one word every 12 cycles (40 M words/s) and
                    idle words when nothing is ready; three crossings of
                    Poisson records (mean 7, so 24 M words/s at 1 MHz
                    triggers), lone type-3 headers and type-3 headers ending a
                    partial readout, FORMAT and shifted-BCID readouts, stream
                    headers with records, triggers lost at the chip, late
                    readouts, decode errors, loss of lock, and a rate-error
                    injector that adds a word inside the four-cycle spacing
   trigger source   Poisson triggers at 1 MHz with counting IDs, duplicates
                    of a queued ID, and triggers in chosen cycles
   APB model        reads and writes with an exact setup cycle, and STATUS
                    read whenever the bus is free in most tests
   uplink monitor   reads new data frames on ``o_data`` in SEQ order
   DAQ end          the serializer sink, channel and DAQ receiver of the
                    uplink tests, which deliver the payload of good in-order
                    frames; ``+daq=plain`` swaps in an ideal link
   reference model  receivers, chip buffers, descriptor queues, trigger queue,
                    merge and counters, predicting every event, block, flag
                    and counter
   scoreboard       parses the delivered payload into events by their counts
                    and compares each one, in trigger order and exactly once,
                    with the model
   ================ ============================================================

8.2 Reference model
-------------------

The datasheet fixes the latencies of the receivers and the merge, but not
when an event is built, so the start of the next event, its CHIP_EN sample
and the cycles in which descriptors leave their queues and words leave the
chip buffers are open at the ports. The model bounds each of them. An event
is built no earlier than three cycles after its last decision and no later
than the first offer of the frame that holds its last payload word, and a
STATUS read fixes the number of events built by the first cycle of its
access phase. The model takes a descriptor to leave its queue in the cycle
in which the merge decides on it, and the words of a fragment taken as a
block to be freed as they are read, between the offer of the event header
and the build.

An outcome that is the same over the open cycles is predicted exactly. One
that is not (a fragment closing near a deadline, a first header meeting a
queue of 15 entries while an event is being built, a drop entry written
while its trigger may be leaving the queue) is undecided. The model then
keeps the chip's state once for each outcome, and drops a state when later
bounds refute it, when a counter read disagrees with it, or when the
scoreboard finds that the design delivered another outcome. Undecided cases
are counted in every run's summary, and more than 32 states for one chip
fail the test.

A word that may or may not find room in a chip buffer, because the merge's
reads of the event being built are open, marks its fragment as maybe
dropped, and the model goes on storing it. The fragment's FRAGMENTS and
TRUNCATED steps are kept apart until a TRUNCATED read settles them, which it
does when nothing else is open in the count and the value says that all or
none of the pending fragments were dropped. The tests that read STATUS
whenever the bus is free read each chip's TRUNCATED count in turn for this.
A fragment that the merge reaches unsettled is taken as stored in one state
and as dropped in another, and the delivered block keeps one. A drop is
thus accepted only where the buffer could have been full by the datasheet's
rules.

The tests keep clear of the open cycles where the outcome would change
what follows for every chip. A trigger whose acceptance is open waits, or
is sent in the second access cycle of a STATUS read, whose TRIG_LEVEL then
decides it. CHIP_EN is written only while no event can start, except in the
cases that set the start cycle exactly. A test that meets an open trigger
or CHIP_EN sample fails.

Counters are read under traffic in every cycle and checked against the
events that each holds by the second cycle of the access phase, with the
cycle the datasheet gives for each counter group. Chip counters and
TRIG_LOST are then exact. A chip counter read or clear is checked once the
model has applied every merge decision that can fall before it. Link
counters are exact for return words, and bounded for frames, replays and
timeouts, whose first read of a frame the datasheet leaves open. A link
counter read is checked once every frame that may have been read by its
cycle has been offered. STATUS.LINK_FAIL, LINK_UP and UNACKED are checked
only away from link steps. At the end of every test the block is drained,
every counter must equal the model's count exactly, STATUS.TRIG_LEVEL must
read 0, and every accepted trigger must have its event.

8.3 Tests
---------

The tests are listed below. Each runs in the simulator of record and in
Verilator, except the long lossless target, which runs in the simulator of
record only. The uplink tests of the same testbench (``mc_link_top_*`` and
``mc_retry_*``) are described with the link.

.. table:: Concentrator intake and event tests

   ===================== ==========================================================
   Test                  Stimulus
   ===================== ==========================================================
   mc_registers          reset values, refused values of every field, unmapped and
                         misaligned addresses, values at the ends of each range,
                         writes to ID and STATUS and counter clears, then a run
   mc_id_cases           every case of the trigger-ID table: one chip holds the
                         merge while the others queue a fragment of a later
                         trigger, stale fragments, and fragments up to a full
                         descriptor queue with drop entries behind them; then
                         LINK, LATE, and a drop entry written after its event's
                         LATE decision and found not queued by the next event
   mc_idle_close         IDLE_CLOSE 16, 3 and 1: a run at the limit and a run one
                         short with the chip silent after it, a record after a
                         short run, and a fragment without its last header
   mc_buffer_full        one chip holds the merge while another fills its buffer:
                         a drop in mid-crossing, a fill of exactly 256 words, a
                         drop at a first header and at a later crossing header,
                         and crossings of 300, 254 and 253 records
   mc_trig_full          64 triggers behind a held merge, triggers lost on a
                         queued ID and at the full queue, a trigger while ENABLE
                         is low, then TRIG_LOST on the next accepted trigger
   mc_outage             the uplink held not ready for 150,000 cycles under
                         traffic, so that more than 128 triggers are lost here,
                         then every later event
   mc_type3              a readout cut short by a type-3 header, a lone type-3
                         block first with type-2 blocks behind it, a partial
                         readout first as the BCID reference, a shifted chip, and
                         type-3 headers of another ID and with no fragment open
   mc_chip_en            CHIP_EN changed under traffic, written in the cycle an
                         event starts and in the cycle before, and a chip left
                         out of an event with a stale fragment in its queue
   mc_window             WINDOW changed under traffic after the chips' own, and
                         written in the cycle a fragment opens and in the cycle
                         before
   mc_reset              reset in mid-event under traffic, then an APB access, a
                         trigger, a chip word and a return word in the first
                         cycle after reset, and an access set up in the last
                         reset cycle
   mc_errors             decode and rate errors, stream headers, loss of lock and
                         FORMAT readouts at high rates
   mc_lock_open          the lock falls while an event waits on the chip, with a
                         fragment open after its header, after a record and in
                         the second crossing of a window of 3; the fragment,
                         flagged LINK, must be the chip's block
   mc_lock_idle          the lock falls while an event waits on the chip with no
                         fragment open, from reset and after a close; the block
                         is an empty LINK block
   mc_lock_close         the idle word that closes a fragment one cycle before
                         the fall and in the cycle of the fall, and a lone type-3
                         header one cycle before it
   mc_random_s1 to _s3   rated traffic with every error kind, late chips, triggers
                         lost here and at the chips, counter and STATUS reads and
                         counter clears
   mc_lossless_short     the lossless target's stimulus over 20,000 records
   ===================== ==========================================================

8.4 Targets
-----------

The target tests print ``TARGET name: figure (limit) MET`` or ``MISSED``, and
a miss fails the test. The results of seed 1 are listed below, from
``make test ONLY='^mc_(target_|retry_target)'`` in the simulator of record,
with the reset values of EVENT_TIMEOUT (9,600 cycles) and REPLAY_TIMEOUT
(2,000 cycles). The lossless and chained tests read the trigger queue's
level in STATUS.TRIG_LEVEL whenever the bus is free and fail if it reaches
64.

.. table:: Concentrator targets

   =================== ==================== =====================================
   Target              Test                 Result
   =================== ==================== =====================================
   Trigger-ID checking mc_target_trigger_id 0 errors over 864 events and 6,912
                                            blocks, with every error kind of
                                            mc_random; 20,899 counter reads,
                                            20,898 of them exact
   Lossless            mc_target_lossless   0 errors over 5,986 events and
                                            1,005,036 records, no chip buffer
                                            overflow; 50 of 43,511 frames
                                            corrupted, 9 of 5,891 return words
                                            lost, round trip 1,000 cycles,
                                            uplink ready on two thirds of
                                            cycles; trigger queue at most 11
                                            of 64
   Retry under errors  mc_retry_target      0 errors over 6,000 events and
                                            1,008,126 records, each delivered
                                            once and in order; 479 of 50,668
                                            frames corrupted, 62 of 5,938
                                            return words lost; 36 fragments
                                            dropped whole at full chip buffers,
                                            each flagged TRUNCATED and counted,
                                            and followed by the model, which
                                            settled 87 undecided fragments from
                                            counter reads
   =================== ==================== =====================================

8.5 Cover Points
----------------

The concentrator's runs print the cover points below as ``cover:`` lines,
counted by the environment, the model and the link testbench, and the
coverage run checks that each is hit.

.. table:: Concentrator cover points

   ======================== ======================================================= =============================
   Cover point              Counted when                                            Test
   ======================== ======================================================= =============================
   mc_id_stale              a stale fragment is discarded                           mc_id_cases
   mc_id_drop_discard       a drop entry not queued is discarded                    mc_id_cases
   mc_id_match              a fragment becomes a block                              every test
   mc_id_missing            a block is flagged MISSING                              mc_id_cases
   mc_id_drop_leaves        a drop entry of the event's trigger gives TRUNCATED     mc_id_cases
   mc_id_drop_stays         a drop entry of a later trigger gives TRUNCATED         mc_id_cases
   mc_id_link               a block is flagged LINK for a chip that is down         mc_id_cases
   mc_id_late               a block is flagged LATE                                 mc_id_cases
   mc_id_wait               the merge waits for a chip before deciding              mc_id_cases
   mc_flag_stale            a delivered block carries STALE                         mc_id_cases
   mc_flag_missing          a delivered block carries MISSING                       mc_id_cases
   mc_flag_late             a delivered block carries LATE                          mc_id_cases
   mc_flag_link             a delivered block carries LINK                          mc_id_cases
   mc_flag_truncated        a delivered block carries TRUNCATED                     mc_buffer_full
   mc_flag_bcid             a delivered block carries BCID                          mc_type3
   mc_flag_format           a delivered block carries FORMAT                        mc_errors
   mc_flag_corrupt          a delivered block carries CORRUPT                       mc_errors
   mc_flag_chip_timeout     a delivered block carries CHIP_TIMEOUT                  mc_type3
   mc_trig_lost             a delivered event carries TRIG_LOST                     mc_trig_full
   mc_buffer_full           a fragment is dropped at a full chip buffer             mc_buffer_full
   mc_desc_queue_full       a fragment is dropped at a full descriptor queue        mc_id_cases
   mc_trig_queue_full       a trigger is lost at a full trigger queue               mc_trig_full
   mc_trig_duplicate        a trigger is lost on a queued ID                        mc_trig_full
   mc_chip_flush            a chip left out of an event loses queued entries        mc_chip_en
   mc_drop_entry_renamed    a drop entry takes the ID of a later dropped fragment   mc_id_cases
   mc_timeout_ends_fragment a type-3 header ends the open fragment of its ID        mc_type3
   mc_idle_close            a fragment closes after IDLE_CLOSE idle words           mc_idle_close
   mc_lock_close            a loss of lock closes an open fragment                  mc_lock_open
   mc_lock_wait             the lock falls while an event waits on the chip         mc_lock_open
   mc_lock_block            a fragment closed by a loss of lock is delivered as its mc_lock_open
                            chip's block
   mc_maybe_drop            a fragment may have met a full buffer, settled later    mc_reset
   mc_link_nak_in_replay    a NAK is accepted during a replay                       mc_link_top_nak_in_replay
   mc_link_ack_in_replay    an ACK releases frames during a replay                  mc_link_top_ack_in_replay
   mc_link_timeout_rewind   sending rewinds after REPLAY_TIMEOUT                    mc_link_top_lost_acks
   mc_link_restart_repeat   a RESTART frame is sent again                           mc_link_top_lost_restart
   mc_link_window_full      LINK_WINDOW frames are unacknowledged                   mc_link_top_window
   mc_link_link_fail        REPLAY_LIMIT rewinds in a row set LINK_FAIL             mc_link_top_replay_limit
   mc_link_return_ignored   a good return word is ignored and counted               mc_link_top_returns
   mc_link_return_bad       a return word has a bad CRC or ``i_ret_error``          mc_link_top_returns
   mc_link_cut_frame        a reset cuts a frame on the uplink                      mc_link_top_reset_midframe
   mc_link_quiet_return     a return word arrives in the quiet time                 mc_link_top_reset_inflight
   mc_link_restart_ack_up   a RESTART acknowledgement arrives once the link is up   mc_link_top_stale_restart_ack
   mc_link_seq_wrap         a new data frame takes SEQ 0 after 255                  mc_link_top_basic
   ======================== ======================================================= =============================

8.6 Chained Test
----------------

The chained testbench (``tb_mc_chain`` in ``dv/mc_chain``) connects two EOC
large builds to chips 0 and 1 of the concentrator, built with eight chips.
Chips 2 to 7 are driven by the chip sources of section 8.1. The EOC's matrix,
sampler, APB model, reference model and scoreboard, and the concentrator's
trigger source, chip sources, DAQ end, reference model and scoreboard, are
used unchanged.

Each EOC output reaches its chip port through a model of a 1.28 Gb/s link, a
serializer and deserializer pair. It takes one word every 12 cycles, idle
words included, holds the EOC's ``i_ready`` low in the other cycles, and
presents the word at the chip port 64 cycles later with ``i_chip_locked``
high and ``i_chip_error`` low. The two links take their words five cycles
apart.

Both EOCs run in triggered mode with LATENCY 400 and WINDOW 3. Their BC_RST
writes are set up in the same cycle on idle buses, so both are answered in
one cycle and the chips count the same crossings. The matrices are hit at
70 M words/s a sector, or 7 records a crossing, which loads each link with
about 24 M words/s. Triggers are Poisson at 1 MHz with counting IDs, and each
one reaches both EOCs, the concentrator and the chip sources in the same
cycle. The chip sources send Poisson records with a mean of 7 a crossing and
take the BCID that the EOCs count. The DAQ end is the default one, ready on
two thirds of cycles, with a round trip of 1,000 cycles and no errors.

The checks are listed below. Before the run, the idle-run count is checked
against a hand-worked stream.

.. table:: Chained test checks

   ============== ===============================================================
   Check          Rule
   ============== ===============================================================
   EOC output     each EOC's output against its own reference model
   chip ports     every word at chip ports 0 and 1 is the EOC's, in order
   events         every delivered event against the concentrator's reference
                  model, which observes the chip ports, and one event for each
                  trigger
   EOC format     chips 0 and 1 count no FORMAT, DECODE, RATE, RESYNC or
                  PROTOCOL, and FRAGMENTS equals the readouts and lone type-3
                  headers that the EOC sent
   BCID           no block is flagged BCID
   idle runs      idle words inside a readout, from a trigger's first type-2
                  header to its last record or header, are counted at each chip
                  port, and a run of IDLE_CLOSE (16) fails the test
   ============== ===============================================================

The tests are listed below. The short one runs in both simulators. The long
one runs in the simulator of record only, and hits the matrices only in the
crossings that a trigger reads and one crossing on either side, which bounds
the memory of the EOC's reference model.

.. table:: Chained tests

   ================== ==========================================================
   Test               Stimulus
   ================== ==========================================================
   mc_chained_short   500 triggers, matrix traffic in every crossing
   mc_target_chained  10,000 triggers, matrix traffic in the crossings read
   ================== ==========================================================

The results of seed 1 in the simulator of record are listed below, from
``make test ONLY='^mc_(chained_short|target_chained)$'``. They give the
records checked at the DAQ end, the load of links 0 and 1 in M words/s, the
longest idle run inside a readout in words, and the delay, the longest time
in cycles from a trigger to the last word of its readout at the chip port,
which the default EVENT_TIMEOUT of 9,600 cycles must cover.

.. table:: Chained test results

   ================== ====== ========= ========== ======== =====
   Test               Events Records   Link load  Idle run Delay
   ================== ====== ========= ========== ======== =====
   mc_chained_short   500    83,840    23.5, 23.7 0        2,700
   mc_target_chained  10,000 1,682,756 23.8, 24.0 0        2,925
   ================== ====== ========= ========== ======== =====

The trigger queue's highest level read in STATUS.TRIG_LEVEL was 11 of 64 in
both tests, with the reset value of EVENT_TIMEOUT (9,600 cycles). The EOC
sent no idle word inside any readout, so the IDLE_CLOSE rule holds
with its whole margin of 16 words at this link rate. Both EOCs' scoreboards
found no error, and no block of chips 0 and 1 was STALE, MISSING, LATE or
TRUNCATED. Verilator gives the same figures for mc_chained_short.

8.7 Gate-level Run
------------------

``make gatelevel`` also runs the concentrator's testbench on the netlist of
the ``mc`` run of ``make synth``, and ``SIGNOFF_BLOCKS=mc`` runs it alone. A
shell in ``dv/gl`` takes the place of ``dmp_concentrator`` and holds the
netlist, whose top is renamed ``dmp_concentrator_netlist``, with a monitor of
its own. The cells and the SRAM macros run as in section 6, without delays,
and every register starts unknown. The checkers bound into RTL units are left
out, because those units are absent from the flat netlist.

The monitor applies the checks of section 6.1 to the concentrator's ports,
after every reset of the run, as listed below.

.. table:: Concentrator gate-level checks

   ============================== ================================================
   Cycles                         Check
   ============================== ================================================
   the first cycle of the run     at least one output bit unknown
   in reset, from the first       ``o_valid``, ``o_pready`` and ``o_pslverr`` are 0
   from the first after reset     ``o_valid``, ``o_first``, ``o_last``,
                                  ``o_pready`` and ``o_pslverr`` are 0 or 1
   after reset, ``o_valid`` high  ``o_data`` has no X or Z bit
   after reset, APB read answered ``o_prdata`` has no X or Z bit
   ============================== ================================================

The test is listed below. It is the lossless run of section 8.3 with two
additions: ``+reset_records`` resets the block once, after the given number of
records, in a cycle that has a frame on the uplink and a record on a chip link,
and ``+frame_ppm`` and ``+return_ppm`` raise the channel's error rates so that
a short run meets them. A run passes only with the conditions of section 6.2,
the listed number of records checked with no error, a corrupted frame, a lost
or corrupted return word, and a second reset that cuts an event the DAQ end
has begun to take.

.. table:: Concentrator gate-level test

   ==================== ====================================== ============
   Test                 Stimulus and length                    Records, min
   ==================== ====================================== ============
   gl_mc_lossless_short lossless traffic on eight chips, seed   20,000
                        4, 20,000 records, frames corrupted at
                        5,000 ppm, return words lost at 30,000
                        ppm, one reset after 10,000 records
   ==================== ====================================== ============

One run of ``make gatelevel SIGNOFF_BLOCKS=mc`` on a netlist of 49,671 cells
and 10,132 registers passed in 43 s. The scoreboard checked 157 events and
26,473 records with no error. The channel corrupted 5 of 1,211 frames and lost
4 of 160 return words, and the reset cut one event in mid-delivery. No control
output was unknown after either reset, ``o_valid``, ``o_pready`` and
``o_pslverr`` were 0 in all 29 reset cycles, and ``o_first`` and ``o_last``
were unknown in the first reset cycle only.

The first run, on the RTL before ``o_first`` and ``o_last`` were gated with the
uplink's valid register, found ``o_last`` unknown for 5,443 cycles after reset,
until the first frame was read from the replay buffer. The run covers one seed,
and the seed is chosen so that the reset falls inside a delivered event.

9. Telescope Track Trigger
==========================

9.1 Testbench
-------------

The track trigger's top-level testbench (``tb_track_trigger`` in ``dv/tt``)
instantiates ``dmp_track_trigger`` with six planes. It is written in plain
classes, runs in both simulators and draws every random value from its own
generator seeded by ``+seed``. Expected values come from one
transaction-level reference model, written from the track trigger datasheet
without reference to the RTL, which sees only the ports: the plane words,
``i_bc_rst``, ``i_busy``, the APB accesses and the record port transfers of
each cycle. The components are listed below.

.. table:: Track trigger testbench components

   ================ ============================================================
   Component        Function
   ================ ============================================================
   telescope        straight tracks at uniform positions with a slope spread
                    of up to 2 pixels a plane, scattering of up to one bin,
                    a plane efficiency, a chance per plane that the hit falls
                    in the next crossing, 1 or 2 pixels a hit, noise pixels,
                    and a fixed misalignment per plane that the OFS_COL,
                    OFS_ROW and OFS_BC registers undo
   plane source     one per plane, an EOC in stream mode: a type-1 header for
                    each crossing with hits, OVERFLOW and DROP bits, records in
                    EOC geometry, idle words, and a link latency with jitter
                    that never reorders a plane's words and keeps them at
                    least four cycles apart. Errors: decode errors, loss of
                    lock, type-2 and type-3 headers, words inside the four-cycle
                    spacing, crossings delayed past the late limit and headers
                    out of span
   record sink      random ``i_ready`` and stalls, ``o_data`` held while not
                    ready
   busy source      random busy periods and ``i_busy`` in chosen cycles
   APB model        reads and writes with an exact setup cycle, so that a write
                    can be answered in a chosen cycle, and STATUS and counter
                    reads whenever the bus is free
   reference model  time base, receivers, open maps, snapshots, ring rows and
                    valid bits, decision bundle, coincidence, issue checks,
                    dead time, trigger ID, record FIFO and counters, stepped
                    once a cycle
   ================ ============================================================

The model follows every cycle rule of the datasheet. A word at the port in
cycle *t* is kept with the offsets and USE_ERROR in force in *t* + 1 and acts
in *t* + 3. A write is taken as answered in its completion cycle and in
force from the next cycle. BC_RST, TRIG_FORCE, ID_CLEAR and counter clears
act in the completion cycle itself. A snapshot writes its two rows in the
first two write cycles after its close, and the window map of each crossing
is the OR of the open map, the snapshot and the ring slot as they stand
before cycle 0 of the decision. Before every test the model is run on
hand-worked cases (the bins of a record under offsets, dilation at the
matrix edge, a two-plane trigger with its cycle, first bin and mask, the
WINDOW 2 twin, and a late header).

The testbench compares ``o_trig`` and ``o_trig_id`` in every cycle, and every
record word that transfers, with the model. A counter read is compared with
the model's count after the first access cycle, and a STATUS read with the
state of that cycle (FIFO_LEVEL as it stood at its start). At the end of
every test the planes are drained, every decision runs, the record port is
emptied and every counter and register is read. Mismatches of the outputs,
of FIFO_LEVEL and of the other checks are counted apart in the log.

9.2 Tests
---------

The tests are listed below. Each runs in the simulator of record and in
Verilator, except the target runs and the chained tests, which run in the
simulator of record only. The chained testbench's Verilator build takes
longer than the regression's limit of 600 s per build. Built by hand it
took about 20 minutes on a loaded machine and passed tt_chained_short in
26 s. Every test runs from a random register state with assertions on.

.. table:: Track trigger tests

   ===================== ==========================================================
   Test                  Stimulus
   ===================== ==========================================================
   tt_registers          reset values, refused MIN_PLANES, ROAD, WINDOW and
                         TRIG_DELAY values, the ends of each range, bits outside
                         the fields, offsets read back sign-extended, writes to
                         ID and STATUS, reads of TRIG_FORCE and BC_RST, unmapped,
                         absent-plane and misaligned addresses, counter clears,
                         then a short run
   tt_tracks             40 lone tracks through six misaligned planes, each
                         triggered on the crossing before its own
   tt_edges              tracks at every matrix edge and corner, with offsets that
                         push the pixels of planes 0 to 2 off the matrix, at
                         MIN_PLANES 3 (trigger, mask 0x38) and 4 (none)
   tt_roads              two groups of planes 0 to 5 bins apart in each axis at
                         ROAD 0, 1 and 2
   tt_min_planes         MIN_PLANES 1 to 6 with one plane fewer and exactly
                         enough, and single noise pixels at MIN_PLANES 1
   tt_window             WINDOW 1 and 2 with random planes one crossing late
   tt_twin               the WINDOW 2 twin and tracks two and three crossings on,
                         at DEADTIME 0, 1 and 2
   tt_open_quiet         one track, then 4,200 quiet crossings; a track whose
                         open maps are closed by headers 4,090 crossings later;
                         an open map skipped by a lower TRIG_DELAY and retired by
                         time
   tt_port_worst         three header-only crossings in one crossing's time on
                         every plane, at every phase, then header and record
                         pairs with closes eight cycles apart
   tt_late_records       records before, at and after their decision's start, a
                         header at the late limit and one inside it, headers
                         16 and 2,048 crossings ahead and 2,047 behind
   tt_bcid_wrap          tracks around BCID 4,095
   tt_bc_reset           bunch-crossing resets under traffic by ``i_bc_rst``,
                         by BC_RST and by both in one cycle, a second reset
                         inside the hold, tracks acting in the hold and after
   tt_fifo_full          forced triggers with the record port stalled, past a
                         full FIFO, with RECORD_LOST on the next record
   tt_busy_force         TRIG_FORCE answered in cycles 9, 10 and 11, two forces
                         before one check, forces with busy and with a positive
                         decision
   tt_busy_edges         ``i_busy`` high only in cycle 10, 11 or the next cycle 0
                         around an issue check, with and without TRIG_FORCE
   tt_bundle_edges       MIN_PLANES written in cycles 8 to 11 before the bundle of
                         a five-plane track's decision is taken, and ID_CLEAR
                         and counter clears answered in an issue check's cycle
   tt_settings           every setting changed at random cycles under traffic
   tt_delay_lower        TRIG_DELAY lowered from 96 under traffic, then the
                         crossings that share the slots of those never decided,
                         and an open map of a skipped crossing closed 110 and
                         120 crossings later, before the crossing that shares
                         its slot
   tt_disable_plane      a plane disabled and enabled again, then the crossings
                         that share the slots it left
   tt_reset              reset in mid-traffic, then an APB access, a plane word
                         and ``i_bc_rst`` in the first cycle after reset
   tt_errors             every error kind at four times the random test's rates
   tt_saturation         wide noise at road 2 and MIN_PLANES 1, more than 255
                         coincident bins
   tt_random_s1 to _s3   20,000 crossings of random telescope traffic with every
                         error kind, random settings changed under traffic,
                         bunch-crossing resets, busy and record port stalls
   tt_efficiency_short   the efficiency target's stimulus over 20,000 crossings
   tt_rated_short        the rated input target's stimulus over 5,000 crossings
   tt_chained_short      the chained test of section 9.5 with 30 tracks
   tt_target_decisions   10^6 crossings of the random test's traffic
   tt_target_efficiency  the efficiency target, 250,000 crossings
   tt_target_rated       the rated input target, 100,000 crossings
   tt_target_chained     the chained test with 1,000 tracks
   ===================== ==========================================================

9.3 Targets
-----------

The target tests print ``TARGET name: figure (limit) MET`` or ``MISSED``, and
a miss fails the test. A track qualifies for the efficiency target when at
least five planes see it on bins within the road of a common bin. It must
then have a trigger of its own crossing or of the one before, or a decision
of one of them vetoed or suppressed. The fake rate is measured over half as
many crossings of noise alone. The results of seed 1 in the simulator of
record are listed below, from ``make test ONLY='^tt_target_'``.

.. table:: Track trigger targets

   ============ ==================== ============================================
   Target       Test                 Result
   ============ ==================== ============================================
   Decisions    tt_target_decisions  0 errors over 1,000,446 crossings of
                                     random traffic with every error kind, 53
                                     bunch-crossing resets and settings changed
                                     under traffic: 148,177 triggers, 295,980
                                     record words, 2,397,047 register reads
                                     checked
   Efficiency   tt_target_efficiency 21,377 of 21,391 qualifying tracks
                                     triggered, 14 with a decision vetoed or
                                     suppressed, 0 missed, over 250,000
                                     crossings; 0 late records or maps
   Fake rate    tt_target_efficiency 0 triggers over 125,000 crossings of
                                     noise alone (below 320 Hz)
   Rated input  tt_target_rated      600,000 headers and 1,200,000 records over
                                     100,000 crossings, every word taken, 0
                                     lost, 0 late; 8,259 triggers, each in
                                     cycle 0 of the crossing TRIG_DELAY + 1
                                     after its own
   Chained      tt_target_chained    1,000 tracks, 1,000 triggers, each read
                                     out once by the EOC under test with the
                                     track's hit under its crossing's header
                                     (2,000 window headers and 1,082 records
                                     read out); 0 errors in the three EOC
                                     scoreboards
   ============ ==================== ============================================

The decisions run raises TRIG_DELAY during a hold in one of its settings
changes, so 16 of its decisions read crossings whose words the hold had
discarded. The datasheet excludes such a change from its limits. The block
and the model decided them alike.

9.4 Cover Points
----------------

The track trigger's runs print the cover points below as ``cover:`` lines,
counted by the reference model from what it observes at the ports.

.. table:: Track trigger cover points

   ====================== ===================================================== ================
   Cover point            Counted when                                          Test
   ====================== ===================================================== ================
   tt_port_worst          every enabled plane acts on three type-1 headers in   tt_port_worst
                          one crossing
   tt_close_spacing       a plane closes a non-empty map eight cycles after its tt_port_worst
                          last one
   tt_fifo_full           a record meets a full record FIFO                     tt_fifo_full
   tt_busy_veto           a candidate is vetoed by ``i_busy``                   tt_busy_edges
   tt_suppressed          a candidate is suppressed by the dead time            tt_twin
   tt_forced              a forced trigger is issued                            tt_busy_force
   tt_retire_decision     an open map or snapshot is retired at its decision    tt_open_quiet
   tt_retire_time         an open map or snapshot is retired by time            tt_open_quiet
   tt_late_map            a type-1 header is late                               tt_late_records
   tt_span_map            a type-1 header is out of span                        tt_errors
   tt_hold                a non-idle word is discarded in the hold              tt_bc_reset
   tt_bcid_wrap           a positive decision reads crossing 4,095              tt_bcid_wrap
   tt_count_saturation    a decision has more than 255 coincident bins          tt_saturation
   tt_open_at_decision    a decision reads an open map of its crossing          tt_tracks
   ====================== ===================================================== ================

9.5 Chained Test
----------------

The chained testbench (``tb_tt_chain`` in ``dv/tt_chain``) places two EOC
large builds in stream mode on planes 0 and 1 of the track trigger, and an
EOC small build in triggered mode, with LATENCY 41 (TRIG_DELAY + 1) and
WINDOW 2, on ``o_trig`` and ``o_trig_id`` as the device under test. Planes 2
to 5 come from the plane sources of section 9.1. Each EOC's matrix, sampler,
APB model, reference model and scoreboard are used unchanged, and each EOC
output reaches its plane port through a link that takes one word in four
cycles and presents it 16 cycles later. All blocks leave reset in the same
cycle and take one ``i_bc_rst`` pulse in the same cycle, so that they count
the same crossings.

A track is a straight line through every plane and the device under test at
one pixel in columns 4 to 123, the columns of the small build's one sector.
The EOCs see it as one word at a random fine time inside the track's
crossing, and planes 2 to 5 as one hit. Tracks follow each other 4 to 12
crossings apart. Every EOC sector also takes random words at 2 M words/s
(``+noise_rate``), which reach planes 0 and 1 and the readouts of the device
under test. The track trigger runs with TRIG_DELAY 40, WINDOW 2,
DEADTIME 1, MIN_PLANES 6 and ROAD 1. The checks are listed below.

.. table:: Chained test checks

   ============== ===============================================================
   Check          Rule
   ============== ===============================================================
   EOC outputs    each EOC's output against its own reference model
   track trigger  every trigger, record and counter against the track
                  trigger's reference model, which observes the plane ports
   readouts       one readout of the device under test for each trigger, with
                  the trigger's ID and no timeout header
   hits           the readout of every trigger holds the device's hit of the
                  track whose crossing starts TRIG_DELAY or TRIG_DELAY + 1
                  crossings before the trigger, under the header of that
                  crossing
   efficiency     every track has a trigger
   ============== ===============================================================

9.6 Unit Testbenches
--------------------

Four unit testbenches check one unit each, driving its bundles and ports
directly. Each has a reference model of its own, written from the datasheet
alongside the unit, so it is not independent of the unit's design. The
top-level reference model above is the independent check. They are listed
below.

.. table:: Track trigger unit testbenches

   ============== ===================== ===================================================
   Testbench      Tests                 Stimulus and checks
   ============== ===================== ===================================================
   tb_tt_coinc    tt_coinc_sweep,       three copies at 2, 3 and 6 planes; every road,
                  _positions, _reset,   MIN_PLANES and PLANE_EN combination, one coincident
                  _random_s1, _s2       bin at each of the 512 positions, counts from 254
                                        to 512, decisions back to back, a bunch-crossing
                                        reset and a reset in every cycle of a crossing,
                                        junk maps outside cycles 5 to 8; the result
                                        compared in cycle 11
   tb_tt_plane    tt_plane_words,       one receiver with its map unit, time and decision
                  _offsets, _port,      bundles driven directly; every word check and
                  _span_edge, _retire,  counter, header span and late edges, offsets off
                  _time_clear,          the matrix, the port schedule's worst case, a map
                  _bc_reset, _wrap,     of crossing N + 16 written in crossing N,
                  _reset, _random_s1    retirement at decision and at N - 97, time clears,
                  to _s3                bunch-crossing resets, BCID wrap; window maps and
                                        counter pulses compared in every cycle
   tb_tt_issue    tt_issue_random_s1,   time base, hold and restart, bundle capture, issue
                  _s2, _full, _resets   checks with random results, busy, dead time and
                                        forces, trigger ID, random resets; a full record
                                        FIFO behind a slow record port; frequent
                                        bunch-crossing resets and forces
   tb_tt_regfile  tt_regfile_random_s1, reset values, every field and refused value,
                  _busy, _resets        random accesses against counter steps and clears,
                                        STATUS; counter events in 99% of cycles; accesses
                                        that begin in reset or in the first cycle after
                                        it
   ============== ===================== ===================================================
