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

  // ---------------------------------------------------------------------------
  // Register reset values
  // ---------------------------------------------------------------------------
  // Every register is read before anything is written, then the CAL_OFS line
  // indexes past the last line are read and written. Those accesses must be
  // refused and must leave the mapped offsets at their reset value.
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
  localparam int          LINE_SLOTS     = 32;

  task reset_expect(int unsigned addr, int unsigned expected, string name);
    int unsigned value;
    env.read_ok(addr, value);
    if (value != expected)
      env.fail($sformatf("%s at %05h resets to %08h, expected %08h", name, addr, value, expected));
  endtask

  task reset_refused(bit write, int unsigned addr, string name);
    int unsigned value;
    bit          slverr;
    if (write) env.write(addr, 'h15, slverr);
    else env.read(addr, value, slverr);
    if (!slverr) env.fail($sformatf("%s of %s at %05h not refused", write ? "write" : "read", name, addr));
  endtask

  task test_reg_reset();
    int unsigned build_value;

    build_value = cfg.small_build ? 32'h0200_1011 : 32'h0800_2040;
    bring_up(1'b0, MODE_OFF);

    // global registers
    reset_expect(ADDR_ID,       32'h4445_4F43, "ID");
    reset_expect(ADDR_BUILD,    build_value,   "BUILD");
    reset_expect(ADDR_MODE,     32'h0000_0000, "MODE");
    reset_expect(ADDR_TRG_CFG,  32'h0001_0064, "TRG_CFG");
    reset_expect(REG_ASM_CFG,   32'h0000_204C, "ASM_CFG");
    reset_expect(REG_EXT_CFG,   32'h03C0_0004, "EXT_CFG");
    reset_expect(REG_INJ_CFG,   32'h01E0_0008, "INJ_CFG");
    reset_expect(REG_INJ_CTRL,  32'h0000_0000, "INJ_CTRL");
    reset_expect(REG_INJ_STAT,  32'h0000_0000, "INJ_STAT");
    reset_expect(REG_CAL_CTRL,  32'h0000_0000, "CAL_CTRL");
    reset_expect(REG_CAL_STAT,  32'h0000_0000, "CAL_STAT");

    // sector registers
    for (int s = 0; s < cfg.sectors; s++) begin
      reset_expect(REG_CAL_RANGE + 4 * s,  0, $sformatf("CAL_RANGE[%0d]", s));
      reset_expect(REG_STUCK_STAT + 4 * s, 0, $sformatf("STUCK_STAT[%0d]", s));
      reset_expect(REG_CAL_EMPTY + 4 * s,  0, $sformatf("CAL_EMPTY[%0d]", s));
      for (int f = 0; f < NUM_COUNTERS; f++)
        reset_expect(err_cnt_addr(s, f), 0, $sformatf("ERR_CNT[%0d][%0d]", s, f));
      for (int l = 0; l < NUM_LINES; l++)
        reset_expect(cal_ofs_addr(s, l), 32, $sformatf("CAL_OFS[%0d][%0d]", s, l));
      for (int l = 1; l < NUM_LINES; l += 11)
        reset_expect(REG_CAL_HIST + 'h4000 * s + 'h200 * l + 4 * (l % 66), 0,
                     $sformatf("CAL_HIST[%0d][%0d]", s, l));
    end

    // line indexes past the last line
    for (int s = 0; s < cfg.sectors; s++) begin
      for (int l = NUM_LINES; l < LINE_SLOTS; l++) begin
        reset_refused(1'b0, cal_ofs_addr(s, l), $sformatf("CAL_OFS[%0d][%0d]", s, l));
        reset_refused(1'b1, cal_ofs_addr(s, l), $sformatf("CAL_OFS[%0d][%0d]", s, l));
      end
      for (int l = 0; l < NUM_LINES; l++)
        reset_expect(cal_ofs_addr(s, l), 32, $sformatf("CAL_OFS[%0d][%0d] after refused writes", s, l));
    end
    env.drain();
  endtask
