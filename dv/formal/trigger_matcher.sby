# =============================================================================
# trigger_matcher.sby : trigger queue order, bounds and hold
# =============================================================================

[tasks]
queue
order
hold
cover

[options]
queue: mode prove
queue: depth 4
order: mode prove
order: depth 2
hold: mode bmc
hold: depth 16
cover: mode cover
cover: depth 16
multiclock off
timeout 240

[engines]
queue: smtbmc yices
order: smtbmc bitwuzla
hold: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top dmp_fv_trigger_matcher dmp_pkg.sv dmp_trigger_matcher.sv dmp_fv_trigger_matcher.sv
prep -top dmp_fv_trigger_matcher
queue: chformal -assert -remove dmp_fv_trigger_matcher/*hold* dmp_fv_trigger_matcher/*order* dmp_fv_trigger_matcher/*arriv* dmp_fv_trigger_matcher/*released* dmp_fv_trigger_matcher/*span*
order: chformal -assert -remove dmp_fv_trigger_matcher/*hold*
hold: chformal -assert -remove dmp_fv_trigger_matcher/* dmp_fv_trigger_matcher/*hold* %d
cover: chformal -assert -remove dmp_fv_trigger_matcher/*
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_trigger_matcher.sv
dv/formal/dmp_fv_trigger_matcher.sv
