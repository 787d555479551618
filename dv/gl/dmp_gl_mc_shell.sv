// =============================================================================
// dmp_gl_mc_shell.sv : synthesized concentrator in place of its RTL
// =============================================================================

// The netlist's top is renamed dmp_concentrator_netlist when it is copied into
// the build folder, so that this shell can take the name that the testbench
// instantiates.
module dmp_concentrator
  import dmp_mc_pkg::*;
#(
    parameter int NUM_CHIPS = NUM_CHIPS_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // chip links
    input logic  [NUM_CHIPS-1:0] i_chip_valid,
    input word_t [NUM_CHIPS-1:0] i_chip_data,
    input logic  [NUM_CHIPS-1:0] i_chip_ctrl,
    input logic  [NUM_CHIPS-1:0] i_chip_error,
    input logic  [NUM_CHIPS-1:0] i_chip_locked,

    // triggers
    input logic     i_trig,
    input trig_id_t i_trig_id,

    // uplink
    output logic  o_valid,
    input  logic  i_ready,
    output word_t o_data,
    output logic  o_first,
    output logic  o_last,

    // return words
    input logic  i_ret_valid,
    input word_t i_ret_data,
    input logic  i_ret_error,

    // APB
    input  logic         i_psel,
    input  logic         i_penable,
    input  logic         i_pwrite,
    input  logic  [19:0] i_paddr,
    input  word_t        i_pwdata,
    output word_t        o_prdata,
    output logic         o_pready,
    output logic         o_pslverr
);

  // ---------------------------------------------------------------------------
  // Size check
  // ---------------------------------------------------------------------------
  if (NUM_CHIPS != NUM_CHIPS_MAX) begin : g_size_check
    $fatal(1, "gate level: the netlist is synthesized for %0d chips", NUM_CHIPS_MAX);
  end

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  dmp_concentrator_netlist u_netlist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_chip_valid (i_chip_valid),
      .i_chip_data  (i_chip_data),
      .i_chip_ctrl  (i_chip_ctrl),
      .i_chip_error (i_chip_error),
      .i_chip_locked(i_chip_locked),
      .i_trig       (i_trig),
      .i_trig_id    (i_trig_id),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_data       (o_data),
      .o_first      (o_first),
      .o_last       (o_last),
      .i_ret_valid  (i_ret_valid),
      .i_ret_data   (i_ret_data),
      .i_ret_error  (i_ret_error),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  dmp_gl_mc_monitor #(
      .WORD_W(WORD_W)
  ) u_monitor (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_valid  (o_valid),
      .i_ready  (i_ready),
      .o_data   (o_data),
      .o_first  (o_first),
      .o_last   (o_last),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .o_prdata (o_prdata),
      .o_pready (o_pready),
      .o_pslverr(o_pslverr)
  );

endmodule
