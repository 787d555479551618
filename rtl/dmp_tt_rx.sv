// =============================================================================
// dmp_tt_rx.sv : track trigger plane receiver and open map
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module dmp_tt_rx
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

    // open map and snapshot to the map unit
    input  logic     i_snap_done,
    output tt_maps_t o_maps,

    // counter events
    output logic [NUM_PLANE_COUNTS-1:0] o_count
);

  assign o_maps  = '0;
  assign o_count = '0;

endmodule
