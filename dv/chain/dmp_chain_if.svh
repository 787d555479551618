// =============================================================================
// dmp_chain_if.svh : link and cluster finder output signals
// =============================================================================

interface dmp_chain_if (
  input logic clk
);
  logic        link_ready;
  logic        valid;
  logic        ready;
  logic [31:0] data;
  logic [1:0]  kind;
endinterface
