// =============================================================================
// tb.f : top-level testbench sources for both builds
// =============================================================================
+incdir+dv/tb
-f rtl/dmp_eoc_large.f
-f rtl/macros/models.f
dv/formal/dmp_fv_lb_copy_checks.sv
dv/formal/dmp_fv_latency_buffer_checks.sv
dv/formal/dmp_fv_trigger_matcher_checks.sv
dv/tb/dmp_tb_types_pkg.sv
dv/tb/dmp_model_pkg.sv
dv/tb/dmp_env_pkg.sv
dv/tb/tb.sv
