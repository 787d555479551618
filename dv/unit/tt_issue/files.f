// =============================================================================
// files.f : track trigger issue unit testbench sources
// =============================================================================
rtl/dmp_tt_pkg.sv
rtl/dmp_fifo.sv
rtl/dmp_tt_issue.sv
dv/unit/tt_issue/tb_tt_issue.sv
