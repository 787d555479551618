// =============================================================================
// dmp_tt_if.svh : signal bundle of the track trigger testbench
// =============================================================================

interface dmp_tt_if (
  input logic clk
);
  logic             rst_n;
  logic [5:0]       plane_valid;
  logic [5:0][31:0] plane_data;
  logic [5:0]       plane_ctrl;
  logic [5:0]       plane_error;
  logic [5:0]       plane_locked;
  logic             bc_rst;
  logic             busy;
  logic             trig;
  logic [7:0]       trig_id;
  logic             rec_valid;
  logic             rec_ready;
  logic [31:0]      rec_data;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic [19:0]      paddr;
  logic [31:0]      pwdata;
  logic [31:0]      prdata;
  logic             pready;
  logic             pslverr;
endinterface
