// =============================================================================
// files.f : track trigger register file unit testbench sources
// =============================================================================
rtl/dmp_tt_pkg.sv
rtl/dmp_apb_access.sv
rtl/dmp_tt_regfile.sv
dv/unit/tt_regfile/tb_tt_regfile.sv
