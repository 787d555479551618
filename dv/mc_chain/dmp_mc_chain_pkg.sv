// =============================================================================
// dmp_mc_chain_pkg.sv : chained concentrator testbench classes
// =============================================================================

`include "dmp_mc_chain_if.svh"

package dmp_mc_chain_pkg;
  import dmp_mc_env_pkg::*;

  // verilator lint_off WIDTHEXPAND
  `include "dmp_mc_chain_monitor.svh"
  `include "dmp_mc_chain_env.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
