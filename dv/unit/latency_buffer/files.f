// =============================================================================
// files.f : latency buffer unit testbench sources
// =============================================================================
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_ram_sp.sv
rtl/dmp_slot_store.sv
rtl/dmp_lb_copy.sv
rtl/dmp_lb_request.sv
rtl/dmp_latency_buffer.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram_512x8.sv
dv/formal/dmp_fv_lb_copy_checks.sv
dv/formal/dmp_fv_latency_buffer_checks.sv
dv/unit/latency_buffer/tb_latency_buffer.sv
