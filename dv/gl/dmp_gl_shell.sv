// =============================================================================
// dmp_gl_shell.sv : synthesized netlist in place of the top level
// =============================================================================

// The testbench instantiates dmp_eoc with its BUILD parameter. This shell
// takes that place and holds the netlist, whose top is renamed
// dmp_eoc_netlist when it is copied into the build folder.
module dmp_eoc
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD),
    localparam int OUT_W = build_out_width(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // samplers
    input logic [NUM_SECTORS-1:0][NUM_LINES-1:0][SAMP_W-1:0] i_samp_p,
    input logic [NUM_SECTORS-1:0][NUM_LINES-1:0][SAMP_W-1:0] i_samp_n,

    // bunch-crossing reset and triggers
    input logic                 i_bc_rst,
    input logic                 i_trig,
    input logic [TRIG_ID_W-1:0] i_trig_id,

    // serializer
    output logic [OUT_W-1:0] o_data,
    output logic             o_ctrl,
    output logic             o_first,
    output logic             o_valid,
    input  logic             i_ready,

    // injection
    output logic o_inj,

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
  // Build check
  // ---------------------------------------------------------------------------
  if (BUILD != BUILD_LARGE) begin : g_build_check
    $fatal(1, "gate level: the netlist is of the large build only");
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  dmp_eoc_netlist u_netlist (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_samp_p (i_samp_p),
      .i_samp_n (i_samp_n),
      .i_bc_rst (i_bc_rst),
      .i_trig   (i_trig),
      .i_trig_id(i_trig_id),
      .o_data   (o_data),
      .o_ctrl   (o_ctrl),
      .o_first  (o_first),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_inj    (o_inj),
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
  dmp_gl_monitor #(
      .OUT_W   (OUT_W),
      .PRDATA_W(APB_DATA_W)
  ) u_monitor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_data   (o_data),
      .o_ctrl   (o_ctrl),
      .o_first  (o_first),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_inj    (o_inj),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr)
  );

endmodule
