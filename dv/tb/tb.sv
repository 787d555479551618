// =============================================================================
// tb.sv : Dampier-EOC top-level testbench
// =============================================================================

module tb;
  import dmp_env_pkg::*;
  import dmp_model_pkg::*;

`ifdef DMP_SMALL_BUILD
  localparam bit SMALL = 1'b1;
`else
  localparam bit SMALL = 1'b0;
`endif

  localparam longint MAX_CYCLES = 2_000_000;

  // ---------------------------------------------------------------------------
  // Clock and signals
  // ---------------------------------------------------------------------------
  // The period only orders events. Stimulus timing lives on the bin grid.
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_eoc_if bus (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  if (SMALL) begin : g_small
    dmp_eoc #(
      .BUILD(dmp_pkg::BUILD_SMALL)
    ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (bus.rst_n),
      .i_samp_p (bus.samp_p[0:0]),
      .i_samp_n (bus.samp_n[0:0]),
      .i_bc_rst (bus.bc_rst),
      .i_trig   (bus.trig),
      .i_trig_id(bus.trig_id),
      .o_data   (bus.data[15:0]),
      .o_ctrl   (bus.ctrl),
      .o_first  (bus.first),
      .o_valid  (bus.valid),
      .i_ready  (bus.ready),
      .o_inj    (bus.inj),
      .i_psel   (bus.psel),
      .i_penable(bus.penable),
      .i_pwrite (bus.pwrite),
      .i_paddr  (bus.paddr),
      .i_pwdata (bus.pwdata),
      .o_prdata (bus.prdata),
      .o_pready (bus.pready),
      .o_pslverr(bus.pslverr)
    );
    assign bus.data[31:16] = '0;
  end else begin : g_large
    dmp_eoc #(
      .BUILD(dmp_pkg::BUILD_LARGE)
    ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (bus.rst_n),
      .i_samp_p (bus.samp_p),
      .i_samp_n (bus.samp_n),
      .i_bc_rst (bus.bc_rst),
      .i_trig   (bus.trig),
      .i_trig_id(bus.trig_id),
      .o_data   (bus.data),
      .o_ctrl   (bus.ctrl),
      .o_first  (bus.first),
      .o_valid  (bus.valid),
      .i_ready  (bus.ready),
      .o_inj    (bus.inj),
      .i_psel   (bus.psel),
      .i_penable(bus.penable),
      .i_pwrite (bus.pwrite),
      .i_paddr  (bus.paddr),
      .i_pwdata (bus.pwdata),
      .o_prdata (bus.prdata),
      .o_pready (bus.pready),
      .o_pslverr(bus.pslverr)
    );
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_env_cfg    cfg;
  dmp_ref_model  model;
  dmp_scoreboard sb;
  dmp_env        env;
  dmp_tests      tests;
  bit            started;
  longint        max_cycles;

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

  task automatic finish(int errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  initial begin
    string  test_name;
    longint seed;
    int     errors;

    // idle inputs
    bus.rst_n   = 1'b0;
    bus.samp_p  = '1;
    bus.samp_n  = '0;
    bus.bc_rst  = 1'b0;
    bus.trig    = 1'b0;
    bus.trig_id = '0;
    bus.ready   = 1'b0;
    bus.psel    = 1'b0;
    bus.penable = 1'b0;
    bus.pwrite  = 1'b0;
    bus.paddr   = '0;
    bus.pwdata  = '0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    $display("tb: test %s, seed %0d, %s build", test_name, seed, SMALL ? "small" : "large");

    cfg      = new(SMALL);
    cfg.seed = seed;
    tests    = new();
    if (!tests.configure(test_name, cfg)) begin
      $display("ERROR tb: unknown test %s", test_name);
      finish(1);
    end

    model   = new(SMALL);
    sb      = new(model);
    env     = new(bus, cfg, model, sb);
    started = 1'b1;

    tests.run(env, test_name);
    env.read_counters();
    env.report();
    errors = sb.final_check(env.cycle);
    errors += tests.trig.report_targets(errors);
    errors += env.env_errors();
    finish(errors);
  end
endmodule
