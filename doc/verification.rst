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

   ============================================ ==============================
   Rule                                         Cycles checked
   ============================================ ==============================
   ``o_valid`` low                              every reset cycle after the first
   ``o_valid`` high                             from the second cycle after reset
   data, ``o_ctrl``, ``o_first`` hold           while ``o_valid`` and not ``i_ready``
   ``o_first`` high                             every valid cycle, large build
   first beat, then second beat, same ``o_ctrl`` every accepted beat, small build
   no unknown output                            every valid cycle
   ============================================ ==============================

1.3 APB model
-------------

Every access has a one-cycle setup phase and an access phase that lasts until
``o_pready``. An access that completes without a wait state, or that has no
``o_pready`` after 2,000 cycles, is an error. Every completed write without
``o_pslverr`` is reported to the reference model with the cycle of
``o_pready``, and a BC_RST write is also reported as a BC reset. MODE is
written only after MODE.PENDING has cleared.

1.4 End of a test
-----------------

A test ends by stopping traffic and waiting until the output has carried no
word other than idle words for 2,000 cycles. The ERR_CNT counters of every
sector are then read and passed to the scoreboard, and the scoreboard compares
everything. The last line is ``TEST PASSED`` only when the scoreboard, the
testbench checks and the assertions found no error. A watchdog ends a run
after ``+max_cycles`` cycles (default 2,000,000) with ``TEST FAILED``.

2. Tests
========

A test is selected with ``+test=NAME`` and runs in both builds. The tests
below use stream mode, with ``i_ready`` low on 10% of cycles.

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

The regression runs every test with seed 1 and ``random`` with seeds 1, 2 and
3, in both builds and in both simulators, from a random initial state in the
simulator of record.

3. Cover Points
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
   apb_refused      an access answered with ``o_pslverr``                none yet
   apb_wait_cycles  an access cycle without ``o_pready``                 every test
   ================ ==================================================== ===========

Triggered mode, injection and calibration have no top-level test yet. The
timing target of the requirements is not yet measured, although the matrix
model keeps the jitter-free truth for it.
