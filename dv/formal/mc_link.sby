# =============================================================================
# mc_link.sby : concentrator uplink window, slots and header wait, 4 slots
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
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top dmp_fv_mc_link dmp_mc_pkg.sv dmp_ram_sp.sv dmp_mc_framer.sv dmp_mc_link.sv dmp_fv_mc_link_checks.sv dmp_fv_mc_link.sv
prep -top dmp_fv_mc_link
flatten
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_mc_pkg.sv
rtl/dmp_ram_sp.sv
rtl/dmp_mc_framer.sv
rtl/dmp_mc_link.sv
dv/formal/dmp_fv_mc_link_checks.sv
dv/formal/dmp_fv_mc_link.sv
