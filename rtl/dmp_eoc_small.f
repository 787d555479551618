// =============================================================================
// dmp_eoc_small.f : RTL sources of the small build
// =============================================================================
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_ram_sp.sv
rtl/dmp_slot_store.sv
rtl/dmp_timebase.sv
rtl/dmp_edge_extractor.sv
rtl/dmp_deskew.sv
rtl/dmp_asm_lost.sv
rtl/dmp_word_assembler.sv
rtl/dmp_lb_copy.sv
rtl/dmp_lb_request.sv
rtl/dmp_latency_buffer.sv
rtl/dmp_trigger_matcher.sv
rtl/dmp_event_builder.sv
rtl/dmp_ic_book.sv
rtl/dmp_ic_hist.sv
rtl/dmp_ic_offset.sv
rtl/dmp_inj_cal.sv
rtl/dmp_apb_access.sv
rtl/dmp_regfile.sv
rtl/dmp_eoc.sv
