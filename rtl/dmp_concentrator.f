// =============================================================================
// dmp_concentrator.f : RTL sources of the module data concentrator
// =============================================================================
rtl/dmp_mc_pkg.sv
rtl/dmp_ram_sp.sv
rtl/dmp_fifo.sv
rtl/dmp_mc_rx.sv
rtl/dmp_mc_chip_buffer.sv
rtl/dmp_mc_trigger.sv
rtl/dmp_mc_merge.sv
rtl/dmp_mc_framer.sv
rtl/dmp_mc_link.sv
rtl/dmp_concentrator.sv
rtl/dmp_apb_access.sv
rtl/dmp_mc_regfile.sv
