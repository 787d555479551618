# =============================================================================
# cf_table.sby : cluster finder membership, banks and walk on 4-entry loads
# =============================================================================

[tasks]
table_checks: harness
table_control: harness
table_member: harness
walk_checks: harness
walk_state: harness
input: front
latency: front
cover: harness

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 12
multiclock off
assume_early off
timeout 240

[engines]
smtbmc yices

# Each proof task proves one group of the invariants and assumes the others
# one cycle late, that is in the state before, so the tasks together close
# one induction over all of them.
[script]
harness: read_slang -D FORMAL --top dmp_fv_cf_table dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_table.sv dmp_cf_walk.sv dmp_fv_cf_table_checks.sv dmp_fv_cf_walk_checks.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_table.sv
input: read_slang -D FORMAL -G WITH_INPUT=1 --top dmp_fv_cf_table dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_table.sv dmp_cf_walk.sv dmp_fv_cf_table_checks.sv dmp_fv_cf_walk_checks.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_table.sv
latency: read_slang -D FORMAL -G WITH_INPUT=1 -G WALK_READY=1 --top dmp_fv_cf_table dmp_cf_pkg.sv dmp_cf_input.sv dmp_cf_table.sv dmp_cf_walk.sv dmp_fv_cf_table_checks.sv dmp_fv_cf_walk_checks.sv dmp_fv_cf_top_checks.sv dmp_fv_cf_table.sv
prep -top dmp_fv_cf_table
flatten
select -set table_checks dmp_fv_cf_table/u_table.u_fv_checks.*
select -set walk_checks dmp_fv_cf_table/u_walk.u_fv_checks.*
select -set table_member dmp_fv_cf_table/*a_formal_member_* dmp_fv_cf_table/*a_formal_closing_member* dmp_fv_cf_table/*a_formal_flags* dmp_fv_cf_table/*a_formal_frame* dmp_fv_cf_table/*a_formal_merge_links* %u %u %u %u
select -set table_control dmp_fv_cf_table/*a_formal_* @table_member %d
select -set walk_state dmp_fv_cf_table/*a_walk_*
table_checks: select -set others @walk_checks @table_control @table_member @walk_state %u %u %u
table_control: select -set others @table_checks @walk_checks @table_member @walk_state %u %u %u
table_member: select -set others @table_checks @walk_checks @table_control @walk_state %u %u %u
walk_checks: select -set others @table_checks @table_control @table_member @walk_state %u %u %u
walk_state: select -set others @table_checks @walk_checks @table_control @table_member %u %u %u
front: chformal -assert -remove dmp_fv_cf_table/g_input.u_latency.* dmp_fv_cf_table/g_input.u_latency.a_handover* %d
front: select -set input dmp_fv_cf_table/g_input.a_input_*
front: select -set latency dmp_fv_cf_table/g_input.a_latency_* dmp_fv_cf_table/g_input.u_latency.a_handover* %u
input: select -set others @table_checks @walk_checks @table_control @table_member @walk_state @latency %u %u %u %u %u
latency: select -set others @table_checks @walk_checks @table_control @table_member @walk_state @input %u %u %u %u %u
~cover: chformal -assert2assume @others
~cover: chformal -assume -delay 1 @others
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_input.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
dv/formal/dmp_fv_cf_reference.svh
dv/formal/dmp_fv_cf_table_checks.sv
dv/formal/dmp_fv_cf_walk_checks.sv
dv/formal/dmp_fv_cf_top_checks.sv
dv/formal/dmp_fv_cf_table.sv
