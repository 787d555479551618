// =============================================================================
// files.f : cluster finder encoder unit testbench sources
// =============================================================================
rtl/dmp_cf_pkg.sv
rtl/dmp_cf_encode.sv
dv/formal/dmp_fv_cf_encode_checks.sv
dv/unit/cf_encode/tb_cf_encode.sv
