// =============================================================================
// dmp_tt_chain.sv : EOC planes, track trigger and EOC under test
// =============================================================================

module dmp_tt_chain
  import dmp_tt_env_pkg::TT_PLANES;
(
  input  logic                        i_clk,

  // EOC planes 0 and 1
  input  logic                        p0_rst_n,
  input  logic [3:0][23:0][7:0]       p0_samp_p,
  input  logic [3:0][23:0][7:0]       p0_samp_n,
  input  logic                        p0_bc_rst,
  input  logic                        p0_trig,
  input  logic [7:0]                  p0_trig_id,
  output logic [31:0]                 p0_data,
  output logic                        p0_ctrl,
  output logic                        p0_first,
  output logic                        p0_valid,
  output logic                        p0_inj,
  input  logic                        p0_psel,
  input  logic                        p0_penable,
  input  logic                        p0_pwrite,
  input  logic [19:0]                 p0_paddr,
  input  logic [31:0]                 p0_pwdata,
  output logic [31:0]                 p0_prdata,
  output logic                        p0_pready,
  output logic                        p0_pslverr,
  input  logic                        p1_rst_n,
  input  logic [3:0][23:0][7:0]       p1_samp_p,
  input  logic [3:0][23:0][7:0]       p1_samp_n,
  input  logic                        p1_bc_rst,
  input  logic                        p1_trig,
  input  logic [7:0]                  p1_trig_id,
  output logic [31:0]                 p1_data,
  output logic                        p1_ctrl,
  output logic                        p1_first,
  output logic                        p1_valid,
  output logic                        p1_inj,
  input  logic                        p1_psel,
  input  logic                        p1_penable,
  input  logic                        p1_pwrite,
  input  logic [19:0]                 p1_paddr,
  input  logic [31:0]                 p1_pwdata,
  output logic [31:0]                 p1_prdata,
  output logic                        p1_pready,
  output logic                        p1_pslverr,

  // plane links, observed
  output logic [1:0]                  l_eoc_ready,
  output logic [1:0]                  l_link_valid,
  output logic [1:0][31:0]            l_link_data,
  output logic [1:0]                  l_link_ctrl,
  output logic [1:0]                  l_link_error,
  output logic [1:0]                  l_link_locked,

  // track trigger, planes 0 and 1 taken from the links
  input  logic                        t_rst_n,
  input  logic [TT_PLANES-1:0]        t_plane_valid,
  input  logic [TT_PLANES-1:0][31:0]  t_plane_data,
  input  logic [TT_PLANES-1:0]        t_plane_ctrl,
  input  logic [TT_PLANES-1:0]        t_plane_error,
  input  logic [TT_PLANES-1:0]        t_plane_locked,
  input  logic                        t_bc_rst,
  input  logic                        t_busy,
  output logic                        t_trig,
  output logic [7:0]                  t_trig_id,
  output logic                        t_rec_valid,
  input  logic                        t_rec_ready,
  output logic [31:0]                 t_rec_data,
  input  logic                        t_psel,
  input  logic                        t_penable,
  input  logic                        t_pwrite,
  input  logic [19:0]                 t_paddr,
  input  logic [31:0]                 t_pwdata,
  output logic [31:0]                 t_prdata,
  output logic                        t_pready,
  output logic                        t_pslverr,

  // EOC under test
  input  logic                        d_rst_n,
  input  logic [0:0][23:0][7:0]       d_samp_p,
  input  logic [0:0][23:0][7:0]       d_samp_n,
  input  logic                        d_bc_rst,
  input  logic                        d_trig,
  input  logic [7:0]                  d_trig_id,
  output logic [15:0]                 d_data,
  output logic                        d_ctrl,
  output logic                        d_first,
  output logic                        d_valid,
  input  logic                        d_ready,
  output logic                        d_inj,
  input  logic                        d_psel,
  input  logic                        d_penable,
  input  logic                        d_pwrite,
  input  logic [19:0]                 d_paddr,
  input  logic [31:0]                 d_pwdata,
  output logic [31:0]                 d_prdata,
  output logic                        d_pready,
  output logic                        d_pslverr
);

  // ---------------------------------------------------------------------------
  // EOC planes 0 and 1 in stream mode, each on a link to the track trigger
  // ---------------------------------------------------------------------------
  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_LARGE)
  ) u_plane0 (
    .i_clk    (i_clk),
    .i_rst_n  (p0_rst_n),
    .i_samp_p (p0_samp_p),
    .i_samp_n (p0_samp_n),
    .i_bc_rst (p0_bc_rst),
    .i_trig   (p0_trig),
    .i_trig_id(p0_trig_id),
    .o_data   (p0_data),
    .o_ctrl   (p0_ctrl),
    .o_first  (p0_first),
    .o_valid  (p0_valid),
    .i_ready  (l_eoc_ready[0]),
    .o_inj    (p0_inj),
    .i_psel   (p0_psel),
    .i_penable(p0_penable),
    .i_pwrite (p0_pwrite),
    .i_paddr  (p0_paddr),
    .i_pwdata (p0_pwdata),
    .o_prdata (p0_prdata),
    .o_pready (p0_pready),
    .o_pslverr(p0_pslverr)
  );

  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_LARGE)
  ) u_plane1 (
    .i_clk    (i_clk),
    .i_rst_n  (p1_rst_n),
    .i_samp_p (p1_samp_p),
    .i_samp_n (p1_samp_n),
    .i_bc_rst (p1_bc_rst),
    .i_trig   (p1_trig),
    .i_trig_id(p1_trig_id),
    .o_data   (p1_data),
    .o_ctrl   (p1_ctrl),
    .o_first  (p1_first),
    .o_valid  (p1_valid),
    .i_ready  (l_eoc_ready[1]),
    .o_inj    (p1_inj),
    .i_psel   (p1_psel),
    .i_penable(p1_penable),
    .i_pwrite (p1_pwrite),
    .i_paddr  (p1_paddr),
    .i_pwdata (p1_pwdata),
    .o_prdata (p1_prdata),
    .o_pready (p1_pready),
    .o_pslverr(p1_pslverr)
  );

  // one word in four cycles, 16 cycles of line and deserializer
  dmp_mc_chain_link #(
    .SPACING(4),
    .DELAY  (16),
    .PHASE  (0)
  ) u_link0 (
    .i_clk   (i_clk),
    .i_rst_n (p0_rst_n),
    .i_valid (p0_valid),
    .i_data  (p0_data),
    .i_ctrl  (p0_ctrl),
    .o_ready (l_eoc_ready[0]),
    .o_valid (l_link_valid[0]),
    .o_data  (l_link_data[0]),
    .o_ctrl  (l_link_ctrl[0]),
    .o_error (l_link_error[0]),
    .o_locked(l_link_locked[0])
  );

  dmp_mc_chain_link #(
    .SPACING(4),
    .DELAY  (16),
    .PHASE  (2)
  ) u_link1 (
    .i_clk   (i_clk),
    .i_rst_n (p1_rst_n),
    .i_valid (p1_valid),
    .i_data  (p1_data),
    .i_ctrl  (p1_ctrl),
    .o_ready (l_eoc_ready[1]),
    .o_valid (l_link_valid[1]),
    .o_data  (l_link_data[1]),
    .o_ctrl  (l_link_ctrl[1]),
    .o_error (l_link_error[1]),
    .o_locked(l_link_locked[1])
  );

  // ---------------------------------------------------------------------------
  // Track trigger, planes 0 and 1 from the links
  // ---------------------------------------------------------------------------
  dmp_track_trigger #(
    .NUM_PLANES(TT_PLANES)
  ) u_track_trigger (
    .i_clk         (i_clk),
    .i_rst_n       (t_rst_n),
    .i_plane_valid (t_plane_valid),
    .i_plane_data  (t_plane_data),
    .i_plane_ctrl  (t_plane_ctrl),
    .i_plane_error (t_plane_error),
    .i_plane_locked(t_plane_locked),
    .i_bc_rst      (t_bc_rst),
    .i_busy        (t_busy),
    .o_trig        (t_trig),
    .o_trig_id     (t_trig_id),
    .o_valid       (t_rec_valid),
    .i_ready       (t_rec_ready),
    .o_data        (t_rec_data),
    .i_psel        (t_psel),
    .i_penable     (t_penable),
    .i_pwrite      (t_pwrite),
    .i_paddr       (t_paddr),
    .i_pwdata      (t_pwdata),
    .o_prdata      (t_prdata),
    .o_pready      (t_pready),
    .o_pslverr     (t_pslverr)
  );

  // ---------------------------------------------------------------------------
  // EOC small build under test, in triggered mode
  // ---------------------------------------------------------------------------
  dmp_eoc #(
    .BUILD(dmp_pkg::BUILD_SMALL)
  ) u_dut (
    .i_clk    (i_clk),
    .i_rst_n  (d_rst_n),
    .i_samp_p (d_samp_p),
    .i_samp_n (d_samp_n),
    .i_bc_rst (d_bc_rst),
    .i_trig   (d_trig),
    .i_trig_id(d_trig_id),
    .o_data   (d_data),
    .o_ctrl   (d_ctrl),
    .o_first  (d_first),
    .o_valid  (d_valid),
    .i_ready  (d_ready),
    .o_inj    (d_inj),
    .i_psel   (d_psel),
    .i_penable(d_penable),
    .i_pwrite (d_pwrite),
    .i_paddr  (d_paddr),
    .i_pwdata (d_pwdata),
    .o_prdata (d_prdata),
    .o_pready (d_pready),
    .o_pslverr(d_pslverr)
  );

endmodule
