// =============================================================================
// tb.f : cluster finder top-level testbench sources
// =============================================================================
+incdir+dv/cf
+incdir+dv/formal
-f rtl/dmp_cluster_finder.f
dv/formal/dmp_fv_cf_table_checks.sv
dv/formal/dmp_fv_cf_walk_checks.sv
dv/formal/dmp_fv_cf_encode_checks.sv
dv/formal/dmp_fv_cf_top_checks.sv
dv/formal/dmp_fv_cf_top_bind.sv
dv/cf/dmp_cf_cover.sv
dv/cf/dmp_cf_env_pkg.sv
dv/cf/tb_cluster_finder.sv
