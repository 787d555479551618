# =============================================================================
# M04.ys : deskew mutant M04 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The guard counter
# counts down from 8 in the design and up from 8 in the mutant, so the two
# counts are negatives of each other modulo 16 and are left unmatched. Both
# reach zero after the same 8 cycles, and a reload sets both to 8, so the
# induction needs a window longer than one pass through the 4-bit counter.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_pkg.sv ../gold/rtl/dmp_deskew.sv --top dmp_deskew
hierarchy -top dmp_deskew; proc; flatten; opt_clean
rename dmp_deskew gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_pkg.sv rtl/dmp_deskew.sv --top dmp_deskew
hierarchy -top dmp_deskew; proc; flatten; opt_clean
rename dmp_deskew gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make -blacklist ../M04.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 18
equiv_status -assert
