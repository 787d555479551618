// =============================================================================
// dmp_env_tests_backlog.svh : output backlogs, long stalls and busy histograms
// =============================================================================

class dmp_backlog_tests;
  // mode change behind a stalled output
  localparam int     BACKLOG_LATENCY     = 2;
  localparam int     BACKLOG_WINDOW      = 3;
  localparam int     BACKLOG_STALL_XING  = 13;
  localparam int     BACKLOG_STALL_XINGS = 40;
  localparam int     BACKLOG_TRIGGERS    = 12;
  localparam int     BACKLOG_SPACING     = 7;
  localparam int     BACKLOG_MODE_XING   = 25;

  // stalls past half the 16-bit crossing sequence
  localparam longint WRAP_STALL_XINGS    = 33_000;
  localparam int     WRAP_STALL_XING     = 30;
  localparam int     WRAP_LATENCY        = 10;
  localparam int     WRAP_WINDOW         = 3;
  localparam int     WRAP_TRIGGERS       = 20;
  localparam int     WRAP_TRIG_WORDS     = 8;
  localparam int     WRAP_STREAM_WORDS   = 40;
  localparam int     WRAP_LATER_TRIGGERS = 4;
  localparam int     WRAP_HELD_WORDS     = 5;

  // histogram read during a calibration
  localparam int     HIST_PULSES         = 8;
  localparam int     HIST_PERIOD         = 256;
  localparam int     HIST_WIDTH          = 6;
  localparam int     HIST_LINE           = 5;
  localparam int     HIST_BIN            = 31;
  localparam int     HIST_READ_DELAY     = 100;
  localparam int     HIST_ACCESS_LIMIT   = 20_000;
  localparam int     HIST_SETTLE         = 450;
  localparam int     HIST_ANSWER_LAST    = 8;

  dmp_env        env;
  dmp_env_cfg    cfg;
  string         name;
  dmp_trig_tests trig             = new();
  dmp_cal_tests  cal_tests        = new();
  int            answer_cycles[3] = '{10, 22, 34};

  // ---------------------------------------------------------------------------
  // Settings per test
  // ---------------------------------------------------------------------------
  function bit owns(string name);
    case (name)
      "trig_mode_backlog", "trig_off_backlog", "trig_stall_wrap", "stall_wrap", "cal_hist_wait": return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Lines without skew give clean words on the reset offsets, because
  // loading offsets would take longer than the first crossings of the cases.
  function bit configure(string name, dmp_env_cfg cfg);
    if (!owns(name)) return 1'b0;
    this.cfg  = cfg;
    this.name = name;
    case (name)
      "trig_mode_backlog", "trig_off_backlog": cfg.max_skew_ps = 0;
      "trig_stall_wrap", "stall_wrap": begin
        cfg.max_skew_ps  = 0;
        cfg.ready_low_pm = 0;
      end
      "cal_hist_wait": begin
        cfg.max_skew_ps   = 0;
        cfg.jitter_rms_ps = 0;
        cfg.min_width_ps  = 2000;
        cfg.max_width_ps  = 2000;
      end
      default: ;
    endcase
    return 1'b1;
  endfunction

  task run(dmp_env env, string name);
    this.env  = env;
    trig.env  = env;
    trig.cfg  = cfg;
    trig.name = name;
    case (name)
      "trig_mode_backlog": test_mode_backlog(MODE_STREAM);
      "trig_off_backlog":  test_mode_backlog(MODE_OFF);
      "trig_stall_wrap":   test_trig_stall_wrap();
      "stall_wrap":        test_stall_wrap();
      "cal_hist_wait":     test_cal_hist_wait();
      default:             env.fail({"unknown test ", name});
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function longint xing_of_cycle(longint at);
    return (at - env.origin_cycle) / CYCLES_PER_BC;
  endfunction

  task start_mode(int unsigned mode, int latency = 0, int window = 0);
    env.wait_release();
    if (mode == MODE_TRIGGERED) env.set_trg_cfg(latency, window);
    env.set_mode(mode);
    $display("test: MODE %0d written by crossing %0d", mode, trig.current_xing());
    env.matrix.start_all();
  endtask

  // headers seen for one trigger ID, by type
  function void headers_of(bit [7:0] id, output int readout, output int timeout);
    readout = 0;
    timeout = 0;
    foreach (env.sb.dut_words[i]) begin
      if (!env.sb.dut_words[i].ctrl || env.sb.dut_words[i].word[17:10] != id) continue;
      if (env.sb.dut_words[i].word[31:30] == HDR_TRIGGER) readout++;
      if (env.sb.dut_words[i].word[31:30] == HDR_TIMEOUT) timeout++;
    end
  endfunction

  // type 2 headers of a trigger after the words that the output held when
  // i_ready fell, which are the first words seen from then on
  function int readout_after_held(bit [7:0] id, longint stall_at);
    int n;
    int held;
    n    = 0;
    held = 0;
    foreach (env.sb.dut_words[i]) begin
      if (env.sb.dut_words[i].cycle < stall_at) continue;
      held++;
      if (held <= WRAP_HELD_WORDS || !env.sb.dut_words[i].ctrl) continue;
      if (env.sb.dut_words[i].word[17:10] == id && env.sb.dut_words[i].word[31:30] == HDR_TRIGGER) n++;
    end
    return n;
  endfunction

  function int drop_headers();
    int n;
    n = 0;
    foreach (env.sb.dut_words[i])
      if (env.sb.dut_words[i].ctrl && env.sb.dut_words[i].word[BIT_DROP]) n++;
    return n;
  endfunction

  // The output must end with the predicted words of every crossing from
  // from_xing on, in order.
  function void check_tail(longint from_xing);
    dmp_model_epoch e;
    int             first;
    int             count;
    int             base;
    int             bad;

    env.model.compute(env.cycle);
    e     = env.model.epochs[$];
    first = e.words.size();
    foreach (e.words[i]) begin
      if (e.words[i].xing >= from_xing) begin
        first = i;
        break;
      end
    end
    count = e.words.size() - first;
    if (count == 0) begin
      env.fail($sformatf("stimulus: no word predicted from crossing %0d on", from_xing));
      return;
    end
    base = env.sb.dut_words.size() - count;
    if (base < 0) begin
      env.fail($sformatf("%0d words predicted from crossing %0d on, %0d seen in all", count, from_xing,
                         env.sb.dut_words.size()));
      base = 0;
    end

    bad = 0;
    for (int k = 0; k < count && base + k < env.sb.dut_words.size(); k++) begin
      dmp_exp_word_t x;
      dmp_dut_word_t w;
      x = e.words[first + k];
      w = env.sb.dut_words[base + k];
      if (x.ctrl != w.ctrl || ((x.word ^ w.word) & x.care) != 0) begin
        bad++;
        if (bad <= 5)
          env.fail($sformatf("cycle %0d: word %0d of crossings %0d on: expected %s (crossing %0d), seen %s",
                             w.cycle, k, from_xing, decode_word(x.word, x.ctrl), x.xing, decode_word(w.word, w.ctrl)));
      end
    end
    if (bad > 5) env.fail($sformatf("%0d of the last %0d words differ in all", bad, count));
    $display("test: the last %0d words, crossings %0d on, checked in order", count, from_xing);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // ---------------------------------------------------------------------------
  // Triggered backlog at a mode change
  // ---------------------------------------------------------------------------
  // LATENCY 2, WINDOW 3, rated traffic. i_ready is low for 40 crossings from
  // crossing 13, twelve triggers 7 cycles apart follow from its third cycle
  // (IDs 0 to 11, windows in crossings 11 to 19), and MODE is written in
  // crossing 25, so c0 = 26. Every window lies before c0 and far from
  // eviction, so the scoreboard takes no timeout header. Each trigger must
  // be read out whole, or discarded without a header once queued at the
  // change, and the late-trigger count must step once per discard.
  task test_mode_backlog(int unsigned mode);
    dmp_apb_request request;
    int unsigned    value;
    longint         at;

    start_mode(MODE_TRIGGERED, BACKLOG_LATENCY, BACKLOG_WINDOW);
    if (trig.current_xing() > BACKLOG_STALL_XING - BACKLOG_LATENCY - 2)
      env.fail("stimulus: triggered mode starts after the first window crossing");

    env.sink.stall(trig.xing_cycle(BACKLOG_STALL_XING), BACKLOG_STALL_XINGS * CYCLES_PER_BC);
    at = trig.xing_cycle(BACKLOG_STALL_XING) + 2;
    for (int k = 0; k < BACKLOG_TRIGGERS; k++) env.schedule_trigger(at + k * BACKLOG_SPACING, 8'(k));

    // change in crossing 25, nothing pending before it
    env.wait_until(trig.xing_cycle(BACKLOG_MODE_XING) - 20);
    env.read_ok(ADDR_MODE, value);
    if ((value & MODE_PENDING) != 0) env.fail("MODE.PENDING set before the change out of triggered mode");
    request            = env.apb.post(1'b1, ADDR_MODE, mode);
    request.not_before = trig.xing_cycle(BACKLOG_MODE_XING) + 1;
    env.wait_done(request);
    if (request.slverr) env.fail($sformatf("MODE %0d write refused", mode));
    if (xing_of_cycle(request.done_cycle) != BACKLOG_MODE_XING)
      env.fail($sformatf("stimulus: MODE write completed in crossing %0d", xing_of_cycle(request.done_cycle)));
    $display("test: MODE %0d written in cycle %0d, crossing %0d", mode, request.done_cycle,
             xing_of_cycle(request.done_cycle));

    env.wait_until(trig.xing_cycle(BACKLOG_STALL_XING + BACKLOG_STALL_XINGS + 20));
    env.matrix.stop_all();
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Triggered output stalled for 33,000 crossings
  // ---------------------------------------------------------------------------
  // LATENCY 10, WINDOW 3, rated traffic. i_ready goes low after 30 crossings
  // for 33,000 crossings, twenty triggers 3 to 9 cycles apart follow two
  // cycles later, and the words stop 8 crossings into the stall. Every window
  // is evicted during the stall. A header leaves into the output queue, so
  // only the word held at o_data and the four queued behind it can have left
  // before the evictions. The first trigger may send the window crossings
  // whose headers are among them, with all their records, and must end with
  // one timeout header unless all three were. Every later trigger must end
  // with exactly one timeout header and no records. Words resume with the
  // output, and four later triggers must be read out.
  task test_trig_stall_wrap();
    bit [7:0] ids[$];
    int       lost;
    longint   stall_at;
    longint   resume;
    longint   at;

    start_mode(MODE_TRIGGERED, WRAP_LATENCY, WRAP_WINDOW);
    stall_at = trig.xing_cycle(WRAP_STALL_XING);
    resume   = stall_at + WRAP_STALL_XINGS * CYCLES_PER_BC;
    env.wait_until(stall_at - 20);
    env.sink.stall(stall_at, resume - stall_at);
    at = stall_at + 2;
    for (int k = 0; k < WRAP_TRIGGERS; k++) begin
      ids.push_back(trig.trigger_at(at));
      if (k > 0) env.sb.require_timeout(ids[$]);
      at += env.rng.range(3, 9);
    end
    env.wait_until(stall_at + WRAP_TRIG_WORDS * CYCLES_PER_BC);
    env.matrix.stop_all();

    env.wait_until(resume);
    env.matrix.start_all();
    env.wait_until(resume + 30 * CYCLES_PER_BC);
    for (int k = 0; k < WRAP_LATER_TRIGGERS; k++)
      void'(trig.trigger_at(env.cycle + 5 + k * 5 * CYCLES_PER_BC));
    env.wait_cycles(40 * CYCLES_PER_BC);
    env.matrix.stop_all();
    env.drain();

    // Only a trigger with 16 unserved ones before it can find the queue full.
    foreach (ids[k]) begin
      int readout;
      int timeout;
      headers_of(ids[k], readout, timeout);
      if (k == 0) begin
        if (readout_after_held(ids[k], stall_at) != 0 || timeout != int'(readout < WRAP_WINDOW))
          env.fail($sformatf("first trigger of the stall: %0d type 2 headers, %0d of them after the %0d words held, and %0d type 3 headers",
                             readout, readout_after_held(ids[k], stall_at), WRAP_HELD_WORDS, timeout));
      end else if (readout == 0 && timeout == 0 && k >= TRIG_QUEUE_DEPTH && env.sb.trig_lost_flags > 0) lost++;
      else if (readout != 0 || timeout != 1)
        env.fail($sformatf("trigger %0d of the stall: %0d type 2 and %0d type 3 headers, expected none and one",
                           ids[k], readout, timeout));
    end
    $display("test: %0d triggers of the stall ended by a timeout header, %0d lost on a full queue",
             ids.size() - lost, lost);
  endtask

  // ---------------------------------------------------------------------------
  // Stream output stalled for 33,000 crossings
  // ---------------------------------------------------------------------------
  // Rated traffic, i_ready low after 30 crossings for 33,000 crossings, words
  // in the first 40 crossings of the stall and again after it. Lossy: the
  // evicted crossings must be counted and flagged with DROP, and the output
  // must end with every crossing of the resumed words, as predicted.
  task test_stall_wrap();
    longint stall_at;
    longint resume;
    longint resume_xing;

    env.sb.set_lossy(1'b1);
    start_mode(MODE_STREAM);
    stall_at = trig.xing_cycle(WRAP_STALL_XING);
    resume   = stall_at + WRAP_STALL_XINGS * CYCLES_PER_BC;
    env.sink.stall(stall_at, resume - stall_at);
    env.wait_until(stall_at + WRAP_STREAM_WORDS * CYCLES_PER_BC);
    env.matrix.stop_all();

    env.wait_until(resume);
    resume_xing = trig.current_xing();
    env.matrix.start_all();
    env.wait_until(resume + 80 * CYCLES_PER_BC);
    env.matrix.stop_all();
    env.drain();

    check_tail(resume_xing);
    if (drop_headers() == 0) env.fail("no header carried DROP after the evictions of the stall");
  endtask

  // ---------------------------------------------------------------------------
  // Histogram read while booked words keep the RAM busy
  // ---------------------------------------------------------------------------
  // INJ_CFG WIDTH 6, PERIOD 256, CAL_CTRL START with PULSES 8. Every sector
  // answers each pulse with three calibration words, 2 ns wide, 10, 22 and
  // 34 cycles after it rises, placed ahead on the pulse cycles of the
  // datasheet. No line has skew or jitter, so every booked word steps bin 31
  // of every data line of its sector. A read of CAL_HIST[0][5][31] starts
  // 100 cycles after the first pulse and may wait while CAL_STAT.BUSY is
  // high. The predictor books every word, while the design may skip words
  // that find the two places of their sector taken. Every reference edge of
  // the span is booked or skipped, so the words missing from the final
  // counts of all sectors must equal the SKIPS beyond the prediction.
  task test_cal_hist_wait();
    dmp_apb_request read;
    dmp_apb_request poll;
    dmp_cal_model   predictor;
    longint         w;
    longint         p1;
    longint         done_seen;
    longint         limit;
    bit             slverr;
    int unsigned    stat;
    int             extra;
    int             missing;
    int             total;
    int             final_count[MAX_SECTORS];
    int             lo;
    int             hi;

    cal_tests.attach(env);
    predictor = cal_tests.cal;
    cal_tests.bring_up();

    env.write_ok(dmp_cal_tests::REG_INJ_CFG, (HIST_PERIOD << 16) | HIST_WIDTH);
    cal_tests.write_timed(dmp_cal_tests::REG_CAL_CTRL, (HIST_PULSES << 8) | 1, w, slverr);
    if (slverr) env.fail("CAL_CTRL START refused with o_pslverr");
    p1 = w + 1 + cal_tests.hist_words;
    for (int k = 0; k < HIST_PULSES; k++)
      foreach (answer_cycles[a])
        for (int s = 0; s < cfg.sectors; s++)
          env.matrix.add_word(s, bin_time_ps((p1 + k * HIST_PERIOD + answer_cycles[a]) * BINS_PER_CYCLE + 4),
                              CAL_GROUP, CAL_PATTERN, 1'b1);

    // read during the pulses
    env.apb.access_limit = HIST_ACCESS_LIMIT;
    read            = env.apb.post(1'b0, cal_tests.hist_addr(0, HIST_LINE, HIST_BIN), 0);
    read.not_before = p1 + HIST_READ_DELAY;
    env.wait_done(read);
    $display("test: CAL_HIST[0][%0d][%0d] read from cycle %0d answered in cycle %0d, %0d access cycles, count %0d",
             HIST_LINE, HIST_BIN, read.setup_cycle, read.done_cycle, read.done_cycle - read.setup_cycle, read.rdata);
    if (read.slverr) env.fail("CAL_HIST read during the calibration refused");
    if (read.setup_cycle != p1 + HIST_READ_DELAY)
      env.fail($sformatf("stimulus: read set up in cycle %0d, not %0d", read.setup_cycle, p1 + HIST_READ_DELAY));

    // end of the calibration
    limit = env.cycle + longint'(HIST_PULSES + 4) * HIST_PERIOD + 20000;
    forever begin
      poll = env.apb.post(1'b0, dmp_cal_tests::REG_CAL_STAT, 0);
      env.wait_done(poll);
      stat = poll.rdata;
      if ((stat & dmp_cal_tests::STAT_DONE) != 0) break;
      if (env.cycle > limit) begin
        env.fail("CAL_STAT.DONE never rose");
        return;
      end
      env.wait_cycles(32);
    end
    done_seen            = poll.done_cycle;
    env.apb.access_limit = dmp_apb::ACCESS_LIMIT;

    // pulses on the cycles of the datasheet
    if (cal_tests.mon.rise_cycles.size() != HIST_PULSES) begin
      env.fail($sformatf("calibration fired %0d pulses, expected %0d", cal_tests.mon.rise_cycles.size(), HIST_PULSES));
      return;
    end
    foreach (cal_tests.mon.rise_cycles[k])
      if (cal_tests.mon.rise_cycles[k] != p1 + k * HIST_PERIOD)
        env.fail($sformatf("calibration pulse %0d in cycle %0d, expected %0d", k, cal_tests.mon.rise_cycles[k],
                           p1 + k * HIST_PERIOD));

    // prediction
    predictor.extract(env.release_cycle, 4);
    predictor.book(p1, cal_tests.mon.rise_cycles[$] + HIST_PERIOD - 16);
    predictor.offset_pass(cal_tests.ofs, 1'b0);
    predictor.summary();
    predictor.load_into(done_seen);
    foreach (cal_tests.ofs[s, l]) cal_tests.ofs[s][l] = predictor.offset_after[s][l];
    total = predictor.hist[0][HIST_LINE][HIST_BIN];
    if (total != HIST_PULSES * $size(answer_cycles))
      env.fail($sformatf("stimulus: %0d words of sector 0 predicted in bin %0d", total, HIST_BIN));
    extra = int'(stat >> 16) - predictor.skips;
    if (extra < 0) env.fail($sformatf("SKIPS reads %0d, under the %0d predicted", stat >> 16, predictor.skips));

    // final counts, every data line alike, answered by the eighth access cycle
    missing = 0;
    for (int s = 0; s < cfg.sectors; s++) begin
      for (int l = 1; l < NUM_LINES; l++) begin
        dmp_apb_request request;
        request = env.apb.post(1'b0, cal_tests.hist_addr(s, l, HIST_BIN), 0);
        env.wait_done(request);
        if (request.done_cycle - request.setup_cycle > HIST_ANSWER_LAST)
          env.fail($sformatf("CAL_HIST read with BUSY low answered after %0d access cycles",
                             request.done_cycle - request.setup_cycle));
        if (l == 1) final_count[s] = int'(request.rdata);
        else if (int'(request.rdata) != final_count[s])
          env.fail($sformatf("CAL_HIST[%0d][%0d][%0d] reads %0d, line 1 %0d", s, l, HIST_BIN, request.rdata,
                             final_count[s]));
      end
      if (final_count[s] > predictor.hist[s][HIST_LINE][HIST_BIN])
        env.fail($sformatf("CAL_HIST[%0d][%0d][%0d] reads %0d, more than the %0d words sent", s, HIST_LINE,
                           HIST_BIN, final_count[s], predictor.hist[s][HIST_LINE][HIST_BIN]));
      missing += predictor.hist[s][HIST_LINE][HIST_BIN] - final_count[s];
    end
    $display("test: SKIPS %0d (%0d predicted), final counts %p, %0d words unbooked", stat >> 16, predictor.skips,
             final_count, missing);
    if (missing != extra) env.fail($sformatf("%0d words missing from the counts, SKIPS %0d beyond the prediction", missing, extra));

    // The read waits for a free cycle of the RAM, so every word sampled well
    // before its answer is counted, and every word not booked is missing.
    lo = final_count[0] - (total - predictor.count_until(0, HIST_LINE, HIST_BIN, (read.done_cycle - HIST_SETTLE) * BINS_PER_CYCLE));
    hi = predictor.count_until(0, HIST_LINE, HIST_BIN, read.done_cycle * BINS_PER_CYCLE);
    if (hi > final_count[0]) hi = final_count[0];
    if (int'(read.rdata) < lo || int'(read.rdata) > hi)
      env.fail($sformatf("CAL_HIST[0][%0d][%0d] read during the calibration gave %0d, expected %0d to %0d",
                         HIST_LINE, HIST_BIN, read.rdata, lo, hi));

    // results, SKIPS left out
    cal_tests.expect_read(dmp_cal_tests::REG_CAL_STAT, predictor.stat_done(), "CAL_STAT", 32'h0000_FFFF);
    for (int s = 0; s < cfg.sectors; s++) begin
      cal_tests.expect_read(dmp_cal_tests::REG_CAL_RANGE + 4 * s, predictor.range_lines[s], "CAL_RANGE");
      cal_tests.expect_read(dmp_cal_tests::REG_CAL_EMPTY + 4 * s, predictor.empty_lines[s], "CAL_EMPTY");
      for (int l = 0; l < NUM_LINES; l++)
        cal_tests.expect_read(cal_ofs_addr(s, l), cal_tests.ofs[s][l], $sformatf("CAL_OFS[%0d][%0d]", s, l));
    end
    env.drain();
  endtask
endclass
