// =============================================================================
// dmp_tt_regfile.sv : track trigger registers, counters and APB port
// =============================================================================

// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module dmp_tt_regfile
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // settings in force and write requests
    output tt_cfg_t                        o_cfg,
    output tt_plane_cfg_t [NUM_PLANES-1:0] o_plane_cfg,
    output logic                           o_force,
    output logic                           o_bc_rst,
    output logic                           o_id_clear,

    // counter events and status
    input logic [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] i_plane_count,
    input logic [NUM_TRIG_COUNTS-1:0]                       i_trig_count,
    input logic [     NUM_PLANES-1:0]                       i_plane_locked,
    input logic                                             i_hold,
    input logic [   FIFO_LEVEL_W-1:0]                       i_fifo_level
);

  assign o_prdata    = '0;
  assign o_pready    = 1'b0;
  assign o_pslverr   = 1'b0;
  assign o_cfg       = '0;
  assign o_plane_cfg = '0;
  assign o_force     = 1'b0;
  assign o_bc_rst    = 1'b0;
  assign o_id_clear  = 1'b0;

endmodule
