// =============================================================================
// tb.f : two EOC large builds feeding the concentrator, testbench sources
// =============================================================================
+incdir+dv/tb
+incdir+dv/mc
+incdir+dv/mc_chain
-f rtl/dmp_eoc_large.f
-f rtl/dmp_concentrator.f
-f rtl/macros/models.f
dv/tb/dmp_tb_types_pkg.sv
dv/tb/dmp_model_pkg.sv
dv/tb/dmp_env_pkg.sv
dv/mc/dmp_mc_env_pkg.sv
dv/mc_chain/dmp_mc_chain_pkg.sv
dv/mc_chain/dmp_mc_chain_link.sv
dv/mc_chain/dmp_mc_chain.sv
dv/mc_chain/tb_mc_chain.sv
