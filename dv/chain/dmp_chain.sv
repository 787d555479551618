// =============================================================================
// dmp_chain.sv : EOC large build feeding the cluster finder
// =============================================================================

module dmp_chain (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // samplers, bunch crossings and triggers
  input  logic [3:0][23:0][7:0] i_samp_p,
  input  logic [3:0][23:0][7:0] i_samp_n,
  input  logic                  i_bc_rst,
  input  logic                  i_trig,
  input  logic [7:0]            i_trig_id,
  output logic                  o_inj,

  // link, observed
  output logic [31:0]           o_link_data,
  output logic                  o_link_ctrl,
  output logic                  o_link_first,
  output logic                  o_link_valid,
  output logic                  o_link_ready,

  // cluster finder output
  output logic                  o_valid,
  input  logic                  i_ready,
  output logic [31:0]           o_data,
  output logic [1:0]            o_kind,

  // EOC APB
  input  logic                  i_eoc_psel,
  input  logic                  i_eoc_penable,
  input  logic                  i_eoc_pwrite,
  input  logic [19:0]           i_eoc_paddr,
  input  logic [31:0]           i_eoc_pwdata,
  output logic [31:0]           o_eoc_prdata,
  output logic                  o_eoc_pready,
  output logic                  o_eoc_pslverr,

  // cluster finder APB
  input  logic                  i_cf_psel,
  input  logic                  i_cf_penable,
  input  logic                  i_cf_pwrite,
  input  logic [19:0]           i_cf_paddr,
  input  logic [31:0]           i_cf_pwdata,
  output logic [31:0]           o_cf_prdata,
  output logic                  o_cf_pready,
  output logic                  o_cf_pslverr
);

  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_LARGE)
  ) u_eoc (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_samp_p (i_samp_p),
    .i_samp_n (i_samp_n),
    .i_bc_rst (i_bc_rst),
    .i_trig   (i_trig),
    .i_trig_id(i_trig_id),
    .o_data   (o_link_data),
    .o_ctrl   (o_link_ctrl),
    .o_first  (o_link_first),
    .o_valid  (o_link_valid),
    .i_ready  (o_link_ready),
    .o_inj    (o_inj),
    .i_psel   (i_eoc_psel),
    .i_penable(i_eoc_penable),
    .i_pwrite (i_eoc_pwrite),
    .i_paddr  (i_eoc_paddr),
    .i_pwdata (i_eoc_pwdata),
    .o_prdata (o_eoc_prdata),
    .o_pready (o_eoc_pready),
    .o_pslverr(o_eoc_pslverr)
  );

  dmp_cluster_finder u_cluster_finder (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_valid  (o_link_valid),
    .o_ready  (o_link_ready),
    .i_data   (o_link_data),
    .i_ctrl   (o_link_ctrl),
    .o_valid  (o_valid),
    .i_ready  (i_ready),
    .o_data   (o_data),
    .o_kind   (o_kind),
    .i_psel   (i_cf_psel),
    .i_penable(i_cf_penable),
    .i_pwrite (i_cf_pwrite),
    .i_paddr  (i_cf_paddr),
    .i_pwdata (i_cf_pwdata),
    .o_prdata (o_cf_prdata),
    .o_pready (o_cf_pready),
    .o_pslverr(o_cf_pslverr)
  );

endmodule
