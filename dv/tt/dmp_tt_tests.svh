// =============================================================================
// dmp_tt_tests.svh : track trigger top-level tests and targets
// =============================================================================

class dmp_tt_tests;
  localparam longint DECISION_XINGS   = 1_000_000;
  localparam longint EFFICIENCY_XINGS = 250_000;
  localparam longint RATED_XINGS      = 100_000;

  dmp_tt_env env;
  dmp_tt_rng rng;
  int        target_misses;
  longint    xings;

  function new(dmp_tt_env env, longint seed);
    this.env = env;
    rng      = new(seed ^ 64'h5454_5445_5354);
    if (!$value$plusargs("xings=%d", xings)) xings = 0;
  endfunction

  function bit known(string name);
    case (name)
      "registers", "tracks", "edges", "roads", "min_planes", "window", "twin", "open_quiet", "port_worst",
      "late_records", "bcid_wrap", "bc_reset", "fifo_full", "busy_force", "busy_edges", "settings",
      "delay_lower", "disable_plane", "reset", "errors", "random", "target_decisions", "efficiency",
      "rated", "saturation", "bundle_edges":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    model_check();
    case (name)
      "registers":        registers_test();
      "tracks":           tracks_test();
      "edges":            edges_test();
      "roads":            roads_test();
      "min_planes":       min_planes_test();
      "window":           window_test();
      "twin":             twin_test();
      "open_quiet":       open_quiet_test();
      "port_worst":       port_worst_test();
      "late_records":     late_records_test();
      "bcid_wrap":        bcid_wrap_test();
      "bc_reset":         bc_reset_test();
      "fifo_full":        fifo_full_test();
      "busy_force":       busy_force_test();
      "busy_edges":       busy_edges_test();
      "settings":         settings_test();
      "delay_lower":      delay_lower_test();
      "disable_plane":     disable_plane_test();
      "reset":            reset_test();
      "errors":           errors_test();
      "saturation":       saturation_test();
      "bundle_edges":     bundle_edges_test();
      "random":           random_test(xings > 0 ? xings : 20_000, 1'b0);
      "target_decisions": random_test(xings > 0 ? xings : DECISION_XINGS, 1'b1);
      "efficiency":       efficiency_test(xings > 0 ? xings : EFFICIENCY_XINGS);
      "rated":            rated_test(xings > 0 ? xings : RATED_XINGS);
      default: ;
    endcase
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Model against hand-worked cases
  // ---------------------------------------------------------------------------
  // Words of two planes on a lone model, each acting three cycles after its
  // port cycle. Returns the triggers.
  function void model_run(dmp_tt_model model, bit [31:0] data[$], bit ctrl[$], int word_plane[$],
                          longint port[$], longint cycles);
    for (longint t = 0; t < cycles; t++) begin
      model.step(t, 1'b0, 1'b0);
      for (int p = 0; p < TT_PLANES; p++) begin
        bit valid;
        bit [31:0] word;
        bit c;
        valid = 1'b0;
        word  = '0;
        c     = 1'b0;
        foreach (port[i]) begin
          if (port[i] == t && word_plane[i] == p) begin
            valid = 1'b1;
            word  = data[i];
            c     = ctrl[i];
          end
        end
        model.capture(p, valid, word, c, 1'b0, 1'b1);
      end
      if (model.fifo_words.size() > 0) begin
        void'(model.fifo_words.pop_front());
        void'(model.fifo_masks.pop_front());
        model.word_out();
      end
    end
  endfunction

  function void model_expect(bit condition, string what);
    if (!condition) env.fail($sformatf("model against a hand-worked case: %s", what));
  endfunction

  function void model_check();
    dmp_tt_model        model;
    dmp_tt_port_sample  s;
    tt_map_t            map;
    tt_map_t            expected;
    bit [31:0]          data[$];
    bit                 ctrl[$];
    int                 word_plane[$];
    longint             port[$];

    // record geometry and offsets: pixels (0..1, 0..3) of group 0
    model = new(TT_PLANES);
    s     = new();
    s.data      = tt_record_word(0, 0, 8'hFF);
    s.ofs_col   = 0;
    s.ofs_row   = 0;
    s.use_error = 1'b0;
    model_expect(model.record_bins(s) == tt_map_t'(1), "a record of group 0 sets bin 0");
    s.ofs_col = 15;
    s.ofs_row = 14;
    expected  = '0;
    expected[0] = 1'b1;
    expected[1] = 1'b1;
    expected[32] = 1'b1;
    expected[33] = 1'b1;
    model_expect(model.record_bins(s) == expected, "offsets 15 and 14 spread a record over four bins");
    s.ofs_col = -1;
    s.ofs_row = 0;
    s.data    = tt_record_word(0, 0, 8'h0F);
    model_expect(model.record_bins(s) == '0, "column -1 is dropped, never wrapped");
    s.ofs_col = 1;
    s.data    = tt_record_word(255, 63, 8'hF0);
    model_expect(model.record_bins(s) == '0, "column 512 is dropped");
    s.ofs_col = 0;
    s.data    = tt_record_word(255, 63, 8'h80, 1'b1);
    model_expect(model.record_bins(s) == '0, "a record with ERROR sets nothing without USE_ERROR");
    s.use_error = 1'b1;
    expected    = '0;
    expected[511] = 1'b1;
    model_expect(model.record_bins(s) == expected, "the last pixel sets bin 511 with USE_ERROR");

    // dilation
    map       = '0;
    map[31]   = 1'b1;
    expected  = '0;
    expected[30] = 1'b1;
    expected[31] = 1'b1;
    expected[62] = 1'b1;
    expected[63] = 1'b1;
    model_expect(dmp_tt_model::dilate(map, 1, 1) == expected, "road 1 at the right edge does not wrap");
    map      = '0;
    map[0]   = 1'b1;
    expected = '0;
    expected[0] = 1'b1;
    expected[1] = 1'b1;
    expected[2] = 1'b1;
    model_expect(dmp_tt_model::dilate(map, 2, 0) == expected, "ROAD_X 2, ROAD_Y 0 at the corner");

    // Two planes, TRIG_DELAY 4, WINDOW 1, MIN_PLANES 2, DEADTIME 0: a header
    // of BCID 2 at port cycle 21 acts in cycle 0 of crossing 2, a record at
    // 25 in cycle 4. The decision of 2 starts in crossing 6 and the trigger
    // comes out in cycle 0 of crossing 7, cycle 84.
    model = new(2);
    model.cfg.enable     = 1'b1;
    model.cfg.plane_en   = 8'h03;
    model.cfg.min_planes = 2;
    model.cfg.window     = 1;
    model.cfg.trig_delay = 4;
    model.cfg.deadtime   = 0;
    model.cfg.road_x     = 0;
    model.cfg.road_y     = 0;
    model.keep_triggers  = 1'b1;
    data       = '{tt_header_word(HDR_STREAM, 2), tt_record_word(40, 10, 8'h01), tt_header_word(HDR_STREAM, 2),
                   tt_record_word(41, 11, 8'h01)};
    ctrl       = '{1, 0, 1, 0};
    word_plane = '{0, 0, 1, 1};
    port       = '{21, 25, 21, 25};
    model_run(model, data, ctrl, word_plane, port, 120);
    model_expect(model.triggers.size() == 1, "one trigger from two planes");
    if (model.triggers.size() == 1) begin
      model_expect(model.triggers[0].out_cycle == 84, $sformatf("trigger in cycle 84, not %0d",
                                                                model.triggers[0].out_cycle));
      model_expect(model.triggers[0].xing == 2 && model.triggers[0].id == 0, "trigger of crossing 2 with ID 0");
      // pixels (80, 40) and (82, 44): bins 2 * 32 + 5 = 69 in both
      model_expect(model.triggers[0].first_bin == 69 && model.triggers[0].mask == 8'h03 &&
                   model.triggers[0].count == 1, "first bin 69, mask 3, count 1 at road 0");
    end

    // Same words, ROAD 1 and WINDOW 2: the decisions of 1 and 2 both read
    // crossing 2, and DEADTIME 1 suppresses the second.
    model = new(2);
    model.cfg.enable     = 1'b1;
    model.cfg.plane_en   = 8'h03;
    model.cfg.min_planes = 2;
    model.cfg.window     = 2;
    model.cfg.trig_delay = 4;
    model.cfg.deadtime   = 1;
    model.keep_triggers  = 1'b1;
    model_run(model, data, ctrl, word_plane, port, 120);
    model_expect(model.triggers.size() == 1 && model.triggers[0].xing == 1 && model.triggers[0].count == 9 &&
                 model.triggers[0].first_bin == 36, "WINDOW 2 triggers crossing 1 once, bins 36 to 102 at road 1");
    model_expect(model.trig_counts[TC_SUPPRESSED] == 1 && model.trig_counts[TC_POSITIVE] == 2,
                 "the twin decision is positive and suppressed");

    // The header of crossing 2 acting in crossing 6 is late at TRIG_DELAY 4,
    // WINDOW 1 (6 - 2 >= 4), and its record counts as late.
    model = new(2);
    model.cfg.enable     = 1'b1;
    model.cfg.plane_en   = 8'h03;
    model.cfg.min_planes = 2;
    model.cfg.window     = 1;
    model.cfg.trig_delay = 4;
    model_run(model, '{tt_header_word(HDR_STREAM, 2), tt_record_word(1, 1, 8'h01)}, '{1, 0}, '{0, 0}, '{69, 73}, 100);
    model_expect(model.plane[0].counts[PC_LATE_MAPS] == 1 && model.plane[0].counts[PC_LATE_RECORDS] == 1,
                 "a header four crossings behind at TRIG_DELAY 4 is late");
  endfunction

  // ---------------------------------------------------------------------------
  // Building blocks
  // ---------------------------------------------------------------------------
  // Waits out reset, then sets the block up and starts the beam.
  task start(int trig_delay = 40, int deadtime = 1, int min_planes = TT_PLANES, int road = 1, int window = 2,
             bit align = 1'b1);
    env.wait_until(env.reset_to + 2);
    if (align) begin
      for (int p = 0; p < TT_PLANES; p++) begin
        env.tele.shift_col[p]      = int'(rng.range(-24, 24));
        env.tele.shift_row[p]      = int'(rng.range(-24, 24));
        env.tele.planes[p].ofs_bc  = int'(rng.range(-3, 3));
      end
      env.align_planes();
    end
    env.write_ok(TT_ADDR_TRIG_DELAY, trig_delay);
    env.write_ok(TT_ADDR_DEADTIME, deadtime);
    env.set_coinc(min_planes, road, road, window);
    env.set_ctrl(1'b1);
    env.model.keep_triggers  = 1'b1;
  endtask

  // cycle in which a given phase of a crossing ahead of the next cycle's runs
  function longint cycle_of(int ahead, int phase);
    return env.cycle + 1 - env.model.phase + longint'(ahead) * TT_XING_CYCLES + phase;
  endfunction

  function longint xing_ahead(int ahead);
    return env.model.total_xings + ahead;
  endfunction

  function int bcid_ahead(int ahead);
    return tt_bcid(env.model.bcid + ahead);
  endfunction

  // track through the planes of a mask, those of a second mask one crossing late
  function void track(int ahead, int column, int row, bit [7:0] planes = 8'h3F, bit [7:0] late = 8'h00,
                      int slope_col = 0, int slope_row = 0);
    for (int p = 0; p < TT_PLANES; p++) begin
      int a;
      if (!planes[p]) continue;
      a = ahead + late[p];
      void'(env.tele.add_hit(p, xing_ahead(a), bcid_ahead(a), column + slope_col * p, row + slope_row * p));
    end
  endfunction

  // raw pixel of one plane, in the plane's own matrix
  function void raw_hit(int p, int ahead, int column, int row);
    env.tele.add_raw(p, xing_ahead(ahead), bcid_ahead(ahead), column, row);
  endfunction

  // model triggers of a crossing since a given cycle
  function int triggers_of(int bcid, longint since = 0);
    int n;
    n = 0;
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].check_cycle >= since && env.model.triggers[i].xing == bcid &&
          env.model.triggers[i].decided)
        n++;
    end
    return n;
  endfunction

  function int triggers_since(longint since);
    int n;
    n = 0;
    foreach (env.model.triggers[i]) if (env.model.triggers[i].check_cycle >= since) n++;
    return n;
  endfunction

  function dmp_tt_trigger trigger_of(int bcid, longint since = 0);
    foreach (env.model.triggers[i]) begin
      if (env.model.triggers[i].check_cycle >= since && env.model.triggers[i].xing == bcid &&
          env.model.triggers[i].decided)
        return env.model.triggers[i];
    end
    return null;
  endfunction

  function void expect_triggers(int bcid, int n, longint since, string what);
    int seen;
    seen = triggers_of(bcid, since);
    if (seen != n) env.fail($sformatf("%s: %0d triggers of crossing %0d, %0d expected", what, seen, bcid, n));
  endfunction

  // quiet planes with a fixed, short link and no idle words
  function void quiet_links(int latency = 30);
    env.tele.cfg.idle_pm = 0;
    env.tele.cfg.jitter  = 0;
    foreach (env.tele.planes[p]) env.tele.planes[p].latency = latency;
  endfunction

  task settle(int crossings = 0);
    env.wait_crossings(crossings > 0 ? crossings : env.model.cfg.trig_delay + 6);
  endtask

  task end_test();
    env.drain();
    env.check_registers();
    env.report();
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task registers_test();
    int unsigned value;
    bit          slverr;
    int unsigned unmapped[$];
    int          refused_min[3]   = '{0, 7, 15};
    int          refused_delay[4] = '{0, 1, 97, 127};
    env.wait_until(env.reset_to + 1);

    // reset values, the plane links idle
    env.check_registers();
    for (int p = 0; p < TT_PLANES; p++) begin
      for (int unsigned o = 0; o <= TT_PLANE_OFS_BC; o += 4) env.read(plane_addr(p, o), value, slverr);
    end

    // refused values leave the register unchanged
    foreach (refused_min[i]) env.write(TT_ADDR_COINC, coinc_value(refused_min[i], 1, 1, 2), slverr);
    env.write(TT_ADDR_COINC, coinc_value(3, 3, 1, 2), slverr);
    env.write(TT_ADDR_COINC, coinc_value(3, 1, 3, 2), slverr);
    env.write(TT_ADDR_COINC, coinc_value(3, 1, 1, 0), slverr);
    env.write(TT_ADDR_COINC, coinc_value(3, 1, 1, 3), slverr);
    foreach (refused_delay[i]) env.write(TT_ADDR_TRIG_DELAY, refused_delay[i], slverr);
    env.check_registers();

    // ends of each range and bits outside the fields
    env.write_ok(TT_ADDR_COINC, 32'hFFFC_0000 | coinc_value(1, 2, 2, 1));
    env.write_ok(TT_ADDR_TRIG_DELAY, 32'hFFFF_FF80 | 2);
    env.write_ok(TT_ADDR_DEADTIME, 32'hFFFF_FF00);
    env.check_registers();
    env.write_ok(TT_ADDR_COINC, coinc_value(TT_PLANES, 0, 0, 2));
    env.write_ok(TT_ADDR_TRIG_DELAY, 96);
    env.write_ok(TT_ADDR_DEADTIME, 255);
    env.write_ok(TT_ADDR_CTRL, 32'hFFFF_FFFB);
    env.check_registers();
    env.write_ok(TT_ADDR_CTRL, 32'h0000_0004);
    for (int p = 0; p < TT_PLANES; p++) begin
      env.write_ok(plane_addr(p, TT_PLANE_OFS_COL), p % 2 == 1 ? 32'hFFFF_FE00 : 32'h0000_01FF);
      env.write_ok(plane_addr(p, TT_PLANE_OFS_ROW), p % 2 == 1 ? 32'hFFFF_FF00 : 32'h0000_00FF);
      env.write_ok(plane_addr(p, TT_PLANE_OFS_BC), p % 2 == 1 ? 32'h0000_0020 : 32'hFFFF_FF9F);
      for (int unsigned o = 0; o <= TT_PLANE_OFS_BC; o += 4) env.read(plane_addr(p, o), value, slverr);
    end

    // read-only and write-only registers
    env.write(TT_ADDR_ID, 32'h1234_5678, slverr);
    env.write(TT_ADDR_STATUS, 32'hFFFF_FFFF, slverr);
    env.read(TT_ADDR_TRIG_FORCE, value, slverr);
    env.read(TT_ADDR_BC_RST, value, slverr);

    // unmapped, absent planes and misaligned
    unmapped = '{'h00020, 'h0003C, 'h00058, 'h000FC, 'h0010C, 'h00138, 'h0013C, plane_addr(TT_PLANES, 0),
                 plane_addr(TT_PLANES, TT_PLANE_COUNT), plane_addr(7, TT_PLANE_OFS_BC), 'h00400, 'hFFFFC,
                 'h00002, 'h00041, 'h00113};
    foreach (unmapped[i]) begin
      env.read(unmapped[i], value, slverr);
      env.write(unmapped[i], 32'hFFFF_FFFF, slverr);
    end

    // counter clears at rest
    for (int f = 0; f < TT_TRIG_COUNTERS; f++) env.write_ok(trig_count_addr(f), 0);
    for (int p = 0; p < TT_PLANES; p++) env.write_ok(plane_count_addr(p, PC_RESYNC), 32'hFFFF_FFFF);
    env.check_registers();

    // a short run with every setting changed back to its reset value
    start();
    env.tele.track_mean = 0.1;
    env.tele.running    = 1'b1;
    env.poll            = 1'b1;
    settle(200);
  endtask

  // ---------------------------------------------------------------------------
  // Tracks
  // ---------------------------------------------------------------------------
  task tracks_test();
    longint since;
    int     bcids[$];
    start();
    quiet_links();
    since = env.cycle;
    for (int i = 0; i < 40; i++) begin
      int col;
      int row;
      col = int'(rng.range(40, 470));
      row = int'(rng.range(40, 215));
      track(1, col, row, 8'h3F, 8'h00, int'(rng.range(-2, 2)), int'(rng.range(-2, 2)));
      bcids.push_back(bcid_ahead(1));
      env.wait_crossings(int'(rng.range(3, 6)));
    end
    settle();
    // WINDOW 2 and DEADTIME 1: each track is triggered on the crossing before
    foreach (bcids[i]) expect_triggers(tt_bcid(bcids[i] - 1), 1, since, "lone track");
  endtask

  // Tracks at every edge and corner, with offsets that push planes 0 to 2 off
  task edges_test();
    int     corner_col[8] = '{0, 511, 0, 511, 256, 256, 0, 511};
    int     corner_row[8] = '{0, 0, 255, 255, 0, 255, 128, 128};
    longint since;
    start(40, 0, 3, 0, 1, 1'b0);
    quiet_links();
    foreach (corner_col[i]) begin
      int c;
      int r;
      int push_col;
      int push_row;
      c        = corner_col[i];
      r        = corner_row[i];
      push_col = c == 0 ? -1 : (c == 511 ? 1 : 0);
      push_row = r == 0 ? -1 : (r == 255 ? 1 : 0);
      for (int p = 0; p < 3; p++) begin
        env.write_ok(plane_addr(p, TT_PLANE_OFS_COL), 32'(push_col));
        env.write_ok(plane_addr(p, TT_PLANE_OFS_ROW), 32'(push_row));
      end
      for (int p = 3; p < TT_PLANES; p++) begin
        env.write_ok(plane_addr(p, TT_PLANE_OFS_COL), 0);
        env.write_ok(plane_addr(p, TT_PLANE_OFS_ROW), 0);
      end

      // planes 3 to 5 only: MIN_PLANES 3 triggers, 4 does not
      since = env.cycle;
      for (int p = 0; p < TT_PLANES; p++) raw_hit(p, 1, c, r);
      settle();
      env.set_coinc(4, 0, 0, 1);
      for (int p = 0; p < TT_PLANES; p++) raw_hit(p, 1, c, r);
      settle();
      env.set_coinc(3, 0, 0, 1);
      if (triggers_since(since) != 1) begin
        env.fail($sformatf("corner (%0d, %0d): %0d triggers, 1 expected", c, r, triggers_since(since)));
      end else begin
        dmp_tt_trigger t;
        t = env.model.triggers[$];
        if (t.mask != 8'h38 || t.first_bin != tt_bin_of(c, r) || t.count != 1)
          env.fail($sformatf("corner (%0d, %0d): mask %02h, first bin %0d, count %0d", c, r, t.mask, t.first_bin,
                             t.count));
      end
    end
  endtask

  // Planes 0 to 2 and 3 to 5 on bins a distance apart
  task roads_test();
    start(40, 0, TT_PLANES, 0, 1, 1'b0);
    quiet_links();
    for (int road = 0; road <= 2; road++) begin
      for (int axis = 0; axis < 2; axis++) begin
        env.set_coinc(TT_PLANES, axis == 0 ? road : 0, axis == 1 ? road : 0, 1);
        for (int distance = 0; distance <= 5; distance++) begin
          longint since;
          int     bcid;
          since = env.cycle;
          bcid  = bcid_ahead(1);
          track(1, 100, 100, 8'h07);
          track(1, 100 + (axis == 0 ? 16 * distance : 0), 100 + (axis == 1 ? 16 * distance : 0), 8'h38);
          settle(3);
          env.wait_crossings(env.model.cfg.trig_delay + 2);
          expect_triggers(bcid, distance <= 2 * road ? 1 : 0, since,
                          $sformatf("road %0d on axis %0d at %0d bins", road, axis, distance));
        end
      end
    end
  endtask

  task min_planes_test();
    start(40, 0, 1, 1, 1, 1'b0);
    quiet_links();
    for (int n = 1; n <= TT_PLANES; n++) begin
      longint since;
      int     bcid;
      env.set_coinc(n, 1, 1, 1);
      for (int hit = n - 1; hit <= n; hit++) begin
        if (hit == 0) continue;
        since = env.cycle;
        bcid  = bcid_ahead(1);
        track(1, 300, 60, 8'((1 << hit) - 1));
        env.wait_crossings(env.model.cfg.trig_delay + 4);
        expect_triggers(bcid, hit >= n ? 1 : 0, since, $sformatf("MIN_PLANES %0d with %0d planes", n, hit));
      end
    end
    // one noise pixel per crossing on plane 0 at MIN_PLANES 1
    env.set_coinc(1, 0, 0, 2);
    env.tele.noise_mean = 0.0;
    for (int i = 0; i < 20; i++) begin
      raw_hit(0, 1, int'(rng.range(0, 511)), int'(rng.range(0, 255)));
      env.wait_crossings(int'(rng.range(1, 3)));
    end
    settle();
  endtask

  // WINDOW 1 and 2 with straddling tracks
  task window_test();
    start(40, 0, TT_PLANES, 1, 1, 1'b0);
    quiet_links();
    for (int window = 1; window <= 2; window++) begin
      env.set_coinc(TT_PLANES, 1, 1, window);
      for (int i = 0; i < 8; i++) begin
        longint since;
        int     bcid;
        bit [7:0] late;
        since = env.cycle;
        bcid  = bcid_ahead(1);
        late  = 8'(rng.range(0, 63));
        track(1, int'(rng.range(0, 511)), int'(rng.range(0, 255)), 8'h3F, late);
        env.wait_crossings(env.model.cfg.trig_delay + 5);
        if (window == 1) begin
          expect_triggers(bcid, late == 0 ? 1 : 0, since, "WINDOW 1");
          expect_triggers(tt_bcid(bcid + 1), late == 8'h3F ? 1 : 0, since, "WINDOW 1, all planes late");
        end else begin
          expect_triggers(bcid, 1, since, "WINDOW 2 with straddling planes");
          expect_triggers(tt_bcid(bcid - 1), late == 0 ? 1 : 0, since, "WINDOW 2, the crossing before");
        end
      end
    end
  endtask

  // TT2: the WINDOW 2 twin at DEADTIME 0, 1 and 2
  task twin_test();
    start(40, 0, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    for (int deadtime = 0; deadtime <= 2; deadtime++) begin
      longint since;
      int     bcid;
      env.write_ok(TT_ADDR_DEADTIME, deadtime);
      since = env.cycle;
      bcid  = bcid_ahead(2);
      track(2, 200, 100);
      track(4, 400, 200);
      track(5, 100, 30);
      env.wait_crossings(env.model.cfg.trig_delay + 8);
      // decisions of Y - 1 and Y of each track, tracks at Y, Y + 2 and Y + 3
      expect_triggers(tt_bcid(bcid - 1), 1, since, $sformatf("twin at DEADTIME %0d", deadtime));
      expect_triggers(bcid, deadtime == 0 ? 1 : 0, since, $sformatf("twin at DEADTIME %0d", deadtime));
      expect_triggers(tt_bcid(bcid + 1), deadtime <= 1 ? 1 : 0, since, $sformatf("track 2 at DEADTIME %0d",
                                                                                 deadtime));
      expect_triggers(tt_bcid(bcid + 2), deadtime == 0 || deadtime == 2 ? 1 : 0, since,
                      $sformatf("track 2 at DEADTIME %0d", deadtime));
      expect_triggers(tt_bcid(bcid + 3), deadtime <= 1 ? 1 : 0, since, $sformatf("track 3 at DEADTIME %0d",
                                                                                 deadtime));
    end
  endtask

  // TT1: one track, then more than 4,096 quiet crossings, a late header after
  // a gap just under 4,096, and an open map retired by time
  task open_quiet_test();
    longint since;
    int     bcid;
    start(40, 1, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    since = env.cycle;
    bcid  = bcid_ahead(1);
    track(1, 250, 120);
    env.wait_crossings(4200);
    expect_triggers(tt_bcid(bcid - 1), 1, since, "track then a quiet beam");
    if (triggers_since(since) != 1)
      env.fail($sformatf("%0d triggers after one track and 4,200 quiet crossings", triggers_since(since)));

    // the same open maps closed by headers 4,090 crossings later
    since = env.cycle;
    bcid  = bcid_ahead(1);
    track(1, 250, 120);
    env.wait_crossings(4090);
    for (int p = 0; p < TT_PLANES; p++) env.tele.add_header_only(p, xing_ahead(1), bcid_ahead(1));
    env.wait_crossings(300);
    if (triggers_since(since) != 1)
      env.fail($sformatf("%0d triggers with a late close after 4,090 crossings", triggers_since(since)));

    // an open map skipped by a lower TRIG_DELAY is retired by time
    env.write_ok(TT_ADDR_TRIG_DELAY, 90);
    settle(100);
    track(1, 50, 50, 8'h01);
    env.wait_crossings(20);
    env.write_ok(TT_ADDR_TRIG_DELAY, 10);
    since = env.cycle;
    env.wait_crossings(4200);
    if (env.model.cover_retire_time == 0) env.fail("no open map retired by time");
  endtask

  // Three header-only crossings in one crossing's time on every plane, and
  // closes with records at the least spacing
  task port_worst_test();
    start(40, 0, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    for (int round = 0; round < 24; round++) begin
      longint at;
      int     phase;
      phase = round % 4;
      at    = cycle_of(2, phase);
      for (int p = 0; p < TT_PLANES; p++) begin
        for (int h = 0; h < 3; h++)
          env.tele.planes[p].force_word(at - TT_ACTION_DELAY + 4 * h,
                                        tt_header_word(HDR_STREAM, bcid_ahead(2 + h), 1'b0, 1'b1), 1'b1);
      end
      env.wait_crossings(4);
      // header, record, header, record, ... every four cycles
      at = cycle_of(2, phase);
      for (int p = 0; p < TT_PLANES; p++) begin
        for (int h = 0; h < 4; h++) begin
          env.tele.planes[p].force_word(at + 8 * h, tt_header_word(HDR_STREAM, bcid_ahead(2 + h)), 1'b1);
          env.tele.planes[p].force_word(at + 8 * h + 4, tt_record_word(100 + h, 20 + p, 8'h11), 1'b0);
        end
        env.tele.planes[p].force_word(at + 32, tt_header_word(HDR_STREAM, bcid_ahead(6)), 1'b1);
      end
      env.wait_crossings(8);
    end
    settle();
    if (env.model.cover_port_worst == 0) env.fail("no crossing with three headers on every plane");
  endtask

  // Records of a crossing after its decision: a header accepted in the last
  // crossing before the decision, records before and after its start
  task late_records_test();
    start(10, 0, TT_PLANES, 1, 1, 1'b0);
    quiet_links();
    for (int round = 0; round < 12; round++) begin
      longint decision_start;
      int     bcid;
      bcid           = bcid_ahead(2);
      decision_start = cycle_of(2 + 10, 0);
      // port cycles, each word acting three cycles later
      for (int p = 0; p < TT_PLANES; p++) begin
        longint port;
        port = decision_start - TT_ACTION_DELAY - 12 + 4 * (round % 3);
        env.tele.planes[p].force_word(port - 4, tt_header_word(HDR_STREAM, bcid), 1'b1);
        env.tele.planes[p].force_word(port, tt_record_word(50, 10, 8'h01), 1'b0);
        env.tele.planes[p].force_word(port + 8, tt_record_word(60, 10, 8'h01), 1'b0);
        env.tele.planes[p].force_word(port + 16, tt_record_word(70, 10, 8'h01), 1'b0);
        // a header at the late limit, then one a crossing inside it whose
        // record acts after its decision has started
        env.tele.planes[p].force_word(decision_start + 24 - TT_ACTION_DELAY, tt_header_word(HDR_STREAM,
                                      tt_bcid(bcid + 2)), 1'b1);
        env.tele.planes[p].force_word(decision_start + 28 - TT_ACTION_DELAY, tt_record_word(80, 10, 8'h01), 1'b0);
        env.tele.planes[p].force_word(decision_start + 35 - TT_ACTION_DELAY, tt_header_word(HDR_STREAM,
                                      tt_bcid(bcid + 3)), 1'b1);
        env.tele.planes[p].force_word(decision_start + 39 - TT_ACTION_DELAY, tt_record_word(90, 10, 8'h01), 1'b0);
      end
      env.wait_crossings(16);
    end

    // headers 2,048 crossings ahead (out of span) and 2,047 behind (late),
    // with a record after each
    for (int p = 0; p < TT_PLANES; p++) begin
      longint at;
      at = cycle_of(2, 0) - TT_ACTION_DELAY;
      env.tele.planes[p].force_word(at, tt_header_word(HDR_STREAM, tt_bcid(bcid_ahead(2) + 2048)), 1'b1);
      env.tele.planes[p].force_word(at + 4, tt_record_word(20, 20, 8'h01), 1'b0);
      env.tele.planes[p].force_word(at + 8, tt_header_word(HDR_STREAM, tt_bcid(bcid_ahead(2) + 2049)), 1'b1);
      env.tele.planes[p].force_word(at + 12, tt_record_word(21, 20, 8'h01), 1'b0);
      env.tele.planes[p].force_word(at + 16, tt_header_word(HDR_STREAM, tt_bcid(bcid_ahead(3) + 16)), 1'b1);
      env.tele.planes[p].force_word(at + 20, tt_record_word(22, 20, 8'h01), 1'b0);
    end
    env.wait_crossings(4);
    settle();
  endtask

  // Tracks around the BCID wrap
  task bcid_wrap_test();
    start(40, 0, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    env.tele.track_mean = 0.05;
    env.tele.running    = 1'b1;
    while (env.model.bcid < 4090) env.wait_crossings(1);
    env.tele.track_mean = 0.0;
    while (env.model.bcid != 4093) env.wait_crossings(1);
    env.wait_phase(1);
    track(1, 200, 200);
    track(2, 300, 100, 8'h3F, 8'h2A);
    track(3, 100, 10);
    track(5, 400, 250);
    env.wait_crossings(60);
    if (env.model.cover_bcid_wrap == 0) env.fail("no positive decision across the BCID wrap");
    env.tele.track_mean = 0.05;
    settle(200);
  endtask

  // Bunch-crossing resets under traffic: the hold, the restart and TT6
  task bc_reset_test();
    start();
    env.tele.cfg.latency_min = 24;
    env.tele.cfg.latency_max = 200;
    env.tele.track_mean      = 0.2;
    env.tele.noise_mean      = 0.05;
    env.tele.running         = 1'b1;
    env.poll                 = 1'b1;
    env.model.keep_decisions = 1'b1;
    for (int round = 0; round < 6; round++) begin
      longint at;
      settle(int'(rng.range(50, 300)));
      at = env.cycle + 2;
      case (round % 3)
        0: env.bc_reset_at(at);
        1: env.write_ok(TT_ADDR_BC_RST, 1);
        default: begin
          // both in one cycle make one reset
          at = env.cycle + 20;
          env.bc_reset_at(at);
          env.write_at(TT_ADDR_BC_RST, 0, at);
        end
      endcase
      // a second reset inside the hold starts it again
      if (round == 4) begin
        env.wait_crossings(20);
        env.bc_reset_at(env.cycle + 5);
      end
      if (round == 5) env.write_ok(TT_ADDR_TRIG_DELAY, int'(rng.range(30, 60)));
      // tracks whose words act in the hold, and one after it
      settle(1);
      for (int c = 1; c < env.model.cfg.trig_delay + env.model.cfg.window; c += 7) begin
        longint since;
        since = env.cycle;
        track(c, 100 + 3 * c, 200, 8'h3F);
      end
      track(env.model.cfg.trig_delay + env.model.cfg.window + 30, 300, 100, 8'h3F);
    end
    settle(300);
    foreach (env.model.decisions[i]) begin
      if (env.model.decisions[i].outcome == "issued" && env.model.decisions[i].positive == 0)
        env.fail("a trigger without a positive decision");
    end
  endtask

  // A full record FIFO: the sink held not ready under forced triggers
  task fifo_full_test();
    start(40, 0, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    env.tele.track_mean = 0.3;
    env.tele.running    = 1'b1;
    for (int round = 0; round < 3; round++) begin
      env.sink.stall(env.cycle, env.cycle + 12 * 60);
      repeat (30) begin
        env.write_ok(TT_ADDR_TRIG_FORCE, 1);
        env.wait_crossings(1);
      end
      env.wait_crossings(40);
    end
    // the record leaving and a record entering at 16
    env.sink.stall(env.cycle, env.cycle + 12 * 40);
    repeat (18) begin
      env.write_ok(TT_ADDR_TRIG_FORCE, 1);
      env.wait_crossings(1);
    end
    settle(60);
    if (env.model.cover_fifo_full == 0) env.fail("the record FIFO never filled");
  endtask

  // Busy veto and TRIG_FORCE together, forces meeting cycle 11
  task busy_force_test();
    start(40, 0, TT_PLANES, 1, 1, 1'b0);
    quiet_links();
    for (int round = 0; round < 40; round++) begin
      longint check;
      int     kind;
      kind  = round % 8;
      check = cycle_of(1, TT_XING_CYCLES - 1);
      // forces answered in cycles 9, 10 and 11 before a check
      env.write_at(TT_ADDR_TRIG_FORCE, 0, check - 2 + kind % 3);
      if (kind >= 3) env.write_ok(TT_ADDR_TRIG_FORCE, 0);
      if (kind == 4 || kind == 5) env.busy.force_level(check + 12 * (kind - 3), 1'b1);
      if (kind == 6) track(1, 100 + round, 40);
      if (kind == 7) begin
        track(1, 200, 40);
        env.busy.force_level(check + 12 * env.model.cfg.trig_delay, 1'b1);
      end
      env.wait_crossings(4);
    end
    settle();
  endtask

  // TT4: busy edges in cycles 10, 11 and 0 around an issue, with TRIG_FORCE
  task busy_edges_test();
    start(20, 0, TT_PLANES, 1, 1, 1'b0);
    quiet_links();
    for (int round = 0; round < 18; round++) begin
      longint check;
      int     bcid;
      longint since;
      int     busy_at;
      bit     forced;
      busy_at   = round % 3;
      forced = (round / 3) % 2 == 1;
      since  = env.cycle;
      bcid   = bcid_ahead(1);
      track(1, 150, 150);
      check = cycle_of(1 + 20, TT_XING_CYCLES - 1);
      if (forced) env.write_at(TT_ADDR_TRIG_FORCE, 0, check - 12);
      // busy high in exactly one cycle: 10, 11 or the 0 after
      env.busy.force_level(check - 1 + busy_at, 1'b1);
      env.wait_crossings(26);
      expect_triggers(bcid, busy_at == 1 ? 0 : 1, since, $sformatf("busy in cycle %0d", (busy_at + 10) % 12));
    end
    settle();
  endtask

  // Writes answered around the cycle 11 that captures the bundle: MIN_PLANES
  // 6 or 5 against a five-plane track, ID_CLEAR and a counter clear in the
  // cycle of an issue check
  task bundle_edges_test();
    start(20, 0, TT_PLANES, 1, 1, 1'b0);
    quiet_links();
    for (int round = 0; round < 16; round++) begin
      longint check;
      longint since;
      int     bcid;
      int     answer;
      bit     lower;
      answer = 8 + round % 4;
      lower  = (round / 4) % 2 == 0;
      env.set_coinc(lower ? 6 : 5, 1, 1, 1);
      since = env.cycle;
      bcid  = bcid_ahead(1);
      track(1, 64 + 16 * round, 128, 8'h1F);
      // the decision of the track starts in crossing 21, its bundle taken in
      // cycle 11 of crossing 20
      check = cycle_of(1 + 20, TT_XING_CYCLES - 1);
      env.write_at(TT_ADDR_COINC, coinc_value(lower ? 5 : 6, 1, 1, 1), check - 12 - 11 + answer);
      env.wait_crossings(24);
      expect_triggers(bcid, (lower == (answer <= 10)) ? 1 : 0, since,
                      $sformatf("MIN_PLANES %0d answered in cycle %0d", lower ? 5 : 6, answer));
    end

    // ID_CLEAR and a counter clear answered in the cycle of an issue check
    env.set_coinc(5, 1, 1, 1);
    for (int round = 0; round < 6; round++) begin
      longint check;
      track(1, 300, 40 + 30 * round, 8'h1F);
      check = cycle_of(1 + 20, TT_XING_CYCLES - 1);
      if (round % 2 == 0) env.write_at(TT_ADDR_CTRL, 32'h3F05, check - 1 + round % 3);
      else env.write_at(trig_count_addr(round % 3 == 0 ? TC_ISSUED : TC_POSITIVE), 0, check - 1 + round % 3);
      env.wait_crossings(24);
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Settings under traffic
  // ---------------------------------------------------------------------------
  task random_setting();
    int which;
    which = int'(rng.range(0, 11));
    case (which)
      0: env.set_coinc(int'(rng.range(1, TT_PLANES)), int'(rng.range(0, 2)), int'(rng.range(0, 2)),
                       int'(rng.range(1, 2)));
      1: env.write_ok(TT_ADDR_TRIG_DELAY, int'(rng.range(30, 96)));
      2: env.write_ok(TT_ADDR_DEADTIME, rng.chance(300) ? 0 : int'(rng.range(1, 4)));
      3: env.write_ok(TT_ADDR_CTRL, {16'h0, 2'b00, 6'(rng.chance(300) ? rng.next() : 64'h3F), 5'h0,
                                     3'(rng.range(0, 7) | 1)});
      4: env.write_ok(TT_ADDR_TRIG_FORCE, 0);
      5: begin
        int p;
        p = int'(rng.range(0, TT_PLANES - 1));
        env.write_ok(plane_addr(p, TT_PLANE_OFS_COL), 32'(env.tele.shift_col[p] + int'(rng.range(-2, 2))));
      end
      6: begin
        int p;
        p = int'(rng.range(0, TT_PLANES - 1));
        env.write_ok(plane_addr(p, TT_PLANE_OFS_ROW), 32'(env.tele.shift_row[p] + int'(rng.range(-2, 2))));
      end
      7: begin
        int p;
        p = int'(rng.range(0, TT_PLANES - 1));
        env.write_ok(plane_addr(p, TT_PLANE_OFS_BC), 32'(env.tele.planes[p].ofs_bc + int'(rng.range(-1, 1))));
      end
      8: env.write_ok(rng.chance(500) ? trig_count_addr(int'(rng.range(0, TT_TRIG_COUNTERS - 1))) :
                      plane_count_addr(int'(rng.range(0, TT_PLANES - 1)), int'(rng.range(0, TT_PLANE_COUNTERS - 1))),
                      0);
      9: env.write_ok(TT_ADDR_CTRL, 32'h3F05);
      10: begin
        bit slverr;
        env.write(TT_ADDR_COINC, coinc_value(0, 3, 3, 3), slverr);
      end
      default: env.write_ok(TT_ADDR_CTRL, 32'h3F01);
    endcase
  endtask

  task settings_test();
    start();
    env.tele.track_mean  = 0.15;
    env.tele.noise_mean  = 0.05;
    env.tele.straddle_pm = 100;
    env.tele.running     = 1'b1;
    env.poll             = 1'b1;
    env.busy.start_ppm   = 300;
    for (int i = 0; i < 120; i++) begin
      env.wait_cycles(int'(rng.range(1, 200)));
      random_setting();
    end
    env.write_ok(TT_ADDR_CTRL, 32'h3F01);
    env.write_ok(TT_ADDR_TRIG_DELAY, 40);
    env.align_planes();
    settle(200);
  endtask

  // TT3: TRIG_DELAY lowered under traffic, then the crossings that share the
  // slots of the crossings never decided
  task delay_lower_test();
    start(96, 1, TT_PLANES, 1, 2, 1'b0);
    quiet_links();
    for (int round = 0; round < 3; round++) begin
      longint since;
      longint first;
      env.write_ok(TT_ADDR_TRIG_DELAY, 96);
      settle(100);
      // a track in each of the next 60 crossings, in planes 0 to 4 only
      since = env.cycle;
      first = xing_ahead(0);
      for (int i = 1; i <= 60; i++) track(i, 20 + 8 * i, 30 + 2 * i, 8'h1F);
      env.wait_crossings(62);
      env.write_ok(TT_ADDR_TRIG_DELAY, round == 2 ? 22 : 40);
      // the crossings 128 later send nothing but plane 5's hits on the same bins
      for (int i = 1; i <= 60; i++)
        track(int'(first + 128 + i - xing_ahead(0)), 20 + 8 * i, 30 + 2 * i, 8'h20);
      env.wait_crossings(230);
      if (triggers_since(since) != 0)
        env.fail($sformatf("%0d triggers from slots of crossings never decided", triggers_since(since)));
      // and a track in every plane still triggers
      since = env.cycle;
      track(1, 300, 200);
      settle();
      if (triggers_since(since) != 1) env.fail("no trigger from a whole track after TRIG_DELAY was lowered");
    end

    // An open map of a crossing skipped by a lower TRIG_DELAY, closed more
    // than 112 crossings later, must not land in the slot of the live
    // crossing 128 on: it is retired 97 crossings after its own.
    for (int round = 0; round < 2; round++) begin
      longint since;
      longint first;
      env.write_ok(TT_ADDR_TRIG_DELAY, 96);
      settle(100);
      since = env.cycle;
      first = xing_ahead(1);
      track(1, 200, 100, 8'h01);
      env.wait_crossings(20);
      env.write_ok(TT_ADDR_TRIG_DELAY, 10);
      track(int'(first + 110 + 10 * round - xing_ahead(0)), 400, 30, 8'h01);
      track(int'(first + 128 - xing_ahead(0)), 200, 100, 8'h3E);
      env.wait_crossings(int'(first + 160 - xing_ahead(0)));
      if (triggers_since(since) != 0)
        env.fail($sformatf("%0d triggers from an open map closed after its crossing was skipped",
                           triggers_since(since)));
    end
    settle();
  endtask

  // TT3: a plane disabled and enabled again, then the crossings sharing the
  // slots it left
  task disable_plane_test();
    start(60, 0, 2, 0, 1, 1'b0);
    quiet_links();
    for (int round = 0; round < 6; round++) begin
      int     p;
      longint first;
      longint since;
      p     = round % TT_PLANES;
      since = env.cycle;
      first = xing_ahead(0);
      for (int i = 1; i <= 20; i++) track(i, 40 + 16 * i, 100, 8'(1 << p));
      env.wait_crossings(int'(rng.range(2, 22)));
      env.write_ok(TT_ADDR_CTRL, {16'h0, 8'h3F & ~(8'(1) << p), 8'h01});
      env.wait_crossings(int'(rng.range(1, 40)));
      env.write_ok(TT_ADDR_CTRL, 32'h3F01);
      // crossings 128 on, a single other plane on the same bins
      env.wait_crossings(int'(first + 100 - xing_ahead(0)));
      for (int i = 1; i <= 20; i++)
        track(int'(first + 128 + i - xing_ahead(0)), 40 + 16 * i, 100, 8'(1 << ((p + 1) % TT_PLANES)));
      env.wait_crossings(150);
      if (triggers_since(since) != 0)
        env.fail($sformatf("%0d triggers from slots a disabled plane left", triggers_since(since)));
    end
    settle();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  task reset_test();
    for (int round = 0; round < 3; round++) begin
      longint at;
      start();
      env.tele.track_mean = 0.3;
      env.tele.noise_mean = 0.1;
      env.tele.running    = 1'b1;
      env.poll            = round != 1;
      env.sink.ready_pm   = 500;
      settle(int'(rng.range(60, 200)));
      at = env.cycle + 5;
      env.schedule_reset(at, int'(rng.range(1, 20)));
      // an APB access, a plane word and i_bc_rst in the first cycle after reset
      env.poll = 1'b0;
      while (env.apb.busy()) env.wait_cycles(1);
      begin
        dmp_tt_apb_request request;
        request             = env.apb.post(round == 2, TT_ADDR_TRIG_DELAY, 50, env.reset_to);
        request.in_reset_ok = 1'b0;
      end
      for (int p = 0; p < TT_PLANES; p++)
        env.tele.planes[p].force_word(env.reset_to, tt_header_word(HDR_STREAM, 0), 1'b1);
      if (round != 1) env.bc_reset_at(env.reset_to);
      env.wait_until(env.reset_to + 20);
    end
    start();
    env.tele.running = 1'b1;
    settle(200);
  endtask

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------
  function void all_errors(int scale = 1);
    env.tele.cfg.flag_pm     = 20 * scale;
    env.tele.cfg.decode_ppm  = 2000 * scale;
    env.tele.cfg.rate_ppm    = 3000 * scale;
    env.tele.cfg.lock_ppm    = 100 * scale;
    env.tele.cfg.protocol_pm = 5 * scale;
    env.tele.cfg.late_pm     = 2 * scale;
    env.tele.cfg.span_pm     = 3 * scale;
  endfunction

  task errors_test();
    start();
    all_errors(4);
    env.tele.track_mean  = 0.3;
    env.tele.noise_mean  = 0.2;
    env.tele.running     = 1'b1;
    env.poll             = 1'b1;
    env.busy.start_ppm   = 500;
    env.sink.ready_pm    = 700;
    settle(3000);
  endtask

  // coincident-bin count beyond 255: wide noise in every plane at road 2
  task saturation_test();
    start(40, 0, 1, 2, 2, 1'b0);
    quiet_links();
    for (int round = 0; round < 4; round++) begin
      for (int p = 0; p < TT_PLANES; p++) begin
        for (int i = 0; i < 40; i++) raw_hit(p, 1, 16 * int'(rng.range(0, 31)), 16 * int'(rng.range(0, 15)));
      end
      env.wait_crossings(6);
    end
    settle();
    if (env.model.cover_count_saturation == 0) env.fail("no coincident-bin count past 255");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic and the decisions target
  // ---------------------------------------------------------------------------
  task random_test(longint crossings, bit target);
    longint start_xing;
    longint next_setting;
    longint next_bc_reset;
    start(int'(rng.range(40, 80)), int'(rng.range(0, 3)), int'(rng.range(3, TT_PLANES)), int'(rng.range(0, 2)),
          int'(rng.range(1, 2)));
    all_errors(1);
    env.tele.cfg.latency_min = 24;
    env.tele.cfg.latency_max = 240;
    env.tele.track_mean      = 0.1 + 0.3 * rng.unit();
    env.tele.noise_mean      = 0.2 * rng.unit();
    env.tele.straddle_pm     = 150;
    env.tele.running         = 1'b1;
    env.poll                 = 1'b1;
    env.busy.start_ppm       = 200;
    env.sink.ready_pm        = 800;
    start_xing    = env.model.total_xings;
    next_setting  = env.cycle + rng.range(100, 3000);
    next_bc_reset = env.cycle + rng.range(50_000, 400_000);
    while (env.model.total_xings - start_xing < crossings) begin
      env.wait_cycles(64);
      if (env.cycle >= next_setting) begin
        random_setting();
        next_setting = env.cycle + rng.range(100, 6000);
      end
      if (env.cycle >= next_bc_reset) begin
        env.bc_reset_at(env.cycle + 3);
        next_bc_reset = env.cycle + rng.range(50_000, 400_000);
      end
      if (rng.chance_ppm(30)) env.sink.stall(env.cycle, env.cycle + rng.range(100, 3000));
    end
    env.write_ok(TT_ADDR_CTRL, 32'h3F01);
    settle(200);
    if (target) begin
      env.drain();
      env.check_registers();
      decision_target();
    end
  endtask

  function void decision_target();
    bit     met;
    longint crossings;
    int     errors;
    crossings = env.model.total_xings;
    errors    = env.env_errors();
    met       = errors == 0 && crossings >= DECISION_XINGS;
    $display("TARGET Decisions: %0d errors over %0d crossings, %0d triggers, %0d record words, %0d register reads (limit 0 errors, %0d crossings) %s",
             errors, crossings, env.triggers_checked, env.words_checked, env.reads_checked, DECISION_XINGS,
             met ? "MET" : "MISSED");
    if (!met) target_misses++;
  endfunction

  // ---------------------------------------------------------------------------
  // Efficiency target
  // ---------------------------------------------------------------------------
  // A track qualifies when at least MIN_PLANES planes' hits meet on one bin
  // within the road. It must have a trigger of its crossing or of the one
  // before, or a decision of one of them vetoed or suppressed.
  function bit qualifies(dmp_tt_track t, int min_planes, int road);
    tt_map_t dilated[TT_PLANES];
    for (int p = 0; p < TT_PLANES; p++) begin
      tt_map_t map;
      map = '0;
      // a pixel the offsets move off the matrix is dropped by the block
      if (t.seen[p] && t.column[p] >= 0 && t.column[p] < TT_COLUMNS && t.row[p] >= 0 && t.row[p] < TT_ROWS)
        map[tt_bin_of(t.column[p], t.row[p])] = 1'b1;
      dilated[p] = dmp_tt_model::dilate(map, road, road);
    end
    for (int b = 0; b < TT_BINS; b++) begin
      int n;
      n = 0;
      for (int p = 0; p < TT_PLANES; p++) n += dilated[p][b];
      if (n >= min_planes) return 1'b1;
    end
    return 1'b0;
  endfunction

  task efficiency_test(longint crossings);
    longint first_xing;
    longint qualified;
    longint triggered;
    longint excused;
    longint missed;
    longint fakes;
    longint noise_xings;
    longint late;
    real    efficiency;
    real    fake_rate;
    bit     met;
    string  outcome[longint];

    start(40, 1, 5, 1, 2);
    env.tele.cfg.latency_min = 24;
    env.tele.cfg.latency_max = 20 * TT_XING_CYCLES - 24;
    env.tele.cfg.jitter      = 24;
    env.tele.cfg.idle_pm     = 50;
    env.tele.track_mean      = 0.1;
    env.tele.noise_mean      = 1.0e-6 * TT_COLUMNS * TT_ROWS;
    env.tele.efficiency_pm   = 990;
    env.tele.straddle_pm     = 100;
    env.tele.keep_tracks     = 1'b1;
    env.model.keep_decisions = 1'b1;
    env.busy.start_ppm       = 20;
    env.busy.length_max      = 100;
    env.tele.running         = 1'b1;
    first_xing               = env.model.total_xings;
    env.wait_crossings(int'(crossings));
    env.tele.running = 1'b0;
    settle(100);

    // outcome of every decision by its crossing, counted from the start
    foreach (env.model.decisions[i]) begin
      dmp_tt_decision d;
      d = env.model.decisions[i];
      outcome[d.xing_count - d.trig_delay] = d.outcome;
    end
    qualified = 0;
    triggered = 0;
    excused   = 0;
    missed    = 0;
    foreach (env.tele.tracks[i]) begin
      dmp_tt_track t;
      string       own;
      string       earlier;
      t = env.tele.tracks[i];
      if (t.xing < first_xing + 50 || !qualifies(t, 5, 1)) continue;
      qualified++;
      own    = outcome.exists(t.xing) ? outcome[t.xing] : "none";
      earlier = outcome.exists(t.xing - 1) ? outcome[t.xing - 1] : "none";
      if (own == "issued" || earlier == "issued") triggered++;
      else if (own == "vetoed" || own == "suppressed" || earlier == "vetoed" || earlier == "suppressed") excused++;
      else begin
        missed++;
        if (missed <= 10) begin
          string planes;
          planes = "";
          for (int p = 0; p < TT_PLANES; p++)
            planes = {planes, $sformatf(" (%0d, %0d)%s%s", t.column[p], t.row[p], t.seen[p] ? "" : " unseen",
                                        t.shift[p] ? " late" : "")};
          $display("efficiency: track of crossing %0d (BCID %0d) missed, decisions %s and %s, hits%s", t.xing, t.bcid,
                   own, earlier, planes);
        end
      end
    end
    late = 0;
    for (int p = 0; p < TT_PLANES; p++)
      late += env.model.plane[p].counts[PC_LATE_RECORDS] + env.model.plane[p].counts[PC_LATE_MAPS];
    efficiency = qualified > 0 ? real'(triggered) / real'(qualified - excused) : 0.0;

    // fake rate with noise alone
    env.model.triggers.delete();
    env.tele.track_mean = 0.0;
    env.tele.running    = 1'b1;
    noise_xings         = crossings / 2;
    env.busy.start_ppm  = 0;
    settle(100);
    env.model.triggers.delete();
    env.wait_crossings(int'(noise_xings));
    fakes     = env.model.triggers.size();
    fake_rate = real'(fakes) / (real'(noise_xings) * TT_XING_SECONDS);

    met = missed == 0 && late == 0 && qualified > 0;
    $display("TARGET Efficiency: %0d of %0d qualifying tracks triggered, %0d vetoed or suppressed, %0d missed, efficiency %.5f; %0d late records or maps over %0d crossings (limit 0 missed, 0 late) %s",
             triggered, qualified, excused, missed, efficiency, late, crossings, met ? "MET" : "MISSED");
    $display("TARGET Fake rate with noise alone: %0d triggers over %0d crossings, %.1f Hz", fakes, noise_xings,
             fake_rate);
    if (!met) target_misses++;
  endtask

  // ---------------------------------------------------------------------------
  // Rated input target
  // ---------------------------------------------------------------------------
  task rated_test(longint crossings);
    longint first_xing;
    longint lost;
    longint late;
    longint headers;
    longint records;
    longint sent_headers;
    longint sent_records;
    longint off_time;
    bit     met;
    start(40, 1, 5, 1, 2);
    env.tele.cfg.rated       = 1'b1;
    env.tele.cfg.idle_pm     = 0;
    env.tele.cfg.jitter      = 0;
    env.tele.track_mean      = 0.1;
    env.tele.straddle_pm     = 100;
    foreach (env.tele.planes[p]) env.tele.planes[p].latency = 60 + 12 * p + p % 4;
    env.poll                 = 1'b1;
    env.tele.running         = 1'b1;
    first_xing               = env.model.total_xings;
    env.wait_crossings(int'(crossings));
    env.tele.running = 1'b0;
    settle(100);
    env.drain();
    env.check_registers();

    lost         = 0;
    late         = 0;
    headers      = 0;
    records      = 0;
    sent_headers = 0;
    sent_records = 0;
    for (int p = 0; p < TT_PLANES; p++) begin
      dmp_tt_plane_model pm;
      pm = env.model.plane[p];
      lost += pm.counts[PC_RATE] + pm.counts[PC_DECODE] + pm.counts[PC_RESYNC] + pm.counts[PC_PROTOCOL] +
              pm.counts[PC_SPAN_MAPS];
      late += pm.counts[PC_LATE_RECORDS] + pm.counts[PC_LATE_MAPS];
      headers += pm.counts[PC_HEADERS];
      records += pm.counts[PC_RECORDS];
      sent_headers += env.tele.planes[p].sent_headers;
      sent_records += env.tele.planes[p].sent_records;
    end
    off_time = 0;
    foreach (env.model.triggers[i]) begin
      dmp_tt_trigger t;
      t = env.model.triggers[i];
      if (!t.decided || t.out_phase != 0 || tt_bcid(t.out_bcid - t.xing) != t.trig_delay + 1) off_time++;
    end
    met = lost == 0 && late == 0 && headers == sent_headers && records == sent_records && off_time == 0 &&
          env.output_errors == 0;
    $display("TARGET Rated input: %0d headers and %0d records at one word in four cycles per plane over %0d crossings, %0d taken, %0d lost, %0d late; %0d triggers, %0d off time (limit 0 lost, 0 late) %s",
             sent_headers, sent_records, crossings, headers + records, lost, late, env.triggers_checked, off_time,
             met ? "MET" : "MISSED");
    if (!met) target_misses++;
  endtask
endclass
