// =============================================================================
// dmp_tt_map.sv : track trigger map ring, valid bits and window maps
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module dmp_tt_map
  import dmp_tt_pkg::*;
#(
    parameter int PLANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // open map and snapshot of the receiver
    input  tt_maps_t i_maps,
    output logic     o_snap_done,

    // window map to the coincidence
    output map_t o_window
);

  assign o_snap_done = 1'b0;
  assign o_window    = '0;

endmodule
