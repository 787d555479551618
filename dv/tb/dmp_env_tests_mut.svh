// =============================================================================
// dmp_env_tests_mut.svh : directed tests that kill surviving mutants
// =============================================================================
// Included inside class dmp_tests.

  // ---------------------------------------------------------------------------
  // Stuck limit
  // ---------------------------------------------------------------------------
  // A line high for exactly STUCK_LIMIT + 1 whole cycles is stuck for one
  // cycle and counts an episode, one cycle shorter does not. Pulses one cycle
  // either side of that length, aligned to a cycle and not, check the bound.
  localparam int STUCK_TEST_LIMIT = 20;

  task test_stuck_limit();
    longint start;
    int     line;

    bring_up(1'b0, MODE_STREAM);
    env.write_ok(ADDR_EXT_CFG, (STUCK_TEST_LIMIT << 16) | 4);
    env.wait_cycles(16);

    line = LINE_GROUP;
    for (int length = STUCK_TEST_LIMIT - 1; length <= STUCK_TEST_LIMIT + 2; length++) begin
      for (int phase = 0; phase < BINS_PER_CYCLE; phase += 5) begin
        start = env.cycle + 24;
        for (int s = 0; s < cfg.sectors; s++) begin
          longint rise;
          rise = (start + s) * BINS_PER_CYCLE + phase;
          // whole high cycles: from the first cycle that starts high, length of them
          env.matrix.add_line_pulse(s, line, bin_time_ps(rise),
                                    bin_time_ps(rise + (phase > 0 ? BINS_PER_CYCLE : 0)
                                                - phase + length * BINS_PER_CYCLE));
        end
        env.wait_cycles(length + 48);
        line = (line % (NUM_LINES - 1)) + 1;
      end
    end
    env.drain();
  endtask
