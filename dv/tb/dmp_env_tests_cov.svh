// =============================================================================
// dmp_env_tests_cov.svh : directed tests for coverage holes
// =============================================================================
// Included inside class dmp_tests.

  // ---------------------------------------------------------------------------
  // Saturated stuck count
  // ---------------------------------------------------------------------------
  // A data line stays high past the 16-bit stuck count, so the count must
  // hold at its ceiling and the episode must still count once. ASM_CFG and
  // EXT_CFG are written first, with the reset assembly settings and a longer
  // stuck limit.
  localparam longint SATURATE_CYCLES = 70_000;
  localparam int     SATURATE_LIMIT  = 2_000;

  task test_stuck_saturate();
    int unsigned value;
    int unsigned stuck_before;
    int unsigned stuck_after;
    longint      start;
    int          s;

    bring_up(1'b1, MODE_STREAM);
    env.write_ok(ADDR_ASM_CFG, RESET_ASM_CFG);
    env.write_ok(ADDR_EXT_CFG, (SATURATE_LIMIT << 16) | (RESET_EXT_CFG & 'hF));
    env.read_ok(ADDR_EXT_CFG, value);
    if (value != ((SATURATE_LIMIT << 16) | (RESET_EXT_CFG & 'hF)))
      env.fail($sformatf("EXT_CFG reads 0x%08h after its write", value));
    env.matrix.start_all();
    run_for(600);

    // long episode, traffic on the other sectors
    s = cfg.sectors - 1;
    env.read_ok(err_cnt_addr(s, CNT_STUCK), stuck_before);
    env.matrix.stop_traffic(s);
    start = env.cycle + 40;
    env.matrix.add_line_pulse(s, LINE_GROUP + 2, bin_time_ps(start * BINS_PER_CYCLE),
                              bin_time_ps((start + SATURATE_CYCLES) * BINS_PER_CYCLE));
    env.wait_until(start + SATURATE_CYCLES + 300);
    env.read_ok(err_cnt_addr(s, CNT_STUCK), stuck_after);
    if (stuck_after - stuck_before != 1)
      env.fail($sformatf("stuck-line count stepped by %0d for one episode of %0d cycles",
                         stuck_after - stuck_before, SATURATE_CYCLES));

    env.matrix.start_traffic(s);
    run_for(600);
    env.drain();
  endtask
