// =============================================================================
// tb_cluster_finder.sv : cluster finder top-level testbench
// =============================================================================

module tb_cluster_finder;
  import dmp_cf_env_pkg::*;

  localparam longint MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_cf_if bus (.clk(clk));

  dmp_cluster_finder u_dut (
    .i_clk    (clk),
    .i_rst_n  (bus.rst_n),
    .i_valid  (bus.in_valid),
    .o_ready  (bus.in_ready),
    .i_data   (bus.in_data),
    .i_ctrl   (bus.in_ctrl),
    .o_valid  (bus.out_valid),
    .i_ready  (bus.out_ready),
    .o_data   (bus.out_data),
    .o_kind   (bus.out_kind),
    .i_psel   (bus.psel),
    .i_penable(bus.penable),
    .i_pwrite (bus.pwrite),
    .i_paddr  (bus.paddr),
    .i_pwdata (bus.pwdata),
    .o_prdata (bus.prdata),
    .o_pready (bus.pready),
    .o_pslverr(bus.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_cf_env   env;
  dmp_cf_tests tests;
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

    bus.rst_n     = 1'b0;
    bus.in_valid  = 1'b0;
    bus.in_data   = '0;
    bus.in_ctrl   = 1'b0;
    bus.out_ready = 1'b0;
    bus.psel      = 1'b0;
    bus.penable   = 1'b0;
    bus.pwrite    = 1'b0;
    bus.paddr     = '0;
    bus.pwdata    = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    $display("tb: test %s, seed %0d", test_name, seed);

    env   = new(bus, seed);
    tests = new(env, seed);
    if (!tests.known(test_name)) begin
      $display("ERROR tb: unknown test %s", test_name);
      $display("TEST FAILED");
      $fatal(1, "unknown test");
    end
    @(posedge clk);
    started = 1'b1;

    tests.run(test_name);
    errors = env.sb.errors + env.env_errors() + tests.target_misses;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end
endmodule
