# =============================================================================
# cf_top.sby : cluster finder handover latency and cover on 4-entry loads
# =============================================================================

[tasks]
latency
cover

[options]
latency: mode bmc
latency: depth 20
cover: mode cover
cover: depth 12
multiclock off
assume_early off
timeout 240

[engines]
latency: abc bmc3
cover: smtbmc yices

# The latency task makes the encoder take every entry and leaves the header
# queue's room free, and checks the handover bound alone.
[script]
latency: read_slang -D FORMAL -G ENCODE_READY=1 --top dmp_fv_cf_top dmp_fifo.sv dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_table.sv dmp_cf_walk.sv dmp_cf_encode.sv dmp_cf_output.sv dmp_apb_access.sv dmp_cf_regfile.sv dmp_cluster_finder.sv dmp_fv_cf_table_checks.sv dmp_fv_cf_walk_checks.sv dmp_fv_cf_encode_checks.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_top_bind.sv dmp_fv_cf_top.sv
cover: read_slang -D FORMAL --top dmp_fv_cf_top dmp_fifo.sv dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_table.sv dmp_cf_walk.sv dmp_cf_encode.sv dmp_cf_output.sv dmp_apb_access.sv dmp_cf_regfile.sv dmp_cluster_finder.sv dmp_fv_cf_table_checks.sv dmp_fv_cf_walk_checks.sv dmp_fv_cf_encode_checks.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_top_bind.sv dmp_fv_cf_top.sv
prep -top dmp_fv_cf_top
flatten
latency: cutpoint dmp_fv_cf_top/u_dut.walk_ready dmp_fv_cf_top/u_dut.hdr_ready
latency: chformal -assert -remove dmp_fv_cf_top/* dmp_fv_cf_top/*a_handover* %d
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_fifo.sv
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_input.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
rtl/dmp_cf_encode.sv
rtl/dmp_cf_output.sv
rtl/dmp_apb_access.sv
rtl/dmp_cf_regfile.sv
rtl/dmp_cluster_finder.sv
dv/formal/dmp_fv_cf_reference.svh
dv/formal/dmp_fv_cf_table_checks.sv
dv/formal/dmp_fv_cf_walk_checks.sv
dv/formal/dmp_fv_cf_encode_checks.sv
dv/formal/dmp_fv_cf_top_checks.sv
dv/formal/dmp_fv_cf_top_bind.sv
dv/formal/dmp_fv_cf_top.sv
