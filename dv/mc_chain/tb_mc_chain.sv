// =============================================================================
// tb_mc_chain.sv : two EOC large builds feeding the concentrator
// =============================================================================

module tb_mc_chain;
  import dmp_mc_chain_pkg::dmp_mc_chain_env;

  localparam int     EOCS              = 2;
  localparam longint CYCLES_PER_TRIGGER = 560;
  localparam longint CYCLES_SPARE       = 100_000;

  // ---------------------------------------------------------------------------
  // Clock and signals
  // ---------------------------------------------------------------------------
  // The period only orders events. Stimulus timing lives on the bin grid.
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_eoc_if      eoc  [EOCS] (.clk(clk));
  dmp_mc_if       bus (.clk(clk));
  dmp_mc_chain_if link (.clk(clk));

  logic [EOCS-1:0]                 eoc_rst_n;
  logic [EOCS-1:0][3:0][23:0][7:0] samp_p;
  logic [EOCS-1:0][3:0][23:0][7:0] samp_n;
  logic [EOCS-1:0]                 bc_rst;
  logic [EOCS-1:0]                 trig;
  logic [EOCS-1:0][7:0]            trig_id;
  logic [EOCS-1:0]                 inj;
  logic [EOCS-1:0][31:0]           data;
  logic [EOCS-1:0]                 ctrl;
  logic [EOCS-1:0]                 first;
  logic [EOCS-1:0]                 valid;
  logic [EOCS-1:0]                 psel;
  logic [EOCS-1:0]                 penable;
  logic [EOCS-1:0]                 pwrite;
  logic [EOCS-1:0][19:0]           paddr;
  logic [EOCS-1:0][31:0]           pwdata;
  logic [EOCS-1:0][31:0]           prdata;
  logic [EOCS-1:0]                 pready;
  logic [EOCS-1:0]                 pslverr;

  for (genvar k = 0; k < EOCS; k++) begin : g_bus
    assign eoc_rst_n[k]   = eoc[k].rst_n;
    assign samp_p[k]      = eoc[k].samp_p;
    assign samp_n[k]      = eoc[k].samp_n;
    assign bc_rst[k]      = eoc[k].bc_rst;
    assign trig[k]        = eoc[k].trig;
    assign trig_id[k]     = eoc[k].trig_id;
    assign psel[k]        = eoc[k].psel;
    assign penable[k]     = eoc[k].penable;
    assign pwrite[k]      = eoc[k].pwrite;
    assign paddr[k]       = eoc[k].paddr;
    assign pwdata[k]      = eoc[k].pwdata;
    assign eoc[k].inj     = inj[k];
    assign eoc[k].data    = data[k];
    assign eoc[k].ctrl    = ctrl[k];
    assign eoc[k].first   = first[k];
    assign eoc[k].valid   = valid[k];
    assign eoc[k].prdata  = prdata[k];
    assign eoc[k].pready  = pready[k];
    assign eoc[k].pslverr = pslverr[k];
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  dmp_mc_chain u_chain (
    .i_clk        (clk),
    .i_eoc_rst_n  (eoc_rst_n),
    .i_mc_rst_n   (bus.rst_n),
    .i_samp_p     (samp_p),
    .i_samp_n     (samp_n),
    .i_bc_rst     (bc_rst),
    .i_eoc_trig   (trig),
    .i_eoc_trig_id(trig_id),
    .o_inj        (inj),
    .o_eoc_data   (data),
    .o_eoc_ctrl   (ctrl),
    .o_eoc_first  (first),
    .o_eoc_valid  (valid),
    .o_eoc_ready  (link.eoc_ready),
    .o_link_valid (link.link_valid),
    .o_link_data  (link.link_data),
    .o_link_ctrl  (link.link_ctrl),
    .o_link_error (link.link_error),
    .o_link_locked(link.link_locked),
    .i_eoc_psel   (psel),
    .i_eoc_penable(penable),
    .i_eoc_pwrite (pwrite),
    .i_eoc_paddr  (paddr),
    .i_eoc_pwdata (pwdata),
    .o_eoc_prdata (prdata),
    .o_eoc_pready (pready),
    .o_eoc_pslverr(pslverr),
    .i_chip_valid (bus.chip_valid[7:2]),
    .i_chip_data  (bus.chip_data[7:2]),
    .i_chip_ctrl  (bus.chip_ctrl[7:2]),
    .i_chip_error (bus.chip_error[7:2]),
    .i_chip_locked(bus.chip_locked[7:2]),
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
    .i_mc_psel    (bus.psel),
    .i_mc_penable (bus.penable),
    .i_mc_pwrite  (bus.pwrite),
    .i_mc_paddr   (bus.paddr),
    .i_mc_pwdata  (bus.pwdata),
    .o_mc_prdata  (bus.prdata),
    .o_mc_pready  (bus.pready),
    .o_mc_pslverr (bus.pslverr)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_mc_chain_env chain;
  bit              started;
  longint          max_cycles;

  always @(negedge clk) if (started) chain.drive();
  always @(posedge clk) if (started) chain.sample();

  // watchdog
  always @(posedge clk) begin
    if (started && chain.mc.cycle >= max_cycles) begin
      $display("ERROR tb: watchdog at cycle %0d", chain.mc.cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  task automatic idle_eoc(virtual dmp_eoc_if eoc_bus);
    eoc_bus.rst_n   = 1'b0;
    eoc_bus.samp_p  = '1;
    eoc_bus.samp_n  = '0;
    eoc_bus.bc_rst  = 1'b0;
    eoc_bus.trig    = 1'b0;
    eoc_bus.trig_id = '0;
    eoc_bus.ready   = 1'b0;
    eoc_bus.psel    = 1'b0;
    eoc_bus.penable = 1'b0;
    eoc_bus.pwrite  = 1'b0;
    eoc_bus.paddr   = '0;
    eoc_bus.pwdata  = '0;
  endtask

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
    longint triggers;
    int     errors;

    // idle inputs
    idle_eoc(eoc[0]);
    idle_eoc(eoc[1]);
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

    if (!$value$plusargs("test=%s", test_name)) test_name = "chained";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    chain = new(eoc[0], eoc[1], bus, link, seed, test_name);
    triggers = chain.triggers_wanted;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = CYCLES_PER_TRIGGER * triggers + CYCLES_SPARE;
    $display("tb_mc_chain: test %s, seed %0d, %0d triggers, watchdog at cycle %0d", test_name, seed, triggers,
             max_cycles);

    @(posedge clk);
    started = 1'b1;
    chain.run();
    chain.finish_checks(errors);
    finish(errors);
  end
endmodule
