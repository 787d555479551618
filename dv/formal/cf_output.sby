# =============================================================================
# cf_output.sby : cluster finder header order and tags, header queue of 2
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
multiclock off
assume_early off
timeout 240

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top dmp_fv_cf_output dmp_fifo.sv dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_output.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_output.sv
prep -top dmp_fv_cf_output
flatten
chformal -assert -remove dmp_fv_cf_output/*a_handover*
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_fifo.sv
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_input.sv
rtl/dmp_cf_output.sv
dv/formal/dmp_fv_cf_top_checks.sv
dv/formal/dmp_fv_cf_output.sv
