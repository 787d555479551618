// =============================================================================
// dmp_tt_issue.sv : track trigger time base, issue and record FIFO
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module dmp_tt_issue
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // time
    input logic i_bc_rst,
    input logic i_bc_rst_write,
    input logic i_busy,

    // settings and requests in force
    input tt_cfg_t i_cfg,
    input logic    i_force,
    input logic    i_id_clear,

    // coincidence result
    input tt_result_t i_result,

    // time base and decisions to the other units
    output tt_time_t o_time,
    output tt_dec_t  o_dec,

    // trigger port
    output logic            o_trig,
    output logic [ID_W-1:0] o_trig_id,

    // record port
    output logic              o_valid,
    input  logic              i_ready,
    output logic [WORD_W-1:0] o_data,

    // counter events and status
    output logic [NUM_TRIG_COUNTS-1:0] o_count,
    output logic [FIFO_LEVEL_W-1:0]    o_fifo_level
);

  assign o_time       = '0;
  assign o_dec        = '0;
  assign o_trig       = 1'b0;
  assign o_trig_id    = '0;
  assign o_valid      = 1'b0;
  assign o_data       = '0;
  assign o_count      = '0;
  assign o_fifo_level = '0;

endmodule
