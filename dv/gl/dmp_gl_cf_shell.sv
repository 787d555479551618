// =============================================================================
// dmp_gl_cf_shell.sv : synthesized cluster finder in place of its RTL
// =============================================================================

// The netlist's top is renamed dmp_cluster_finder_netlist when it is copied
// into the build folder, so that this shell can take the name that the
// testbench instantiates.
module dmp_cluster_finder
  import dmp_cf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input  logic              i_valid,
    output logic              o_ready,
    input  logic [WORD_W-1:0] i_data,
    input  logic              i_ctrl,

    // output stream
    output logic              o_valid,
    input  logic              i_ready,
    output logic [WORD_W-1:0] o_data,
    output logic [       1:0] o_kind,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr
);

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  dmp_cluster_finder_netlist u_netlist (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .o_ready  (o_ready),
      .i_data   (i_data),
      .i_ctrl   (i_ctrl),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_data   (o_data),
      .o_kind   (o_kind),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  dmp_gl_cf_monitor #(
      .WORD_W  (WORD_W),
      .PRDATA_W(APB_DATA_W)
  ) u_monitor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_ready  (o_ready),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_data   (o_data),
      .o_kind   (o_kind),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr)
  );

endmodule
