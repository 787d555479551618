// =============================================================================
// tb.f : concentrator top-level testbench sources
// =============================================================================
+incdir+dv/mc
-f rtl/dmp_concentrator.f
-f rtl/macros/models.f
dv/formal/dmp_fv_mc_bind.sv
dv/mc/dmp_mc_env_pkg.sv
dv/mc/tb_concentrator.sv
