// =============================================================================
// files.f : cluster finder table and walk unit testbench sources
// =============================================================================
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
dv/unit/cf_table/tb_cf_table.sv
