// =============================================================================
// dmp_fv_mc_merge_bind.sv : proved trigger and merge checks bound for simulation
// =============================================================================

`include "dv/formal/dmp_fv_mc_trigger_checks.sv"
`include "dv/formal/dmp_fv_mc_merge_checks.sv"

bind dmp_mc_trigger dmp_fv_mc_trigger_checks #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_fv_checks (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_trig           (i_trig),
    .i_trig_id        (i_trig_id),
    .i_enable         (i_enable),
    .i_head_pop       (i_head_pop),
    .o_head_valid     (o_head_valid),
    .o_head_id        (o_head_id),
    .o_head_trig_lost (o_head_trig_lost),
    .o_id_map         (o_id_map),
    .o_level          (o_level),
    .o_trig_lost_event(o_trig_lost_event)
);

bind dmp_mc_merge dmp_fv_mc_merge_checks #(
    .NUM_CHIPS(NUM_CHIPS)
) u_fv_checks (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_head_valid (i_head_valid),
    .o_head_pop   (o_head_pop),
    .i_desc_valid (i_desc_valid),
    .i_desc       (i_desc),
    .o_desc_pop   (o_desc_pop),
    .o_read       (o_read),
    .i_read_ready (i_read_ready),
    .o_skip       (o_skip),
    .o_skip_length(o_skip_length),
    .start        (start),
    .deciding     (state_r == S_DECIDE),
    .header_push  (header_push),
    .enabled_r    (enabled_r),
    .decided_r    (decided_r),
    .pop_now      (pop_now)
);
