// =============================================================================
// gl.f : gate-level testbench sources around the large-build netlist
// =============================================================================
// The netlist and the cell models are added by the make target. The RTL and
// the checkers bound into RTL units are left out, because those units are
// absent from a flat netlist.
+incdir+dv/tb
rtl/dmp_pkg.sv
-f rtl/macros/models.f
dv/gl/dmp_gl_monitor.sv
dv/gl/dmp_gl_shell.sv
dv/tb/dmp_tb_types_pkg.sv
dv/tb/dmp_model_pkg.sv
dv/tb/dmp_env_pkg.sv
dv/tb/tb.sv
