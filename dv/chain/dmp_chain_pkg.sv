// =============================================================================
// dmp_chain_pkg.sv : chained testbench classes
// =============================================================================

`include "dmp_chain_if.svh"

package dmp_chain_pkg;
  import dmp_tb_types_pkg::*;
  import dmp_env_pkg::*;

  // Times mix int settings with longint picoseconds, as in the EOC's own
  // environment, so the warning is waived here too.
  // verilator lint_off WIDTHEXPAND
  `include "dmp_cf_traffic.svh"
  `include "dmp_chain_source.svh"
  `include "dmp_chain_check.svh"
  `include "dmp_chain_test.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
