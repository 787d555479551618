# =============================================================================
# M08.ys : word assembler mutant M08 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The loop temporary
# distance is left unmatched, because its last value is never read.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_pkg.sv ../gold/rtl/dmp_asm_lost.sv ../gold/rtl/dmp_word_assembler.sv --top dmp_word_assembler
hierarchy -top dmp_word_assembler; proc; flatten; opt_clean
rename dmp_word_assembler gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_pkg.sv rtl/dmp_asm_lost.sv rtl/dmp_word_assembler.sv --top dmp_word_assembler
hierarchy -top dmp_word_assembler; proc; flatten; opt_clean
rename dmp_word_assembler gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
equiv_make -blacklist ../M08.blacklist gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
