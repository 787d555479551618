// =============================================================================
// dmp_eoc.sv : Dampier-EOC readout periphery top level
// =============================================================================

module dmp_eoc
  import dmp_pkg::*;
#(
  parameter build_e BUILD = BUILD_LARGE,
  localparam int NUM_SECTORS = build_sectors(BUILD),
  localparam int OUT_W = build_out_width(BUILD)
) (
  input  logic                                             i_clk,
  input  logic                                             i_rst_n,

  // samplers
  input  logic [NUM_SECTORS-1:0][NUM_LINES-1:0][SAMP_W-1:0] i_samp_p,
  input  logic [NUM_SECTORS-1:0][NUM_LINES-1:0][SAMP_W-1:0] i_samp_n,

  // bunch-crossing reset and triggers
  input  logic                                             i_bc_rst,
  input  logic                                             i_trig,
  input  logic [TRIG_ID_W-1:0]                             i_trig_id,

  // serializer
  output logic [OUT_W-1:0]                                 o_data,
  output logic                                             o_ctrl,
  output logic                                             o_first,
  output logic                                             o_valid,
  input  logic                                             i_ready,

  // injection
  output logic                                             o_inj,

  // APB
  input  logic                                             i_psel,
  input  logic                                             i_penable,
  input  logic                                             i_pwrite,
  input  logic [APB_ADDR_W-1:0]                            i_paddr,
  input  logic [APB_DATA_W-1:0]                            i_pwdata,
  output logic [APB_DATA_W-1:0]                            o_prdata,
  output logic                                             o_pready,
  output logic                                             o_pslverr
);

  // ---------------------------------------------------------------------------
  // Shared nets
  // ---------------------------------------------------------------------------
  cfg_t                                  cfg;
  offsets_t [NUM_SECTORS-1:0]            offsets;
  logic                                  bc_rst_reg;
  logic                                  mode_wr_valid;
  mode_e                                 mode_wr;
  mode_bcast_t                           mode;
  now_t                                  now;
  logic                                  xing_first;
  logic                                  marker_valid;
  logic                                  offsets_take;
  logic                                  offsets_apply;
  offsets_t [NUM_SECTORS-1:0]            offsets_snap_r;
  seq_t                                  walk_seq;

  logic [NUM_SECTORS-1:0][NUM_LINES-1:0] stuck;
  err_inc_t [NUM_SECTORS-1:0]            err_inc;

  logic                                  xtab_rd_valid;
  slot_t                                 xtab_rd_slot;
  logic                                  xtab_rd_ready;
  logic                                  xtab_rd_data_valid;
  logic [BCID_W-1:0]                     xtab_rd_data;

  seq_t [NUM_SECTORS-1:0]                wm;
  seq_t [NUM_SECTORS-1:0]                live;
  logic [NUM_SECTORS-1:0]                rq_valid;
  read_req_t                             rq;
  logic [NUM_SECTORS-1:0]                rq_ready;
  logic [NUM_SECTORS-1:0]                desc_valid;
  read_desc_t [NUM_SECTORS-1:0]          desc;
  logic [NUM_SECTORS-1:0]                desc_pop;
  logic [NUM_SECTORS-1:0]                rd_valid;
  entry_t [NUM_SECTORS-1:0]              rd;
  logic [NUM_SECTORS-1:0]                rd_pop;
  logic [NUM_SECTORS-1:0]                evict_drop;

  logic                                  job_valid;
  trig_job_t                             job;
  logic                                  job_ready;
  logic                                  job_done;
  logic                                  hold_valid;
  seq_t                                  hold_seq;
  logic                                  trig_lost;
  logic [INC_W-1:0]                      matcher_late_inc;
  logic [INC_W-1:0]                      builder_late_inc;
  logic [INC_W-1:0]                      late_inc;

  // ---------------------------------------------------------------------------
  // Time base and mode sequencing
  // ---------------------------------------------------------------------------
  dmp_timebase #(
    .BUILD(BUILD)
  ) u_timebase (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_bc_rst       (i_bc_rst),
    .i_bc_rst_reg   (bc_rst_reg),
    .i_mode_wr_valid(mode_wr_valid),
    .i_mode_wr      (mode_wr),
    .i_walk_seq     (walk_seq),
    .o_now          (now),
    .o_xing_first   (xing_first),
    .o_marker_valid (marker_valid),
    .o_offsets_take (offsets_take),
    .o_apply        (offsets_apply),
    .o_mode         (mode)
  );

  // crossing table, BCID of every live crossing
  dmp_slot_store #(
    .BUILD (BUILD),
    .DATA_W(BCID_W)
  ) u_xing_table (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_wr_valid   (xing_first),
    .i_wr_slot    (now.xing.slot),
    .i_wr_data    (now.bcid),
    .i_rd_valid   (xtab_rd_valid),
    .i_rd_slot    (xtab_rd_slot),
    .o_rd_ready   (xtab_rd_ready),
    .o_rd_valid   (xtab_rd_data_valid),
    .o_rd_data    (xtab_rd_data)
  );

  // offsets as they stood at the crossing start
  always_ff @(posedge i_clk) begin
    if (offsets_take) offsets_snap_r <= offsets;
  end

  // ---------------------------------------------------------------------------
  // Capture chain, one per sector
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_sector
    edges_t    ext_edges;
    stamp_t    ext_stamp;
    marker_t   ext_marker;
    edges_t    dsk_edges;
    stamp_t    dsk_stamp;
    marker_t   dsk_marker;
    logic      dsk_guard;
    logic      rec_valid;
    entry_t    rec;
    logic      close_valid;
    logic      close_first;
    xing_t     close_xing;

    dmp_edge_extractor u_extractor (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_samp_p      (i_samp_p[s]),
      .i_samp_n      (i_samp_n[s]),
      .i_now         (now),
      .i_marker_valid(marker_valid),
      .i_cfg         (cfg),
      .o_edges       (ext_edges),
      .o_stamp       (ext_stamp),
      .o_marker      (ext_marker),
      .o_stuck       (stuck[s]),
      .o_stuck_inc   (err_inc[s].stuck)
    );

    dmp_deskew u_deskew (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_apply    (offsets_apply),
      .i_offsets  (offsets_snap_r[s]),
      .i_edges    (ext_edges),
      .i_stamp    (ext_stamp),
      .i_marker   (ext_marker),
      .o_edges    (dsk_edges),
      .o_stamp    (dsk_stamp),
      .o_marker   (dsk_marker),
      .o_guard    (dsk_guard)
    );

    dmp_word_assembler u_assembler (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_edges      (dsk_edges),
      .i_stamp      (dsk_stamp),
      .i_marker     (dsk_marker),
      .i_guard      (dsk_guard),
      .i_stuck_any  (|stuck[s]),
      .o_rec_valid  (rec_valid),
      .o_rec        (rec),
      .o_close_valid(close_valid),
      .o_close_first(close_first),
      .o_close_xing (close_xing),
      .o_parity_inc (err_inc[s].parity),
      .o_merged_inc (err_inc[s].merged),
      .o_lost_inc   (err_inc[s].lost)
    );

    dmp_latency_buffer #(
      .BUILD(BUILD)
    ) u_buffer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (mode),
      .i_cfg         (cfg),
      .i_rec_valid   (rec_valid),
      .i_rec         (rec),
      .i_close_valid (close_valid),
      .i_close_first (close_first),
      .i_close_xing  (close_xing),
      .i_hold_valid  (hold_valid),
      .i_hold_seq    (hold_seq),
      .o_wm          (wm[s]),
      .o_live        (live[s]),
      .i_rq_valid    (rq_valid[s]),
      .i_rq          (rq),
      .o_rq_ready    (rq_ready[s]),
      .o_desc_valid  (desc_valid[s]),
      .o_desc        (desc[s]),
      .i_desc_pop    (desc_pop[s]),
      .o_rd_valid    (rd_valid[s]),
      .o_rd          (rd[s]),
      .i_rd_pop      (rd_pop[s]),
      .o_overflow_inc(err_inc[s].overflow),
      .o_evict_drop  (evict_drop[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Trigger matcher
  // ---------------------------------------------------------------------------
  dmp_trigger_matcher #(
    .BUILD(BUILD)
  ) u_matcher (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_trig      (i_trig),
    .i_trig_id   (i_trig_id),
    .i_now       (now),
    .i_mode      (mode),
    .i_cfg       (cfg),
    .i_wm        (wm),
    .i_live      (live),
    .o_job_valid (job_valid),
    .o_job       (job),
    .i_job_ready (job_ready),
    .i_job_done  (job_done),
    .o_hold_valid(hold_valid),
    .o_hold_seq  (hold_seq),
    .o_trig_lost (trig_lost),
    .o_late_inc  (matcher_late_inc)
  );

  // ---------------------------------------------------------------------------
  // Event builder and output
  // ---------------------------------------------------------------------------
  dmp_event_builder #(
    .BUILD(BUILD)
  ) u_builder (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_mode         (mode),
    .i_wm           (wm),
    .i_live         (live),
    .i_job_valid    (job_valid),
    .i_job          (job),
    .o_job_ready    (job_ready),
    .o_job_done     (job_done),
    .i_trig_lost    (trig_lost),
    .o_late_inc     (builder_late_inc),
    .o_rq_valid     (rq_valid),
    .o_rq           (rq),
    .i_rq_ready     (rq_ready),
    .i_desc_valid   (desc_valid),
    .i_desc         (desc),
    .o_desc_pop     (desc_pop),
    .i_rd_valid     (rd_valid),
    .i_rd           (rd),
    .o_rd_pop       (rd_pop),
    .i_evict_drop   (evict_drop),
    .o_xtab_rd_valid(xtab_rd_valid),
    .o_xtab_rd_slot (xtab_rd_slot),
    .i_xtab_rd_ready(xtab_rd_ready),
    .i_xtab_valid   (xtab_rd_data_valid),
    .i_xtab_data    (xtab_rd_data),
    .o_walk_seq     (walk_seq),
    .o_data         (o_data),
    .o_ctrl         (o_ctrl),
    .o_first        (o_first),
    .o_valid        (o_valid),
    .i_ready        (i_ready)
  );

  // ---------------------------------------------------------------------------
  // Injection and calibration
  // ---------------------------------------------------------------------------
  edges_t [NUM_SECTORS-1:0]                     raw_edges;
  inj_cfg_t                                     inj_cfg;
  logic                                         inj_ctrl_valid;
  inj_ctrl_t                                    inj_ctrl;
  logic                                         cal_ctrl_valid;
  cal_ctrl_t                                    cal_ctrl;
  inj_stat_t                                    inj_stat;
  cal_stat_t                                    cal_stat;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]   cal_range;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]   cal_empty;
  logic                                         load_valid;
  logic [NUM_SECTORS-1:0][NUM_LINES-1:0]        load_mask;
  offsets_t [NUM_SECTORS-1:0]                   load_offsets;
  logic                                         hist_valid;
  hist_loc_t                                    hist_loc;
  logic                                         hist_ready;
  logic                                         hist_rd_valid;
  logic [HIST_COUNT_W-1:0]                      hist_rd_data;

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_raw_edges
    assign raw_edges[s] = g_sector[s].ext_edges;
  end

  dmp_inj_cal #(
    .BUILD(BUILD)
  ) u_inj_cal (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_edges         (raw_edges),
    .i_xing_first    (xing_first),
    .i_inj_cfg       (inj_cfg),
    .i_inj_ctrl_valid(inj_ctrl_valid),
    .i_inj_ctrl      (inj_ctrl),
    .i_cal_ctrl_valid(cal_ctrl_valid),
    .i_cal_ctrl      (cal_ctrl),
    .o_inj_stat      (inj_stat),
    .o_cal_stat      (cal_stat),
    .o_cal_range     (cal_range),
    .o_cal_empty     (cal_empty),
    .i_offsets       (offsets),
    .o_load_valid    (load_valid),
    .o_load_mask     (load_mask),
    .o_load_offsets  (load_offsets),
    .i_hist_valid    (hist_valid),
    .i_hist_loc      (hist_loc),
    .o_hist_ready    (hist_ready),
    .o_hist_rd_valid (hist_rd_valid),
    .o_hist_rd_data  (hist_rd_data),
    .o_inj           (o_inj)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dmp_regfile #(
    .BUILD(BUILD)
  ) u_regfile (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_psel         (i_psel),
    .i_penable      (i_penable),
    .i_pwrite       (i_pwrite),
    .i_paddr        (i_paddr),
    .i_pwdata       (i_pwdata),
    .o_prdata       (o_prdata),
    .o_pready       (o_pready),
    .o_pslverr      (o_pslverr),
    .o_cfg          (cfg),
    .o_offsets      (offsets),
    .o_bc_rst       (bc_rst_reg),
    .o_mode_wr_valid(mode_wr_valid),
    .o_mode_wr      (mode_wr),
    .i_mode         (mode),
    .i_err_inc      (err_inc),
    .i_late_inc     (late_inc),
    .i_stuck        (stuck),
    .o_inj_cfg       (inj_cfg),
    .o_inj_ctrl_valid(inj_ctrl_valid),
    .o_inj_ctrl      (inj_ctrl),
    .o_cal_ctrl_valid(cal_ctrl_valid),
    .o_cal_ctrl      (cal_ctrl),
    .i_inj_stat      (inj_stat),
    .i_cal_stat      (cal_stat),
    .i_cal_range     (cal_range),
    .i_cal_empty     (cal_empty),
    .i_load_valid    (load_valid),
    .i_load_mask     (load_mask),
    .i_load_offsets  (load_offsets),
    .o_hist_valid    (hist_valid),
    .o_hist_loc      (hist_loc),
    .i_hist_ready    (hist_ready),
    .i_hist_rd_valid (hist_rd_valid),
    .i_hist_rd_data  (hist_rd_data)
  );

  // late triggers of both units, at most 22 in one cycle
  assign late_inc = matcher_late_inc + builder_late_inc;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int APB_WAIT_STATES = 3;
  localparam int HIST_READ_CYCLES = 8;
  localparam int APB_COUNT_W = 4;
  localparam logic [APB_COUNT_W-1:0] APB_COUNT_MAX = '1;
  localparam logic [INJ_TIME_W-1:0] INJ_COUNT_MAX = '1;

  // serializer handshake
  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid);

  a_valid_after_reset :
  assert property (@(posedge i_clk) i_rst_n |-> (o_valid == $past(i_rst_n)));

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      {o_data, o_ctrl, o_first}
  )));

  a_first_beat_after_reset :
  assert property (@(posedge i_clk) (o_valid && !$past(o_valid)) |-> o_first);

  if (BUILD == BUILD_SMALL) begin : g_beat_checks
    a_second_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && i_ready && o_first) |=> (o_valid && !o_first && $stable(
        o_ctrl
    )));

    a_next_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && i_ready && !o_first) |=> o_first);
  end else begin : g_beat_checks
    a_one_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first);
  end

  // APB, cycles of the access phase counted out of reset
  logic                   apb_access;
  logic                   apb_hist_read;
  logic [APB_COUNT_W-1:0] apb_wait_r;
  logic [APB_COUNT_W-1:0] apb_free_r;

  assign apb_access    = i_psel && i_penable;
  assign apb_hist_read = !i_pwrite && (i_paddr[APB_ADDR_W-1:16] == 4'h1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !apb_access || o_pready) begin
      apb_wait_r <= '0;
      apb_free_r <= '0;
    end else begin
      if (apb_wait_r != APB_COUNT_MAX) apb_wait_r <= apb_wait_r + 1'b1;
      if (!cal_stat.busy && apb_free_r != APB_COUNT_MAX) apb_free_r <= apb_free_r + 1'b1;
    end
  end

  a_pready_in_access :
  assert property (@(posedge i_clk) o_pready |-> apb_access);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) o_pslverr |-> o_pready);

  a_apb_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_pready || o_pslverr));

  a_apb_min_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apb_access && apb_wait_r < APB_COUNT_W'(APB_WAIT_STATES)) |-> !o_pready);

  a_apb_wait_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apb_access && !apb_hist_read) |->
      (o_pready == (apb_wait_r == APB_COUNT_W'(APB_WAIT_STATES))));

  // by the eighth cycle of the access in which no calibration runs
  a_hist_read_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (apb_access && apb_hist_read && !cal_stat.busy &&
     apb_free_r >= APB_COUNT_W'(HIST_READ_CYCLES - 1)) |-> o_pready);

  // injection, INJ_CFG as taken by an accepted START
  logic                      inj_last_r;
  logic                      inj_rise;
  logic     [INJ_TIME_W-1:0] inj_high_r;
  logic     [INJ_TIME_W-1:0] inj_gap_r;
  inj_cfg_t                  inj_run_r;

  assign inj_rise = o_inj && !inj_last_r;

  always_ff @(posedge i_clk) begin
    if (((inj_ctrl_valid && inj_ctrl.start) || (cal_ctrl_valid && cal_ctrl.start)) &&
        !inj_stat.busy && !cal_stat.busy) begin
      inj_run_r <= inj_cfg;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_last_r <= 1'b0;
      inj_high_r <= '0;
      inj_gap_r  <= '0;
    end else begin
      inj_last_r <= o_inj;
      if (!o_inj) inj_high_r <= '0;
      else if (inj_high_r != INJ_COUNT_MAX) inj_high_r <= inj_high_r + 1'b1;
      if (inj_rise) inj_gap_r <= INJ_TIME_W'(1);
      else if (inj_gap_r != INJ_COUNT_MAX) inj_gap_r <= inj_gap_r + 1'b1;
    end
  end

  a_inj_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_inj);

  a_inj_in_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj |-> inj_stat.busy);

  a_inj_not_wider :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj |-> (inj_high_r < inj_run_r.width));

  a_inj_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!o_inj && inj_high_r != '0) |-> (inj_high_r == inj_run_r.width));

  a_inj_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inj_rise && $past(
      inj_stat.busy
  )) |-> (inj_gap_r == inj_run_r.period));
`endif

endmodule
