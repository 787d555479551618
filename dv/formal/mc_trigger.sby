# =============================================================================
# mc_trigger.sby : concentrator trigger queue order and map, queue of 4
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
multiclock off
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top dmp_fv_mc_trigger dmp_mc_pkg.sv dmp_mc_trigger.sv dmp_fv_mc_trigger_checks.sv dmp_fv_mc_trigger.sv
prep -top dmp_fv_mc_trigger
flatten
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_mc_pkg.sv
rtl/dmp_mc_trigger.sv
dv/formal/dmp_fv_mc_trigger_checks.sv
dv/formal/dmp_fv_mc_trigger.sv
