// =============================================================================
// dmp_mc_chain.sv : two EOC large builds feeding the concentrator
// =============================================================================

module dmp_mc_chain #(
  parameter int NUM_EOCS  = 2,
  parameter int NUM_CHIPS = 8
) (
  input  logic                                 i_clk,
  input  logic [NUM_EOCS-1:0]                  i_eoc_rst_n,
  input  logic                                 i_mc_rst_n,

  // EOC samplers, bunch crossings and triggers
  input  logic [NUM_EOCS-1:0][3:0][23:0][7:0]  i_samp_p,
  input  logic [NUM_EOCS-1:0][3:0][23:0][7:0]  i_samp_n,
  input  logic [NUM_EOCS-1:0]                  i_bc_rst,
  input  logic [NUM_EOCS-1:0]                  i_eoc_trig,
  input  logic [NUM_EOCS-1:0][7:0]             i_eoc_trig_id,
  output logic [NUM_EOCS-1:0]                  o_inj,

  // EOC outputs and link ready, observed
  output logic [NUM_EOCS-1:0][31:0]            o_eoc_data,
  output logic [NUM_EOCS-1:0]                  o_eoc_ctrl,
  output logic [NUM_EOCS-1:0]                  o_eoc_first,
  output logic [NUM_EOCS-1:0]                  o_eoc_valid,
  output logic [NUM_EOCS-1:0]                  o_eoc_ready,

  // EOC links at the concentrator's chip ports, observed
  output logic [NUM_EOCS-1:0]                  o_link_valid,
  output logic [NUM_EOCS-1:0][31:0]            o_link_data,
  output logic [NUM_EOCS-1:0]                  o_link_ctrl,
  output logic [NUM_EOCS-1:0]                  o_link_error,
  output logic [NUM_EOCS-1:0]                  o_link_locked,

  // EOC APB
  input  logic [NUM_EOCS-1:0]                  i_eoc_psel,
  input  logic [NUM_EOCS-1:0]                  i_eoc_penable,
  input  logic [NUM_EOCS-1:0]                  i_eoc_pwrite,
  input  logic [NUM_EOCS-1:0][19:0]            i_eoc_paddr,
  input  logic [NUM_EOCS-1:0][31:0]            i_eoc_pwdata,
  output logic [NUM_EOCS-1:0][31:0]            o_eoc_prdata,
  output logic [NUM_EOCS-1:0]                  o_eoc_pready,
  output logic [NUM_EOCS-1:0]                  o_eoc_pslverr,

  // the other chips
  input  logic [NUM_CHIPS-1:NUM_EOCS]          i_chip_valid,
  input  logic [NUM_CHIPS-1:NUM_EOCS][31:0]    i_chip_data,
  input  logic [NUM_CHIPS-1:NUM_EOCS]          i_chip_ctrl,
  input  logic [NUM_CHIPS-1:NUM_EOCS]          i_chip_error,
  input  logic [NUM_CHIPS-1:NUM_EOCS]          i_chip_locked,

  // concentrator triggers, uplink and return words
  input  logic                                 i_trig,
  input  logic [7:0]                           i_trig_id,
  output logic                                 o_valid,
  input  logic                                 i_ready,
  output logic [31:0]                          o_data,
  output logic                                 o_first,
  output logic                                 o_last,
  input  logic                                 i_ret_valid,
  input  logic [31:0]                          i_ret_data,
  input  logic                                 i_ret_error,

  // concentrator APB
  input  logic                                 i_mc_psel,
  input  logic                                 i_mc_penable,
  input  logic                                 i_mc_pwrite,
  input  logic [19:0]                          i_mc_paddr,
  input  logic [31:0]                          i_mc_pwdata,
  output logic [31:0]                          o_mc_prdata,
  output logic                                 o_mc_pready,
  output logic                                 o_mc_pslverr
);

  logic [NUM_CHIPS-1:0]        chip_valid;
  logic [NUM_CHIPS-1:0][31:0]  chip_data;
  logic [NUM_CHIPS-1:0]        chip_ctrl;
  logic [NUM_CHIPS-1:0]        chip_error;
  logic [NUM_CHIPS-1:0]        chip_locked;

  // ---------------------------------------------------------------------------
  // EOCs and their links
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < NUM_EOCS; k++) begin : g_eoc
    dmp_eoc #(
      .BUILD(dmp_pkg::BUILD_LARGE)
    ) u_eoc (
      .i_clk    (i_clk),
      .i_rst_n  (i_eoc_rst_n[k]),
      .i_samp_p (i_samp_p[k]),
      .i_samp_n (i_samp_n[k]),
      .i_bc_rst (i_bc_rst[k]),
      .i_trig   (i_eoc_trig[k]),
      .i_trig_id(i_eoc_trig_id[k]),
      .o_data   (o_eoc_data[k]),
      .o_ctrl   (o_eoc_ctrl[k]),
      .o_first  (o_eoc_first[k]),
      .o_valid  (o_eoc_valid[k]),
      .i_ready  (o_eoc_ready[k]),
      .o_inj    (o_inj[k]),
      .i_psel   (i_eoc_psel[k]),
      .i_penable(i_eoc_penable[k]),
      .i_pwrite (i_eoc_pwrite[k]),
      .i_paddr  (i_eoc_paddr[k]),
      .i_pwdata (i_eoc_pwdata[k]),
      .o_prdata (o_eoc_prdata[k]),
      .o_pready (o_eoc_pready[k]),
      .o_pslverr(o_eoc_pslverr[k])
    );

    // The two links start their word slots five cycles apart.
    dmp_mc_chain_link #(
      .PHASE(5 * k)
    ) u_link (
      .i_clk   (i_clk),
      .i_rst_n (i_eoc_rst_n[k]),
      .i_valid (o_eoc_valid[k]),
      .i_data  (o_eoc_data[k]),
      .i_ctrl  (o_eoc_ctrl[k]),
      .o_ready (o_eoc_ready[k]),
      .o_valid (o_link_valid[k]),
      .o_data  (o_link_data[k]),
      .o_ctrl  (o_link_ctrl[k]),
      .o_error (o_link_error[k]),
      .o_locked(o_link_locked[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Concentrator
  // ---------------------------------------------------------------------------
  assign chip_valid  = {i_chip_valid, o_link_valid};
  assign chip_data   = {i_chip_data, o_link_data};
  assign chip_ctrl   = {i_chip_ctrl, o_link_ctrl};
  assign chip_error  = {i_chip_error, o_link_error};
  assign chip_locked = {i_chip_locked, o_link_locked};

  dmp_concentrator #(
    .NUM_CHIPS(NUM_CHIPS)
  ) u_concentrator (
    .i_clk        (i_clk),
    .i_rst_n      (i_mc_rst_n),
    .i_chip_valid (chip_valid),
    .i_chip_data  (chip_data),
    .i_chip_ctrl  (chip_ctrl),
    .i_chip_error (chip_error),
    .i_chip_locked(chip_locked),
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
    .i_psel       (i_mc_psel),
    .i_penable    (i_mc_penable),
    .i_pwrite     (i_mc_pwrite),
    .i_paddr      (i_mc_paddr),
    .i_pwdata     (i_mc_pwdata),
    .o_prdata     (o_mc_prdata),
    .o_pready     (o_mc_pready),
    .o_pslverr    (o_mc_pslverr)
  );

endmodule
