# =============================================================================
# trigger_matcher.sby : trigger queue order, timeouts, progress and hold
# =============================================================================

[tasks]
queue
order
timeout
progress
hold
cover

[options]
queue: mode prove
queue: depth 2
order: mode prove
order: depth 2
timeout: mode prove
timeout: depth 2
progress: mode prove
progress: depth 2
hold: mode bmc
hold: depth 14
cover: mode cover
cover: depth 16
multiclock off
timeout 240

[engines]
queue: smtbmc yices
order: smtbmc yices
timeout: smtbmc bitwuzla
progress: smtbmc bitwuzla
hold: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top dmp_fv_trigger_matcher dmp_pkg.sv dmp_trigger_matcher.sv dmp_fv_trigger_matcher.sv
prep -top dmp_fv_trigger_matcher
~progress: chformal -assume -remove dmp_fv_trigger_matcher/a_env_progress*
queue: chformal -assert -remove dmp_fv_trigger_matcher/*release* dmp_fv_trigger_matcher/*arrival* dmp_fv_trigger_matcher/*hold* dmp_fv_trigger_matcher/*wait* dmp_fv_trigger_matcher/*freed* dmp_fv_trigger_matcher/*seen* dmp_fv_trigger_matcher/*live* dmp_fv_trigger_matcher/*blocked* dmp_fv_trigger_matcher/*a_formal_close_* dmp_fv_trigger_matcher/*span*
order: chformal -assert -remove dmp_fv_trigger_matcher/*hold* dmp_fv_trigger_matcher/*wait* dmp_fv_trigger_matcher/*freed* dmp_fv_trigger_matcher/*seen* dmp_fv_trigger_matcher/*live* dmp_fv_trigger_matcher/*kept* dmp_fv_trigger_matcher/*closed* dmp_fv_trigger_matcher/*blocked* dmp_fv_trigger_matcher/*a_formal_close_* dmp_fv_trigger_matcher/*span*
timeout: chformal -assert -remove dmp_fv_trigger_matcher/*hold* dmp_fv_trigger_matcher/*wait* dmp_fv_trigger_matcher/*release_order* dmp_fv_trigger_matcher/*arrival* dmp_fv_trigger_matcher/*a_formal_close_*
progress: chformal -assert -remove dmp_fv_trigger_matcher/*hold*
hold: chformal -assert -remove dmp_fv_trigger_matcher/* dmp_fv_trigger_matcher/*hold* %d
cover: chformal -assert -remove dmp_fv_trigger_matcher/*
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_trigger_matcher.sv
dv/formal/dmp_fv_trigger_matcher.sv
