// =============================================================================
// tb_tt_chain.sv : EOC planes and an EOC under test around the track trigger
// =============================================================================

module tb_tt_chain;
  import dmp_tt_env_pkg::*;
  import dmp_tt_chain_pkg::dmp_tt_chain_env;

  localparam int     EOCS       = 2;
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
  // EOC planes 0 and 1 in stream mode, each on a link to the track trigger
  // ---------------------------------------------------------------------------
  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_LARGE)
  ) u_plane0 (
    .i_clk    (clk),
    .i_rst_n  (plane0.rst_n),
    .i_samp_p (plane0.samp_p),
    .i_samp_n (plane0.samp_n),
    .i_bc_rst (plane0.bc_rst),
    .i_trig   (plane0.trig),
    .i_trig_id(plane0.trig_id),
    .o_data   (plane0.data),
    .o_ctrl   (plane0.ctrl),
    .o_first  (plane0.first),
    .o_valid  (plane0.valid),
    .i_ready  (link.eoc_ready[0]),
    .o_inj    (plane0.inj),
    .i_psel   (plane0.psel),
    .i_penable(plane0.penable),
    .i_pwrite (plane0.pwrite),
    .i_paddr  (plane0.paddr),
    .i_pwdata (plane0.pwdata),
    .o_prdata (plane0.prdata),
    .o_pready (plane0.pready),
    .o_pslverr(plane0.pslverr)
  );

  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_LARGE)
  ) u_plane1 (
    .i_clk    (clk),
    .i_rst_n  (plane1.rst_n),
    .i_samp_p (plane1.samp_p),
    .i_samp_n (plane1.samp_n),
    .i_bc_rst (plane1.bc_rst),
    .i_trig   (plane1.trig),
    .i_trig_id(plane1.trig_id),
    .o_data   (plane1.data),
    .o_ctrl   (plane1.ctrl),
    .o_first  (plane1.first),
    .o_valid  (plane1.valid),
    .i_ready  (link.eoc_ready[1]),
    .o_inj    (plane1.inj),
    .i_psel   (plane1.psel),
    .i_penable(plane1.penable),
    .i_pwrite (plane1.pwrite),
    .i_paddr  (plane1.paddr),
    .i_pwdata (plane1.pwdata),
    .o_prdata (plane1.prdata),
    .o_pready (plane1.pready),
    .o_pslverr(plane1.pslverr)
  );

  // one word in four cycles, 16 cycles of line and deserializer
  dmp_mc_chain_link #(
    .SPACING(4),
    .DELAY  (16),
    .PHASE  (0)
  ) u_link0 (
    .i_clk   (clk),
    .i_rst_n (plane0.rst_n),
    .i_valid (plane0.valid),
    .i_data  (plane0.data),
    .i_ctrl  (plane0.ctrl),
    .o_ready (link.eoc_ready[0]),
    .o_valid (link.link_valid[0]),
    .o_data  (link.link_data[0]),
    .o_ctrl  (link.link_ctrl[0]),
    .o_error (link.link_error[0]),
    .o_locked(link.link_locked[0])
  );

  dmp_mc_chain_link #(
    .SPACING(4),
    .DELAY  (16),
    .PHASE  (2)
  ) u_link1 (
    .i_clk   (clk),
    .i_rst_n (plane1.rst_n),
    .i_valid (plane1.valid),
    .i_data  (plane1.data),
    .i_ctrl  (plane1.ctrl),
    .o_ready (link.eoc_ready[1]),
    .o_valid (link.link_valid[1]),
    .o_data  (link.link_data[1]),
    .o_ctrl  (link.link_ctrl[1]),
    .o_error (link.link_error[1]),
    .o_locked(link.link_locked[1])
  );

  // ---------------------------------------------------------------------------
  // Track trigger, planes 0 and 1 from the links
  // ---------------------------------------------------------------------------
  dmp_track_trigger #(
    .NUM_PLANES(TT_PLANES)
  ) u_track_trigger (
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
  // EOC small build under test, in triggered mode
  // ---------------------------------------------------------------------------
  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_SMALL)
  ) u_dut (
    .i_clk    (clk),
    .i_rst_n  (dut.rst_n),
    .i_samp_p (dut.samp_p[0:0]),
    .i_samp_n (dut.samp_n[0:0]),
    .i_bc_rst (dut.bc_rst),
    .i_trig   (dut.trig),
    .i_trig_id(dut.trig_id),
    .o_data   (dut.data[15:0]),
    .o_ctrl   (dut.ctrl),
    .o_first  (dut.first),
    .o_valid  (dut.valid),
    .i_ready  (dut.ready),
    .o_inj    (dut.inj),
    .i_psel   (dut.psel),
    .i_penable(dut.penable),
    .i_pwrite (dut.pwrite),
    .i_paddr  (dut.paddr),
    .i_pwdata (dut.pwdata),
    .o_prdata (dut.prdata),
    .o_pready (dut.pready),
    .o_pslverr(dut.pslverr)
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
