// =============================================================================
// dmp_fv_trigger_matcher.sv : proof harness of the trigger matcher
// =============================================================================

module dmp_fv_trigger_matcher
  import dmp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // time base and sector state
    input logic  i_step,
    input bcid_t i_bcid,
    input seq_t  i_wm,
    input seq_t  i_live,

    // triggers, mode and configuration
    input logic                        i_trig,
    input logic        [TRIG_ID_W-1:0] i_trig_id,
    input mode_bcast_t                 i_mode,
    input cfg_t                        i_cfg,

    // event builder
    input logic i_job_ready,
    input logic i_job_done
);

  localparam build_e BUILD = BUILD_SMALL;
  localparam int INDEX_DEPTH = build_index_depth(BUILD);
  localparam int LIVE_SPAN = 256;
  localparam int QUEUE_DEPTH = TRIG_QUEUE_DEPTH;
  localparam int QUEUE_PTR_W = $clog2(TRIG_QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(TRIG_QUEUE_DEPTH + 1);
  localparam int ACTIVE_DEPTH = 8;
  localparam int ACTIVE_COUNT_W = $clog2(ACTIVE_DEPTH + 1);
  localparam int HOLD_LAG = 6;
  localparam int AGE_W = 3;
  localparam int PIPE_STAGES = 4;
  localparam int SEQ_SPAN = 2 ** (SEQ_W - 2);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  a_env_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ===========================================================================
  // Time base, watermark and live crossing
  // ===========================================================================
  // The crossing may advance in any cycle, which covers BC_RST. The watermark
  // and the live crossing only move forward, stay behind the time base and
  // keep within LIVE_SPAN of it, as the eviction of the buffer keeps them.
  xing_t now_r;
  seq_t  wm_r;
  seq_t  live_r;
  now_t  now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r  <= '0;
      wm_r   <= '1;
      live_r <= '0;
    end else begin
      if (i_step) now_r <= xing_next(BUILD, INDEX_DEPTH, now_r);
      wm_r   <= i_wm;
      live_r <= i_live;
    end
  end

  assign now.xing  = now_r;
  assign now.bcid  = i_bcid;
  assign now.cycle = '0;

  a_env_wm_forward :
  assume property (@(posedge i_clk) !i_rst_n || (seq_ge(i_wm, wm_r) && seq_ge(now_r.seq, i_wm)));

  a_env_live_forward :
  assume property (@(posedge i_clk) !i_rst_n || (seq_ge(
      i_live, live_r
  ) && seq_ge(
      i_wm + seq_t'(1), i_live
  )));

  a_env_live_span :
  assume property (@(posedge i_clk) (now_r.seq - live_r) < seq_t'(LIVE_SPAN));

  a_env_slot_range :
  assume property (@(posedge i_clk) now_r.slot < slot_t'(INDEX_DEPTH));

  a_env_latency :
  assume property (@(posedge i_clk) i_cfg.latency <= LATENCY_W'(build_max_latency(BUILD)));

  a_env_window :
  assume property (@(posedge i_clk) (i_cfg.window >= WINDOW_W'(1)) && (i_cfg.window <= WINDOW_W'(4)));

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                  job_valid;
  trig_job_t             job;
  logic                  hold_valid;
  seq_t                  hold_seq;
  logic                  trig_lost;
  logic      [INC_W-1:0] late_inc;

  dmp_trigger_matcher #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_trig      (i_trig),
      .i_trig_id   (i_trig_id),
      .i_now       (now),
      .i_mode      (i_mode),
      .i_cfg       (i_cfg),
      .i_wm        (wm_r),
      .i_live      (live_r),
      .o_job_valid (job_valid),
      .o_job       (job),
      .i_job_ready (i_job_ready),
      .i_job_done  (i_job_done),
      .o_hold_valid(hold_valid),
      .o_hold_seq  (hold_seq),
      .o_trig_lost (trig_lost),
      .o_late_inc  (late_inc)
  );

  // ===========================================================================
  // Arrival order and age of every entry
  // ===========================================================================
  seq_t [ QUEUE_DEPTH-1:0]            queue_trig_seq_r;
  logic [ QUEUE_DEPTH-1:0][AGE_W-1:0] queue_age_r;
  logic [ACTIVE_DEPTH-1:0][AGE_W-1:0] active_age_r;
  seq_t [ PIPE_STAGES-1:0]            arrival_r;
  seq_t                               released_seq_r;
  logic                               released_any_r;
  logic                               full_r;

  // crossing of the trigger cycle, as it moves down the matcher pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrival_r <= '0;
    end else begin
      arrival_r <= {arrival_r[PIPE_STAGES-2:0], now_r.seq};
    end
    if (u_dut.push) queue_trig_seq_r[u_dut.tail_r] <= arrival_r[PIPE_STAGES-1];
  end

  // A release older than SEQ_SPAN crossings is forgotten, because seq_ge
  // cannot order sequences half a wrap apart.
  logic stale;

  assign stale = (now_r.seq - released_seq_r) >= seq_t'(SEQ_SPAN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_age_r    <= '0;
      active_age_r   <= '0;
      released_any_r <= 1'b0;
      released_seq_r <= '0;
      full_r         <= 1'b0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_age_r[i] != '1) queue_age_r[i] <= queue_age_r[i] + AGE_W'(1);
      end
      for (int i = 0; i < ACTIVE_DEPTH; i++) begin
        if (active_age_r[i] != '1) active_age_r[i] <= active_age_r[i] + AGE_W'(1);
      end
      if (u_dut.push) queue_age_r[u_dut.tail_r] <= '0;
      if (u_dut.release_job) active_age_r[u_dut.active_tail_r] <= queue_age_r[u_dut.head_r];
      if (u_dut.flush) begin
        released_any_r <= 1'b0;
      end else if (u_dut.release_job) begin
        released_any_r <= 1'b1;
        released_seq_r <= queue_trig_seq_r[u_dut.head_r];
      end else if (stale) begin
        released_any_r <= 1'b0;
      end
      full_r <= (u_dut.count_r == QUEUE_COUNT_W'(QUEUE_DEPTH));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // queue and active list bounds
  a_formal_queue_bound :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH)));

  a_formal_queue_count :
  assert property (@(posedge i_clk) !i_rst_n || ($countones(
      u_dut.queue_valid_r
  ) == int'(u_dut.count_r)));

  // valid entries are exactly those from head to tail
  a_formal_queue_tail :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.tail_r == QUEUE_PTR_W'(
      u_dut.head_r + QUEUE_PTR_W'(u_dut.count_r)
  )));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_range
    a_formal_queue_range :
    assert property (@(posedge i_clk) !i_rst_n || (u_dut.queue_valid_r[i] == (QUEUE_COUNT_W'(
        QUEUE_PTR_W'(QUEUE_PTR_W'(i) - u_dut.head_r)
    ) < u_dut.count_r)));
  end

  a_formal_active_bound :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_dut.active_count_r <= ACTIVE_COUNT_W'(ACTIVE_DEPTH)));

  a_formal_no_push_full :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.push || !u_dut.queue_full);

  // a trigger is lost only when the queue held sixteen entries
  a_formal_lost_full :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || !trig_lost || full_r);

  // The builder takes every job within SEQ_SPAN crossings of its trigger.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_job_taken
    a_env_job_taken :
    assume property (@(posedge i_clk) !i_rst_n || !u_dut.queue_valid_r[i] ||
                     ((now_r.seq - queue_trig_seq_r[i]) < seq_t'(SEQ_SPAN)));
  end

  // arrival order along the queue, the inductive form of release order
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_order
    localparam logic [QUEUE_PTR_W-1:0] NEXT = QUEUE_PTR_W'(i + 1);

    a_formal_queue_order :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.queue_valid_r[i] ||
                     !u_dut.queue_valid_r[NEXT] || (u_dut.head_r == NEXT) || seq_ge(
        queue_trig_seq_r[NEXT], queue_trig_seq_r[i]
    ));

    a_formal_queue_arrived :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.queue_valid_r[i] || seq_ge(
        arrival_r[PIPE_STAGES-1], queue_trig_seq_r[i]
    ));

  end

  for (genvar k = 0; k < PIPE_STAGES; k++) begin : g_arrival
    a_formal_arrival_now :
    assert property (@(posedge i_clk) !i_rst_n || ((now_r.seq - arrival_r[k]) <= seq_t'(k + 1)));

    if (k > 0) begin : g_order
      a_formal_arrival_order :
      assert property (@(posedge i_clk) !i_rst_n || seq_ge(arrival_r[k-1], arrival_r[k]));
    end
  end

  a_formal_released_head :
  assert property (@(posedge i_clk) !i_rst_n || !released_any_r || (u_dut.count_r == '0) || seq_ge(
      queue_trig_seq_r[u_dut.head_r], released_seq_r
  ));

  a_formal_released_span :
  assert property (@(posedge i_clk) !i_rst_n || !released_any_r ||
                   ((now_r.seq - released_seq_r) <= seq_t'(SEQ_SPAN)));

  a_formal_released_arrival :
  assert property (@(posedge i_clk) !i_rst_n || !released_any_r || seq_ge(
      arrival_r[PIPE_STAGES-1], released_seq_r
  ));

  // release in arrival order, and only once the window is closed or gone
  a_formal_release_order :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.release_job || !released_any_r || seq_ge(
      queue_trig_seq_r[u_dut.head_r], released_seq_r
  ));

  a_formal_release_from_head :
  assert property (@(posedge i_clk) !i_rst_n || !job_valid || u_dut.queue_valid_r[u_dut.head_r]);

  a_formal_release_closed :
  assert property (@(posedge i_clk) !i_rst_n || !job_valid || job.timeout || seq_ge(
      u_dut.wm_min_r, u_dut.head.last_seq
  ));

  // the hold covers every window start still needed
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_hold
    a_formal_hold_queue :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.queue_valid_r[i] ||
                     u_dut.queue_gone_r[i] || (int'(queue_age_r[i]) < HOLD_LAG) ||
                     (hold_valid && seq_ge(
        u_dut.queue_r[i].first.seq, hold_seq
    )));
  end

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_active_hold
    a_formal_hold_active :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.active_valid_r[i] ||
                     !u_dut.active_need_r[i] || (int'(active_age_r[i]) < HOLD_LAG) ||
                     (hold_valid && seq_ge(
        u_dut.active_seq_r[i], hold_seq
    )));
  end

  // reach of the bounded hold run
  c_hold_queue :
  cover property (@(posedge i_clk) i_rst_n && u_dut.queue_valid_r[0] && !u_dut.queue_gone_r[0] &&
                  (int'(queue_age_r[0]) >= HOLD_LAG));

  c_hold_active :
  cover property (@(posedge i_clk) i_rst_n && u_dut.active_valid_r[0] && u_dut.active_need_r[0] &&
                  (int'(active_age_r[0]) >= HOLD_LAG));

  logic unused_outputs;
  assign unused_outputs = ^{job, late_inc};

endmodule
