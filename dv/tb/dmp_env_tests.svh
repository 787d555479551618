// =============================================================================
// dmp_env_tests.svh : top-level directed and random tests
// =============================================================================

class dmp_tests;
  dmp_env           env;
  dmp_env_cfg       cfg;
  dmp_trig_tests    trig    = new();
  dmp_cal_tests     cal     = new();
  dmp_backlog_tests backlog = new();

  // ---------------------------------------------------------------------------
  // Settings per test, applied before the environment is built
  // ---------------------------------------------------------------------------
  function bit configure(string name, dmp_env_cfg cfg);
    this.cfg = cfg;
    if (trig.configure(name, cfg)) return 1'b1;
    if (cal.configure(name, cfg)) return 1'b1;
    if (backlog.configure(name, cfg)) return 1'b1;
    case (name)
      "lines", "fine_time": begin
        cfg.max_skew_ps   = 0;
        cfg.jitter_rms_ps = 0;
      end
      "straddle": begin
        cfg.jitter_rms_ps = 0;
      end
      "stuck_limit": begin
        cfg.max_skew_ps   = 0;
        cfg.jitter_rms_ps = 0;
      end
      "random", "bc_reset", "reset", "stall", "mode", "stuck_saturate", "reg_reset": ;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task run(dmp_env env, string name);
    this.env = env;
    if (trig.owns(name)) begin
      trig.run(env, name);
      return;
    end
    if (cal.owns(name)) begin
      cal.run(env, name);
      return;
    end
    if (backlog.owns(name)) begin
      backlog.run(env, name);
      return;
    end
    case (name)
      "lines":     test_lines();
      "fine_time": test_fine_time();
      "straddle":  test_straddle();
      "bc_reset":  test_bc_reset();
      "random":    test_random();
      "reset":     test_reset();
      "stall":     test_stall();
      "mode":      test_mode();
      "stuck_limit": test_stuck_limit();
      "stuck_saturate": test_stuck_saturate();
      "reg_reset":   test_reg_reset();
      default:     env.fail({"unknown test ", name});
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

  // word whose reference edge, without jitter, lies in tb bin g
  function void word_at_bin(int s, longint g);
    env.matrix.add_word(s, bin_time_ps(g) - env.matrix.skew_ps[s][LINE_REF],
                        int'(env.rng.range(0, 4095)), int'(env.rng.range(1, 255)),
                        env.rng.chance(250));
  endfunction

  task run_for(longint cycles);
    env.wait_cycles(int'(cycles));
  endtask

  // ---------------------------------------------------------------------------
  // Directed
  // ---------------------------------------------------------------------------
  // One pulse on one line at a time, every line of every sector.
  task test_lines();
    longint start;
    bring_up(1'b0, MODE_STREAM);
    for (int l = 0; l < NUM_LINES; l++) begin
      start = env.cycle + 24;
      for (int s = 0; s < cfg.sectors; s++) begin
        longint rise;
        rise = bin_time_ps((start + 8 * s) * BINS_PER_CYCLE + 5);
        env.matrix.add_line_pulse(s, l, rise, rise + 2000);
      end
      env.wait_cycles(48);
    end
    env.drain();
  endtask

  // Reference edges at the first, last and late fine times of a crossing.
  task test_fine_time();
    int     fines[$];
    longint c;

    bring_up(1'b0, MODE_STREAM);
    fines = '{0, 191, 1, 15, 16, 95, 96};
    for (int f = 160; f < 191; f++) fines.push_back(f);

    c = env.crossing_ahead(40);
    foreach (fines[i]) begin
      for (int s = 0; s < cfg.sectors; s++) word_at_bin(s, env.crossing_bin(c, fines[i]));
      c += 2;
    end

    // last bin of one crossing and the start of the next, one bin apart
    for (int k = 0; k < 4; k++) begin
      if (cfg.sectors > 1) begin
        word_at_bin(k, env.crossing_bin(c, BINS_PER_BC - 1));
        word_at_bin((k + 1) % cfg.sectors, env.crossing_bin(c + 1, 0));
      end else begin
        word_at_bin(0, env.crossing_bin(c, BINS_PER_BC - 1));
        word_at_bin(0, env.crossing_bin(c + 1, 40));
      end
      c += 3;
    end

    env.wait_until(env.origin_cycle + c * CYCLES_PER_BC + 40);
    env.drain();
  endtask

  // Data lines late by 1.5 to 3 ns behind a reference edge near the end of
  // a crossing, so that they are sampled in the next crossing.
  task test_straddle();
    longint c;

    for (int s = 0; s < MAX_SECTORS; s++) begin
      env.matrix.skew_ps[s][LINE_REF] = 0;
      for (int l = 1; l < NUM_LINES; l++) env.matrix.skew_ps[s][l] = int'(env.rng.range(1500, 3000));
    end
    bring_up(1'b1, MODE_STREAM);

    c = env.crossing_ahead(40);
    for (int f = 150; f < BINS_PER_BC; f++) begin
      for (int s = 0; s < cfg.sectors; s++) word_at_bin(s, env.crossing_bin(c, f));
      c++;
    end
    env.wait_until(env.origin_cycle + c * CYCLES_PER_BC + 40);
    env.drain();
  endtask

  // i_bc_rst pulses and BC_RST writes under traffic, one pair in one cycle.
  task test_bc_reset();
    dmp_apb_request request;
    longint         access;
    longint         at;

    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    run_for(600);

    env.schedule_bc(env.cycle + 5 + env.rng.range(0, 11));
    run_for(500);

    request = env.apb.post(1'b1, ADDR_BC_RST, 1);
    env.wait_done(request);
    access = request.done_cycle - request.setup_cycle;
    run_for(500);

    // pulse timed on the access length just seen, so that both act in one cycle
    at = env.cycle + 10;
    request = env.apb.post(1'b1, ADDR_BC_RST, 1);
    request.not_before = at;
    env.schedule_bc(at + access);
    env.wait_done(request);
    if (request.done_cycle != at + access)
      $display("note: BC_RST write completed in cycle %0d, i_bc_rst in %0d", request.done_cycle, at + access);
    run_for(500);

    // pulses in the last and first cycle of a crossing
    at = env.origin_cycle + env.crossing_ahead(20) * CYCLES_PER_BC + CYCLES_PER_BC - 1;
    env.schedule_bc(at);
    env.wait_until(at + 1);
    env.schedule_bc(env.origin_cycle + 2 * CYCLES_PER_BC);
    run_for(800);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Random
  // ---------------------------------------------------------------------------
  task test_random();
    longint target;
    target = cfg.small_build ? 6000 : 20000;
    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    while (env.matrix.total_words() < target) run_for(100);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Reset in mid-traffic. In the first cycle after it: an APB access whose
  // setup phase lies in the last reset cycle, a trigger, a BC reset and
  // reference edges. Then a reset right after the first beat of a record.
  task test_reset();
    dmp_apb_request request;
    longint         from;
    longint         release_at;
    longint         resets;

    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    run_for(1500 + env.rng.range(0, 200));

    from       = env.cycle + 40 + env.rng.range(0, 11);
    release_at = from + 20 + env.rng.range(0, 20);
    env.schedule_reset(from, release_at - from);
    $display("test: reset in cycles %0d to %0d", from, release_at - 1);
    request             = env.apb.post(1'b1, ADDR_MODE, MODE_STREAM);
    request.not_before  = release_at - 1;
    request.in_reset_ok = 1'b1;
    env.schedule_trigger(release_at, 8'h5A);
    env.schedule_bc(release_at);
    for (int s = 0; s < cfg.sectors; s++) word_at_bin(s, release_at * BINS_PER_CYCLE + 2 + 3 * s);

    env.wait_done(request);
    if (request.setup_cycle != release_at - 1)
      env.fail($sformatf("setup phase in cycle %0d, not in the last reset cycle %0d",
                         request.setup_cycle, release_at - 1));
    if (request.slverr) env.fail("MODE write across the end of reset refused");
    $display("test: offsets reloaded from cycle %0d", env.cycle);
    env.load_offsets();
    $display("test: offsets reloaded by cycle %0d", env.cycle);
    run_for(1500);

    resets = env.resets;
    env.reset_after_first_beat = 10 + env.rng.range(0, 10);
    for (int i = 0; i < 4000 && env.resets == resets; i++) run_for(1);
    if (env.resets == resets) env.fail("no record accepted for the reset after a first beat");
    env.wait_release();
    env.load_offsets();
    env.set_mode(MODE_STREAM);
    run_for(1500);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Stall
  // ---------------------------------------------------------------------------
  // i_ready low past the index limit at rated traffic, so crossings are
  // evicted and their records counted as overflow.
  task test_stall();
    longint hold;
    hold = cfg.small_build ? 2880 : 9600;
    env.sb.set_lossy(1'b1);
    bring_up(1'b1, MODE_STREAM);
    env.matrix.start_all();
    run_for(1000);
    env.sink.stall(env.cycle + 1, hold);
    run_for(hold + 3000);
    env.drain();
  endtask

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  task test_mode();
    bring_up(1'b1, MODE_OFF);
    env.matrix.start_all();
    run_for(1000 + env.rng.range(0, 11));
    env.set_mode(MODE_STREAM);
    run_for(1500 + env.rng.range(0, 11));
    env.set_mode(MODE_OFF);
    run_for(1500 + env.rng.range(0, 11));
    env.set_mode(MODE_STREAM);
    run_for(1500);
    env.drain();
  endtask

  `include "dmp_env_tests_mut.svh"
  `include "dmp_env_tests_cov.svh"
endclass
