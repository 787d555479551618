// =============================================================================
// dmp_tt_coinc.sv : track trigger dilation, plane count and first bin
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module dmp_tt_coinc
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // window maps of the planes
    input map_t [NUM_PLANES-1:0] i_windows,

    // result in cycle 11
    output tt_result_t o_result
);

  assign o_result = '0;

endmodule
