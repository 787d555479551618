// =============================================================================
// dmp_env_tests_trig.svh : triggered-mode, corner-case and target tests
// =============================================================================

// -----------------------------------------------------------------------------
// Timing target
// -----------------------------------------------------------------------------
// Each word sent is matched to the record of the same sector, group, pattern
// and flag nearest its jitter-free reference bin. A record under another
// crossing than its truth bin is a BCID error, whatever its fine time. A word
// without a record counts as outside one bin and as a BCID error.
class dmp_timing_target;
  longint words;
  longint within_one;
  longint bcid_errors;
  longint unmatched;

  function void compute(dmp_env env);
    longint truth_by_key[int][$];
    bit     used_by_key[int][$];

    foreach (env.matrix.truth[i]) begin
      int key;
      key = word_key(env.matrix.truth[i].sector, env.matrix.truth[i].group,
                     env.matrix.truth[i].pattern, env.matrix.truth[i].flag);
      truth_by_key[key].push_back(env.matrix.truth[i].truth_bin);
      used_by_key[key].push_back(1'b0);
    end
    words = env.matrix.truth.size();

    foreach (env.sb.timing[i]) begin
      dmp_timing_t    t;
      dmp_model_epoch e;
      int             key;
      int             best;
      longint         best_distance;
      longint         difference;
      longint         truth_cycle;
      int             truth_xing;

      t   = env.sb.timing[i];
      key = word_key(t.sector, t.group, t.pattern, t.flag);
      if (!truth_by_key.exists(key)) continue;
      best          = -1;
      best_distance = BINS_PER_BC;
      for (int k = 0; k < truth_by_key[key].size(); k++) begin
        longint distance;
        if (used_by_key[key][k]) continue;
        distance = truth_by_key[key][k] - t.tb_bin;
        if (distance < 0) distance = -distance;
        if (distance < best_distance) begin
          best          = k;
          best_distance = distance;
        end
      end
      if (best < 0) continue;
      used_by_key[key][best] = 1'b1;

      difference = t.tb_bin - truth_by_key[key][best];
      if (difference >= -1 && difference <= 1) within_one++;
      e           = env.model.epochs[t.epoch];
      truth_cycle = (truth_by_key[key][best] >>> 4) - e.release_cycle;
      truth_xing  = e.xing_of(truth_cycle);
      if (truth_xing != t.xing) bcid_errors++;
    end
    unmatched = words;
    foreach (used_by_key[key])
      for (int k = 0; k < used_by_key[key].size(); k++) if (used_by_key[key][k]) unmatched--;
    bcid_errors += unmatched;
  endfunction

  function int word_key(int sector, int unsigned group, int unsigned pattern, bit flag);
    return (sector << 21) | (group << 9) | (pattern << 1) | flag;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
class dmp_trig_tests;
  dmp_env           env;
  dmp_env_cfg       cfg;
  string            name;
  dmp_timing_target timing;
  bit [7:0]         next_id = 8'h01;

  // every test of this file
  function bit owns(string name);
    case (name)
      "merge_pairs", "stuck_lines", "late_trigger", "trig_overflow", "trig_bc_reset", "trig_overlap",
      "trig_latency", "trig_queue_full", "trig_burst", "trig_mode", "trig_stall_timeout",
      "trig_evict_readout", "trig_lone_timeout", "trig_long_gap", "ring_full", "target_stream", "target_trig":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit configure(string name, dmp_env_cfg cfg);
    if (!owns(name)) return 1'b0;
    this.cfg  = cfg;
    this.name = name;
    if (name == "merge_pairs") begin
      cfg.max_skew_ps   = 0;
      cfg.jitter_rms_ps = 0;
    end
    return 1'b1;
  endfunction

  task run(dmp_env env, string name);
    this.env = env;
    case (name)
      "merge_pairs":        test_merge_pairs();
      "stuck_lines":        test_stuck_lines();
      "late_trigger":       test_late_trigger();
      "trig_overflow":      test_trig_overflow();
      "trig_bc_reset":      test_trig_bc_reset();
      "trig_overlap":       test_trig_overlap();
      "trig_latency":       test_trig_latency();
      "trig_queue_full":    test_trig_queue_full();
      "trig_burst":         test_trig_burst();
      "trig_mode":          test_trig_mode();
      "trig_stall_timeout": test_trig_stall_timeout();
      "trig_evict_readout": test_trig_evict_readout();
      "trig_lone_timeout":  test_trig_lone_timeout();
      "trig_long_gap":      test_trig_long_gap();
      "ring_full":          test_ring_full();
      "target_stream":      test_target_stream();
      "target_trig":        test_target_trig();
      default:              env.fail({"unknown test ", name});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task bring_up(bit offsets, int unsigned mode);
    env.wait_release();
    env.wait_cycles(4);
    env.check_id();
    if (offsets) env.load_offsets();
    if (mode != MODE_OFF) env.set_mode(mode);
    env.wait_cycles(2 * CYCLES_PER_BC);
  endtask

  task run_for(longint cycles);
    env.wait_cycles(int'(cycles));
  endtask

  // first cycle of crossing c, counted from the last crossing reset
  function longint xing_cycle(longint c);
    return env.origin_cycle + c * CYCLES_PER_BC;
  endfunction

  function longint current_xing();
    return (env.cycle - env.origin_cycle) / CYCLES_PER_BC;
  endfunction

  function bit [7:0] trigger_at(longint at);
    bit [7:0] id;
    id = next_id;
    next_id++;
    env.schedule_trigger(at, id);
    return id;
  endfunction

  // Words every 5 ns, the rated spacing, on every sector.
  function void dense_traffic(bit on);
    cfg.rate = on ? 1.0e12 : 80.0e6;
  endfunction

  // All lines of a word high from tb bin g for `width` bins, no skew.
  function void pulse_word(int s, longint g, int unsigned group, int unsigned pattern, bit flag, int width);
    bit [NUM_LINES-1:0] lines;
    lines                     = '0;
    lines[LINE_REF]           = 1'b1;
    lines[LINE_GROUP +: 12]   = group[11:0];
    lines[LINE_PATTERN +: 8]  = pattern[7:0];
    lines[LINE_PARITY_A]      = ~(^group[11:0]);
    lines[LINE_PARITY_B]      = ^{pattern[7:0], flag};
    lines[LINE_FLAG]          = flag;
    for (int l = 0; l < NUM_LINES; l++)
      if (lines[l]) env.matrix.add_line_pulse(s, l, bin_time_ps(g), bin_time_ps(g + width));
  endfunction

  // word whose reference edge, without jitter, lies in tb bin g
  function void word_at_bin(int s, longint g);
    env.matrix.add_word(s, bin_time_ps(g) - env.matrix.skew_ps[s][LINE_REF],
                        int'(env.rng.range(0, 4095)), int'(env.rng.range(1, 255)), env.rng.chance(250));
  endfunction

  task read_count(int s, int field, output longint value);
    int unsigned data;
    env.read_ok(err_cnt_addr(s, field), data);
    value = data;
  endtask

  // Poisson triggers at `rate` per second for `cycles` cycles.
  task poisson_triggers(real rate, longint cycles, ref longint sent);
    longint stop;
    longint next;
    stop = env.cycle + cycles;
    next = env.cycle + 4 + longint'(-$ln(env.rng.unit()) * 480.0e6 / rate);
    while (next < stop) begin
      void'(trigger_at(next));
      sent++;
      env.wait_until(next);
      next += 1 + longint'(-$ln(env.rng.unit()) * 480.0e6 / rate);
    end
    env.wait_until(stop);
  endtask

  // crossings of dense traffic that fill a ring
  function int ring_fill();
    return (cfg.small_build ? 512 : 2048) / 5;
  endfunction

  task require_large();
    if (cfg.small_build) env.fail($sformatf("%s is defined for the large build only", name));
  endtask

  // ---------------------------------------------------------------------------
  // Merged words
  // ---------------------------------------------------------------------------
  // Word pairs 5 to 30 bins apart, first with fused reference pulses and then
  // with separate ones, and the pair 0x007 and 0x019 (pattern 0x01) 8 bins
  // apart, which reads as a clean 0x01F unless flagged.
  task test_merge_pairs();
    longint         c;
    int             pairs;
    int             clean;
    dmp_model_epoch last;

    bring_up(1'b0, MODE_STREAM);
    c = env.crossing_ahead(40);
    for (int fused = 1; fused >= 0; fused--) begin
      for (int d = 5; d <= 30; d++) begin
        for (int s = 0; s < cfg.sectors; s++) begin
          longint g;
          g = env.crossing_bin(c, 40 + 3 * s);
          pulse_word(s, g, int'(env.rng.range(0, 4095)), int'(env.rng.range(1, 255)), 1'b0, fused ? 31 : 8);
          pulse_word(s, g + d, int'(env.rng.range(0, 4095)), int'(env.rng.range(1, 255)), 1'b1, fused ? 31 : 8);
          pairs++;
        end
        c += 2;
        env.wait_until(env.origin_cycle + (c - 2) * CYCLES_PER_BC);
      end
    end
    for (int s = 0; s < cfg.sectors; s++) begin
      pulse_word(s, env.crossing_bin(c, 60), 12'h007, 8'h01, 1'b0, 31);
      pulse_word(s, env.crossing_bin(c, 68), 12'h019, 8'h01, 1'b0, 31);
      pairs++;
    end
    env.wait_until(env.origin_cycle + (c + 2) * CYCLES_PER_BC);
    env.drain();

    // the model must see every record of a pair as merged
    env.model.compute(env.cycle);
    last  = env.model.epochs[$];
    clean = 0;
    foreach (last.records[i]) if (!last.records[i].merged) clean++;
    if (clean > 0) env.fail($sformatf("model predicts %0d records of %0d pairs without merged", clean, pairs));
  endtask

  // ---------------------------------------------------------------------------
  // Stuck lines
  // ---------------------------------------------------------------------------
  // The reference line of sector 0 high for 10 us while words are sent: every
  // word is a lost word. Then a data line of another sector high for 10 us:
  // one stuck-line episode and flagged words.
  task test_stuck_lines();
    localparam longint STUCK_CYCLES = 4800;
    longint start;
    longint sent_before;
    longint sent_after;
    longint lost_before;
    longint lost_after;
    longint stuck_before;
    longint stuck_after;
    int     s;

    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    run_for(600);

    // reference line
    read_count(0, CNT_LOST, lost_before);
    env.matrix.stop_traffic(0);
    start = env.cycle + 40;
    env.matrix.add_line_pulse(0, LINE_REF, bin_time_ps(start * BINS_PER_CYCLE),
                              bin_time_ps((start + STUCK_CYCLES) * BINS_PER_CYCLE));
    env.wait_until(start + 8);
    sent_before = env.matrix.words_sent[0];
    env.matrix.start_traffic(0);
    env.wait_until(start + STUCK_CYCLES - 60);
    env.matrix.stop_traffic(0);
    run_for(40);
    sent_after = env.matrix.words_sent[0];
    env.wait_until(start + STUCK_CYCLES + 200);
    env.matrix.start_traffic(0);
    run_for(300);
    read_count(0, CNT_LOST, lost_after);
    $display("test: %0d words under a stuck reference line, lost-word count %0d to %0d",
             sent_after - sent_before, lost_before, lost_after);
    if (lost_after - lost_before != sent_after - sent_before)
      env.fail($sformatf("lost-word count stepped by %0d for %0d words sent under a stuck reference",
                         lost_after - lost_before, sent_after - sent_before));

    // data line
    s = (cfg.sectors > 1) ? 1 : 0;
    read_count(s, CNT_STUCK, stuck_before);
    start = env.cycle + 40;
    env.matrix.add_line_pulse(s, LINE_GROUP + 4, bin_time_ps(start * BINS_PER_CYCLE),
                              bin_time_ps((start + STUCK_CYCLES) * BINS_PER_CYCLE));
    env.wait_until(start + STUCK_CYCLES + 300);
    read_count(s, CNT_STUCK, stuck_after);
    if (stuck_after - stuck_before != 1)
      env.fail($sformatf("stuck-line count stepped by %0d for one stuck data line", stuck_after - stuck_before));
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Triggered mode under ring overflow
  // ---------------------------------------------------------------------------
  // Words every 5 ns fill the ring, since it must hold LATENCY + WINDOW
  // crossings. A trigger then reads crossings that lost records, and a
  // trigger after a LATENCY increase finds its window freed.
  task test_late_trigger();
    int       latency_old;
    int       latency_new;
    bit [7:0] late;
    longint   c;

    latency_old = cfg.small_build ? 110 : 480;
    latency_new = cfg.small_build ? 128 : 512;
    env.sb.set_lossy(1'b1);
    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(latency_old, 3);
    env.set_mode(MODE_TRIGGERED);
    dense_traffic(1'b1);
    env.matrix.start_all();
    // the first window crossings to lose records follow the fill
    run_for((latency_old + ring_fill() + 4) * CYCLES_PER_BC);

    c = current_xing() + 2;
    void'(trigger_at(xing_cycle(c) + 5));
    env.wait_until(xing_cycle(c) + 20);
    env.set_trg_cfg(latency_new, 4);
    c = current_xing() + 2;
    late = trigger_at(xing_cycle(c) + 7);
    env.sb.require_timeout(late);
    env.wait_until(xing_cycle(c + 60));
    void'(trigger_at(env.cycle + 3));
    run_for(30 * CYCLES_PER_BC);
    if (env.sink.overflow_headers == 0) env.fail("no header carried OVERFLOW, so the ring never overflowed");
    env.matrix.stop_all();
    dense_traffic(1'b0);
    env.drain();
  endtask

  // OVERFLOW on the header of each crossing that lost records, at the
  // largest latency.
  task test_trig_overflow();
    int     latency;
    longint c;

    latency = cfg.small_build ? 128 : 512;
    env.sb.set_lossy(1'b1);
    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(latency, 2);
    env.set_mode(MODE_TRIGGERED);
    dense_traffic(1'b1);
    env.matrix.start_all();
    run_for((latency + ring_fill() + 4) * CYCLES_PER_BC);
    for (int k = 0; k < 4; k++) begin
      c = current_xing() + 2;
      void'(trigger_at(xing_cycle(c) + int'(env.rng.range(0, 11))));
      run_for(5 * CYCLES_PER_BC);
    end
    if (env.sink.overflow_headers == 0) env.fail("no header carried OVERFLOW, so the ring never overflowed");
    env.matrix.stop_all();
    dense_traffic(1'b0);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Triggered mode, windows and queue
  // ---------------------------------------------------------------------------
  // BC resets under traffic, with windows that span a reset and a trigger in
  // the cycle of a pulse.
  task test_trig_bc_reset();
    longint sent;
    longint at;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(30, 3);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(40 * CYCLES_PER_BC);
    poisson_triggers(4.0e6, 1500, sent);

    at = env.cycle + 20;
    env.schedule_bc(at);
    void'(trigger_at(at));
    void'(trigger_at(at + 1));
    poisson_triggers(4.0e6, 1500, sent);

    env.write_ok(ADDR_BC_RST, 1);
    poisson_triggers(4.0e6, 1200, sent);

    // pulses in the last and first cycle of a crossing
    at = xing_cycle(current_xing() + 2) + CYCLES_PER_BC - 1;
    env.schedule_bc(at);
    void'(trigger_at(at - 1));
    env.wait_until(at + 1);
    env.schedule_bc(env.origin_cycle + 2 * CYCLES_PER_BC);
    poisson_triggers(4.0e6, 2000, sent);
    env.matrix.stop_all();
    run_for(60 * CYCLES_PER_BC);
    env.drain();
  endtask

  // Windows that overlap by one to three crossings, and two triggers in one
  // crossing.
  task test_trig_overlap();
    longint c;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(40, 4);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(50 * CYCLES_PER_BC);
    for (int round = 0; round < 6; round++) begin
      c = current_xing() + 2;
      void'(trigger_at(xing_cycle(c) + int'(env.rng.range(0, 11))));
      void'(trigger_at(xing_cycle(c + 1) + int'(env.rng.range(0, 11))));
      void'(trigger_at(xing_cycle(c + 3) + int'(env.rng.range(0, 5))));
      void'(trigger_at(xing_cycle(c + 3) + int'(env.rng.range(6, 11))));
      void'(trigger_at(xing_cycle(c + 6) + int'(env.rng.range(0, 11))));
      env.wait_until(xing_cycle(c + 20));
    end
    env.matrix.stop_all();
    run_for(60 * CYCLES_PER_BC);
    env.drain();
  endtask

  // LATENCY 1 to 4 with WINDOW 1 to 4, triggers in the last and first cycle
  // of a crossing, and reference edges at fine times 160 to 191.
  task test_trig_latency();
    longint c;
    int     fine;

    bring_up(1'b1, MODE_OFF);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    fine = 160;
    for (int latency = 1; latency <= 4; latency++) begin
      for (int window = 1; window <= 4; window++) begin
        env.set_trg_cfg(latency, window);
        // crossings freed under the old values stay clear of new windows
        run_for(10 * CYCLES_PER_BC);
        c = current_xing() + 7;
        for (int s = 0; s < cfg.sectors; s++) begin
          word_at_bin(s, env.crossing_bin(c - latency, fine));
          word_at_bin(s, env.crossing_bin(c + 1 - latency, BINS_PER_BC - 1));
        end
        fine = (fine == 190) ? 160 : fine + 1;
        void'(trigger_at(xing_cycle(c) + CYCLES_PER_BC - 1));
        void'(trigger_at(xing_cycle(c + 1)));
        void'(trigger_at(xing_cycle(c + 2) + CYCLES_PER_BC - 1));
        env.wait_until(xing_cycle(c + 8));
      end
    end
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
  endtask

  // Twenty triggers in consecutive cycles whose windows are still open, so
  // none can be served: the last four find the queue full.
  task test_trig_queue_full();
    longint c;
    longint lost_before;
    longint lost_after;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(1, 4);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(20 * CYCLES_PER_BC);
    for (int round = 0; round < 2; round++) begin
      read_count(0, CNT_LATE, lost_before);
      c = current_xing() + 2;
      for (int k = 0; k < 20; k++) void'(trigger_at(xing_cycle(c) + k));
      env.wait_until(xing_cycle(c + 40));
      read_count(0, CNT_LATE, lost_after);
      if (lost_after - lost_before != 4)
        env.fail($sformatf("late-trigger count stepped by %0d for 20 triggers on a 16-entry queue",
                           lost_after - lost_before));
      void'(trigger_at(env.cycle + 5));
      run_for(20 * CYCLES_PER_BC);
    end
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
  endtask

  // LATENCY 128, WINDOW 4, sixteen triggers in consecutive cycles with
  // i_ready low on 10% of cycles: no trigger may time out.
  task test_trig_burst();
    longint c;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(128, 4);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(140 * CYCLES_PER_BC);
    for (int round = 0; round < 3; round++) begin
      c = current_xing() + 2;
      for (int k = 0; k < 16; k++) void'(trigger_at(xing_cycle(c) + 3 + k));
      env.wait_until(xing_cycle(c + 80));
    end
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
    if (env.sink.timeout_headers != 0) env.fail($sformatf("%0d triggers timed out", env.sink.timeout_headers));
  endtask

  // ---------------------------------------------------------------------------
  // Mode changes
  // ---------------------------------------------------------------------------
  // Off, stream, triggered, off, triggered, stream, off, stream under rated
  // traffic with triggers throughout. The changes into triggered and into off
  // are written under a stalled output, so a stream backlog crosses them.
  task test_trig_mode();
    longint sent;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(8, 2);
    env.matrix.start_all();
    poisson_triggers(4.0e6, 600, sent);

    env.set_mode(MODE_STREAM);
    poisson_triggers(4.0e6, 1200, sent);

    env.sink.stall(env.cycle + 1, 500);
    run_for(200);
    env.set_mode(MODE_TRIGGERED);
    poisson_triggers(4.0e6, 1500, sent);
    run_for(20 * CYCLES_PER_BC);

    env.set_mode(MODE_OFF);
    poisson_triggers(4.0e6, 800, sent);

    env.set_mode(MODE_TRIGGERED);
    poisson_triggers(4.0e6, 1500, sent);
    run_for(20 * CYCLES_PER_BC);

    env.set_mode(MODE_STREAM);
    poisson_triggers(4.0e6, 1200, sent);

    env.sink.stall(env.cycle + 1, 500);
    run_for(200);
    env.set_mode(MODE_OFF);
    poisson_triggers(4.0e6, 800, sent);

    env.set_mode(MODE_STREAM);
    run_for(1000);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Eviction of triggers
  // ---------------------------------------------------------------------------
  // Triggers queued during an output stall well past the index span. The
  // last of them cannot have started and must end with a timeout header.
  // The stalled readout keeps its ring records, so the small ring fills
  // before the stall ends. Triggers every three crossings read the last 60
  // crossings of the stall and the first three after it, which must carry
  // OVERFLOW where records were dropped.
  task test_trig_stall_timeout();
    longint   sent;
    longint   hold;
    longint   c;
    longint   stall_end;
    bit [7:0] last;

    hold = (cfg.small_build ? 192 + 100 : 640 + 150) * CYCLES_PER_BC;
    env.sb.set_lossy(1'b1);
    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(20, 3);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(30 * CYCLES_PER_BC);
    poisson_triggers(4.0e6, 1000, sent);

    env.sink.stall(env.cycle + 1, hold);
    c = current_xing() + 3;
    for (int k = 0; k < 4; k++) last = trigger_at(xing_cycle(c + k) + int'(env.rng.range(0, 11)));
    env.sb.require_timeout(last);

    // windows from 60 crossings before the end of the stall to just after it
    stall_end = current_xing() + hold / CYCLES_PER_BC;
    for (longint s = stall_end - 40; s <= stall_end + 22; s += 3)
      void'(trigger_at(xing_cycle(s) + int'(env.rng.range(0, 11))));
    run_for(hold + 200);
    poisson_triggers(4.0e6, 1500, sent);
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
    if (cfg.small_build && env.sink.overflow_headers == 0)
      env.fail("no header carried OVERFLOW, so the stalled readout never filled the ring");
  endtask

  // The output stalls right after the first header of a trigger with a full
  // window, until the window is evicted: the readout ends with one timeout
  // header and no foreign records.
  task test_trig_evict_readout();
    longint   sent;
    longint   c;
    longint   limit;
    bit [7:0] victim;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(20, 4);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(30 * CYCLES_PER_BC);
    poisson_triggers(4.0e6, 1000, sent);

    // dense window crossings
    c = current_xing() + 4;
    env.wait_until(xing_cycle(c) - 20);
    dense_traffic(1'b1);
    env.wait_until(xing_cycle(c + 4) - 20);
    dense_traffic(1'b0);

    victim               = trigger_at(xing_cycle(c + 20) + 4);
    env.sink.watch_id    = victim;
    env.sink.watch_on    = 1'b1;
    env.sb.require_timeout(victim);
    limit = env.cycle + 2000;
    while (env.sink.watch_seen < 0 && env.cycle < limit) run_for(1);
    if (env.sink.watch_seen < 0) env.fail("the trigger's first header never left");
    env.sink.stall(env.cycle + 1, (cfg.small_build ? 192 + 60 : 640 + 60) * CYCLES_PER_BC);
    run_for((cfg.small_build ? 192 + 80 : 640 + 80) * CYCLES_PER_BC);
    poisson_triggers(4.0e6, 1500, sent);
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Timeout header with no later trigger
  // ---------------------------------------------------------------------------
  // A trigger whose window starts before the first triggered crossing, then
  // after three readouts one whose window was freed under a shorter LATENCY.
  // Each is the last trigger for a while, so no later readout can carry its
  // timeout header out. The datasheet gives no latency for the header, so the
  // bound is the model's TRIG_TOL, the time it allows a trigger to show at the
  // port.
  task await_timeout_header(bit [7:0] id, longint at);
    longint limit;
    limit = at + TRIG_TOL;
    while (env.sink.watch_seen < 0 && env.cycle < limit) run_for(1);
    env.sink.watch_on = 1'b0;
    if (env.sink.watch_seen < 0)
      env.fail($sformatf("no timeout header for trigger %0d within %0d cycles of its cycle %0d",
                         id, TRIG_TOL, at));
    else
      $display("test: timeout header of trigger %0d %0d cycles after it", id, env.sink.watch_seen - at);
  endtask

  function bit [7:0] lone_timeout_at(longint at);
    bit [7:0] id;
    id                  = trigger_at(at);
    env.sink.watch_type = 2'd3;
    env.sink.watch_id   = id;
    env.sink.watch_seen = -1;
    env.sink.watch_on   = 1'b1;
    env.sb.require_timeout(id);
    return id;
  endfunction

  task test_trig_lone_timeout();
    longint         c;
    longint         at;
    bit [7:0]       ids[2];
    dmp_model_epoch last;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(20, 2);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();

    // window before triggered mode
    c      = current_xing() + 2;
    at     = xing_cycle(c) + env.rng.range(0, 11);
    ids[0] = lone_timeout_at(at);
    await_timeout_header(ids[0], at);

    // readouts
    run_for(30 * CYCLES_PER_BC);
    for (int k = 0; k < 3; k++) begin
      void'(trigger_at(xing_cycle(current_xing() + 2) + env.rng.range(0, 11)));
      run_for(10 * CYCLES_PER_BC);
    end

    // window freed under LATENCY 20
    env.set_trg_cfg(40, 2);
    c      = current_xing() + 2;
    at     = xing_cycle(c) + env.rng.range(0, 11);
    ids[1] = lone_timeout_at(at);
    await_timeout_header(ids[1], at);
    env.matrix.stop_all();
    env.drain();

    // both predicted as timeouts, not accepted in place of a readout
    env.model.compute(env.cycle);
    last = env.model.epochs[$];
    foreach (ids[i]) begin
      bit predicted;
      predicted = 1'b0;
      foreach (last.trig_groups[g])
        if (last.trig_groups[g].id == ids[i] && last.trig_groups[g].timeout) predicted = 1'b1;
      if (!predicted) env.fail($sformatf("model predicts no timeout header for trigger %0d", ids[i]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Long gap between triggers
  // ---------------------------------------------------------------------------
  // Two triggers 36,000 crossings apart under sparse traffic, with the 16-bit
  // crossing sequence number wrapping between them. Rated traffic fills the
  // crossings around each trigger, and a few Poisson triggers follow.
  task test_trig_long_gap();
    localparam longint GAP_XINGS   = 36_000;
    localparam longint FIRST_XING  = 29_990;
    localparam real    SPARSE_RATE = 1.0e6;
    longint sent;
    longint first;
    longint second;

    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(20, 3);
    env.set_mode(MODE_TRIGGERED);
    cfg.rate = SPARSE_RATE;
    env.matrix.start_all();

    // first trigger
    env.wait_until(xing_cycle(FIRST_XING - 30));
    cfg.rate = 80.0e6;
    first = FIRST_XING;
    void'(trigger_at(xing_cycle(first) + int'(env.rng.range(0, 11))));
    env.wait_until(xing_cycle(first + 30));
    cfg.rate = SPARSE_RATE;

    // second trigger, past the wrap of the sequence number
    second = first + GAP_XINGS;
    env.wait_until(xing_cycle(second - 30));
    cfg.rate = 80.0e6;
    void'(trigger_at(xing_cycle(second) + int'(env.rng.range(0, 11))));
    env.wait_until(xing_cycle(second + 30));
    poisson_triggers(4.0e6, 600, sent);
    if (!(first < 65536 && second >= 65536 && second - first > 32768))
      env.fail($sformatf("triggers in crossings %0d and %0d do not span the wrap by more than 32,768", first, second));
    env.matrix.stop_all();
    run_for(30 * CYCLES_PER_BC);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Stream ring overflow
  // ---------------------------------------------------------------------------
  // Words every 5 ns with i_ready low for 120 crossings (small) or 480
  // (large) fill the ring before the index limit. Every crossing that lost
  // records must still send its header with OVERFLOW.
  task test_ring_full();
    longint hold;
    hold = (cfg.small_build ? 120 : 480) * CYCLES_PER_BC;
    env.sb.set_lossy(1'b1);
    bring_up(1'b1, MODE_STREAM);
    dense_traffic(1'b1);
    env.matrix.start_all();
    run_for(200);
    env.sink.stall(env.cycle + 1, hold);
    run_for(hold);
    env.matrix.stop_all();
    dense_traffic(1'b0);
    if (cfg.small_build) run_for(3000);
    else run_for(12000);
    if (env.sink.overflow_headers == 0) env.fail("no header carried OVERFLOW, so the ring never overflowed");
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  // Stream throughput and timing over one run of 10^6 words (+words=N).
  task test_target_stream();
    longint target;
    require_large();
    if (!$value$plusargs("words=%d", target)) target = 1_000_000;
    timing = new();
    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    while (env.matrix.total_words() < target) run_for(1000);
    env.drain();
  endtask

  // Triggered throughput at LATENCY 400, WINDOW 3 and triggers at 4 MHz
  // (+triggers=N, 2,000 by default).
  task test_target_trig();
    longint count;
    longint sent;
    require_large();
    if (!$value$plusargs("triggers=%d", count)) count = 2000;
    bring_up(1'b1, MODE_OFF);
    env.set_trg_cfg(400, 3);
    env.set_mode(MODE_TRIGGERED);
    env.matrix.start_all();
    run_for(410 * CYCLES_PER_BC);
    sent = 0;
    while (sent < count) poisson_triggers(4.0e6, 1200, sent);
    env.matrix.stop_all();
    run_for(20 * CYCLES_PER_BC);
    env.drain();
    $display("test: %0d triggers sent", sent);
  endtask

  // Prints one TARGET line per figure, after the scoreboard has run. A miss
  // counts as an error.
  function int report_targets(int sb_errors);
    int     misses;
    longint lost;
    longint overflow;
    misses = 0;

    if (name == "target_stream") begin
      real share;
      real rate;
      overflow = 0;
      foreach (env.sb.dut_count[key]) if (key % 8 == CNT_OVERFLOW) overflow += env.sb.dut_count[key];
      lost = env.matrix.total_words() - env.sb.records_matched;
      if (lost < 0) lost = 0;
      lost += overflow;
      $display("TARGET stream_words_lost %0d %s", lost, (lost == 0 && sb_errors == 0) ? "pass" : "miss");
      if (lost != 0 || sb_errors != 0) misses++;

      timing.compute(env);
      share = (timing.words > 0) ? 100.0 * timing.within_one / timing.words : 0.0;
      rate  = (timing.words > 0) ? real'(timing.bcid_errors) / timing.words : 1.0;
      $display("test: timing over %0d words, %0d within one bin, %0d BCID errors (%0d of them without a record)",
               timing.words, timing.within_one, timing.bcid_errors, timing.unmatched);
      $display("TARGET fine_time_within_one_bin %0.3f%% %s", share, (share >= 99.5) ? "pass" : "miss");
      $display("TARGET bcid_error_rate %0.2e %s", rate, (rate <= 1.0e-4) ? "pass" : "miss");
      if (share < 99.5) misses++;
      if (rate > 1.0e-4) misses++;
      if (timing.words < 1_000_000) begin
        $display("ERROR test: the timing target needs at least 10^6 words, %0d were sent", timing.words);
        misses++;
      end
    end

    if (name == "target_trig") begin
      lost = env.sb.timeout_headers + sb_errors;
      $display("TARGET trig_matched_lost %0d %s", lost, (lost == 0 && sb_errors == 0) ? "pass" : "miss");
      if (lost != 0 || sb_errors != 0) misses++;
    end
    return misses;
  endfunction
endclass
