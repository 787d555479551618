// =============================================================================
// dmp_tt_chain_pkg.sv : chained track trigger testbench classes
// =============================================================================

`include "dmp_tt_chain_if.svh"

package dmp_tt_chain_pkg;
  import dmp_tt_env_pkg::*;

  // verilator lint_off WIDTHEXPAND
  `include "dmp_tt_chain_env.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
