# =============================================================================
# lb_copy.sby : copy order and free pointer on an 8-entry ring
# =============================================================================

[tasks]
limit
prove
cover

[options]
limit: mode prove
limit: depth 1
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
multiclock off
timeout 240

[engines]
smtbmc bitwuzla

# The limit task proves the free limit equal to its reference alone. The
# prove task then cuts the comparator out and assumes that equality.
[script]
read_slang --top dmp_fv_lb_copy dmp_pkg.sv dmp_fifo.sv dmp_lb_copy.sv dmp_fv_lb_copy_checks.sv dmp_fv_lb_copy.sv
prep -top dmp_fv_lb_copy
flatten
limit: chformal -assert -remove dmp_fv_lb_copy/* dmp_fv_lb_copy/a_formal_free_limit %d
prove: cutpoint dmp_fv_lb_copy/u_dut.free_limit
prove: chformal -assert2assume dmp_fv_lb_copy/a_formal_free_limit
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_lb_copy.sv
dv/formal/dmp_fv_lb_copy_checks.sv
dv/formal/dmp_fv_lb_copy.sv
