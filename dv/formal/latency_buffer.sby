# =============================================================================
# latency_buffer.sby : ring pointers of the small build
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 14
multiclock off
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
prep -top dmp_fv_latency_buffer

[files]
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
dv/formal/dmp_fv_ram_sp.sv
rtl/dmp_slot_store.sv
rtl/dmp_lb_copy.sv
rtl/dmp_latency_buffer.sv
dv/formal/dmp_fv_latency_buffer.sv
