// =============================================================================
// tb.f : EOC large build feeding the cluster finder, testbench sources
// =============================================================================
+incdir+dv/tb
+incdir+dv/cf
+incdir+dv/chain
-f rtl/dmp_eoc_large.f
-f rtl/macros/models.f
-f rtl/dmp_cluster_finder.f
dv/tb/dmp_tb_types_pkg.sv
dv/tb/dmp_model_pkg.sv
dv/tb/dmp_env_pkg.sv
dv/chain/dmp_chain_pkg.sv
dv/chain/dmp_chain.sv
dv/chain/tb_chain.sv
