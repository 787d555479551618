// =============================================================================
// dmp_env_pkg.sv : top-level testbench environment
// =============================================================================

`include "dmp_env_if.svh"

package dmp_env_pkg;
  import dmp_tb_types_pkg::*;
  import dmp_model_pkg::*;

  // Times mix int settings with longint picoseconds and bins. Widening is
  // intended throughout, so the warning is waived for this package.
  // verilator lint_off WIDTHEXPAND

  `include "dmp_env_base.svh"
  `include "dmp_env_matrix.svh"
  `include "dmp_env_sink.svh"
  `include "dmp_env_apb.svh"
  `include "dmp_env.svh"
  `include "dmp_env_inj.svh"
  `include "dmp_env_tests_cal.svh"
  `include "dmp_env_tests_trig.svh"
  `include "dmp_env_tests_backlog.svh"
  `include "dmp_env_tests.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
