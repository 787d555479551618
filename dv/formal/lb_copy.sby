# =============================================================================
# lb_copy.sby : free pointer against claims and pending copies
# =============================================================================

[tasks]
bmc
limit

[options]
bmc: mode bmc
bmc: depth 8
limit: mode prove
limit: depth 1
multiclock off
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang --top dmp_fv_lb_copy dmp_pkg.sv dmp_fifo.sv dmp_lb_copy.sv dmp_fv_lb_copy.sv
prep -top dmp_fv_lb_copy
limit: chformal -assert -remove dmp_fv_lb_copy/* dmp_fv_lb_copy/a_formal_free_limit %d
opt_clean

[files]
rtl/dmp_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_lb_copy.sv
dv/formal/dmp_fv_lb_copy.sv
