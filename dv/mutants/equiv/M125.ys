# =============================================================================
# M125.ys : issue unit mutant M125 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. A record has two
# words, so the word index is one bit wide, and stepping it down is the same
# as stepping it up.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_tt_pkg.sv ../gold/rtl/dmp_fifo.sv ../gold/rtl/dmp_tt_issue.sv --top dmp_tt_issue
hierarchy -top dmp_tt_issue; proc; flatten; opt_clean
rename dmp_tt_issue gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_tt_pkg.sv rtl/dmp_fifo.sv rtl/dmp_tt_issue.sv --top dmp_tt_issue
hierarchy -top dmp_tt_issue; proc; flatten; opt_clean
rename dmp_tt_issue gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple
equiv_status -assert
