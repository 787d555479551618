# =============================================================================
# M109.ys : plane receiver mutant M109 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The mutant changes
# the reset value of a lock flag in the action pipeline. A low lock only moves
# the mode to RESYNC, which is the mode after reset, and no word reaches the
# action cycle before the flag has taken the port's lock, so the reset value
# is never seen.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_tt_pkg.sv ../gold/rtl/dmp_tt_rx.sv --top dmp_tt_rx
hierarchy -top dmp_tt_rx; proc; flatten; opt_clean
rename dmp_tt_rx gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_tt_pkg.sv rtl/dmp_tt_rx.sv --top dmp_tt_rx
hierarchy -top dmp_tt_rx; proc; flatten; opt_clean
rename dmp_tt_rx gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make -blacklist ../M109.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 4
equiv_induct -seq 4
equiv_status -assert
