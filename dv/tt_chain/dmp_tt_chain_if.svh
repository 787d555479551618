// =============================================================================
// dmp_tt_chain_if.svh : EOC plane links seen by the chained testbench
// =============================================================================

interface dmp_tt_chain_if (
  input logic clk
);
  logic [1:0]       eoc_ready;
  logic [1:0]       link_valid;
  logic [1:0][31:0] link_data;
  logic [1:0]       link_ctrl;
  logic [1:0]       link_error;
  logic [1:0]       link_locked;
endinterface
