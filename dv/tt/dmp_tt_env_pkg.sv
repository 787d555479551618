// =============================================================================
// dmp_tt_env_pkg.sv : track trigger testbench environment
// =============================================================================

`include "dmp_tt_if.svh"

package dmp_tt_env_pkg;

  // Counts mix int fields with longint totals. Widening is intended
  // throughout, so the warning is waived for this package.
  // verilator lint_off WIDTHEXPAND
  `include "dmp_tt_base.svh"
  `include "dmp_tt_model.svh"
  `include "dmp_tt_source.svh"
  `include "dmp_tt_sink.svh"
  `include "dmp_tt_apb.svh"
  `include "dmp_tt_env.svh"
  `include "dmp_tt_tests.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
