// =============================================================================
// cf_gl.f : gate-level testbench sources around the cluster finder netlist
// =============================================================================
// The netlist and the cell models are added by the make target. The RTL and
// the checkers bound into RTL units are left out, because those units are
// absent from a flat netlist.
+incdir+dv/cf
rtl/dmp_cf_pkg.sv
dv/gl/dmp_gl_cf_monitor.sv
dv/gl/dmp_gl_cf_shell.sv
dv/cf/dmp_cf_env_pkg.sv
dv/cf/tb_cluster_finder.sv
