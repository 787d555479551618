# =============================================================================
# cf_encode.sby : cluster finder encoder items on a 4-entry record queue
# =============================================================================

[tasks]
checks
control
words
records
cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 14
multiclock off
assume_early off
timeout 240

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

# The proof tasks leave the pixel maps free, because no property depends on
# the words' contents. Each proves one group of the invariants and assumes
# the others one cycle late, so the tasks together close one induction.
[script]
read_slang -D FORMAL --top dmp_fv_cf_encode dmp_cf_pkg.sv dmp_cf_encode.sv dmp_fv_cf_encode_checks.sv dmp_fv_cf_encode.sv
prep -top dmp_fv_cf_encode
flatten
~cover: cutpoint dmp_fv_cf_encode/u_dut.map_r dmp_fv_cf_encode/u_dut.gen_left dmp_fv_cf_encode/u_dut.gen_anchor_map dmp_fv_cf_encode/u_dut.gen_column dmp_fv_cf_encode/u_dut.gen_row
select -set checks dmp_fv_cf_encode/u_dut.u_fv_checks.*
select -set words dmp_fv_cf_encode/a_formal_words dmp_fv_cf_encode/a_formal_word_pointers dmp_fv_cf_encode/a_formal_uncommitted %u %u
select -set records dmp_fv_cf_encode/a_formal_records dmp_fv_cf_encode/a_formal_out_record %u
select -set control dmp_fv_cf_encode/a_formal_* @words @records %u %d
checks: select -set others @control @words @records %u %u
control: select -set others @checks @words @records %u %u
words: select -set others @checks @control @records %u %u
records: select -set others @checks @control @words %u %u
~cover: chformal -assert2assume @others
~cover: chformal -assume -delay 1 @others
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_encode.sv
dv/formal/dmp_fv_cf_encode_checks.sv
dv/formal/dmp_fv_cf_encode.sv
