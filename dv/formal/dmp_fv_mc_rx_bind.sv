// =============================================================================
// dmp_fv_mc_rx_bind.sv : proved chip buffer checks bound for simulation
// =============================================================================

`include "dv/formal/dmp_fv_mc_chip_buffer_checks.sv"

bind dmp_mc_chip_buffer dmp_fv_mc_chip_buffer_checks #(
    .DEPTH(DEPTH)
) u_fv_checks (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_flush     (i_flush),
    .i_write     (i_write),
    .i_write_addr(i_write_addr),
    .i_limit     (i_limit),
    .o_read_ptr  (o_read_ptr),
    .read_take   (read_take),
    .skip_apply  (skip_apply),
    .skip_total  (skip_total)
);
