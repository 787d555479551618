// =============================================================================
// tb_concentrator.sv : module data concentrator top-level testbench
// =============================================================================

module tb_concentrator;
  import dmp_mc_env_pkg::*;

  localparam longint MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_mc_if bus (.clk(clk));

  dmp_concentrator #(
    .NUM_CHIPS(MC_CHIPS)
  ) u_dut (
    .i_clk        (clk),
    .i_rst_n      (bus.rst_n),
    .i_chip_valid (bus.chip_valid),
    .i_chip_data  (bus.chip_data),
    .i_chip_ctrl  (bus.chip_ctrl),
    .i_chip_error (bus.chip_error),
    .i_chip_locked(bus.chip_locked),
    .i_trig       (bus.trig),
    .i_trig_id    (bus.trig_id),
    .o_valid      (bus.up_valid),
    .i_ready      (bus.up_ready),
    .o_data       (bus.up_data),
    .o_first      (bus.up_first),
    .o_last       (bus.up_last),
    .i_ret_valid  (bus.ret_valid),
    .i_ret_data   (bus.ret_data),
    .i_ret_error  (bus.ret_error),
    .i_psel       (bus.psel),
    .i_penable    (bus.penable),
    .i_pwrite     (bus.pwrite),
    .i_paddr      (bus.paddr),
    .i_pwdata     (bus.pwdata),
    .o_prdata     (bus.prdata),
    .o_pready     (bus.pready),
    .o_pslverr    (bus.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_mc_env        env;
  dmp_mc_tests      tests;
  dmp_mc_link_tests link_tests;
  bit          started;
  longint      max_cycles;

  always @(negedge clk) if (started) env.drive();
  always @(posedge clk) if (started) env.sample();

  // watchdog
  always @(posedge clk) begin
    if (started && env.cycle >= max_cycles) begin
      $display("ERROR tb: watchdog at cycle %0d", env.cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string  test_name;
    longint seed;
    int     errors;

    bus.rst_n       = 1'b0;
    bus.chip_valid  = '0;
    bus.chip_data   = '0;
    bus.chip_ctrl   = '0;
    bus.chip_error  = '0;
    bus.chip_locked = '1;
    bus.trig        = 1'b0;
    bus.trig_id     = '0;
    bus.up_ready    = 1'b0;
    bus.ret_valid   = 1'b0;
    bus.ret_data    = '0;
    bus.ret_error   = 1'b0;
    bus.psel        = 1'b0;
    bus.penable     = 1'b0;
    bus.pwrite      = 1'b0;
    bus.paddr       = '0;
    bus.pwdata      = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    $display("tb: test %s, seed %0d", test_name, seed);

    env        = new(bus, seed);
    tests      = new(env, seed);
    link_tests = new(env, seed);
    if (!tests.known(test_name) && !link_tests.known(test_name)) begin
      $display("ERROR tb: unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    @(posedge clk);
    started = 1'b1;

    if (tests.known(test_name)) tests.run(test_name);
    else link_tests.run(test_name);
    errors = env.sb.errors + env.env_errors() + tests.target_misses + link_tests.target_misses;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end
endmodule
