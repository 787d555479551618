// =============================================================================
// dmp_env_tests_cal.svh : injection, calibration, register and target tests
// =============================================================================

class dmp_cal_tests;
  // register map
  localparam int unsigned REG_TRG_CFG    = 'h00010;
  localparam int unsigned REG_ASM_CFG    = 'h00014;
  localparam int unsigned REG_EXT_CFG    = 'h00018;
  localparam int unsigned REG_INJ_CFG    = 'h0001C;
  localparam int unsigned REG_INJ_CTRL   = 'h00020;
  localparam int unsigned REG_INJ_STAT   = 'h00024;
  localparam int unsigned REG_CAL_CTRL   = 'h00028;
  localparam int unsigned REG_CAL_STAT   = 'h0002C;
  localparam int unsigned REG_CAL_RANGE  = 'h00030;
  localparam int unsigned REG_STUCK_STAT = 'h00040;
  localparam int unsigned REG_CAL_EMPTY  = 'h00050;
  localparam int unsigned REG_CAL_HIST   = 'h10000;

  // status bits
  localparam int unsigned STAT_BUSY      = 'h1;
  localparam int unsigned STAT_DONE      = 'h2;
  localparam int unsigned STAT_REFUSED   = 'h4;

  localparam int          PERIOD         = 480;
  localparam int          WIDTH          = 8;
  localparam int          DAILY_PULSES   = 90;
  localparam int          SCAN_GROUPS    = 64;
  localparam real         BIN_PS         = 3125.0 / 24.0;
  localparam int          HIST_BINS      = 66;

  dmp_env         env;
  dmp_env_cfg     cfg;
  dmp_inj_monitor mon;
  dmp_cal_model   cal;
  int             hist_words;
  int             ofs[MAX_SECTORS][NUM_LINES];
  longint         last_load_seen;

  // ---------------------------------------------------------------------------
  // Settings per test
  // ---------------------------------------------------------------------------
  function bit owns(string name);
    case (name)
      "cal_daily", "cal_skew", "cal_range", "cal_two_words", "cal_refused", "cal_regs",
      "inj_cases", "cal_reset", "cal_booking", "analog_scan", "scan_overflow", "integrity": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit configure(string name, dmp_env_cfg cfg);
    if (name == "cal_booking") cfg.jitter_rms_ps = 0;
    return owns(name);
  endfunction

  // monitor, predictor and offsets
  task attach(dmp_env env);
    this.env   = env;
    this.cfg   = env.cfg;
    mon        = new(env);
    cal        = new(env.model);
    hist_words = cfg.small_build ? 391 : 1564;
    foreach (ofs[s, l]) ofs[s][l] = OFFSET_CENTRE;
    mon.start();
  endtask

  task run(dmp_env env, string name);
    attach(env);
    case (name)
      "cal_daily":     test_daily();
      "cal_skew":      test_skew();
      "cal_range":     test_range();
      "cal_two_words": test_two_words();
      "cal_refused":   test_refused();
      "cal_regs":      test_regs();
      "inj_cases":     test_inj_cases();
      "cal_reset":     test_cal_reset();
      "cal_booking":   test_booking();
      "analog_scan":   test_analog_scan();
      "scan_overflow": test_scan_overflow();
      "integrity":     test_integrity();
      default:         env.fail({"unknown test ", name});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  function int unsigned hist_addr(int s, int l, int b);
    return REG_CAL_HIST + 32'h4000 * s + 32'h200 * l + 4 * b;
  endfunction

  task write_timed(int unsigned addr, int unsigned data, output longint done_cycle, output bit slverr);
    dmp_apb_request request;
    request = env.apb.post(1'b1, addr, data);
    env.wait_done(request);
    done_cycle = request.done_cycle;
    slverr     = request.slverr;
  endtask

  task expect_read(int unsigned addr, int unsigned expected, string what, int unsigned mask = '1);
    int unsigned value;
    env.read_ok(addr, value);
    if ((value & mask) != (expected & mask))
      env.fail($sformatf("%s at %05h: expected %08h, read %08h (mask %08h)", what, addr, expected, value, mask));
  endtask

  task expect_refused(bit write, int unsigned addr, int unsigned data, string what);
    bit          slverr;
    int unsigned value;
    if (write) env.write(addr, data, slverr);
    else env.read(addr, value, slverr);
    if (!slverr) env.fail($sformatf("%s %s %05h not refused", what, write ? "write of" : "read of", addr));
  endtask

  task set_ofs(int s, int l, int value);
    env.write_ok(cal_ofs_addr(s, l), value);
    ofs[s][l] = value;
  endtask

  // ---------------------------------------------------------------------------
  // Bring-up and skews
  // ---------------------------------------------------------------------------
  task bring_up();
    env.wait_release();
    env.wait_cycles(4);
    env.check_id();
    env.wait_cycles(2 * CYCLES_PER_BC);
  endtask

  function int bins_to_ps(real amount);
    return int'(amount * BIN_PS);
  endfunction

  // Line skews of d bins around a reference skew, both parity lines at the
  // extremes of the range.
  function void skews_around(int s, int ref_ps, int max_bins);
    env.matrix.skew_ps[s][LINE_REF] = ref_ps;
    for (int l = 1; l < NUM_LINES; l++)
      env.matrix.skew_ps[s][l] = ref_ps + bins_to_ps(env.rng.range(-max_bins, max_bins));
    env.matrix.skew_ps[s][LINE_PARITY_A] = ref_ps + bins_to_ps(max_bins);
    env.matrix.skew_ps[s][LINE_PARITY_B] = ref_ps - bins_to_ps(max_bins);
    env.matrix.skew_ps[s][LINE_GROUP]    = ref_ps + bins_to_ps(-max_bins);
    env.matrix.skew_ps[s][LINE_FLAG]     = ref_ps + bins_to_ps(max_bins);
  endfunction

  // ---------------------------------------------------------------------------
  // Injection train
  // ---------------------------------------------------------------------------
  task inj_train(int count, int period, int width);
    longint      w;
    bit          slverr;
    int          first;
    int unsigned value;
    bit          busy_seen;
    longint      limit;

    env.write_ok(REG_INJ_CFG, (period << 16) | width);
    first = mon.rise_cycles.size();
    write_timed(REG_INJ_CTRL, (count << 16) | 1, w, slverr);
    if (slverr) env.fail("INJ_CTRL START refused");

    limit = env.cycle + longint'(count + 2) * period + 1000;
    busy_seen = 1'b0;
    forever begin
      env.read_ok(REG_INJ_STAT, value);
      if ((value & STAT_BUSY) != 0) busy_seen = 1'b1;
      if ((value & STAT_DONE) != 0) break;
      if (env.cycle > limit) begin
        env.fail("INJ_STAT.DONE never rose");
        break;
      end
      env.wait_cycles(period / 2);
    end
    if (count > 0 && !busy_seen) env.fail("INJ_STAT.BUSY never seen during the train");
    env.wait_cycles(2 * period);
    if (value != ((count << 16) | STAT_DONE)) env.fail($sformatf("INJ_STAT reads %08h after the train", value));

    check_pulses(first, count, w, period, width);
    $display("test: injection train of %0d pulses from cycle %0d checked", count, w + 1);
  endtask

  // ---------------------------------------------------------------------------
  // Calibration
  // ---------------------------------------------------------------------------
  // Starts a calibration, waits for DONE, predicts and checks the results.
  task calibrate(int pulses, bit manual, int period = PERIOD);
    longint      w;
    bit          slverr;
    int          first;
    int unsigned value;
    longint      limit;
    bit          busy_seen;
    longint      p1;
    longint      last;

    first = mon.rise_cycles.size();
    write_timed(REG_CAL_CTRL, (pulses << 8) | (manual << 1) | 1, w, slverr);
    if (slverr) env.fail("CAL_CTRL START refused with o_pslverr");

    limit     = env.cycle + hist_words + longint'(pulses + 4) * period + 20000;
    busy_seen = 1'b0;
    forever begin
      dmp_apb_request request;
      request = env.apb.post(1'b0, REG_CAL_STAT, 0);
      env.wait_done(request);
      value = request.rdata;
      if ((value & STAT_BUSY) != 0) busy_seen = 1'b1;
      if ((value & STAT_DONE) != 0) begin
        last_load_seen = request.done_cycle;
        break;
      end
      if (env.cycle > limit) begin
        env.fail("CAL_STAT.DONE never rose");
        return;
      end
      env.wait_cycles(32);
    end
    if (!busy_seen) env.fail("CAL_STAT.BUSY never seen");

    if (mon.rise_cycles.size() - first != pulses) begin
      env.fail($sformatf("calibration fired %0d pulses, expected %0d", mon.rise_cycles.size() - first, pulses));
      if (mon.rise_cycles.size() == first) return;
    end
    p1 = mon.rise_cycles[first];
    if (p1 != w + 1 + hist_words)
      env.fail($sformatf("first calibration pulse in cycle %0d, expected %0d", p1, w + 1 + hist_words));
    for (int k = 1; first + k < mon.rise_cycles.size(); k++)
      if (mon.rise_cycles[first+k] != p1 + longint'(k) * period)
        env.fail($sformatf("calibration pulse %0d in cycle %0d, expected %0d", k, mon.rise_cycles[first+k],
                           p1 + longint'(k) * period));
    last = mon.rise_cycles[$] + period - 16;

    cal.extract(env.release_cycle, 4);
    cal.book(p1, last);
    cal.offset_pass(ofs, manual);
    cal.summary();
    if (!manual) begin
      cal.load_into(last_load_seen);
      foreach (ofs[s, l]) ofs[s][l] = cal.offset_after[s][l];
    end
    check_results();
  endtask

  task check_results();
    expect_read(REG_CAL_STAT, cal.stat_done(), "CAL_STAT");
    for (int s = 0; s < cfg.sectors; s++) begin
      expect_read(REG_CAL_RANGE + 4 * s, cal.range_lines[s], "CAL_RANGE");
      expect_read(REG_CAL_EMPTY + 4 * s, cal.empty_lines[s], "CAL_EMPTY");
      for (int l = 0; l < NUM_LINES; l++)
        expect_read(cal_ofs_addr(s, l), ofs[s][l], $sformatf("CAL_OFS[%0d][%0d]", s, l));
    end
  endtask

  task check_hist(int lines[$]);
    int unsigned value;
    int          bad;
    bad = 0;
    for (int s = 0; s < cfg.sectors; s++) begin
      foreach (lines[i]) begin
        for (int b = 0; b < HIST_BINS; b++) begin
          env.read_ok(hist_addr(s, lines[i], b), value);
          if (value != cal.hist[s][lines[i]][b]) begin
            bad++;
            if (bad <= 10)
              env.fail($sformatf("CAL_HIST[%0d][%0d][%0d] reads %0d, expected %0d", s, lines[i], b, value,
                                 cal.hist[s][lines[i]][b]));
          end
        end
      end
    end
    if (bad > 10) env.fail($sformatf("%0d histogram bins differ in all", bad));
  endtask

  function void hist_lines(ref int lines[$]);
    lines = '{LINE_GROUP, LINE_PATTERN, LINE_PARITY_A, LINE_PARITY_B, LINE_FLAG};
    lines.push_back(int'(env.rng.range(2, 12)));
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  task counted_losses(output longint total);
    int unsigned value;
    total = 0;
    for (int s = 0; s < cfg.sectors; s++) begin
      env.read_ok(err_cnt_addr(s, 2), value);
      total += value;
      env.read_ok(err_cnt_addr(s, 5), value);
      total += value;
    end
  endtask

  // Every clean record rebuilds a word, and every word not rebuilt is flagged
  // or counted.
  task check_stream(longint from_bin, output dmp_integrity_t r);
    longint counted;
    r = mon.integrity(from_bin, 32);
    counted_losses(counted);
    $display("test: words %0d exact %0d flagged %0d missing %0d wrong %0d, overflow and lost counts %0d",
             r.words, r.exact, r.flagged, r.missing, r.wrong, counted);
    if (r.wrong > 0) env.fail($sformatf("%0d clean records rebuild no word that was sent", r.wrong));
    if (r.missing > counted) env.fail($sformatf("%0d words neither rebuilt nor flagged, %0d counted", r.missing, counted));
  endtask

  task stream_traffic(longint words);
    longint target;
    env.set_mode(MODE_STREAM);
    env.wait_cycles(4 * CYCLES_PER_BC);
    target = env.matrix.total_words() + words;
    env.matrix.start_all();
    while (env.matrix.total_words() < target) env.wait_cycles(100);
    env.drain();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // The DAQ's daily calls: a 90-pulse train, then calibration with automatic
  // load, then with MANUAL set, then a stream run on the loaded offsets.
  task test_daily();
    int             lines[$];
    dmp_integrity_t r;
    longint         from_bin;

    bring_up();
    mon.calibration_words(1);
    inj_train(DAILY_PULSES, PERIOD, WIDTH);

    calibrate(DAILY_PULSES, 1'b0);
    hist_lines(lines);
    check_hist(lines);

    // MANUAL leaves the offsets alone
    calibrate(DAILY_PULSES, 1'b1);
    check_hist(lines);

    mon.groups.delete();
    from_bin = (env.cycle + 20) * BINS_PER_CYCLE;
    stream_traffic(cfg.small_build ? 1500 : 4000);
    check_stream(from_bin, r);
  endtask

  // Skews of up to 23 bins either side of the reference on every line.
  task test_skew();
    int             lines[$];
    dmp_integrity_t r;
    longint         from_bin;

    for (int s = 0; s < MAX_SECTORS; s++) skews_around(s, 3000, 23);
    bring_up();
    mon.calibration_words(1);
    calibrate(DAILY_PULSES, 1'b0);
    lines = '{LINE_GROUP, LINE_PARITY_A, LINE_PARITY_B, LINE_FLAG};
    check_hist(lines);
    if (cal.any_range()) env.fail("a line within 23 bins was reported out of range");

    mon.groups.delete();
    from_bin = (env.cycle + 20) * BINS_PER_CYCLE;
    stream_traffic(cfg.small_build ? 1500 : 4000);
    check_stream(from_bin, r);
    if (r.exact != r.words) env.fail($sformatf("%0d of %0d words not rebuilt after calibration", r.words - r.exact, r.words));
  endtask

  // Lines beyond the deskew range: late and early counters, and results
  // beyond 0 or 63 with the reference offset moved.
  task test_range();
    int             lines[$];
    dmp_integrity_t r;
    longint         from_bin;
    int             ref_ofs[4];

    ref_ofs = '{20, 32, 45, 20};
    for (int s = 0; s < MAX_SECTORS; s++) begin
      skews_around(s, 5000, 15);
      env.matrix.skew_ps[s][5]  = 5000 + bins_to_ps(36.4);   // late counter
      env.matrix.skew_ps[s][9]  = 5000 - bins_to_ps(34.4);   // early counter
      env.matrix.skew_ps[s][14] = 5000 + bins_to_ps(26.4);   // 20 + 31 - 57 < 0
      env.matrix.skew_ps[s][17] = 5000 - bins_to_ps(20.4);   // 45 + 31 - 11 > 63
    end
    bring_up();
    for (int s = 0; s < cfg.sectors; s++) set_ofs(s, LINE_REF, ref_ofs[s]);
    env.wait_cycles(2 * CYCLES_PER_BC);

    mon.calibration_words(1);
    calibrate(DAILY_PULSES, 1'b0);
    lines = '{5, 9, 14, 17};
    check_hist(lines);
    for (int s = 0; s < cfg.sectors; s++) begin
      if (!cal.range_lines[s][5] || !cal.range_lines[s][9])
        env.fail($sformatf("stimulus: sector %0d lines 5 and 9 not predicted out of range", s));
      if (cal.offset_after[s][5] != 0 || cal.offset_after[s][9] != 63)
        env.fail($sformatf("stimulus: sector %0d saturation not predicted", s));
    end

    mon.groups.delete();
    from_bin = (env.cycle + 20) * BINS_PER_CYCLE;
    stream_traffic(cfg.small_build ? 1500 : 4000);
    check_stream(from_bin, r);
  endtask

  // Two calibration words 5 ns apart on some pulses or sectors. Both are
  // skipped, and the histograms hold the single words only.
  task test_two_words();
    int     lines[$];
    int     doubled;
    int     expected_skips;
    int     total;

    bring_up();
    if (cfg.small_build) begin
      mon.calibration_words(1);
      mon.groups_odd = mon.groups;
      mon.add_group(mon.groups_odd, 0, CAL_GROUP, CAL_PATTERN, 1'b1);
      doubled = DAILY_PULSES / 2;
      expected_skips = 2 * doubled;
    end else begin
      mon.calibration_words(1);
      mon.add_group(mon.groups, 0, CAL_GROUP, CAL_PATTERN, 1'b1);
      mon.add_group(mon.groups, 2, CAL_GROUP, CAL_PATTERN, 1'b1);
      expected_skips = 2 * 2 * DAILY_PULSES;
    end
    calibrate(DAILY_PULSES, 1'b0);
    if (cal.skips != expected_skips)
      env.fail($sformatf("stimulus: predictor skips %0d, pulses give %0d", cal.skips, expected_skips));

    for (int s = 0; s < cfg.sectors; s++) begin
      int singles;
      singles = cfg.small_build ? DAILY_PULSES - doubled : ((s == 0 || s == 2) ? 0 : DAILY_PULSES);
      for (int l = 1; l < NUM_LINES; l++) begin
        total = 0;
        for (int b = 0; b < HIST_BINS; b++) total += cal.hist[s][l][b];
        if (total != singles)
          env.fail($sformatf("stimulus: sector %0d line %0d predicts %0d pairs, %0d single words", s, l, total, singles));
      end
    end
    hist_lines(lines);
    check_hist(lines);
  endtask

  // Two calibration words per sector and pulse, with reference edges 63, 64,
  // 65 and 80 bins apart in turn and no jitter. Within 64 bins both are
  // skipped. Beyond, both are booked, and the second reference also pairs with
  // edges of the first word.
  task test_booking();
    int lines[$];
    int close_pulses;

    for (int s = 0; s < MAX_SECTORS; s++) env.matrix.skew_ps[s][LINE_REF] = 0;
    bring_up();
    mon.calibration_words(2);
    mon.pair_bins = '{63, 64, 65, 80};
    calibrate(40, 1'b0);
    close_pulses = 20;
    if (cal.skips != 2 * close_pulses * cfg.sectors)
      env.fail($sformatf("stimulus: predictor skips %0d, pulses give %0d", cal.skips, 2 * close_pulses * cfg.sectors));
    for (int l = 1; l < NUM_LINES; l++) lines.push_back(l);
    check_hist(lines);
  endtask

  // Refused settings and the injection control cases.
  task test_refused();
    longint      w;
    bit          slverr;
    int          first;
    int unsigned value;
    int unsigned stat_before;

    bring_up();
    mon.calibration_words(1);

    // INJ_CFG width rules
    expect_refused(1'b1, REG_INJ_CFG, (PERIOD << 16) | 0, "WIDTH 0");
    expect_refused(1'b1, REG_INJ_CFG, (PERIOD << 16) | PERIOD, "WIDTH = PERIOD");
    expect_refused(1'b1, REG_INJ_CFG, (100 << 16) | 200, "WIDTH > PERIOD");
    expect_read(REG_INJ_CFG, 32'h01E0_0008, "INJ_CFG after refused writes");

    // period under 256
    env.write_ok(REG_INJ_CFG, (255 << 16) | WIDTH);
    first = mon.rise_cycles.size();
    write_timed(REG_CAL_CTRL, (4 << 8) | 1, w, slverr);
    if (slverr) env.fail("CAL_CTRL START with PERIOD 255 answered with o_pslverr");
    env.wait_cycles(hist_words + 8 * 255);
    expect_read(REG_CAL_STAT, STAT_REFUSED, "CAL_STAT after START with PERIOD 255");
    if (mon.rise_cycles.size() != first) env.fail("a refused calibration fired pulses");

    // PULSES 0
    env.write_ok(REG_INJ_CFG, (PERIOD << 16) | WIDTH);
    write_timed(REG_CAL_CTRL, 1, w, slverr);
    env.wait_cycles(hist_words + 1000);
    expect_read(REG_CAL_STAT, STAT_REFUSED, "CAL_STAT after START with PULSES 0");
    if (mon.rise_cycles.size() != first) env.fail("a calibration of 0 pulses fired pulses");

    // period 256 is accepted
    env.write_ok(REG_INJ_CFG, (256 << 16) | WIDTH);
    calibrate(6, 1'b0, 256);

    // a refused START leaves the results alone
    env.write_ok(REG_INJ_CFG, (200 << 16) | WIDTH);
    write_timed(REG_CAL_CTRL, (4 << 8) | 1, w, slverr);
    env.wait_cycles(200);
    expect_read(REG_CAL_STAT, (cal.stat_done() & ~STAT_DONE) | STAT_REFUSED, "CAL_STAT after a refused START");
    check_results_keep();

    // START during a calibration and during a train is ignored
    env.write_ok(REG_INJ_CFG, (PERIOD << 16) | WIDTH);
    first = mon.rise_cycles.size();
    write_timed(REG_CAL_CTRL, (3 << 8) | 3, w, slverr);
    env.wait_cycles(100);
    env.write_ok(REG_CAL_CTRL, (9 << 8) | 1);
    env.write_ok(REG_INJ_CTRL, (9 << 16) | 1);
    wait_cal_done(hist_words + 10 * PERIOD);
    if (mon.rise_cycles.size() - first != 3)
      env.fail($sformatf("START during a calibration: %0d pulses, expected 3", mon.rise_cycles.size() - first));
    expect_read(REG_CAL_CTRL, 9 << 8, "CAL_CTRL PULSES reads the last value written", 32'hFFFF);
    expect_read(REG_INJ_STAT, (3 << 16) | STAT_DONE, "INJ_STAT after the calibration train");

    first = mon.rise_cycles.size();
    write_timed(REG_INJ_CTRL, (5 << 16) | 1, w, slverr);
    env.wait_cycles(50);
    env.read_ok(REG_CAL_STAT, stat_before);
    env.write_ok(REG_CAL_CTRL, (2 << 8) | 1);
    env.write_ok(REG_INJ_CTRL, (7 << 16) | 1);
    env.wait_cycles(6 * PERIOD);
    if (mon.rise_cycles.size() - first != 5)
      env.fail($sformatf("START during a train: %0d pulses, expected 5", mon.rise_cycles.size() - first));
    expect_read(REG_CAL_STAT, stat_before, "CAL_STAT after START during a train");

    // COUNT 0
    first = mon.rise_cycles.size();
    write_timed(REG_INJ_CTRL, 1, w, slverr);
    env.wait_cycles(PERIOD);
    expect_read(REG_INJ_STAT, STAT_DONE, "INJ_STAT after COUNT 0");
    if (mon.rise_cycles.size() != first) env.fail("COUNT 0 fired a pulse");

    // STOP while a train runs, and STOP with START in one write
    write_timed(REG_INJ_CTRL, (20 << 16) | 1, w, slverr);
    env.wait_until(w + 4 * PERIOD + 3);
    write_timed(REG_INJ_CTRL, (20 << 16) | 3, w, slverr);
    env.wait_cycles(2 * PERIOD);
    expect_read(REG_INJ_STAT, (5 << 16) | STAT_DONE, "INJ_STAT after STOP in pulse 4");
    if (mon.rise_cycles.size() - first != 5)
      env.fail($sformatf("STOP in pulse 4: %0d pulses, expected 5", mon.rise_cycles.size() - first));
    if (mon.widths.size() > 0 && mon.widths[$] != WIDTH) env.fail("the pulse cut by STOP was not completed");
    expect_read(REG_INJ_CTRL, 20 << 16, "INJ_CTRL reads COUNT, START and STOP 0");

    // STOP with no train running, then START with STOP in one write starts
    env.write_ok(REG_INJ_CTRL, (2 << 16) | 2);
    first = mon.rise_cycles.size();
    env.write_ok(REG_INJ_CTRL, (2 << 16) | 3);
    env.wait_cycles(3 * PERIOD);
    if (mon.rise_cycles.size() - first != 2)
      env.fail($sformatf("START with STOP and no train: %0d pulses, expected 2", mon.rise_cycles.size() - first));
  endtask

  task check_results_keep();
    for (int s = 0; s < cfg.sectors; s++) begin
      expect_read(REG_CAL_RANGE + 4 * s, cal.range_lines[s], "CAL_RANGE kept");
      expect_read(REG_CAL_EMPTY + 4 * s, cal.empty_lines[s], "CAL_EMPTY kept");
      for (int l = 0; l < NUM_LINES; l++) expect_read(cal_ofs_addr(s, l), ofs[s][l], "CAL_OFS kept");
    end
  endtask

  task wait_cal_done(longint cycles);
    int unsigned value;
    longint      limit;
    limit = env.cycle + cycles + 20000;
    forever begin
      env.read_ok(REG_CAL_STAT, value);
      if ((value & STAT_DONE) != 0) return;
      if (env.cycle > limit) begin
        env.fail("CAL_STAT.DONE never rose");
        return;
      end
      env.wait_cycles(64);
    end
  endtask

  // INJ_CFG written during a train, INJ_STAT in mid-train, and STOP during a
  // calibration.
  task test_inj_cases();
    longint      w;
    bit          slverr;
    int          first;
    int unsigned value;

    bring_up();
    mon.calibration_words(1);

    env.write_ok(REG_INJ_CFG, (300 << 16) | 5);
    first = mon.rise_cycles.size();
    write_timed(REG_INJ_CTRL, (6 << 16) | 1, w, slverr);
    env.wait_until(w + 2 * 300 + 100);
    env.write_ok(REG_INJ_CFG, (400 << 16) | 12);
    env.wait_until(w + 3 * 300 + 150);
    env.read_ok(REG_INJ_STAT, value);
    if (value != ((4 << 16) | STAT_BUSY)) env.fail($sformatf("INJ_STAT reads %08h in mid-train, expected %08h", value, (4 << 16) | STAT_BUSY));
    env.wait_until(w + 7 * 300);
    check_pulses(first, 6, w, 300, 5);

    inj_train(3, 400, 12);

    // STOP during a calibration is ignored
    env.write_ok(REG_INJ_CFG, (PERIOD << 16) | WIDTH);
    fork
      begin
        env.wait_cycles(hist_words + 3 * PERIOD);
        env.write_ok(REG_INJ_CTRL, 2);
      end
    join_none
    calibrate(6, 1'b1);
  endtask

  task check_pulses(int first, int count, longint w, int period, int width);
    if (mon.rise_cycles.size() - first != count)
      env.fail($sformatf("o_inj fired %0d pulses, expected %0d", mon.rise_cycles.size() - first, count));
    for (int k = 0; k < count && first + k < mon.rise_cycles.size(); k++) begin
      if (mon.rise_cycles[first+k] != w + 1 + longint'(k) * period)
        env.fail($sformatf("pulse %0d rose in cycle %0d, expected %0d", k, mon.rise_cycles[first+k],
                           w + 1 + longint'(k) * period));
      if (first + k < mon.widths.size() && mon.widths[first+k] != width)
        env.fail($sformatf("pulse %0d was %0d cycles wide, expected %0d", k, mon.widths[first+k], width));
    end
  endtask

  // Reset in the middle of a calibration's pulses. A read whose setup phase
  // lies in the last reset cycle sees CAL_STAT cleared, no pulse follows,
  // and the histograms and offsets are back at their reset values. Then a
  // calibration in stream mode, whose words are streamed as records.
  task test_cal_reset();
    dmp_apb_request request;
    longint         w;
    bit             slverr;
    longint         from;
    longint         release_at;
    int             pulses_at_reset;
    int             lines[$];
    dmp_integrity_t r;
    longint         from_bin;

    bring_up();
    mon.calibration_words(1);
    calibrate(8, 1'b0);
    write_timed(REG_CAL_CTRL, (DAILY_PULSES << 8) | 1, w, slverr);
    env.wait_until(w + hist_words + 10 * PERIOD + env.rng.range(0, PERIOD - 1));

    from       = env.cycle + 5;
    release_at = from + 20 + env.rng.range(0, 11);
    env.schedule_reset(from, release_at - from);
    $display("test: reset in cycles %0d to %0d", from, release_at - 1);
    request             = env.apb.post(1'b0, REG_CAL_STAT, 0);
    request.not_before  = release_at - 1;
    request.in_reset_ok = 1'b1;
    env.wait_done(request);
    if (request.setup_cycle != release_at - 1)
      env.fail($sformatf("setup phase in cycle %0d, not in the last reset cycle %0d", request.setup_cycle, release_at - 1));
    if (request.slverr || request.rdata != 0)
      env.fail($sformatf("CAL_STAT reads %08h (error %0d) in the first access after reset", request.rdata, request.slverr));
    pulses_at_reset = mon.rise_cycles.size();
    foreach (ofs[s, l]) ofs[s][l] = OFFSET_CENTRE;

    expect_read(REG_INJ_STAT, 0, "INJ_STAT after reset");
    expect_read(REG_INJ_CFG, 32'h01E0_0008, "INJ_CFG after reset");
    expect_read(REG_CAL_CTRL, 0, "CAL_CTRL after reset");
    for (int s = 0; s < cfg.sectors; s++) begin
      expect_read(REG_CAL_RANGE + 4 * s, 0, "CAL_RANGE after reset");
      expect_read(REG_CAL_EMPTY + 4 * s, 0, "CAL_EMPTY after reset");
      for (int l = 0; l < NUM_LINES; l++) expect_read(cal_ofs_addr(s, l), OFFSET_CENTRE, "CAL_OFS after reset");
      for (int l = 1; l < NUM_LINES; l += 2) begin
        int b;
        b = cal.median[s][l];
        if (b < 0) b = 31;
        expect_read(hist_addr(s, l, b), 0, "CAL_HIST after reset");
      end
    end
    env.wait_cycles(3 * PERIOD);
    if (mon.rise_cycles.size() != pulses_at_reset) env.fail("o_inj pulsed after a reset in mid-calibration");
    expect_read(REG_CAL_STAT, 0, "CAL_STAT after reset");

    env.set_mode(MODE_STREAM);
    calibrate(20, 1'b0);
    hist_lines(lines);
    check_hist(lines);

    mon.groups.delete();
    from_bin = (env.cycle + 20) * BINS_PER_CYCLE;
    stream_traffic(cfg.small_build ? 1500 : 4000);
    check_stream(from_bin, r);
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task test_regs();
    int unsigned value;
    int          sectors;
    int          max_latency;
    longint      w;
    bit          slverr;

    sectors     = cfg.sectors;
    max_latency = cfg.small_build ? 128 : 512;
    bring_up();

    // reset values
    expect_read(ADDR_MODE, 0, "MODE reset");
    expect_read(REG_TRG_CFG, 32'h0001_0064, "TRG_CFG reset");
    expect_read(REG_ASM_CFG, 32'h0000_204C, "ASM_CFG reset");
    expect_read(REG_EXT_CFG, 32'h03C0_0004, "EXT_CFG reset");
    expect_read(REG_INJ_CFG, 32'h01E0_0008, "INJ_CFG reset");
    expect_read(REG_INJ_CTRL, 0, "INJ_CTRL reset");
    expect_read(REG_INJ_STAT, 0, "INJ_STAT reset");
    expect_read(REG_CAL_CTRL, 0, "CAL_CTRL reset");
    expect_read(REG_CAL_STAT, 0, "CAL_STAT reset");
    for (int s = 0; s < sectors; s++) begin
      expect_read(REG_CAL_RANGE + 4 * s, 0, "CAL_RANGE reset");
      expect_read(REG_STUCK_STAT + 4 * s, 0, "STUCK_STAT reset");
      expect_read(REG_CAL_EMPTY + 4 * s, 0, "CAL_EMPTY reset");
      for (int f = 0; f < NUM_COUNTERS; f++) expect_read(err_cnt_addr(s, f), 0, "ERR_CNT reset");
      for (int l = 0; l < NUM_LINES; l++) expect_read(cal_ofs_addr(s, l), 32, "CAL_OFS reset");
      for (int b = 0; b < 66; b += 13) expect_read(hist_addr(s, 1 + (b % 23), b), 0, "CAL_HIST reset");
    end

    // read and write, bits not listed read 0
    env.write_ok(REG_TRG_CFG, 32'hFFF3_FC00 | (3 << 16) | 77);
    expect_read(REG_TRG_CFG, (3 << 16) | 77, "TRG_CFG written");
    env.write_ok(REG_TRG_CFG, (4 << 16) | max_latency);
    expect_read(REG_TRG_CFG, (4 << 16) | max_latency, "TRG_CFG at maximum latency");
    env.write_ok(REG_TRG_CFG, 32'h0001_0064);
    env.write_ok(REG_INJ_CFG, 32'h0300_0010);
    expect_read(REG_INJ_CFG, 32'h0300_0010, "INJ_CFG written");
    env.write_ok(REG_INJ_CFG, 32'h01E0_0008);
    env.write_ok(REG_INJ_CTRL, 32'h005A_FFFC);
    expect_read(REG_INJ_CTRL, 32'h005A_0000, "INJ_CTRL COUNT written, no START");
    env.write_ok(REG_CAL_CTRL, 32'hFFFF_5A02);
    expect_read(REG_CAL_CTRL, 32'h0000_5A02, "CAL_CTRL written, no START");
    env.write_ok(REG_CAL_CTRL, 0);
    for (int s = 0; s < sectors; s++) begin
      set_ofs(s, 7, 32'hFFFF_FFC0 | 17);
      ofs[s][7] = 17;
      expect_read(cal_ofs_addr(s, 7), 17, "CAL_OFS written");
      set_ofs(s, 7, 32);
    end
    expect_read(REG_INJ_STAT, 0, "INJ_STAT after the writes");

    // read-only registers ignore writes without error
    env.write_ok(ADDR_ID, 0);
    expect_read(ADDR_ID, 32'h44454F43, "ID after a write");
    env.write_ok(REG_INJ_STAT, '1);
    env.write_ok(REG_CAL_STAT, '1);
    env.write_ok(REG_CAL_RANGE, '1);
    env.write_ok(REG_CAL_EMPTY, '1);
    env.write_ok(REG_STUCK_STAT, '1);
    expect_read(REG_INJ_STAT, 0, "INJ_STAT after a write");
    expect_read(REG_CAL_STAT, 0, "CAL_STAT after a write");
    expect_read(REG_CAL_RANGE, 0, "CAL_RANGE after a write");
    expect_read(REG_CAL_EMPTY, 0, "CAL_EMPTY after a write");
    env.write_ok(hist_addr(0, 3, 3), '1);
    expect_read(hist_addr(0, 3, 3), 0, "CAL_HIST after a write");

    // refused values
    expect_refused(1'b1, ADDR_MODE, 3, "MODE 3");
    expect_refused(1'b1, REG_TRG_CFG, (1 << 16) | 0, "LATENCY 0");
    expect_refused(1'b1, REG_TRG_CFG, (1 << 16) | (max_latency + 1), "LATENCY over the maximum");
    expect_refused(1'b1, REG_TRG_CFG, (0 << 16) | 100, "WINDOW 0");
    expect_refused(1'b1, REG_TRG_CFG, (5 << 16) | 100, "WINDOW 5");
    expect_read(REG_TRG_CFG, 32'h0001_0064, "TRG_CFG after refused writes");
    expect_read(ADDR_MODE, 0, "MODE after a refused write");

    // unmapped addresses
    expect_refused(1'b0, 'h00060, 0, "unmapped");
    expect_refused(1'b0, 'h000FC, 0, "unmapped");
    expect_refused(1'b1, 'h000FC, 1, "unmapped");
    expect_refused(1'b0, err_cnt_addr(0, 6), 0, "ERR_CNT field 6");
    expect_refused(1'b0, cal_ofs_addr(0, 24), 0, "CAL_OFS line 24");
    expect_refused(1'b1, cal_ofs_addr(0, 31), 5, "CAL_OFS line 31");
    expect_refused(1'b0, hist_addr(0, 0, 0), 0, "CAL_HIST line 0");
    expect_refused(1'b0, hist_addr(0, 24, 0), 0, "CAL_HIST line 24");
    expect_refused(1'b0, hist_addr(0, 1, 66), 0, "CAL_HIST bin 66");
    expect_refused(1'b0, 'hFFFFC, 0, "unmapped");
    if (sectors < MAX_SECTORS) begin
      expect_refused(1'b0, REG_CAL_RANGE + 4 * sectors, 0, "CAL_RANGE beyond the build");
      expect_refused(1'b0, REG_STUCK_STAT + 4 * sectors, 0, "STUCK_STAT beyond the build");
      expect_refused(1'b0, REG_CAL_EMPTY + 4 * sectors, 0, "CAL_EMPTY beyond the build");
    end
    expect_refused(1'b0, err_cnt_addr(sectors, 0), 0, "ERR_CNT beyond the build");
    expect_refused(1'b1, err_cnt_addr(sectors, 0), 0, "ERR_CNT beyond the build");
    expect_refused(1'b0, cal_ofs_addr(sectors, 0), 0, "CAL_OFS beyond the build");
    expect_refused(1'b0, hist_addr(sectors, 1, 0), 0, "CAL_HIST beyond the build");
    for (int s = 0; s < sectors; s++) expect_read(cal_ofs_addr(s, 0), 32, "CAL_OFS after refused writes");

    // histogram reads during a calibration
    regs_hist_during_cal();

    // calibration load against an APB write of CAL_OFS
    regs_load_collision();

    // counter clears against steps, under traffic with parity and merged errors
    regs_counter_clear();
  endtask

  // Reads in the clear phase return 0, and reads during the pulses return a
  // count between those before and after the increments in flight.
  task regs_hist_during_cal();
    dmp_apb_request requests[$];
    int             lines[$];
    int             hist_bins[$];
    longint         w;
    bit             slverr;

    mon.calibration_words(1);
    calibrate(8, 1'b1);
    write_timed(REG_CAL_CTRL, (8 << 8) | 3, w, slverr);
    for (int i = 0; i < 4; i++) begin
      int b;
      b = cal.median[0][LINE_FLAG] + i - 1;
      if (b < 0 || b > 65) b = 31;
      requests.push_back(env.apb.post(1'b0, hist_addr(0, LINE_FLAG, b), 0));
      lines.push_back(LINE_FLAG);
      hist_bins.push_back(b);
    end
    env.wait_done(requests[$]);
    foreach (requests[i]) begin
      if (requests[i].done_cycle < w + hist_words && requests[i].rdata != 0)
        env.fail($sformatf("CAL_HIST reads %0d in the clear phase", requests[i].rdata));
    end
    env.wait_until(w + hist_words + 2 * PERIOD);
    for (int k = 0; k < 60; k++) begin
      int l;
      int b;
      l = int'(env.rng.range(1, 23));
      b = cal.median[0][l];
      if (b < 0) b = 31;
      b += int'(env.rng.range(-1, 1));
      if (b < 0) b = 0;
      requests.push_back(env.apb.post(1'b0, hist_addr(0, l, b), 0));
      lines.push_back(l);
      hist_bins.push_back(b);
      env.wait_cycles(int'(env.rng.range(20, 90)));
    end
    wait_cal_done(8 * PERIOD);
    begin
      longint first;
      first = mon.rise_cycles[$ - 7];
      cal.extract(env.release_cycle, 4);
      cal.book(first, mon.rise_cycles[$] + PERIOD - 16);
      cal.offset_pass(ofs, 1'b1);
    end
    foreach (requests[i]) begin
      int lo;
      int hi;
      if (requests[i].done_cycle < w + hist_words) continue;
      lo = cal.count_until(0, lines[i], hist_bins[i], (requests[i].setup_cycle - 450) * BINS_PER_CYCLE);
      hi = cal.count_until(0, lines[i], hist_bins[i], requests[i].done_cycle * BINS_PER_CYCLE);
      if (requests[i].rdata < lo || requests[i].rdata > hi)
        env.fail($sformatf("CAL_HIST[0][%0d][%0d] read in cycles %0d to %0d gave %0d, expected %0d to %0d",
                           lines[i], hist_bins[i], requests[i].setup_cycle, requests[i].done_cycle,
                           requests[i].rdata, lo, hi));
    end
    check_results();
    $display("test: %0d histogram reads during a calibration checked", requests.size());
  endtask

  // The load happens in a crossing's first cycle after the offset pass, a
  // fixed time after START for a fixed START phase. Two calibrations measure
  // it, and a third places a CAL_OFS write in that cycle.
  task regs_load_collision();
    dmp_apb_request request;
    longint         delay[2];
    longint         w;
    longint         phase;
    longint         load;
    longint         target;
    longint         access;
    int             value;
    int unsigned    seen;
    int             saved_gap;
    bit             placed;

    saved_gap       = cfg.apb_gap_max;
    cfg.apb_gap_max = 0;
    request = env.apb.post(1'b1, cal_ofs_addr(0, 11), 32);
    env.wait_done(request);
    access = request.done_cycle - request.setup_cycle;
    phase  = -1;

    for (int run = 0; run < 2; run++) begin
      reset_offsets();
      start_phased(access, phase, w);
      measure_load(w, load);
      settle(w);
      delay[run] = load - w;
      $display("test: calibration load in cycle %0d, %0d after START", load, delay[run]);
    end
    if (delay[0] != delay[1]) $display("note: load delays differ (%0d, %0d)", delay[0], delay[1]);

    // place the write, and measure again until both fall in one cycle
    placed = 1'b0;
    value  = 5;
    for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
      reset_offsets();
      start_phased(access, phase, w);
      target  = w + delay[1];
      request = env.apb.post(1'b1, cal_ofs_addr(0, 11), value);
      request.not_before = target - access;
      env.wait_done(request);
      measure_load(w, load);
      placed = (request.done_cycle == load);
      $display("test: CAL_OFS write in cycle %0d, load in cycle %0d%s", request.done_cycle, load,
               placed ? ", same cycle" : "");
      delay[1] = load - w;

      // the later request wins, the APB write on a tie
      finish_prediction(w, 8, 1'b0);
      cal.apb_wins[0][11] = (request.done_cycle >= load);
      cal.load_into(last_load_seen);
      foreach (ofs[s, l]) ofs[s][l] = cal.offset_after[s][l];
      if (cal.apb_wins[0][11]) ofs[0][11] = value;
      cal.apb_wins[0][11] = 1'b0;
      env.read_ok(cal_ofs_addr(0, 11), seen);
      if (seen != ofs[0][11])
        env.fail($sformatf("CAL_OFS[0][11] reads %0d after a write in cycle %0d and a load in cycle %0d, expected %0d",
                           seen, request.done_cycle, load, ofs[0][11]));
      check_results();
      value++;
    end
    if (!placed) env.fail("the CAL_OFS write and the calibration load could not be placed in one cycle");
    cfg.apb_gap_max = saved_gap;
  endtask

  task settle(longint w);
    finish_prediction(w, 8, 1'b0);
    cal.load_into(last_load_seen);
    foreach (ofs[s, l]) ofs[s][l] = cal.offset_after[s][l];
    check_results();
  endtask

  task reset_offsets();
    for (int s = 0; s < cfg.sectors; s++)
      for (int l = 1; l < NUM_LINES; l++)
        if (ofs[s][l] != OFFSET_CENTRE) set_ofs(s, l, OFFSET_CENTRE);
    env.wait_cycles(2 * CYCLES_PER_BC);
  endtask

  // START completing at the same cycle in crossing as the first run's.
  task start_phased(longint access, inout longint phase, output longint w);
    dmp_apb_request request;
    longint         setup;

    setup = env.cycle + 4;
    if (phase >= 0)
      while ((setup + access - env.origin_cycle) % CYCLES_PER_BC != phase) setup++;
    request = env.apb.post(1'b1, REG_CAL_CTRL, (8 << 8) | 1);
    request.not_before = setup;
    env.wait_done(request);
    w = request.done_cycle;
    if (phase < 0) phase = (w - env.origin_cycle) % CYCLES_PER_BC;
    else if ((w - env.origin_cycle) % CYCLES_PER_BC != phase)
      $display("note: START completed at cycle %0d in its crossing, not %0d", (w - env.origin_cycle) % CYCLES_PER_BC, phase);
  endtask

  function longint crossing_first(longint at);
    return at - ((at - env.origin_cycle) % CYCLES_PER_BC);
  endfunction

  // Polls CAL_STAT back to back from the last pulse on. DONE rises in the
  // cycle after the load, so the load lies in the first cycle of the crossing
  // that holds the cycle before the first read that saw DONE.
  task measure_load(longint w, output longint load);
    dmp_apb_request request;
    longint         previous_setup;
    longint         limit;

    env.wait_until(w + hist_words + 8 * PERIOD);
    limit          = env.cycle + 20000;
    previous_setup = env.cycle;
    forever begin
      request = env.apb.post(1'b0, REG_CAL_STAT, 0);
      env.wait_done(request);
      if ((request.rdata & STAT_DONE) != 0) break;
      previous_setup = request.setup_cycle;
      if (env.cycle > limit) begin
        env.fail("CAL_STAT.DONE never rose");
        break;
      end
    end
    last_load_seen = request.done_cycle;
    load = crossing_first(request.done_cycle - 1);
    if (load < previous_setup)
      $display("note: load cycle ambiguous, between cycles %0d and %0d", previous_setup, request.done_cycle - 1);
  endtask

  function void finish_prediction(longint w, int pulses, bit manual);
    longint p1;
    p1 = w + 1 + hist_words;
    cal.extract(env.release_cycle, 4);
    cal.book(p1, p1 + longint'(pulses - 1) * PERIOD + PERIOD - 16);
    cal.offset_pass(ofs, manual);
  endfunction

  // A misplaced group line makes parity and merged errors, so the counters
  // step while they are cleared.
  task regs_counter_clear();
    longint      start;
    int unsigned value;
    int          stepped;

    mon.groups.delete();
    for (int s = 0; s < cfg.sectors; s++) set_ofs(s, LINE_GROUP + 2, 0);
    env.set_mode(MODE_STREAM);
    env.matrix.start_all();
    start   = env.cycle;
    stepped = 0;
    while (env.cycle < start + 6000) begin
      for (int f = 0; f < 2; f++) begin
        int s;
        s = int'(env.rng.range(0, cfg.sectors - 1));
        env.read_ok(err_cnt_addr(s, f), value);
        if (value != 0) stepped++;
        env.write_ok(err_cnt_addr(s, f), 0);
      end
      env.wait_cycles(int'(env.rng.range(20, 200)));
    end
    env.drain();
    if (stepped == 0) env.fail("no counter stepped between clears");
    $display("test: %0d clears of a counter that had stepped", stepped);
  endtask

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  // 1,024 groups of eight pixels, at most 64 groups per sector per pulse,
  // 90 pulses each, after the calibration call.
  task run_scan(int groups_per_pulse, int groups_per_sector, output longint in_band, output longint pixels,
                output longint expected_hits, output longint seen_hits);
    int rounds;

    rounds = (groups_per_sector + groups_per_pulse - 1) / groups_per_pulse;
    env.set_mode(MODE_STREAM);
    env.wait_cycles(4 * CYCLES_PER_BC);
    mon.clear_output();
    for (int round = 0; round < rounds; round++) begin
      mon.groups.delete();
      for (int j = 0; j < groups_per_pulse; j++) begin
        for (int s = 0; s < cfg.sectors; s++) begin
          int group;
          group = round * groups_per_pulse + j;
          if (group < groups_per_sector) mon.add_group(mon.groups, s, group, 'hFF, 1'b0);
        end
      end
      inj_train(DAILY_PULSES, PERIOD, WIDTH);
    end
    mon.groups.delete();
    env.drain();

    in_band       = 0;
    pixels        = 0;
    expected_hits = 0;
    seen_hits     = 0;
    for (int s = 0; s < cfg.sectors; s++) begin
      for (int g = 0; g < groups_per_sector; g++) begin
        for (int b = 0; b < 8; b++) begin
          int n;
          longint key;
          key = mon.pixel_key(s, g, b);
          n = mon.hits.exists(key) ? mon.hits[key] : 0;
          pixels++;
          expected_hits += DAILY_PULSES;
          seen_hits     += n;
          if (n >= 0.95 * DAILY_PULSES && n <= 1.05 * DAILY_PULSES) in_band++;
        end
      end
    end
  endtask

  task test_analog_scan();
    longint in_band;
    longint pixels;
    longint expected_hits;
    longint seen_hits;
    real    share;

    bring_up();
    mon.calibration_words(1);
    calibrate(DAILY_PULSES, 1'b0);
    run_scan(SCAN_GROUPS, 8192 / 8 / cfg.sectors, in_band, pixels, expected_hits, seen_hits);
    share = real'(in_band) / real'(pixels);
    $display("test: analog scan %0d pixels, %0d within 5%% of %0d, hits %0d of %0d", pixels, in_band,
             DAILY_PULSES, seen_hits, expected_hits);
    $display("TARGET analog_scan %.5f %s", share, share >= 0.999 ? "pass" : "miss");
    if (share < 0.999) env.fail("analog scan target missed");
  endtask

  // Above the limit of 64 groups per sector per pulse the rings overflow,
  // and every missing hit is counted.
  task test_scan_overflow();
    longint in_band;
    longint pixels;
    longint expected_hits;
    longint seen_hits;
    longint counted;
    longint records_lost;
    int     groups;

    env.sb.set_lossy(1'b1);
    bring_up();
    mon.calibration_words(1);
    calibrate(DAILY_PULSES, 1'b0);
    groups = cfg.small_build ? 190 : 150;
    run_scan(groups, groups, in_band, pixels, expected_hits, seen_hits);
    counted_losses(counted);
    records_lost = expected_hits / 8 - (mon.clean_records + mon.error_records);
    $display("test: %0d groups per pulse, hits %0d of %0d, records lost %0d, overflow and lost counts %0d",
             groups, seen_hits, expected_hits, records_lost, counted);
    if (counted == 0) env.fail("no overflow counted above the 64-group limit");
    if (records_lost != counted)
      env.fail($sformatf("%0d records lost but %0d counted", records_lost, counted));
  endtask

  // Stream after the calibration call with the rated traffic, skew up to
  // 3 ns and 60 ps rms jitter.
  task test_integrity();
    dmp_integrity_t r;
    longint         from_bin;
    real            share;
    longint         words;

    if (!$value$plusargs("words=%d", words)) words = 100000;
    bring_up();
    mon.calibration_words(1);
    calibrate(DAILY_PULSES, 1'b0);
    mon.groups.delete();
    from_bin = (env.cycle + 20) * BINS_PER_CYCLE;
    stream_traffic(words);
    check_stream(from_bin, r);
    share = real'(r.exact) / real'(r.words);
    $display("TARGET integrity %.6f %s", share, (share >= 0.9999 && r.wrong == 0) ? "pass" : "miss");
    if (share < 0.9999) env.fail("integrity target missed");
  endtask
endclass
