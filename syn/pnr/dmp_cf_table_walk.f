// =============================================================================
// dmp_cf_table_walk.f : sources of the table and walk layout unit
// =============================================================================
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
syn/pnr/dmp_cf_table_walk.sv
