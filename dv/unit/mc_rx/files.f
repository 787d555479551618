// =============================================================================
// files.f : chip receiver and chip buffer unit testbench sources
// =============================================================================
rtl/dmp_mc_pkg.sv
rtl/dmp_ram_sp.sv
rtl/macros/fakeram7_256x32.sv
rtl/dmp_mc_rx.sv
rtl/dmp_mc_chip_buffer.sv
dv/formal/dmp_fv_mc_rx_bind.sv
dv/unit/mc_rx/tb_mc_rx.sv
