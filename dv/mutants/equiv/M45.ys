# =============================================================================
# M45.ys : cluster finder table mutant M45 against the design
# =============================================================================
# Run in the mutant copy with the design copy as ../gold. The extra loop pass
# writes past the link registers, which elaboration drops.

# design
read_slang -D SYNTHESIS ../gold/rtl/dmp_cf_pkg.sv ../gold/rtl/dmp_cf_table.sv --top dmp_cf_table
hierarchy -top dmp_cf_table; proc; flatten; opt_clean
rename dmp_cf_table gold; hierarchy -top gold
design -stash gold

# mutant
read_slang -D SYNTHESIS rtl/dmp_cf_pkg.sv rtl/dmp_cf_table.sv --top dmp_cf_table
hierarchy -top dmp_cf_table; proc; flatten; opt_clean
rename dmp_cf_table gate; hierarchy -top gate
design -copy-from gold -as gold gold

# proof
# Most signals match by structure, and the rest are proved one by one.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple
equiv_status -assert
