// =============================================================================
// files.f : trigger queue and event merge unit testbench sources
// =============================================================================
rtl/dmp_mc_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_mc_trigger.sv
rtl/dmp_mc_merge.sv
dv/formal/dmp_fv_mc_merge_bind.sv
dv/unit/mc_merge/tb_mc_merge.sv
