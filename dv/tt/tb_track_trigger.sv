// =============================================================================
// tb_track_trigger.sv : telescope track trigger top-level testbench
// =============================================================================

module tb_track_trigger;
  import dmp_tt_env_pkg::*;

  localparam longint MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock and design
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_tt_if bus (.clk(clk));

  dmp_track_trigger #(
    .NUM_PLANES(TT_PLANES)
  ) u_dut (
    .i_clk         (clk),
    .i_rst_n       (bus.rst_n),
    .i_plane_valid (bus.plane_valid),
    .i_plane_data  (bus.plane_data),
    .i_plane_ctrl  (bus.plane_ctrl),
    .i_plane_error (bus.plane_error),
    .i_plane_locked(bus.plane_locked),
    .i_bc_rst      (bus.bc_rst),
    .i_busy        (bus.busy),
    .o_trig        (bus.trig),
    .o_trig_id     (bus.trig_id),
    .o_valid       (bus.rec_valid),
    .i_ready       (bus.rec_ready),
    .o_data        (bus.rec_data),
    .i_psel        (bus.psel),
    .i_penable     (bus.penable),
    .i_pwrite      (bus.pwrite),
    .i_paddr       (bus.paddr),
    .i_pwdata      (bus.pwdata),
    .o_prdata      (bus.prdata),
    .o_pready      (bus.pready),
    .o_pslverr     (bus.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_tt_env   env;
  dmp_tt_tests tests;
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

    bus.rst_n        = 1'b0;
    bus.plane_valid  = '0;
    bus.plane_data   = '0;
    bus.plane_ctrl   = '0;
    bus.plane_error  = '0;
    bus.plane_locked = '1;
    bus.bc_rst       = 1'b0;
    bus.busy         = 1'b0;
    bus.rec_ready    = 1'b0;
    bus.psel         = 1'b0;
    bus.penable      = 1'b0;
    bus.pwrite       = 1'b0;
    bus.paddr        = '0;
    bus.pwdata       = '0;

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
    errors = env.env_errors() + tests.target_misses;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end
endmodule
