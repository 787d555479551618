// =============================================================================
// files.f : framer and link unit testbench sources
// =============================================================================
rtl/dmp_mc_pkg.sv
rtl/dmp_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
rtl/dmp_mc_framer.sv
rtl/dmp_mc_link.sv
dv/formal/dmp_fv_mc_link_bind.sv
dv/unit/mc_link/tb_mc_link.sv
