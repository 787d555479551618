// =============================================================================
// dmp_env_if.svh : signal bundle between testbench and top level
// =============================================================================

// Sized for the large build. The small build uses sector 0 and data[15:0].
interface dmp_eoc_if (
  input logic clk
);
  logic                        rst_n;
  logic [3:0][23:0][7:0]       samp_p;
  logic [3:0][23:0][7:0]       samp_n;
  logic                        bc_rst;
  logic                        trig;
  logic [7:0]                  trig_id;
  logic [31:0]                 data;
  logic                        ctrl;
  logic                        first;
  logic                        valid;
  logic                        ready;
  logic                        inj;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [19:0]                 paddr;
  logic [31:0]                 pwdata;
  logic [31:0]                 prdata;
  logic                        pready;
  logic                        pslverr;
endinterface
