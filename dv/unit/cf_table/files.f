// =============================================================================
// files.f : cluster finder table and walk unit testbench sources
// =============================================================================
+incdir+dv/formal
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
dv/formal/dmp_fv_cf_table_checks.sv
dv/formal/dmp_fv_cf_walk_checks.sv
dv/unit/cf_table/tb_cf_table.sv
