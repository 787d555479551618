// =============================================================================
// tb_tt_chain.sv : EOC planes and an EOC under test around the track trigger
// =============================================================================

module tb_tt_chain;
  import dmp_tt_env_pkg::*;
  import dmp_tt_chain_pkg::dmp_tt_chain_env;

  localparam longint MAX_CYCLES = 4_000_000;

  // ---------------------------------------------------------------------------
  // Clock and signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  always #1042 clk = ~clk;

  dmp_eoc_if      plane0 (.clk(clk));
  dmp_eoc_if      plane1 (.clk(clk));
  dmp_eoc_if      dut (.clk(clk));
  dmp_tt_if       bus (.clk(clk));
  dmp_tt_chain_if link (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  dmp_tt_chain u_chain (
    .i_clk         (clk),
    .p0_rst_n      (plane0.rst_n),
    .p0_samp_p     (plane0.samp_p),
    .p0_samp_n     (plane0.samp_n),
    .p0_bc_rst     (plane0.bc_rst),
    .p0_trig       (plane0.trig),
    .p0_trig_id    (plane0.trig_id),
    .p0_data       (plane0.data),
    .p0_ctrl       (plane0.ctrl),
    .p0_first      (plane0.first),
    .p0_valid      (plane0.valid),
    .p0_inj        (plane0.inj),
    .p0_psel       (plane0.psel),
    .p0_penable    (plane0.penable),
    .p0_pwrite     (plane0.pwrite),
    .p0_paddr      (plane0.paddr),
    .p0_pwdata     (plane0.pwdata),
    .p0_prdata     (plane0.prdata),
    .p0_pready     (plane0.pready),
    .p0_pslverr    (plane0.pslverr),
    .p1_rst_n      (plane1.rst_n),
    .p1_samp_p     (plane1.samp_p),
    .p1_samp_n     (plane1.samp_n),
    .p1_bc_rst     (plane1.bc_rst),
    .p1_trig       (plane1.trig),
    .p1_trig_id    (plane1.trig_id),
    .p1_data       (plane1.data),
    .p1_ctrl       (plane1.ctrl),
    .p1_first      (plane1.first),
    .p1_valid      (plane1.valid),
    .p1_inj        (plane1.inj),
    .p1_psel       (plane1.psel),
    .p1_penable    (plane1.penable),
    .p1_pwrite     (plane1.pwrite),
    .p1_paddr      (plane1.paddr),
    .p1_pwdata     (plane1.pwdata),
    .p1_prdata     (plane1.prdata),
    .p1_pready     (plane1.pready),
    .p1_pslverr    (plane1.pslverr),
    .l_eoc_ready   (link.eoc_ready),
    .l_link_valid  (link.link_valid),
    .l_link_data   (link.link_data),
    .l_link_ctrl   (link.link_ctrl),
    .l_link_error  (link.link_error),
    .l_link_locked (link.link_locked),
    .t_rst_n       (bus.rst_n),
    .t_plane_valid (bus.plane_valid),
    .t_plane_data  (bus.plane_data),
    .t_plane_ctrl  (bus.plane_ctrl),
    .t_plane_error (bus.plane_error),
    .t_plane_locked(bus.plane_locked),
    .t_bc_rst      (bus.bc_rst),
    .t_busy        (bus.busy),
    .t_trig        (bus.trig),
    .t_trig_id     (bus.trig_id),
    .t_rec_valid   (bus.rec_valid),
    .t_rec_ready   (bus.rec_ready),
    .t_rec_data    (bus.rec_data),
    .t_psel        (bus.psel),
    .t_penable     (bus.penable),
    .t_pwrite      (bus.pwrite),
    .t_paddr       (bus.paddr),
    .t_pwdata      (bus.pwdata),
    .t_prdata      (bus.prdata),
    .t_pready      (bus.pready),
    .t_pslverr     (bus.pslverr),
    .d_rst_n       (dut.rst_n),
    .d_samp_p      (dut.samp_p[0:0]),
    .d_samp_n      (dut.samp_n[0:0]),
    .d_bc_rst      (dut.bc_rst),
    .d_trig        (dut.trig),
    .d_trig_id     (dut.trig_id),
    .d_data        (dut.data[15:0]),
    .d_ctrl        (dut.ctrl),
    .d_first       (dut.first),
    .d_valid       (dut.valid),
    .d_ready       (dut.ready),
    .d_inj         (dut.inj),
    .d_psel        (dut.psel),
    .d_penable     (dut.penable),
    .d_pwrite      (dut.pwrite),
    .d_paddr       (dut.paddr),
    .d_pwdata      (dut.pwdata),
    .d_prdata      (dut.prdata),
    .d_pready      (dut.pready),
    .d_pslverr     (dut.pslverr)
  );
  assign dut.data[31:16] = '0;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  dmp_tt_chain_env chain;
  bit              started;
  longint          max_cycles;

  always @(negedge clk) if (started) chain.drive();
  always @(posedge clk) if (started) chain.sample();

  // watchdog
  always @(posedge clk) begin
    if (started && chain.tt.cycle >= max_cycles) begin
      $display("ERROR tb: watchdog at cycle %0d", chain.tt.cycle);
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

  initial begin
    string  test_name;
    longint seed;
    int     errors;

    idle_eoc(plane0);
    idle_eoc(plane1);
    idle_eoc(dut);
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

    if (!$value$plusargs("test=%s", test_name)) test_name = "chained";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    $display("tb_tt_chain: test %s, seed %0d", test_name, seed);
    chain = new(plane0, plane1, dut, bus, link, seed);

    @(posedge clk);
    started = 1'b1;
    chain.run(test_name);
    chain.finish_checks(errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  end
endmodule
