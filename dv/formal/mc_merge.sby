# =============================================================================
# mc_merge.sby : concentrator descriptor use, block words and decision wait
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
multiclock off
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top dmp_fv_mc_merge dmp_mc_pkg.sv dmp_fifo.sv dmp_mc_merge.sv dmp_fv_mc_merge_checks.sv dmp_fv_mc_merge.sv
prep -top dmp_fv_mc_merge
flatten
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_mc_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_mc_merge.sv
dv/formal/dmp_fv_mc_merge_checks.sv
dv/formal/dmp_fv_mc_merge.sv
