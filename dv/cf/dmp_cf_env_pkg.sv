// =============================================================================
// dmp_cf_env_pkg.sv : cluster finder testbench environment
// =============================================================================

`include "dmp_cf_if.svh"

package dmp_cf_env_pkg;

  // Counts mix int fields with longint totals. Widening is intended
  // throughout, so the warning is waived for this package.
  // verilator lint_off WIDTHEXPAND
  `include "dmp_cf_base.svh"
  `include "dmp_cf_traffic.svh"
  `include "dmp_cf_model.svh"
  `include "dmp_cf_scoreboard.svh"
  `include "dmp_cf_source.svh"
  `include "dmp_cf_sink.svh"
  `include "dmp_cf_apb.svh"
  `include "dmp_cf_env.svh"
  `include "dmp_cf_tests.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
