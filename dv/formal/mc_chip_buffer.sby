# =============================================================================
# mc_chip_buffer.sby : concentrator chip buffer overwrite and reads, 8 words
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

# The cover task runs the harness at 4 words.
[script]
prove: read_slang -D FORMAL --top dmp_fv_mc_chip_buffer dmp_mc_pkg.sv dmp_ram_sp.sv dmp_mc_chip_buffer.sv dmp_fv_mc_chip_buffer_checks.sv dmp_fv_mc_chip_buffer.sv
cover: read_slang -D FORMAL -G DEPTH=4 --top dmp_fv_mc_chip_buffer dmp_mc_pkg.sv dmp_ram_sp.sv dmp_mc_chip_buffer.sv dmp_fv_mc_chip_buffer_checks.sv dmp_fv_mc_chip_buffer.sv
prep -top dmp_fv_mc_chip_buffer
flatten
cover: chformal -assert -remove
opt_clean

[files]
rtl/dmp_mc_pkg.sv
rtl/dmp_ram_sp.sv
rtl/dmp_mc_chip_buffer.sv
dv/formal/dmp_fv_mc_chip_buffer_checks.sv
dv/formal/dmp_fv_mc_chip_buffer.sv
