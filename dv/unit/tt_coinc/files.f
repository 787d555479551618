// =============================================================================
// files.f : track trigger coincidence unit testbench sources
// =============================================================================
rtl/dmp_tt_pkg.sv
rtl/dmp_tt_coinc.sv
dv/unit/tt_coinc/tb_tt_coinc.sv
