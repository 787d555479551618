// =============================================================================
// dmp_tt_plane.sv : one plane's receiver and map ring for unit tests
// =============================================================================

module dmp_tt_plane
  import dmp_tt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // plane link
    input logic              i_valid,
    input logic [WORD_W-1:0] i_data,
    input logic              i_ctrl,
    input logic              i_error,
    input logic              i_locked,

    // settings in force
    input logic          i_enable,
    input logic          i_use_error,
    input tt_plane_cfg_t i_cfg,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // window map and counter events
    output map_t                        o_window,
    output logic [NUM_PLANE_COUNTS-1:0] o_count
);

  tt_maps_t maps;
  logic     snap_done;

  dmp_tt_rx u_rx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_data     (i_data),
      .i_ctrl     (i_ctrl),
      .i_error    (i_error),
      .i_locked   (i_locked),
      .i_enable   (i_enable),
      .i_use_error(i_use_error),
      .i_cfg      (i_cfg),
      .i_time     (i_time),
      .i_dec      (i_dec),
      .i_snap_done(snap_done),
      .o_maps     (maps),
      .o_count    (o_count)
  );

  dmp_tt_map #(
      .PLANE(0)
  ) u_map (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_time     (i_time),
      .i_dec      (i_dec),
      .i_maps     (maps),
      .o_snap_done(snap_done),
      .o_window   (o_window)
  );

endmodule
