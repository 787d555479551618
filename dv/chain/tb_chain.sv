// =============================================================================
// tb_chain.sv : EOC large build feeding the cluster finder
// =============================================================================

module tb_chain;
  import dmp_env_pkg::dmp_env_cfg;
  import dmp_env_pkg::dmp_env;
  import dmp_model_pkg::dmp_ref_model;
  import dmp_model_pkg::dmp_scoreboard;
  import dmp_chain_pkg::dmp_chain_env;

  localparam longint CYCLES_PER_RECORD = 3;
  localparam longint CYCLES_SPARE      = 200_000;

  // ---------------------------------------------------------------------------
  // Clock and signals
  // ---------------------------------------------------------------------------
  // The period only orders events. Stimulus timing lives on the bin grid.
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_eoc_if   bus (.clk(clk));
  dmp_eoc_if   cf_bus (.clk(clk));
  dmp_chain_if link (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  dmp_chain u_chain (
    .i_clk        (clk),
    .i_rst_n      (bus.rst_n),
    .i_samp_p     (bus.samp_p),
    .i_samp_n     (bus.samp_n),
    .i_bc_rst     (bus.bc_rst),
    .i_trig       (bus.trig),
    .i_trig_id    (bus.trig_id),
    .o_inj        (bus.inj),
    .o_link_data  (bus.data),
    .o_link_ctrl  (bus.ctrl),
    .o_link_first (bus.first),
    .o_link_valid (bus.valid),
    .o_link_ready (link.link_ready),
    .o_valid      (link.valid),
    .i_ready      (link.ready),
    .o_data       (link.data),
    .o_kind       (link.kind),
    .i_eoc_psel   (bus.psel),
    .i_eoc_penable(bus.penable),
    .i_eoc_pwrite (bus.pwrite),
    .i_eoc_paddr  (bus.paddr),
    .i_eoc_pwdata (bus.pwdata),
    .o_eoc_prdata (bus.prdata),
    .o_eoc_pready (bus.pready),
    .o_eoc_pslverr(bus.pslverr),
    .i_cf_psel    (cf_bus.psel),
    .i_cf_penable (cf_bus.penable),
    .i_cf_pwrite  (cf_bus.pwrite),
    .i_cf_paddr   (cf_bus.paddr),
    .i_cf_pwdata  (cf_bus.pwdata),
    .o_cf_prdata  (cf_bus.prdata),
    .o_cf_pready  (cf_bus.pready),
    .o_cf_pslverr (cf_bus.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_env_cfg    cfg;
  dmp_ref_model  model;
  dmp_scoreboard sb;
  dmp_env        env;
  dmp_chain_env  chain;
  bit            started;
  longint        max_cycles;

  always @(negedge clk) if (started) chain.drive();
  always @(posedge clk) if (started) chain.sample();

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
    longint records;
    int     errors;

    // idle inputs
    bus.rst_n      = 1'b0;
    bus.samp_p     = '1;
    bus.samp_n     = '0;
    bus.bc_rst     = 1'b0;
    bus.trig       = 1'b0;
    bus.trig_id    = '0;
    bus.ready      = 1'b0;
    bus.psel       = 1'b0;
    bus.penable    = 1'b0;
    bus.pwrite     = 1'b0;
    bus.paddr      = '0;
    bus.pwdata     = '0;
    cf_bus.psel    = 1'b0;
    cf_bus.penable = 1'b0;
    cf_bus.pwrite  = 1'b0;
    cf_bus.paddr   = '0;
    cf_bus.pwdata  = '0;
    link.ready     = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "chained";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("records=%d", records)) records = dmp_chain_env::TARGET_RECORDS;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = CYCLES_PER_RECORD * records + CYCLES_SPARE;
    $display("tb_chain: test %s, seed %0d, %0d records, watchdog at cycle %0d", test_name, seed, records,
             max_cycles);

    cfg      = new(1'b0);
    cfg.seed = seed;
    model    = new(1'b0);
    sb       = new(model);
    env      = new(bus, cfg, model, sb);
    chain    = new(env, link, cf_bus, test_name);
    started  = 1'b1;

    chain.run();
    chain.finish_checks(errors);
    finish(errors);
  end
endmodule
