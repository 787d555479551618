// =============================================================================
// dmp_mc_env_pkg.sv : concentrator testbench environment
// =============================================================================

`include "dmp_mc_if.svh"

package dmp_mc_env_pkg;

  // Counts mix int fields with longint totals. Widening is intended
  // throughout, so the warning is waived for this package.
  // verilator lint_off WIDTHEXPAND
  `include "dmp_mc_base.svh"
  `include "dmp_mc_counter.svh"
  `include "dmp_mc_model.svh"
  `include "dmp_mc_payload.svh"
  `include "dmp_mc_uplink.svh"
  `include "dmp_mc_link_base.svh"
  `include "dmp_mc_link_settings.svh"
  `include "dmp_mc_link_model.svh"
  `include "dmp_mc_link_channel.svh"
  `include "dmp_mc_link_sink.svh"
  `include "dmp_mc_link_receiver.svh"
  `include "dmp_mc_link_env.svh"
  `include "dmp_mc_sources.svh"
  `include "dmp_mc_apb.svh"
  `include "dmp_mc_scoreboard.svh"
  `include "dmp_mc_env.svh"
  `include "dmp_mc_tests.svh"
  `include "dmp_mc_link_tests.svh"
  // verilator lint_on WIDTHEXPAND
endpackage
