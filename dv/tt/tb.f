// =============================================================================
// tb.f : track trigger top-level testbench sources
// =============================================================================
+incdir+dv/tt
-f rtl/dmp_track_trigger.f
-f rtl/macros/models.f
dv/tt/dmp_tt_env_pkg.sv
dv/tt/tb_track_trigger.sv
