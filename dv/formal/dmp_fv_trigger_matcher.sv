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

  // sizes at which every queue, list and index wraps within a few triggers
  localparam build_e BUILD = BUILD_SMALL;
  localparam int QUEUE_DEPTH = 4;
  localparam int ACTIVE_DEPTH = 2;
  localparam int INDEX_DEPTH = 8;
  localparam int MAX_LATENCY = 4;
  localparam int MAX_WINDOW = 4;

  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ACTIVE_PTR_W = $clog2(ACTIVE_DEPTH);
  localparam int ACTIVE_COUNT_W = $clog2(ACTIVE_DEPTH + 1);
  localparam int ARRIVAL_W = QUEUE_PTR_W + 1;
  localparam int HOLD_LAG = $clog2(QUEUE_DEPTH + ACTIVE_DEPTH) + 1;
  localparam int AGE_W = 3;
  localparam int PIPE_STAGES = 4;
  localparam int HOLD_LEAVES = 2 ** $clog2(QUEUE_DEPTH + ACTIVE_DEPTH);
  localparam int HOLD_LEVELS = $clog2(HOLD_LEAVES);
  localparam int WAIT_W = 6;

  // Builder allowance of the progress proof: an offered job is taken within
  // READY_WAIT cycles, and a taken job is done within DONE_WAIT cycles.
  localparam int READY_WAIT = 2;
  localparam int DONE_WAIT = 3;
  localparam int HEAD_WAIT = DONE_WAIT + READY_WAIT - 2;
  localparam int CLOSE_WAIT = QUEUE_DEPTH * (HEAD_WAIT + 1) - 1;

  // span of live crossings that a window start may trail by before its
  // sticky gone bit is set
  localparam int FRESH_SPAN = 64;

  // crossings that the time base leads a window start found kept
  localparam int CHECK_SPAN = INDEX_DEPTH + 3;

  // crossings that the time base can lead a window start still kept
  localparam int LIVE_LAG = INDEX_DEPTH + 8;

  typedef logic [ARRIVAL_W-1:0] arrival_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Time base, watermark and live crossing
  // ===========================================================================
  // The crossing may advance in any cycle, which covers BC_RST. The watermark
  // and the live crossing only move forward and stay behind the time base.
  // The live crossing trails the time base by the index depth at most, as
  // eviction keeps it.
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

  always_comb
    a_env_wm_forward : assume (!i_rst_n || (seq_ge(i_wm, wm_r) && seq_ge(now_r.seq, i_wm)));

  always_comb
    a_env_live_forward :
    assume (!i_rst_n || (seq_ge(i_live, live_r) && seq_ge(i_wm + seq_t'(1), i_live)));

  always_comb a_env_live_span : assume ((now_r.seq - live_r) <= seq_t'(INDEX_DEPTH));

  always_comb a_env_slot_range : assume (now_r.slot < slot_t'(INDEX_DEPTH));

  always_comb
    a_env_latency :
    assume ((i_cfg.latency >= LATENCY_W'(1)) && (i_cfg.latency <= LATENCY_W'(MAX_LATENCY)));

  always_comb
    a_env_window :
    assume ((i_cfg.window >= WINDOW_W'(1)) && (i_cfg.window <= WINDOW_W'(MAX_WINDOW)));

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
      .BUILD       (BUILD),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .ACTIVE_DEPTH(ACTIVE_DEPTH),
      .INDEX_DEPTH (INDEX_DEPTH),
      .MAX_LATENCY (MAX_LATENCY)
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

  logic release_job;
  logic push;
  logic flush;

  assign release_job = u_dut.release_job;
  assign push        = u_dut.push;
  assign flush       = u_dut.flush;

  // ===========================================================================
  // Matcher view of the sectors
  // ===========================================================================
  // The matcher registers the watermark and the live crossing twice.
  seq_t [1:0] wm_seen_r;
  seq_t [1:0] live_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wm_seen_r   <= '1;
      live_seen_r <= '0;
    end else begin
      wm_seen_r   <= {wm_seen_r[0], wm_r};
      live_seen_r <= {live_seen_r[0], live_r};
    end
  end

  // ===========================================================================
  // Arrival numbers
  // ===========================================================================
  arrival_t [QUEUE_DEPTH-1:0] queue_arrival_r;
  arrival_t                   push_number_r;
  arrival_t                   release_number_r;

  always_ff @(posedge i_clk) begin
    if (push) queue_arrival_r[u_dut.tail_r] <= push_number_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_number_r    <= '0;
      release_number_r <= '0;
    end else begin
      if (push) push_number_r <= push_number_r + ARRIVAL_W'(1);
      if (release_job) release_number_r <= release_number_r + ARRIVAL_W'(1);
      if (flush) release_number_r <= push_number_r;
    end
  end

  // ===========================================================================
  // Freed window starts and entry ages
  // ===========================================================================
  logic [ QUEUE_DEPTH-1:0]            freed_r;
  logic [ QUEUE_DEPTH-1:0]            freed_now;
  logic [ QUEUE_DEPTH-1:0][AGE_W-1:0] queue_age_r;
  logic [ACTIVE_DEPTH-1:0][AGE_W-1:0] active_age_r;
  logic                               lost_full_r;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      freed_now[i] = freed_r[i] || !seq_ge(u_dut.queue_r[i].first.seq, live_seen_r[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r      <= '0;
      queue_age_r  <= '0;
      active_age_r <= '0;
      lost_full_r  <= 1'b0;
    end else begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        freed_r[i] <= u_dut.queue_valid_r[i] && freed_now[i];
        if (queue_age_r[i] != '1) queue_age_r[i] <= queue_age_r[i] + AGE_W'(1);
      end
      for (int i = 0; i < ACTIVE_DEPTH; i++) begin
        if (active_age_r[i] != '1) active_age_r[i] <= active_age_r[i] + AGE_W'(1);
      end
      if (push) begin
        freed_r[u_dut.tail_r]     <= 1'b0;
        queue_age_r[u_dut.tail_r] <= '0;
      end
      if (release_job) active_age_r[u_dut.active_tail_r] <= queue_age_r[u_dut.head_r];
      lost_full_r <= (u_dut.count_r == QUEUE_COUNT_W'(QUEUE_DEPTH));
    end
  end

  // ===========================================================================
  // Builder allowance and waits
  // ===========================================================================
  logic  [ QUEUE_DEPTH-1:0] closed_now;
  logic                     head_may_leave;
  wait_t                    offer_wait_r;
  wait_t                    head_wait_r;
  wait_t [ QUEUE_DEPTH-1:0] close_wait_r;
  wait_t [ACTIVE_DEPTH-1:0] done_wait_r;
  cfg_t                     cfg_r;

  // a window is closed once the matcher has seen its last crossing closed
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      closed_now[i] = seq_ge(wm_seen_r[1], u_dut.queue_r[i].last_seq) || freed_now[i];
    end
  end

  assign head_may_leave = (u_dut.count_r != '0) && (u_dut.head_gone || u_dut.head_closed);

  always_ff @(posedge i_clk) cfg_r <= i_cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_wait_r <= '0;
      head_wait_r  <= '0;
      close_wait_r <= '0;
      done_wait_r  <= '0;
    end else begin
      offer_wait_r <= (job_valid && !i_job_ready) ? offer_wait_r + WAIT_W'(1) : '0;
      head_wait_r  <= (head_may_leave && !release_job && !flush) ? head_wait_r + WAIT_W'(1) : '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (!u_dut.queue_valid_r[i] || flush || (release_job && (u_dut.head_r == QUEUE_PTR_W'(i))))
          close_wait_r[i] <= '0;
        else if (closed_now[i] && (close_wait_r[i] != '1))
          close_wait_r[i] <= close_wait_r[i] + WAIT_W'(1);
      end
      for (int i = 0; i < ACTIVE_DEPTH; i++) begin
        if (done_wait_r[i] != '1) done_wait_r[i] <= done_wait_r[i] + WAIT_W'(1);
      end
      if (release_job) done_wait_r[u_dut.active_tail_r] <= '0;
    end
  end

  // Only the progress proof keeps these. The builder reports done only for
  // a job it holds in every proof.
  always_comb
    a_env_builder_done_held : assume (!i_rst_n || !i_job_done || (u_dut.active_count_r != '0));

  always_comb
    a_env_progress_ready :
    assume (!i_rst_n || !job_valid || i_job_ready || (offer_wait_r < WAIT_W'(READY_WAIT - 1)));

  always_comb
    a_env_progress_done :
    assume (!i_rst_n || !u_dut.active_valid_r[u_dut.active_head_r] ||
                   i_job_done || (done_wait_r[u_dut.active_head_r] < WAIT_W'(DONE_WAIT - 1)));

  always_comb
    a_env_progress_cfg :
    assume (!i_rst_n || !started_r ||
                   ((i_cfg.latency == cfg_r.latency) && (i_cfg.window == cfg_r.window)));

  // ===========================================================================
  // Queue and active list
  // ===========================================================================
  always_comb
    a_formal_queue_bound : assert (!i_rst_n || (u_dut.count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH)));

  always_comb
    a_formal_queue_count :
    assert (!i_rst_n || ($countones(u_dut.queue_valid_r) == int'(u_dut.count_r)));

  // valid entries are exactly those from head to tail
  always_comb
    a_formal_queue_tail :
    assert (!i_rst_n || (u_dut.tail_r == QUEUE_PTR_W'(u_dut.head_r + QUEUE_PTR_W'(u_dut.count_r))));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_range
    always_comb
      a_formal_queue_range :
      assert (!i_rst_n || (u_dut.queue_valid_r[i] == (QUEUE_COUNT_W'(
        QUEUE_PTR_W'(QUEUE_PTR_W'(i) - u_dut.head_r)
    ) < u_dut.count_r)));
  end

  always_comb
    a_formal_active_bound :
    assert (!i_rst_n || (u_dut.active_count_r <= ACTIVE_COUNT_W'(ACTIVE_DEPTH)));

  always_comb
    a_formal_active_tail :
    assert (!i_rst_n || (u_dut.active_tail_r == ACTIVE_PTR_W'(
      u_dut.active_head_r + ACTIVE_PTR_W'(u_dut.active_count_r)
  )));

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_active_range
    always_comb
      a_formal_active_range :
      assert (!i_rst_n || (u_dut.active_valid_r[i] == (ACTIVE_COUNT_W'(
        ACTIVE_PTR_W'(ACTIVE_PTR_W'(i) - u_dut.active_head_r)
    ) < u_dut.active_count_r)));
  end

  always_comb a_formal_no_push_full : assert (!i_rst_n || !push || !u_dut.queue_full);

  // a trigger is lost only when the queue is full
  always_comb a_formal_lost_full : assert (!i_rst_n || !started_r || !trig_lost || lost_full_r);

  // ===========================================================================
  // Release order
  // ===========================================================================
  // Every release carries the arrival number after the previous one, so the
  // triggers leave in arrival order and each of them once.
  always_comb
    a_formal_release_order :
    assert (!i_rst_n || !release_job || (queue_arrival_r[u_dut.head_r] == release_number_r));

  always_comb
    a_formal_arrival_count :
    assert (!i_rst_n || (push_number_r == release_number_r + ARRIVAL_W'(u_dut.count_r)));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_arrival
    always_comb
      a_formal_arrival_slot :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] ||
                     (queue_arrival_r[i] == release_number_r + ARRIVAL_W'(
        QUEUE_PTR_W'(QUEUE_PTR_W'(i) - u_dut.head_r)
    )));
  end

  always_comb
    a_formal_release_from_head :
    assert (!i_rst_n || !job_valid || u_dut.queue_valid_r[u_dut.head_r]);

  // ===========================================================================
  // Release conditions
  // ===========================================================================
  // a job without timeout has its window closed and its window start kept
  always_comb
    a_formal_release_closed :
    assert (!i_rst_n || !job_valid || job.timeout || seq_ge(wm_seen_r[1], u_dut.head.last_seq));

  always_comb
    a_formal_release_kept :
    assert (!i_rst_n || !job_valid || job.timeout || !freed_now[u_dut.head_r]);

  always_comb
    a_formal_wm_seen :
    assert (!i_rst_n || ((u_dut.wm_min_r == wm_seen_r[1]) && (u_dut.wm_pair_r[0] == wm_seen_r[0]) &&
                         (u_dut.wm_pair_r[1] == wm_seen_r[0])));

  always_comb
    a_formal_live_seen :
    assert (!i_rst_n || ((u_dut.live_max_r == live_seen_r[1]) &&
                         (u_dut.live_pair_r[0] == live_seen_r[0]) &&
                         (u_dut.live_pair_r[1] == live_seen_r[0])));

  always_comb
    a_formal_live_lag :
    assert (!i_rst_n || (seq_ge(
        live_r, live_seen_r[0]
    ) && seq_ge(
        live_seen_r[0], live_seen_r[1]
    ) && ((now_r.seq - live_seen_r[1]) <= seq_t'(INDEX_DEPTH + 2)) &&
        ((now_r.seq - live_seen_r[0]) <= seq_t'(INDEX_DEPTH + 1))));

  always_comb
    a_formal_live_wm_lag :
    assert (!i_rst_n || (seq_ge(
        wm_r, wm_seen_r[0]
    ) && seq_ge(
        wm_seen_r[0], wm_seen_r[1]
    ) && ((now_r.seq - wm_seen_r[1]) <= seq_t'(INDEX_DEPTH + 3)) &&
        ((now_r.seq - wm_seen_r[0]) <= seq_t'(INDEX_DEPTH + 2)) && seq_ge(
        wm_r + seq_t'(1), live_r
    ) && ((now_r.seq - wm_r) <= seq_t'(INDEX_DEPTH + 1))));

  // a window start still needed trails the time base by a few crossings
  for (genvar k = 1; k < PIPE_STAGES; k++) begin : g_pipe_span
    seq_t stage_first;

    if (k == 1) begin : g_split
      assign stage_first = u_dut.split_r.first_seq;
    end else if (k == 2) begin : g_sub
      assign stage_first = u_dut.sub_r.first_seq;
    end else begin : g_entry
      assign stage_first = u_dut.entry_r.first.seq;
    end

    always_comb
      a_formal_pipe_span :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] ||
                     ((now_r.seq - stage_first) <= seq_t'(MAX_LATENCY + k + 1)));
  end

  always_comb
    a_formal_sample_span :
    assert (!i_rst_n || !u_dut.pipe_valid_r[0] ||
                   ((now_r.seq - u_dut.sample_r.first_seq) <= seq_t'(MAX_LATENCY + 1)));

  // A queued window start is checked every second cycle, so one that is not
  // gone was at or after the live crossing one or two cycles ago.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_span
    always_comb
      a_formal_queue_span :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] || u_dut.queue_gone_r[i] ||
              ((now_r.seq - u_dut.queue_r[i].first.seq) <=
               seq_t'(CHECK_SPAN + 2 - int'(u_dut.check_active_r))));
  end

  always_comb
    a_formal_entry_span :
    assert (!i_rst_n || !u_dut.pipe_valid_r[PIPE_STAGES-1] || u_dut.entry_gone_r ||
            ((now_r.seq - u_dut.entry_r.first.seq) <= seq_t'(CHECK_SPAN)));

  // a freed window start is marked gone, or is still plainly before live
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_freed
    always_comb
      a_formal_freed_seen :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] || !freed_r[i] ||
                     u_dut.queue_gone_r[i] ||
                     ((live_seen_r[1] - u_dut.queue_r[i].first.seq - seq_t'(1)) <
                      seq_t'(FRESH_SPAN)));
  end

  // ===========================================================================
  // Progress
  // ===========================================================================
  // A head that may leave waits only for the builder or the active list.
  always_comb
    a_formal_head_blocked :
    assert (!i_rst_n || !head_may_leave || release_job || flush ||
                   !i_job_ready || u_dut.active_full);

  // Within the builder allowance the head leaves within HEAD_WAIT cycles,
  // and every trigger within CLOSE_WAIT cycles of its window closing.
  always_comb a_formal_head_wait : assert (!i_rst_n || (head_wait_r <= WAIT_W'(HEAD_WAIT)));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_close_wait
    always_comb a_formal_close_wait : assert (!i_rst_n || (close_wait_r[i] <= WAIT_W'(CLOSE_WAIT)));
  end

  // Each trigger has a budget of cycles left before its bound, made of what
  // the head has left and a full head wait for each trigger ahead of it.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_close_budget
    localparam logic [QUEUE_PTR_W-1:0] NEXT = QUEUE_PTR_W'(i + 1);

    logic [QUEUE_PTR_W-1:0] position;

    assign position = QUEUE_PTR_W'(i) - u_dut.head_r;

    always_comb
      a_formal_close_budget :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] ||
                     ((int'(close_wait_r[i]) + HEAD_WAIT - int'(head_wait_r) +
                       int'(position) * (HEAD_WAIT + 1)) <= CLOSE_WAIT));

    always_comb
      a_formal_close_freed :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] || !freed_r[i] || !seq_ge(
          u_dut.queue_r[i].first.seq, live_seen_r[1]
      ));

    always_comb
      a_formal_close_start :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] || closed_now[i] || (close_wait_r[i] == '0));

    // with TRG_CFG held, windows close in arrival order
    always_comb
      a_formal_close_order :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] ||
                     !u_dut.queue_valid_r[NEXT] || (u_dut.head_r == NEXT) ||
                     (((u_dut.queue_r[NEXT].first.seq - u_dut.queue_r[i].first.seq) <=
                       seq_t'(FRESH_SPAN)) && ((u_dut.queue_r[NEXT].last_seq -
                                                u_dut.queue_r[i].last_seq) <= seq_t'(FRESH_SPAN))));

    always_comb
      a_formal_close_window :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] ||
                     ((u_dut.queue_r[i].last_seq == u_dut.queue_r[i].first.seq +
                       seq_t'(cfg_r.window - WINDOW_W'(1))) &&
                      ((now_r.seq - seq_t'(cfg_r.latency) - u_dut.queue_r[i].first.seq) <=
                       seq_t'(LIVE_LAG) + seq_t'(close_wait_r[i]))));
  end

  // window starts along the pipeline and behind the newest queued trigger
  seq_t [PIPE_STAGES-1:0] stage_first;
  seq_t                   tail_first;

  assign stage_first[0] = u_dut.sample_r.first_seq;
  assign stage_first[1] = u_dut.split_r.first_seq;
  assign stage_first[2] = u_dut.sub_r.first_seq;
  assign stage_first[3] = u_dut.entry_r.first.seq;
  assign tail_first     = u_dut.queue_r[u_dut.tail_r-QUEUE_PTR_W'(1)].first.seq;

  for (genvar k = 0; k < PIPE_STAGES; k++) begin : g_close_stage
    always_comb
      a_formal_close_tail :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] ||
                     (u_dut.count_r == '0) ||
                     ((stage_first[k] - tail_first) <= seq_t'(FRESH_SPAN)));

    for (genvar j = k + 1; j < PIPE_STAGES; j++) begin : g_older
      always_comb
        a_formal_close_stages :
        assert (!i_rst_n || !u_dut.pipe_valid_r[k] ||
                       !u_dut.pipe_valid_r[j] ||
                       ((stage_first[k] - stage_first[j]) <= seq_t'(FRESH_SPAN)));
    end
  end

  always_comb
    a_formal_close_entry :
    assert (!i_rst_n || !u_dut.pipe_valid_r[3] ||
                   ((u_dut.entry_r.last_seq == u_dut.entry_r.first.seq +
                     seq_t'(cfg_r.window - WINDOW_W'(1))) &&
                    ((now_r.seq - seq_t'(cfg_r.latency) - u_dut.entry_r.first.seq) <=
                     seq_t'(PIPE_STAGES))));

  // the three stages that still carry the trigger crossing
  for (genvar k = 0; k < PIPE_STAGES - 1; k++) begin : g_close_pipe
    logic [LATENCY_W-1:0] latency;
    logic [WIN_IDX_W-1:0] last_idx;
    seq_t                 trigger_seq;

    if (k == 0) begin : g_sample
      assign latency     = u_dut.sample_r.latency;
      assign last_idx    = u_dut.sample_r.last_idx;
      assign trigger_seq = u_dut.sample_r.xing.seq;
    end else if (k == 1) begin : g_split
      assign latency     = u_dut.split_r.latency;
      assign last_idx    = u_dut.split_r.last_idx;
      assign trigger_seq = u_dut.split_r.xing.seq;
    end else begin : g_sub
      assign latency     = u_dut.sub_r.latency;
      assign last_idx    = u_dut.sub_r.last_idx;
      assign trigger_seq = u_dut.sub_r.xing.seq;
    end

    always_comb
      a_formal_close_pipe :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] ||
              ((latency == cfg_r.latency) &&
               (last_idx == WIN_IDX_W'(cfg_r.window - WINDOW_W'(1))) &&
               (stage_first[k] == trigger_seq - seq_t'(latency)) &&
               ((now_r.seq - trigger_seq) <= seq_t'(k + 1))));
  end

  always_comb
    a_formal_close_last :
    assert (!i_rst_n || !u_dut.pipe_valid_r[2] ||
            (u_dut.sub_r.last_seq == u_dut.sub_r.first_seq + seq_t'(u_dut.sub_r.last_idx)));

  // the builder allowance as state
  always_comb a_formal_offer_wait : assert (!i_rst_n || (offer_wait_r < WAIT_W'(READY_WAIT)));

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_done_wait
    localparam logic [ACTIVE_PTR_W-1:0] NEXT = ACTIVE_PTR_W'(i + 1);

    always_comb
      a_formal_done_wait :
      assert (!i_rst_n || !u_dut.active_valid_r[i] || (done_wait_r[i] < WAIT_W'(DONE_WAIT)));

    // older jobs have waited longer
    always_comb
      a_formal_done_order :
      assert (!i_rst_n || !u_dut.active_valid_r[i] ||
                     !u_dut.active_valid_r[NEXT] || (u_dut.active_head_r == NEXT) ||
                     (done_wait_r[i] > done_wait_r[NEXT]));
  end

  // A full active list was filled by the release that made the head, and
  // otherwise the head waits for the builder to take its offer.
  always_comb
    a_formal_wait_full :
    assert (!i_rst_n || !u_dut.active_full || (head_wait_r <=
                   done_wait_r[u_dut.active_tail_r-ACTIVE_PTR_W'(1)]));

  always_comb
    a_formal_wait_offer :
    assert (!i_rst_n || u_dut.active_full ||
                   (head_wait_r <= offer_wait_r + WAIT_W'(DONE_WAIT - 1)));

  // ===========================================================================
  // Hold
  // ===========================================================================
  // The hold is at or before every window start still needed, from the
  // second cycle after its trigger was sampled.
  always_comb
    a_formal_hold_split :
    assert (!i_rst_n || !u_dut.pipe_valid_r[1] || (hold_valid && seq_ge(
        u_dut.split_r.first_seq, hold_seq
    )));

  always_comb
    a_formal_hold_sub :
    assert (!i_rst_n || !u_dut.pipe_valid_r[2] || (hold_valid && seq_ge(
        u_dut.sub_r.first_seq, hold_seq
    )));

  always_comb
    a_formal_hold_entry :
    assert (!i_rst_n || !u_dut.pipe_valid_r[3] || (hold_valid && seq_ge(
        u_dut.entry_r.first.seq, hold_seq
    )));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_hold
    always_comb
      a_formal_hold_queue :
      assert (!i_rst_n || !u_dut.queue_valid_r[i] || u_dut.queue_gone_r[i] || (hold_valid && seq_ge(
          u_dut.queue_r[i].first.seq, hold_seq
      )));
  end

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_active_hold
    always_comb
      a_formal_hold_active :
      assert (!i_rst_n || !u_dut.active_valid_r[i] ||
                     !u_dut.active_need_r[i] || (hold_valid && seq_ge(
          u_dut.active_seq_r[i], hold_seq
      )));
  end

  // window starts in the tree, the recent registers and the active list
  // trail the time base by a few crossings, so every comparison of the tree
  // is an ordering
  for (genvar n = 1; n < HOLD_LEAVES; n++) begin : g_hold_tree
    localparam int HEIGHT = HOLD_LEVELS - $clog2(n + 1) + 1;

    always_comb
      a_formal_hold_tree_span :
      assert (!i_rst_n || !u_dut.tree_r[n].valid ||
              ((now_r.seq - u_dut.tree_r[n].seq) <= seq_t'(FRESH_SPAN + HEIGHT)));
  end

  // a recent register holds triggers sampled in its own period only
  localparam int RECENT_PERIOD = 2 ** $clog2(PIPE_STAGES + HOLD_LAG);

  seq_t recent_new_reach;
  seq_t recent_old_reach;

  assign recent_new_reach = seq_t'(MAX_LATENCY + 2) + seq_t'(u_dut.recent_count_r);
  assign recent_old_reach = recent_new_reach + seq_t'(RECENT_PERIOD);

  always_comb
    a_formal_hold_recent_span :
    assert (!i_rst_n || ((!u_dut.recent_new_r.valid ||
                          ((now_r.seq - u_dut.recent_new_r.seq) <= recent_new_reach)) &&
                         (!u_dut.recent_old_r.valid ||
                          ((now_r.seq - u_dut.recent_old_r.seq) <= recent_old_reach))));

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_hold_active_span
    always_comb
      a_formal_hold_active_span :
      assert (!i_rst_n || !u_dut.active_valid_r[i] || !u_dut.active_need_r[i] ||
              ((now_r.seq - u_dut.active_seq_r[i]) <=
               seq_t'(CHECK_SPAN + int'(u_dut.check_active_r))));
  end

  // ===========================================================================
  // Hold invariants
  // ===========================================================================
  // Each tree node is at or before every leaf that its level saw, kept in a
  // history of the leaves one to three cycles back. A needed window start is
  // in that history once old enough, or else in one of the recent registers,
  // which the harness follows with a bit per trigger.
  localparam int TREE_AGE_W = 3;
  localparam int STAGE_AGE = PIPE_STAGES;

  typedef logic [TREE_AGE_W-1:0] tree_age_t;

  logic [HOLD_LEVELS:1][HOLD_LEAVES-1:0] hist_valid_r;
  seq_t [HOLD_LEVELS:1][HOLD_LEAVES-1:0] hist_seq_r;
  logic                                  roll;

  assign roll = (u_dut.recent_count_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else begin
      for (int l = 0; l < HOLD_LEAVES; l++) hist_valid_r[1][l] <= u_dut.leaves[l].valid;
      for (int h = 2; h <= HOLD_LEVELS; h++) hist_valid_r[h] <= hist_valid_r[h-1];
    end
    for (int l = 0; l < HOLD_LEAVES; l++) hist_seq_r[1][l] <= u_dut.leaves[l].seq;
    for (int h = 2; h <= HOLD_LEVELS; h++) hist_seq_r[h] <= hist_seq_r[h-1];
  end

  // recent register of every trigger in the pipeline, the queue and the list
  logic      [ PIPE_STAGES-1:1]                  stage_new_r;
  logic      [ PIPE_STAGES-1:1]                  stage_old_r;
  logic      [ QUEUE_DEPTH-1:0]                  queue_new_r;
  logic      [ QUEUE_DEPTH-1:0]                  queue_old_r;
  tree_age_t [ QUEUE_DEPTH-1:0]                  queue_tree_age_r;
  logic      [ACTIVE_DEPTH-1:0]                  active_new_r;
  logic      [ACTIVE_DEPTH-1:0]                  active_old_r;
  tree_age_t [ACTIVE_DEPTH-1:0]                  active_tree_age_r;
  tree_age_t [ACTIVE_DEPTH-1:0]                  active_moved_r;
  logic      [ACTIVE_DEPTH-1:0][QUEUE_PTR_W-1:0] active_source_r;

  function automatic tree_age_t age_step(tree_age_t age);
    return (age >= tree_age_t'(HOLD_LEVELS)) ? tree_age_t'(HOLD_LEVELS) : age + tree_age_t'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_new_r       <= '0;
      stage_old_r       <= '0;
      queue_new_r       <= '0;
      queue_old_r       <= '0;
      queue_tree_age_r  <= '0;
      active_new_r      <= '0;
      active_old_r      <= '0;
      active_tree_age_r <= '0;
      active_moved_r    <= '0;
      active_source_r   <= '0;
    end else begin
      stage_new_r[1] <= !roll;
      stage_old_r[1] <= roll;
      for (int k = 2; k < PIPE_STAGES; k++) begin
        stage_new_r[k] <= stage_new_r[k-1] && !roll;
        stage_old_r[k] <= roll ? stage_new_r[k-1] : stage_old_r[k-1];
      end
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        queue_new_r[i]      <= queue_new_r[i] && !roll;
        queue_old_r[i]      <= roll ? queue_new_r[i] : queue_old_r[i];
        queue_tree_age_r[i] <= age_step(queue_tree_age_r[i]);
      end
      for (int a = 0; a < ACTIVE_DEPTH; a++) begin
        active_new_r[a]      <= active_new_r[a] && !roll;
        active_old_r[a]      <= roll ? active_new_r[a] : active_old_r[a];
        active_tree_age_r[a] <= age_step(active_tree_age_r[a]);
        active_moved_r[a]    <= age_step(active_moved_r[a]);
      end
      if (push) begin
        queue_new_r[u_dut.tail_r] <= stage_new_r[PIPE_STAGES-1] && !roll;
        queue_old_r[u_dut.tail_r] <= roll ? stage_new_r[PIPE_STAGES-1] : stage_old_r[PIPE_STAGES-1];
        queue_tree_age_r[u_dut.tail_r] <= '0;
      end
      if (release_job) begin
        active_new_r[u_dut.active_tail_r] <= queue_new_r[u_dut.head_r] && !roll;
        active_old_r[u_dut.active_tail_r]      <= roll ? queue_new_r[u_dut.head_r] :
            queue_old_r[u_dut.head_r];
        active_tree_age_r[u_dut.active_tail_r] <= age_step(queue_tree_age_r[u_dut.head_r]);
        active_moved_r[u_dut.active_tail_r] <= '0;
        active_source_r[u_dut.active_tail_r] <= u_dut.head_r;
      end
    end
  end

  // tree nodes against the history of their leaves
  for (genvar n = 1; n < HOLD_LEAVES; n++) begin : g_hold_node
    localparam int HEIGHT = HOLD_LEVELS - $clog2(n + 1) + 1;

    for (genvar l = 0; l < HOLD_LEAVES; l++) begin : g_leaf
      if (((l + HOLD_LEAVES) >> HEIGHT) == n) begin : g_under
        always_comb
          a_formal_hold_node :
          assert (!i_rst_n || !hist_valid_r[HEIGHT][l] || (u_dut.tree_r[n].valid && seq_ge(
              hist_seq_r[HEIGHT][l], u_dut.tree_r[n].seq
          )));
      end
    end
  end

  for (genvar h = 1; h <= HOLD_LEVELS; h++) begin : g_hold_hist
    for (genvar l = 0; l < HOLD_LEAVES; l++) begin : g_leaf
      always_comb
        a_formal_hold_hist_span :
        assert (!i_rst_n || !hist_valid_r[h][l] ||
                ((now_r.seq - hist_seq_r[h][l]) <= seq_t'(FRESH_SPAN + h)));
    end
  end

  // queued window starts in the history and the recent registers
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_hold_queue_ghost
    logic needed;

    assign needed = u_dut.queue_valid_r[i] && !u_dut.queue_gone_r[i];

    for (genvar h = 1; h <= HOLD_LEVELS; h++) begin : g_level
      always_comb
        a_formal_hold_queue_hist :
        assert (!i_rst_n || !needed || (int'(queue_tree_age_r[i]) < h) ||
                (hist_valid_r[h][i] && (hist_seq_r[h][i] == u_dut.queue_r[i].first.seq)));
    end

    always_comb
      a_formal_hold_queue_age :
      assert (!i_rst_n || (queue_tree_age_r[i] <= tree_age_t'(HOLD_LEVELS)));

    always_comb
      a_formal_hold_queue_cover :
      assert (!i_rst_n || !needed || queue_new_r[i] || queue_old_r[i] ||
              (int'(queue_tree_age_r[i]) >= HOLD_LEVELS));

    always_comb
      a_formal_hold_queue_new :
      assert (!i_rst_n || !needed || !queue_new_r[i] || (u_dut.recent_new_r.valid && seq_ge(
          u_dut.queue_r[i].first.seq, u_dut.recent_new_r.seq
      )));

    always_comb
      a_formal_hold_queue_old :
      assert (!i_rst_n || !needed || !queue_old_r[i] || (u_dut.recent_old_r.valid && seq_ge(
          u_dut.queue_r[i].first.seq, u_dut.recent_old_r.seq
      ) && ((int'(queue_tree_age_r[i]) + RECENT_PERIOD - int'(u_dut.recent_count_r)) >=
            HOLD_LEVELS)));
  end

  // active window starts, in their own history or in that of their source
  for (genvar a = 0; a < ACTIVE_DEPTH; a++) begin : g_hold_active_ghost
    logic needed;
    seq_t start;

    assign needed = u_dut.active_valid_r[a] && u_dut.active_need_r[a];
    assign start  = u_dut.active_seq_r[a];

    for (genvar h = 1; h <= HOLD_LEVELS; h++) begin : g_level
      always_comb
        a_formal_hold_active_hist :
        assert (!i_rst_n || !needed || (int'(active_tree_age_r[a]) < h) ||
                ((int'(active_moved_r[a]) >= h) ?
                 (hist_valid_r[h][QUEUE_DEPTH+a] && (hist_seq_r[h][QUEUE_DEPTH+a] == start)) :
                 (hist_valid_r[h][active_source_r[a]] &&
                  (hist_seq_r[h][active_source_r[a]] == start))));
    end

    always_comb
      a_formal_hold_active_moved :
      assert (!i_rst_n || ((active_moved_r[a] <= active_tree_age_r[a]) &&
                           (active_tree_age_r[a] <= tree_age_t'(HOLD_LEVELS))));

    always_comb
      a_formal_hold_active_cover :
      assert (!i_rst_n || !needed || active_new_r[a] || active_old_r[a] ||
              (int'(active_tree_age_r[a]) >= HOLD_LEVELS));

    always_comb
      a_formal_hold_active_new :
      assert (!i_rst_n || !needed || !active_new_r[a] || (u_dut.recent_new_r.valid && seq_ge(
          start, u_dut.recent_new_r.seq
      )));

    always_comb
      a_formal_hold_active_old :
      assert (!i_rst_n || !needed || !active_old_r[a] || (u_dut.recent_old_r.valid && seq_ge(
          start, u_dut.recent_old_r.seq
      ) && ((int'(active_tree_age_r[a]) + RECENT_PERIOD - int'(u_dut.recent_count_r)) >=
            HOLD_LEVELS)));
  end

  // triggers in the pipeline are in a recent register
  for (genvar k = 1; k < PIPE_STAGES; k++) begin : g_hold_stage_ghost
    always_comb
      a_formal_hold_stage_cover :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] || (stage_new_r[k] != stage_old_r[k]));

    always_comb
      a_formal_hold_stage_new :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] || !stage_new_r[k] ||
              (u_dut.recent_new_r.valid && seq_ge(
          stage_first[k], u_dut.recent_new_r.seq
      )));

    always_comb
      a_formal_hold_stage_old :
      assert (!i_rst_n || !u_dut.pipe_valid_r[k] || !stage_old_r[k] ||
              (u_dut.recent_old_r.valid && seq_ge(
          stage_first[k], u_dut.recent_old_r.seq
      ) && ((k - STAGE_AGE + RECENT_PERIOD - int'(u_dut.recent_count_r)) >= HOLD_LEVELS)));
  end

  // ===========================================================================
  // Reach of the bounded runs
  // ===========================================================================
  c_lost_full :
  cover property (@(posedge i_clk) i_rst_n && trig_lost);

  c_timeout :
  cover property (@(posedge i_clk) i_rst_n && release_job && job.timeout);

  // a released window running across the end of the index
  c_index_wrap :
  cover property (@(posedge i_clk) i_rst_n && release_job && !job.timeout &&
                  ((int'(job.first.slot) + int'(job.last_idx)) >= INDEX_DEPTH));

  c_active_full :
  cover property (@(posedge i_clk) i_rst_n && head_may_leave && u_dut.active_full);

  c_hold_queue :
  cover property (@(posedge i_clk) i_rst_n && u_dut.queue_valid_r[0] && !u_dut.queue_gone_r[0] &&
                  (int'(queue_age_r[0]) >= HOLD_LAG));

  c_hold_active :
  cover property (@(posedge i_clk) i_rst_n && u_dut.active_valid_r[0] && u_dut.active_need_r[0] &&
                  (int'(active_age_r[0]) >= HOLD_LAG));

  logic unused_outputs;
  assign unused_outputs = ^{late_inc, cfg_r};

endmodule
