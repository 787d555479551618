// =============================================================================
// dmp_cluster_finder.f : RTL sources of the cluster finder
// =============================================================================
rtl/dmp_cf_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_cf_input.sv
rtl/dmp_cf_table.sv
rtl/dmp_cf_walk.sv
rtl/dmp_cf_encode.sv
rtl/dmp_cf_output.sv
rtl/dmp_apb_access.sv
rtl/dmp_cf_regfile.sv
rtl/dmp_cluster_finder.sv
