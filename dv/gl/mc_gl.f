// =============================================================================
// mc_gl.f : gate-level testbench sources around the concentrator netlist
// =============================================================================
// The netlist and the cell models are added by the make target. The RTL and
// the checkers bound into RTL units are left out, because those units are
// absent from a flat netlist.
+incdir+dv/mc
rtl/dmp_mc_pkg.sv
-f rtl/macros/models.f
dv/gl/dmp_gl_mc_monitor.sv
dv/gl/dmp_gl_mc_shell.sv
dv/mc/dmp_mc_env_pkg.sv
dv/mc/tb_concentrator.sv
