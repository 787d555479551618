# =============================================================================
# M69.ys : chip receiver mutant M69 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The mutant differs
# only when a buffer write would enter a full queue of three, which the word
# rate rules out. Words pass at most once in four cycles, so the induction
# needs a window of four cycles to bound the queue.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_mc_pkg.sv ../gold/rtl/dmp_mc_rx.sv --top dmp_mc_rx
hierarchy -top dmp_mc_rx; proc; flatten; opt_clean
rename dmp_mc_rx gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_mc_pkg.sv rtl/dmp_mc_rx.sv --top dmp_mc_rx
hierarchy -top dmp_mc_rx; proc; flatten; opt_clean
rename dmp_mc_rx gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 4
equiv_status -assert
