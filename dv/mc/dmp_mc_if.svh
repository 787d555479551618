// =============================================================================
// dmp_mc_if.svh : signal bundle of the concentrator testbench
// =============================================================================

interface dmp_mc_if (
  input logic clk
);
  logic             rst_n;

  // chip links
  logic [7:0]       chip_valid;
  logic [7:0][31:0] chip_data;
  logic [7:0]       chip_ctrl;
  logic [7:0]       chip_error;
  logic [7:0]       chip_locked;

  // triggers
  logic             trig;
  logic [7:0]       trig_id;

  // uplink
  logic             up_valid;
  logic             up_ready;
  logic [31:0]      up_data;
  logic             up_first;
  logic             up_last;

  // return words
  logic             ret_valid;
  logic [31:0]      ret_data;
  logic             ret_error;

  // APB
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [19:0]      paddr;
  logic [31:0]      pwdata;
  logic [31:0]      prdata;
  logic             pready;
  logic             pslverr;
endinterface
