// =============================================================================
// dmp_track_trigger.sv : telescope plane-coincidence track trigger top level
// =============================================================================

module dmp_track_trigger
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // plane links
    input logic [NUM_PLANES-1:0]             i_plane_valid,
    input logic [NUM_PLANES-1:0][WORD_W-1:0] i_plane_data,
    input logic [NUM_PLANES-1:0]             i_plane_ctrl,
    input logic [NUM_PLANES-1:0]             i_plane_error,
    input logic [NUM_PLANES-1:0]             i_plane_locked,

    // time and veto
    input logic i_bc_rst,
    input logic i_busy,

    // trigger
    output logic            o_trig,
    output logic [ID_W-1:0] o_trig_id,

    // trigger records
    output logic              o_valid,
    input  logic              i_ready,
    output logic [WORD_W-1:0] o_data,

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
  // Settings, time base and decisions
  // ---------------------------------------------------------------------------
  tt_cfg_t                                                   cfg;
  tt_plane_cfg_t [     NUM_PLANES-1:0]                       plane_cfg;
  logic                                                      force_trig;
  logic                                                      bc_rst_write;
  logic                                                      id_clear;
  tt_time_t                                                  time_base;
  tt_dec_t                                                   dec;
  tt_result_t                                                result;
  logic          [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] plane_count;
  logic          [NUM_TRIG_COUNTS-1:0]                       trig_count;
  logic          [   FIFO_LEVEL_W-1:0]                       fifo_level;

  // ---------------------------------------------------------------------------
  // Planes
  // ---------------------------------------------------------------------------
  tt_maps_t      [     NUM_PLANES-1:0]                       maps;
  logic          [     NUM_PLANES-1:0]                       snap_done;
  map_t          [     NUM_PLANES-1:0]                       window;

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane

    dmp_tt_rx u_rx (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (i_plane_valid[plane]),
        .i_data     (i_plane_data[plane]),
        .i_ctrl     (i_plane_ctrl[plane]),
        .i_error    (i_plane_error[plane]),
        .i_locked   (i_plane_locked[plane]),
        .i_enable   (cfg.plane_en[plane]),
        .i_use_error(cfg.use_error),
        .i_cfg      (plane_cfg[plane]),
        .i_time     (time_base),
        .i_dec      (dec),
        .i_snap_done(snap_done[plane]),
        .o_maps     (maps[plane]),
        .o_count    (plane_count[plane])
    );

    dmp_tt_map #(
        .PLANE(plane)
    ) u_map (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_time     (time_base),
        .i_dec      (dec),
        .i_maps     (maps[plane]),
        .o_snap_done(snap_done[plane]),
        .o_window   (window[plane])
    );

  end

  // ---------------------------------------------------------------------------
  // Coincidence
  // ---------------------------------------------------------------------------
  dmp_tt_coinc #(
      .NUM_PLANES(NUM_PLANES)
  ) u_coinc (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_time   (time_base),
      .i_dec    (dec),
      .i_windows(window),
      .o_result (result)
  );

  // ---------------------------------------------------------------------------
  // Time base, trigger issue and records
  // ---------------------------------------------------------------------------
  dmp_tt_issue #(
      .NUM_PLANES(NUM_PLANES)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bc_rst      (i_bc_rst),
      .i_bc_rst_write(bc_rst_write),
      .i_busy        (i_busy),
      .i_cfg         (cfg),
      .i_force       (force_trig),
      .i_id_clear    (id_clear),
      .i_result      (result),
      .o_time        (time_base),
      .o_dec         (dec),
      .o_trig        (o_trig),
      .o_trig_id     (o_trig_id),
      .o_valid       (o_valid),
      .i_ready       (i_ready),
      .o_data        (o_data),
      .o_count       (trig_count),
      .o_fifo_level  (fifo_level)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dmp_tt_regfile #(
      .NUM_PLANES(NUM_PLANES)
  ) u_regfile (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_cfg         (cfg),
      .o_plane_cfg   (plane_cfg),
      .o_force       (force_trig),
      .o_bc_rst      (bc_rst_write),
      .o_id_clear    (id_clear),
      .i_plane_count (plane_count),
      .i_trig_count  (trig_count),
      .i_plane_locked(i_plane_locked),
      .i_hold        (time_base.hold),
      .i_fifo_level  (fifo_level)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_trig && !o_valid && !o_pready && !o_pslverr);

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_controls_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(
      {o_trig, o_valid, o_pready, o_pslverr}
  ));

  a_trig_in_cycle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |-> time_base.cycle == '0);

  a_planes_in_range :
  assert property (@(posedge i_clk) NUM_PLANES >= 2 && NUM_PLANES <= NUM_PLANES_MAX);
`endif

endmodule
