==================================
Dampier-EOC Design Review Record
==================================

1. Scope
========

The architecture was reviewed before design by working concrete cases through
it: operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets. Each finding below was shown with a failing
case and the architecture was changed. Later changes of the architecture were
reviewed the same way and are listed after the first review. Every covering
test is in the regression list (``dv/tests/tests.list``) or in the known-issues
list of the README with its reason.

2. Findings of the First Review
===============================

The findings of the first review and their covering tests are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - R1
     - high
     - A crossing's close marker was made at the assembler input, ahead of words still held for the merge distance. A word at fine time 170 with offset 32 was written after the close and went out under the next crossing's header.
     - The crossing-start marker is a pseudo-word through the same look-ahead and hold, leaving in time order, marker first on a tie. The buffer asserts the record's check tag against the crossing being written.
     - top_fine_time_large, top_fine_time_small (fine times 0, 191, 160 to 191 with header BCIDs), word_assembler_s1 (marker ties), buffer assertion on the check tag
   * - R2
     - high
     - One calibration call could not set every line: no word drove all 23 data lines, and two words per pulse paired a line with the wrong reference.
     - Parity A is odd over the address and parity B even over pattern and flag, so the calibration word drives all 24 lines. A reference edge is booked only with no other reference within 64 bins, and skips are counted.
     - top_cal_skew_large and _small (skews up to +/-23 bins on every line), top_cal_two_words_large and _small (skips, no mispaired bins)
   * - R3
     - high
     - Ready low for 20 us at rated traffic: the index span ran out before the ring, and records were freed uncounted or read through a reused slot.
     - Eviction of a stream crossing drops its unsent records, counts them as overflow and sets DROP on the next header. The check tag carries a slot-wrap bit.
     - top_stall_large (20 us), top_stall_small (6 us)
   * - R4
     - high
     - (a) Two words 12 bins apart with fused references gave one clean record. (b) A reference line stuck for 10 us lost about 800 words uncounted.
     - (a) A data edge within the merge distance but outside the window marks the word merged. (b) Data edges with no reference are counted as lost words, one per group.
     - word_assembler_s1 (fused references 5 to 30 bins, orphan groups), top_merge_pairs_large and _small, top_stuck_lines_large and _small (reference line and data line stuck for 10 us)
   * - R5
     - high
     - A MODE write acting at the raw crossing start split crossings still in the capture pipeline.
     - A boundary crossing c0 is fixed at the write and every unit switches in crossing order at c0.
     - top_mode_large, top_mode_small (off and stream), top_trig_mode_large, top_trig_mode_small (every direction under traffic)
   * - R6
     - high
     - Small build: a reset between the two beats of a word left the serializer misaligned, and an APB access spanning the end of reset could hang.
     - A sideband marks the first beat. An APB access whose setup phase spans the end of reset is answered.
     - top_reset_large, top_reset_small
   * - R7
     - high
     - Latency 1, window 1: a crossing was freed on raw time before its close wrote the index, and a trigger in a crossing's last cycle timed out.
     - Freeing is keyed to each sector's closed watermark, never to raw time.
     - top_trig_latency_large and _small (latency 1 to 4, window 1 to 4, triggers in a crossing's last cycle), buffer assertion that nothing is freed before it is closed
   * - R8
     - high
     - The timing target compared against the sampled arrival and was met by definition.
     - Records are checked exactly against the jittered edges, and both timing figures use the jitter-free truth on the continuous timeline. A record under another crossing than its truth bin is a BCID error, whatever its fine time, and a word without a record counts against both figures.
     - target_stream_large, _s2 and _s3 (10^6 words each, both figures reported). They miss the BCID error rate and are marked in the test list as known to miss it alone, as the known-issues list of the README states.
   * - R9
     - high
     - An analog scan with 150 groups per sector per pulse filled the rings from pulse 54.
     - At period 480 a scan injects at most 64 groups per sector per pulse. More overflows by design and is counted.
     - top_analog_scan_large and _small (8,192 pixels, 64 groups per sector per pulse), top_scan_overflow_large and _small (above the limit, overflow counted)
   * - R10
     - medium
     - Small build, latency 128, window 4: a 160-entry index timed out triggers 11 to 16 of a full queue.
     - The small build's index holds 192 crossings.
     - top_trig_burst_small (latency 128, window 4, 16 triggers, ready low on 10% of cycles)
   * - R11
     - medium
     - The overflow flag went to the next header sent, which belonged to another event.
     - A per-crossing overflow bit is kept in the index and reported in that crossing's header.
     - top_ring_full_large and _small (stream), top_trig_overflow_large and _small (latency 512 and 128)

3. Findings of Later Reviews
============================

Cases found later, by reading the architecture and the requirements again and
while designing the units, are listed below. Each held for the architecture
as it stood.

.. list-table:: Later findings
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - S1
     - high
     - Words A (group 0x007) and B (group 0x019), same pattern, 8 bins apart with fused references and fused shared lines, read as one clean group 0x01F.
     - A word is also merged when a collected edge lies further than SPREAD (ASM_CFG, default 4) from its reference.
     - word_assembler_s1 (fused_007_019_spread3), top_merge_pairs_large and _small
   * - S2
     - high
     - A trigger queued through a 1 ms output stall matched crossings recorded 1.6 ms later after the 16-bit sequence wrapped.
     - Each queue entry keeps a sticky timed-out bit, set when its first crossing is evicted.
     - top_trig_stall_timeout_large (the small build's run is in the known-issues list for its ring overflow count)
   * - S3
     - high
     - Eviction during a trigger's readout let the ring overwrite records still to be copied.
     - A copy in progress holds the free pointer, so its records cannot be overwritten. A window crossing found evicted ends the trigger with one timeout header.
     - top_trig_evict_readout_large and _small
   * - S4
     - high
     - A MODE change with a stream backlog had contradicting drop rules, and old crossings could be freed uncounted under the new rule.
     - Crossings before c0 keep their old freeing rule until sent or evicted with a count. The drop-at-switch rule is gone. The buffer counts evictions of streamed crossings after the change has committed.
     - top_mode_large, top_mode_small, top_trig_mode_large, top_trig_mode_small
   * - S5
     - medium
     - A crossing whose records were all dropped on a full ring sent no header, so its overflow bit was never reported.
     - A header is sent for every crossing with its overflow bit set, even without records.
     - top_ring_full_large and _small (every crossing that lost records sends a header with OVERFLOW)
   * - S6
     - medium
     - A line with two edges inside one window (bins 14 and 19) read as one clean bit.
     - Such a word is marked merged.
     - word_assembler_s1, word_assembler_s2 (random traffic)
   * - S7
     - high
     - Two crossing markers closer than four cycles (bunch-crossing resets in quick succession) could swap in deskew when the reference offset changed between them.
     - Offsets wait for a crossing start that follows a crossing of at least four cycles.
     - deskew assertion on marker collisions; directed test in the known-issues list
   * - S8
     - high
     - A lower reference offset in a new crossing let its marker overtake the last words of the crossing before, which were filed under the wrong crossing.
     - Such a late word is dropped and counted as a lost word. The offsets are sampled at the crossing start and applied after the extractor latency.
     - top_reset_large, top_reset_small (offsets rewritten under traffic)

4. Findings of the Sign-off Review
==================================

The design was reviewed again before release against the requirements for
proofs, reset and layout. Each case below failed on the design, its model or
its checks as they stood, and each was fixed.

.. list-table:: Sign-off findings
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - V1
     - high
     - The ring, copy and matcher proofs ran at the shipped small sizes, bounded at 8 to 16 cycles. In that depth the ring never filled or wrapped, the index never wrapped and no window timed out, so a fault in any of these could not be found.
     - Ring, index and queue depths and the latency range are module parameters that default to the shipped builds. The proofs run at a ring of 4 or 8 entries, an index of 4 or 8 crossings and a queue of 4, with cover tasks for ring full, ring wraps, index wrap, full queue and timeout.
     - make formal (lb_copy, latency_buffer and trigger_matcher jobs, and their cover tasks)
   * - V2
     - medium
     - A 292-crossing serializer stall in triggered mode, small build: the stalled readout kept the ring records it still had to copy, the ring filled and 110 records were dropped and counted, while the reference model expected none.
     - The design follows the rule of the datasheet (a stalled readout keeps its records, and records that then find the ring full are dropped, counted and flagged). The model now predicts the drops from a ring that holds each trigger's records until its words leave.
     - top_trig_stall_timeout_small and _large (drop count, OVERFLOW flags, timeout headers)
   * - V3
     - medium
     - The datasheet gave no bound on how long a triggered free may lag the moment its crossing becomes free, and the model assumed five records with no source.
     - The datasheet states a free lag of at most 7 records, from the eight-cycle path of the buffer, and the model takes that figure.
     - a_free_lag in simulation, a_formal_free_lag and the cover c_free_lag in the latency buffer proof
   * - V4
     - low
     - A trigger, then 36,000 crossings, then a second trigger: a_release_order compared 16-bit sequence numbers and fired on a correct release.
     - Releases are checked against an arrival number given at each push, which cannot alias.
     - top_trig_long_gap_small and _large, order task of the matcher proof
   * - V5
     - low
     - Nine array reads could index past their arrays (slot sub-index, 192-entry flop arrays, histogram line walk, calibration sector pick), giving an unknown value in simulation and any value in a netlist.
     - Each read covers the full range of its index type or takes an index that stays in range by construction, and range assertions remain.
     - make elab prints no such warning on either build
   * - V6
     - low
     - The top level and the RAM wrapper carried no assertions, so the port rules of the output handshake, the APB port and the injection output were checked only by the testbench models.
     - Both carry an assertion section, and the datasheet states every rule asserted. An array over the flop limit without a macro branch stops elaboration.
     - every top-level test in both simulators
   * - V7
     - medium
     - Synthesis of the large build missed 480 MHz by 68.5 ps at the free check of a sector buffer, behind the request FIFO read and the stream-bit lookup.
     - The request at the FIFO head is held in its own register with its stream bit, and its age against the live crossing is kept from flops. Cycle behaviour is unchanged.
     - make synth, make pnr (buffer runs)

5. Findings of the Cluster Finder Review
=========================================

The plan of the cluster finder was reviewed the same way before its design,
by working cases through it against the EOC's output format. The findings and
their covering tests are listed below.

.. list-table:: Cluster finder review
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - CF1
     - medium
     - One record with PATTERN 0x09 (rows 40 and 43 of one column) needs two words. An encoder that sends words as it makes them has sent the first before it knows, so it either sends two words for one record or sends a pixel twice.
     - Words are made into a buffer of the piece, generation stops at *R* + 1 words, and the piece leaves as words or as records only after the decision.
     - cf_fallback (back-to-back single records with 0x09 and 0x81), cf_encode_s1 and _s2, the encoder assertions that a piece's words never exceed its records and never precede its records
   * - CF2
     - medium
     - Loads alternating 12 and 4 records back to back, the rated mean of 8: with two banks the short load closes while the long one drains, the input waits 7 cycles a pair, and the drain falls to about 346 M words/s against 360 M sent.
     - Three banks (filling, waiting, draining), and the datasheet states the latency from a closing word to the first handover.
     - cf_target_drain (back-to-back Poisson crossings, output ready low on 10% of cycles), cf_target_chained, the latency check of cf_table_s1 and _s2
   * - CF3
     - medium
     - The word 0x4000_0800 reads as pixel (128, 1) as a record and as pixel (128, 0) as a cluster word, so a link with one control flag cannot decode the output.
     - Every output word carries a 2-bit kind that holds with the data, the datasheet says the link must carry both bits, and the block is not offered as a drop-in behind the EOC.
     - every cluster finder top-level test (the sink decodes by kind), a_hold_while_stalled in the output unit
   * - CF4
     - medium
     - Triggered mode, window 4, output stalled during a 32-record drain: empty-window and timeout headers keep arriving, take no bank and had no bound on their storage, so a design following the stall rule drops or reorders them.
     - A header queue of 16 entries, each tagged with the loads closed ahead of it, and a full queue stalls the input.
     - cf_headers (header bursts against a stalled output, queue full)
   * - CF5
     - medium
     - A CTRL write setting ENABLE to 0 in mid-load: one rule made the later records raw and another kept the load's value, and the load a write reached depended on stall timing, so the output was not a function of the input words.
     - A load uses the CTRL value in force in the cycle its first record transfers, a write is in force from the cycle after its answer, and the model follows the transfer cycles and CTRL changes it observes.
     - cf_ctrl (writes answered in the cycle of a load's first record and in mid-load, under backpressure)
   * - CV1
     - low
     - A counter read under traffic, set up in cycle 67 and answered in cycle 71, returned 21 where the datasheet's wording (sampled in the second access cycle) gave 22: the record of the second access cycle was not in the value.
     - The design holds the value of the second access cycle, which counts the events up to the first. The datasheet now states that cycle, and the testbench checks every read under traffic against it.
     - cf_counter_reads

6. Findings of the Concentrator Review
======================================

The plan of the module data concentrator was reviewed the same way before
its design, against the requirements and the EOC's output stream and modes.
The findings and their covering tests and model runs are listed below.

.. list-table:: Concentrator review
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - MC1
     - high
     - (a) One event of 201 words as frames 0 (RESTART) to 6, fewer than ACK_INTERVAL frames, then no traffic: the timeout sends frame 0 with RESTART again, the receiver takes it in any state and delivers the event twice, and a duplicate tail without RESTART had no defined answer, so a quiet receiver drove LINK_FAIL on a healthy link. (b) Reset with old frames 4 and 5 in flight: their ACK(5) released new frames 0 to 5, the NAK of a corrupted new frame 4 was ignored, and the link rewound to 6 for ever.
     - After reset the sender is quiet for RESTART_QUIET, longer than the round trip of a RESTART, then sends a payload-less RESTART until a RESTART acknowledgement of its own type arrives, ignoring every other return word, and data starts at SEQ 1. The receiver delivers nothing on RESTART, answers a frame behind the expected SEQ with ACK(expected - 1) and sends an ACK after ACK_DELAY without frames. The message model keeps both channels' contents across a reset.
     - make model (uplink_messages with a sender reset and stale words in both channels, uplink_pipeline), mc_link_duplicate_tail, mc_link_reset_in_flight, mc_link_lost_restart, mc_link_stale_restart, mc_link_pending_ack, mc_link_top_dup_tail, mc_link_top_reset_inflight, mc_link_top_lost_restart, mc_link_top_lost_restart_ack, mc_link_top_stale_restart_ack
   * - MC2
     - high
     - Chip buffer full during a replay stall: the WIN_IDX 0 header and 5 records of a fragment were dropped and the rest stored. Crossing 0 had no header to carry its count, so the merge either overwrote a record's PATTERN with the count or filed the records under crossing 1's BCID. A fragment dropped at a full descriptor queue left no trace, so its event said MISSING or LATE.
     - A fragment that meets a full buffer or descriptor queue is dropped whole, the write position back at its start, and leaves a drop entry that gives its event TRUNCATED. A drop whose trigger is no longer queued leaves no entry, so that a run of drops in an uplink outage keeps the flag of the queued ones. Records past 255 in a crossing are dropped with the count kept exact.
     - mc_rx_limits (buffer full mid-crossing and at a header, descriptor queue full), mc_rx_random_s1 to _s3, mc_merge_cases_s1 and _s2 (drop entries of the head and of a later trigger), mc_buffer_full (full chip buffer mid-crossing and at a header, TRUNCATED in the event of the dropped fragment), mc_id_cases (full descriptor queue, which is checked at a first header only)
   * - MC3
     - medium
     - Chip 5 sends H2(42, WIN 0), 7 records, H3(42) after an eviction: the type-3 header made a second fragment 42, event 42 lost the CHIP_TIMEOUT flag and event 43 counted a false stale fragment. A type-3 block (BCID of S, 400 crossings after the window) as the first block became the BCID reference and flagged the seven correct chips.
     - A type-3 header with the open fragment's ID ends it with CHIP_TIMEOUT. The BCID reference is the window start (BCID minus WIN_IDX) of the first block with type-2 headers.
     - mc_rx_headers (every row of the header table), mc_merge_bcid, mc_type3 (a partial readout ended by a type-3 header, a type-3 block first in an event with type-2 blocks behind it)
   * - MC4
     - high
     - Uplink down for 200 us at 1 MHz: triggers T+64 to T+199 were lost here. While the head drained at T+40, fragment T+201 gave (201 - 40) mod 256 = 161, read as behind, and was discarded as stale, so every trigger accepted during the drain left with eight LATE blocks although every chip had delivered.
     - Fragments are classified by a 256-bit map of queued IDs: equal to the head matches, queued but not the head means the chip missed the head, not queued is stale. A trigger whose ID is already queued is lost and counted. The remaining aliasing limit (a fragment kept through more than 192 triggers lost here) is stated in the datasheet.
     - mc_merge_outage (561 triggers lost here), mc_merge_outage_deep (666), mc_outage (an uplink outage that loses more than 128 triggers here, every later event checked against the model)
   * - MC5
     - medium
     - Descriptors of about 69 bits (ID, BCID, four record counts, length, flags) in queues of 16 for 8 chips are about 8.8 k flops and 26 k cells, taking the block past the whole-block layout limit of 40,000 cells.
     - Record counts are written into the stored crossing headers and the chip header's contents into a reserved word at the fragment's start, so a descriptor holds only the ID, the length and a drop bit (18 bits). Synthesis gives 49,402 cells all the same, mostly in the eight receivers (about 2,200 cells each) and the registers (10,132), so the block is past the limit and its layout goes unit by unit.
     - make synth (run mc), the README's known-issues list

7. Findings of the Concentrator Code Review
===========================================

The concentrator's RTL and testbench were read again once they were in
place, against the plan and the datasheet. The findings, their fixes and
their covering tests are listed below.

.. list-table:: Concentrator code review
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - MR1
     - high
     - A chip's lock falls while an event waits on it. The merge read the lock at the port and decided an empty LINK block two cycles before the receiver queued the fragment that the loss had closed, so that fragment went stale and the chip's data of the trigger was lost.
     - The receiver reports a chip as down only once it has no open fragment and no close on its way, so the closed fragment, flagged LINK, becomes the chip's block of the waiting event. The receiver asserts that a chip is never down before such a fragment is queued.
     - mc_lock_open (lock falls in mid-fragment while its event waits), mc_lock_idle (no fragment open), mc_lock_close (lock falls in the cycle a fragment closes), mc_rx_random_s1 to _s3 (down checked in every cycle)
   * - MR2
     - medium
     - The default EVENT_TIMEOUT of 3,840 cycles was below an EOC's own worst triggered backlog (16 queued and 8 reading triggers, about 7,800 cycles at the chip link's word rate), so rated traffic gave LATE blocks at about 1e-5 per trigger and chip.
     - The reset value is derived from that backlog with margin (9,600 cycles, inside the 15-bit deadline stamp), and the derivation is in the datasheet.
     - mc_target_lossless and mc_target_chained print the trigger queue's highest level at the default and show that it never fills
   * - MR3
     - medium
     - The retry target's checker could not follow fragments that a full chip buffer dropped during a replay timeout, so it reported errors where the DAQ end had delivered every event once and in order, and the target stood as a miss.
     - The reference model settles such a drop from the delivered block and the chip's counters and checks that the buffer could have been full there. REPLAY_TIMEOUT's reset value is set from the rated round trip, with the reason in the datasheet.
     - mc_retry_target (events, records, corrupted frames, lost return words, drops followed and 0 errors)
   * - MR4
     - low
     - The cycles in which a taken fragment's words are freed, a drop entry is written and each counter group steps, the counts on a disabled chip, the rate check across a disable, an IDLE_CLOSE write during an idle run and the sampling of STATUS.LOCKED were not stated, so counter reads under link traffic were checked only away from link events.
     - Each rule is stated once in the datasheet, and counter reads are checked in every cycle against the steps each read counts.
     - mc_registers, mc_link_top_random_s1 to _s3, mc_lossless_short and every top-level concentrator test (counter reads under traffic)
   * - MR5
     - low
     - The APB access pipeline stood three times, in the EOC, cluster finder and concentrator register files, so a fix in one could miss the others.
     - One module, ``dmp_apb_access``, serves all three register files and the track trigger's, with a hold input for the EOC's CAL_HIST reads.
     - Every EOC, cluster finder and concentrator test with APB traffic, the register files' mutant rows, their layout and equivalence runs (make pnr, make equiv)
   * - MR6
     - low
     - The regression list called a passing test expected to fail in a comment.
     - The comment is removed.
     - cf_counter_reads

8. Findings of the Track Trigger Review
=======================================

The plan of the telescope track trigger was reviewed the same way before its
design, against the requirements and the EOC's geometry, time base and output
stream. The findings, with two found while the units were designed (TV1 and
TV2), are listed below.

.. list-table:: Track trigger review
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - TT1
     - high
     - A track at BCID 100 in all six planes, then a quiet beam: crossing 100 stayed open in every receiver because no later header came. Decision 100 triggered, and 4,096 crossings later decision "100" read the same open maps and triggered again. A late close after such a gap could also pass the late check and fill a live slot.
     - At the start of the last decision that reads a crossing, its open map or snapshot is retired in every plane: no later decision takes it, and its close writes nothing and is not counted. The dead time is a down counter, not a BCID difference.
     - tt_open_quiet (one track, then more than 4,096 quiet crossings with no second trigger, and a late header after a gap of just under 4,096), tt_plane_retire
   * - TT2
     - high
     - WINDOW 2, DEADTIME 1: a track wholly in *Y* made decisions *Y* - 1 and *Y* positive, and one crossing between them was not "fewer than 1", so every track was triggered twice.
     - A positive decision of *X* is suppressed when *X* minus the crossing of the last issued trigger is between 1 and DEADTIME, and 0 turns the dead time off.
     - tt_twin (WINDOW 2 twin at DEADTIME 0, 1 and 2), tt_target_efficiency (one trigger per track)
   * - TT3
     - high
     - TRIG_DELAY lowered from 96 to 40 at crossing 1,000: crossings 904 to 959 were never decided and kept valid slots, so crossing 1,032 took the old map of 904 in a plane that sent nothing for it, and a fake trigger issued. A plane disabled and re-enabled left the same kind of slots.
     - In cycle 0 of every crossing *N* the valid bit of slot (*N* + 16) mod 128 is cleared in every plane, enabled or not.
     - tt_delay_lower, tt_disable_plane (each followed by the crossings that share the old slots), tt_plane_time_clear, tt_plane_span_edge (a map of crossing N + 16 written in crossing N, after its slot is cleared)
   * - TT4
     - medium
     - ``o_trig`` is registered, so its value is fixed at the end of cycle 11. Busy low in cycle 11 and high in cycle 0 vetoed by the rule while the pulse was already out.
     - Every issue check, the busy veto included, is made in cycle 11 of crossing *X* + TRIG_DELAY, and ``o_trig`` rises in cycle 0 of the next crossing.
     - tt_busy_edges (busy edges in cycles 10, 11 and 0 around an issue, with TRIG_FORCE), tt_busy_force
   * - TT5
     - medium
     - About 12,000 flops give 45,000 to 60,000 cells, not the 20,000 to 30,000 first estimated, so the block could not be laid out whole.
     - The estimate is restated, make synth times six planes, and the README states how the block is laid out.
     - make synth (run tt), the README
   * - TT6
     - low
     - After a bunch-crossing reset the hold discarded the new crossings' words with the old ones, so crossings WINDOW to about TRIG_DELAY were decided on empty maps without being counted.
     - Decisions restart with crossing TRIG_DELAY + WINDOW, whose words all act after the hold, and the datasheet states when the first trigger can come.
     - tt_bc_reset (reset under traffic, no decision on discarded words), tt_plane_bc_reset
   * - TV1
     - high
     - TRIG_DELAY lowered from 96 to 2: an open map of a crossing that is never decided stayed open until its BCID came round, and a header 110 crossings later closed it into the slot of a live crossing, whose decision then took the stale map.
     - An open map or snapshot is also retired in cycle 0 of crossing *N* when its crossing is *N* - 97, older than any decision can read. The map unit asserts that every ring write lies in the live span.
     - tt_delay_lower (open maps of skipped crossings closed 110 and 120 crossings later), tt_plane_retire
   * - TV2
     - medium
     - A header exactly 2,048 crossings from the block's count was neither late nor out of span when both differences were read as signed numbers, so it opened a crossing that shares the slot of the current one.
     - Both differences are taken modulo 4,096, and a header 17 to 2,048 crossings ahead is out of span.
     - tt_plane_words, tt_late_records (headers 16, 17 and 2,048 crossings ahead and 2,047 behind)

9. Findings of the EOC Port Tests
=================================

Tests written from the interface datasheet against the EOC's ports found the
faults below after release. Each was fixed in the RTL or in an assertion, and
the changed units were laid out and proved equal again.

.. list-table:: EOC port test findings
   :header-rows: 1
   :widths: 5 8 30 30 27

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covering test
   * - EP1
     - high
     - LATENCY 2, WINDOW 3, ``i_ready`` low for 40 crossings from crossing 13, twelve triggers behind it and MODE stream written in crossing 25. The stream request for *c0* left as soon as the trigger being expanded had issued its requests, and it freed the triggered crossings that earlier triggers still waited to send, so triggers 1 and 2 ended with timeout headers and lost their records.
     - The event builder counts the triggers taken and not yet sent, and the walk issues no stream request until the count is zero.
     - top_trig_mode_backlog_large and _small, top_trig_off_backlog_large and _small (the same backlog meeting a change to off mode)
   * - EP2
     - high
     - ``i_ready`` low for 33,000 crossings. The 16-bit crossing compares of the output side are modular and hold only under 32,768 crossings, so evicted window crossings were read out under type 2 headers with wrong BCIDs in triggered mode, a request assertion failed, and in stream mode nothing but idle words followed the stall.
     - The walk passes stream crossings already evicted in every sector, so it stays near the live crossings. Every other crossing that the output side holds for an unbounded time (the trigger being expanded, the job and gathered-job queues, the request FIFO) keeps a sticky far bit, set from the top four sequence bits once it lags by more than 4,096 crossings, and ORed into the eviction checks.
     - top_trig_stall_wrap_small and top_stall_wrap_small (33,000-crossing stalls in triggered and stream mode)
   * - EP3
     - medium
     - A CAL_HIST read during a calibration whose booked words keep the histogram RAM busy waited 2,130 access cycles, which the datasheet allows, and an assertion that bounded every histogram read to 1,000 cycles stopped the simulation.
     - The histogram unit checks only the answer after its read gets the RAM port, and the datasheet's bound of eight access cycles with CAL_STAT.BUSY low stays checked at the top level.
     - top_cal_hist_wait_large
   * - EP4
     - medium
     - The timing target counted a BCID error only for a record more than one bin off its truth, so records within one bin of a truth on the other side of a crossing boundary were left out, and the figure was reported as met at about 5e-5.
     - A BCID error is a word whose record lies under another crossing than its truth bin's, or a word without a record. A stamp taken from the word's own edges cannot reach the target under 60 ps rms jitter (the README's known issues give the bound), so the miss is listed.
     - target_stream_large, _s2 and _s3, gl_target_stream
