// =============================================================================
// tb.f : cluster finder top-level testbench sources
// =============================================================================
+incdir+dv/cf
-f rtl/dmp_cluster_finder.f
dv/cf/dmp_cf_cover.sv
dv/cf/dmp_cf_env_pkg.sv
dv/cf/tb_cluster_finder.sv
