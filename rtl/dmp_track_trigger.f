// =============================================================================
// dmp_track_trigger.f : RTL sources of the telescope track trigger
// =============================================================================
rtl/dmp_tt_pkg.sv
rtl/dmp_ram_sp.sv
rtl/dmp_fifo.sv
rtl/dmp_tt_rx.sv
rtl/dmp_tt_map.sv
rtl/dmp_tt_coinc.sv
rtl/dmp_tt_issue.sv
rtl/dmp_apb_access.sv
rtl/dmp_tt_regfile.sv
rtl/dmp_track_trigger.sv
