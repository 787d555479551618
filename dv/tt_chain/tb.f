// =============================================================================
// tb.f : EOC planes and device under test around the track trigger
// =============================================================================
+incdir+dv/tb
+incdir+dv/tt
+incdir+dv/tt_chain
-f rtl/dmp_eoc_large.f
-f rtl/dmp_track_trigger.f
-f rtl/macros/models.f
dv/tb/dmp_tb_types_pkg.sv
dv/tb/dmp_model_pkg.sv
dv/tb/dmp_env_pkg.sv
dv/tt/dmp_tt_env_pkg.sv
dv/tt_chain/dmp_tt_chain_pkg.sv
dv/mc_chain/dmp_mc_chain_link.sv
dv/tt_chain/dmp_tt_chain.sv
dv/tt_chain/tb_tt_chain.sv
