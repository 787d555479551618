// =============================================================================
// files.f : plane receiver and map ring unit testbench sources
// =============================================================================
rtl/dmp_tt_pkg.sv
rtl/dmp_ram_sp.sv
rtl/macros/fakeram7_256x256.sv
rtl/dmp_tt_rx.sv
rtl/dmp_tt_map.sv
dv/unit/tt_plane/dmp_tt_plane.sv
dv/unit/tt_plane/tb_tt_plane.sv
