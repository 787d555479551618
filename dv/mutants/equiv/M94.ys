# =============================================================================
# M94.ys : concentrator register file mutant M94 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The reset value of
# resp_write_r differs, and it reaches only the write strobe, in the first
# cycle after reset, while ready_r is low. It is left unmatched, so the proof
# is on the strobe and everything past it.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_mc_pkg.sv ../gold/rtl/dmp_mc_regfile.sv --top dmp_mc_regfile
hierarchy -top dmp_mc_regfile; proc; flatten; opt_clean
rename dmp_mc_regfile gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_mc_pkg.sv rtl/dmp_mc_regfile.sv --top dmp_mc_regfile
hierarchy -top dmp_mc_regfile; proc; flatten; opt_clean
rename dmp_mc_regfile gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make -blacklist ../M94.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
