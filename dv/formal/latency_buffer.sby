# =============================================================================
# latency_buffer.sby : ring, index and free rule on a 4-entry ring
# =============================================================================

[tasks]
prove
bmc
cover
deep
deep_cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14
deep: mode bmc
deep: depth 19
deep_cover: mode cover
deep_cover: depth 19
multiclock off
timeout 240

[engines]
prove: smtbmc yices
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices
deep_cover: smtbmc yices

[script]
prove: read_slang --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_lb_request.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
bmc: read_slang --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_lb_request.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
cover: read_slang --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_lb_request.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
deep: read_slang -G NO_REQUESTS=1 --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_lb_request.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
deep_cover: read_slang -G NO_REQUESTS=1 --top dmp_fv_latency_buffer dmp_pkg.sv dmp_fifo.sv dmp_fv_ram_sp.sv dmp_slot_store.sv dmp_lb_copy.sv dmp_lb_request.sv dmp_latency_buffer.sv dmp_fv_latency_buffer.sv
prep -top dmp_fv_latency_buffer
cover: chformal -assert -remove
deep_cover: chformal -assert -remove
prove: chformal -assert -remove c:a_formal_occupancy c:a_formal_free_closed c:a_formal_free_claim c:a_formal_free_forward c:a_formal_copy_closed c:a_formal_evict_closed c:a_formal_live_closed c:a_formal_index_not_reused c:a_formal_copy_data c:a_formal_read_once c:a_formal_crossing_order c:a_formal_counted_once c:a_formal_free_accounted c:a_formal_free_lag
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
dv/formal/dmp_fv_ram_sp.sv
rtl/dmp_slot_store.sv
rtl/dmp_lb_copy.sv
rtl/dmp_lb_request.sv
rtl/dmp_latency_buffer.sv
dv/formal/dmp_fv_latency_buffer.sv
