# =============================================================================
# trigger_matcher.sby : trigger queue order, timeouts, progress and hold
# =============================================================================

[tasks]
queue
order
timeout
progress
tree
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
tree: mode prove
tree: depth 1
hold: mode prove
hold: depth 1
cover: mode cover
cover: depth 16
multiclock off
timeout 240

[engines]
queue: smtbmc yices
order: smtbmc yices
timeout: smtbmc bitwuzla
progress: smtbmc bitwuzla
tree: smtbmc bitwuzla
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
tree: chformal -assert -remove dmp_fv_trigger_matcher/* dmp_fv_trigger_matcher/*hold_node* dmp_fv_trigger_matcher/*span* %u dmp_fv_trigger_matcher/*hist* %u dmp_fv_trigger_matcher/*live_* %u dmp_fv_trigger_matcher/*queue_range* %u dmp_fv_trigger_matcher/*queue_tail* %u dmp_fv_trigger_matcher/*queue_count* %u dmp_fv_trigger_matcher/*queue_bound* %u dmp_fv_trigger_matcher/*active_range* %u dmp_fv_trigger_matcher/*active_tail* %u dmp_fv_trigger_matcher/*active_bound* %u dmp_fv_trigger_matcher/*hold_active_moved* %u dmp_fv_trigger_matcher/*hold_queue_age* %u dmp_fv_trigger_matcher/*_ghost* %u %d
hold: chformal -assert -remove dmp_fv_trigger_matcher/* dmp_fv_trigger_matcher/*hold_node* dmp_fv_trigger_matcher/*span* %u dmp_fv_trigger_matcher/*hist* %u dmp_fv_trigger_matcher/*live_* %u dmp_fv_trigger_matcher/*queue_range* %u dmp_fv_trigger_matcher/*queue_tail* %u dmp_fv_trigger_matcher/*queue_count* %u dmp_fv_trigger_matcher/*queue_bound* %u dmp_fv_trigger_matcher/*active_range* %u dmp_fv_trigger_matcher/*active_tail* %u dmp_fv_trigger_matcher/*active_bound* %u dmp_fv_trigger_matcher/*hold_active_moved* %u dmp_fv_trigger_matcher/*hold_queue_age* %u dmp_fv_trigger_matcher/*_ghost* %u dmp_fv_trigger_matcher/*hold_split* dmp_fv_trigger_matcher/*hold_sub* %u dmp_fv_trigger_matcher/*hold_entry* %u dmp_fv_trigger_matcher/*g_queue_hold* %u dmp_fv_trigger_matcher/*g_active_hold* %u %u %d
hold: chformal -assert2assume dmp_fv_trigger_matcher/*hold_node* dmp_fv_trigger_matcher/*span* %u dmp_fv_trigger_matcher/*hist* %u dmp_fv_trigger_matcher/*live_* %u dmp_fv_trigger_matcher/*queue_range* %u dmp_fv_trigger_matcher/*queue_tail* %u dmp_fv_trigger_matcher/*queue_count* %u dmp_fv_trigger_matcher/*queue_bound* %u dmp_fv_trigger_matcher/*active_range* %u dmp_fv_trigger_matcher/*active_tail* %u dmp_fv_trigger_matcher/*active_bound* %u dmp_fv_trigger_matcher/*hold_active_moved* %u dmp_fv_trigger_matcher/*hold_queue_age* %u dmp_fv_trigger_matcher/*_ghost* %u
cover: chformal -assert -remove dmp_fv_trigger_matcher/*
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_trigger_matcher.sv
dv/formal/dmp_fv_trigger_matcher.sv
