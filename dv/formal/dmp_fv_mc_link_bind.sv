// =============================================================================
// dmp_fv_mc_link_bind.sv : proved link checks bound for simulation
// =============================================================================

`include "dv/formal/dmp_fv_mc_link_checks.sv"

bind dmp_mc_link dmp_fv_mc_link_checks #(
    .REPLAY_ROWS(REPLAY_ROWS)
) u_fv_checks (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_cfg      (i_cfg),
    .i_row_write(i_row_write),
    .i_row_addr (i_row_addr),
    .i_commit   (i_commit),
    .o_valid    (o_valid),
    .i_ready    (i_ready),
    .o_first    (o_first),
    .commit     (commit),
    .base_r     (base_r),
    .hi_r       (hi_r),
    .send_r     (send_r),
    .top_r      (top_r),
    .rd_active_r(rd_active_r),
    .rd_seq_r   (rd_seq_r)
);
