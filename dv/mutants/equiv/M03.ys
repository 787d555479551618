# =============================================================================
# M03.ys : edge extractor mutant M03 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The reset value of
# need_r differs, and it reaches qualified and qualified3_r only in the first
# cycles after reset, while valid2_r and valid3_r are low. Those three are
# left unmatched, so the proof is on everything they feed past the valid gates.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_pkg.sv ../gold/rtl/dmp_edge_extractor.sv --top dmp_edge_extractor --unroll-limit=100000
hierarchy -top dmp_edge_extractor; proc; flatten; opt_clean
rename dmp_edge_extractor gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_pkg.sv rtl/dmp_edge_extractor.sv --top dmp_edge_extractor --unroll-limit=100000
hierarchy -top dmp_edge_extractor; proc; flatten; opt_clean
rename dmp_edge_extractor gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make -blacklist ../M03.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
