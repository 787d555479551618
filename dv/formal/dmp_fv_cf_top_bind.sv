// =============================================================================
// dmp_fv_cf_top_bind.sv : top-level checks bound into the cluster finder
// =============================================================================

bind dmp_cluster_finder dmp_fv_cf_top_checks #(
    .LOAD_ENTRIES      (LOAD_ENTRIES),
    .ENCODE_QUEUE_DEPTH(ENCODE_QUEUE_DEPTH),
    .HDR_QUEUE_DEPTH   (HDR_QUEUE_DEPTH)
) u_fv_checks (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (i_valid),
    .o_ready     (o_ready),
    .i_data      (i_data),
    .i_ctrl      (i_ctrl),
    .o_valid     (o_valid),
    .i_ready     (i_ready),
    .o_data      (o_data),
    .o_kind      (kind_e'(o_kind)),
    .walk_valid  (walk_valid),
    .walk_ready  (walk_ready),
    .walk_first  (walk_first),
    .walk_end    (walk_end),
    .hdr_queued  (!u_output.hdr_empty),
    .hdr_head_tag(u_output.hdr_tag),
    .loads_done  (u_output.loads_done_r)
);
