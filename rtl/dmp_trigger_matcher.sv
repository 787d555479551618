// =============================================================================
// dmp_trigger_matcher.sv : trigger queue, window arithmetic and timeouts
// =============================================================================

module dmp_trigger_matcher
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    parameter int QUEUE_DEPTH = TRIG_QUEUE_DEPTH,
    parameter int ACTIVE_DEPTH = 8,
    parameter int INDEX_DEPTH = build_index_depth(BUILD),
    parameter int MAX_LATENCY = build_max_latency(BUILD),
    localparam int NUM_SECTORS = build_sectors(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_trig,
    input logic        [TRIG_ID_W-1:0] i_trig_id,
    input now_t                        i_now,
    input mode_bcast_t                 i_mode,
    input cfg_t                        i_cfg,

    input seq_t [NUM_SECTORS-1:0] i_wm,
    input seq_t [NUM_SECTORS-1:0] i_live,

    // jobs to the event builder
    output logic      o_job_valid,
    output trig_job_t o_job,
    input  logic      i_job_ready,
    input  logic      i_job_done,

    // crossings still needed, to the latency buffers
    output logic o_hold_valid,
    output seq_t o_hold_seq,

    output logic             o_trig_lost,
    output logic [INC_W-1:0] o_late_inc
);

  localparam logic SMALL = (BUILD == BUILD_SMALL);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int ACTIVE_PTR_W = $clog2(ACTIVE_DEPTH);
  localparam int ACTIVE_COUNT_W = $clog2(ACTIVE_DEPTH + 1);
  localparam int INDEX_WORD_W = SLOT_W - SLOT_SUB_W;
  localparam int INDEX_WORDS = INDEX_DEPTH / SLOTS_PER_WORD;
  localparam int HOLD_LEVELS = $clog2(QUEUE_DEPTH + ACTIVE_DEPTH);
  localparam int HOLD_LEAVES = 2 ** HOLD_LEVELS;
  localparam int PIPE_STAGES = 4;
  localparam int RECENT_COUNT_W = $clog2(PIPE_STAGES + 1 + HOLD_LEVELS);

  // 205 / 1024 rounds down to exactly 1/5 for every latency below 1024
  localparam int FIFTH_MUL = 205;
  localparam int FIFTH_SHIFT = 10;
  localparam int FIFTH_PROD_W = LATENCY_W + 8;

  typedef logic [INDEX_WORD_W-1:0] word_t;
  typedef logic [SLOT_SUB_W-1:0] sub_t;
  typedef logic [LATENCY_W-1:0] latency_t;
  typedef logic [WIN_IDX_W-1:0] win_idx_t;
  typedef logic [TRIG_ID_W-1:0] trig_id_t;

  // trigger on its way into the queue
  typedef struct packed {
    xing_t    xing;
    bcid_t    bcid;
    trig_id_t id;
    latency_t latency;
    win_idx_t last_idx;
    word_t    lat_words;
    sub_t     lat_sub;
    seq_t     first_seq;
    seq_t     last_seq;
  } trig_pipe_t;

  typedef struct packed {
    xing_t    first;
    seq_t     last_seq;
    win_idx_t last_idx;
    trig_id_t id;
    bcid_t    bcid;
  } queue_entry_t;

  typedef struct packed {
    logic valid;
    seq_t seq;
  } hold_t;

  function automatic seq_t seq_min(seq_t a, seq_t b);
    return seq_ge(a, b) ? b : a;
  endfunction

  function automatic seq_t seq_max(seq_t a, seq_t b);
    return seq_ge(a, b) ? a : b;
  endfunction

  function automatic hold_t hold_min(hold_t a, hold_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return seq_ge(a.seq, b.seq) ? b : a;
  endfunction

  // ===========================================================================
  // Sector reduction
  // ===========================================================================
  // The oldest watermark decides whether a window is closed, the newest live
  // crossing whether a window start is gone. Both lag by two cycles, which
  // only delays a release or a timeout.
  seq_t [MAX_SECTORS-1:0] wm_all;
  seq_t [MAX_SECTORS-1:0] live_all;
  seq_t [            1:0] wm_pair_r;
  seq_t [            1:0] live_pair_r;
  seq_t                   wm_min_r;
  seq_t                   live_max_r;

  always_comb begin
    for (int s = 0; s < MAX_SECTORS; s++) begin
      wm_all[s]   = i_wm[0];
      live_all[s] = i_live[0];
    end
    for (int s = 0; s < NUM_SECTORS; s++) begin
      wm_all[s]   = i_wm[s];
      live_all[s] = i_live[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wm_pair_r   <= '1;
      live_pair_r <= '0;
      wm_min_r    <= '1;
      live_max_r  <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        wm_pair_r[p]   <= seq_min(wm_all[2*p], wm_all[2*p+1]);
        live_pair_r[p] <= seq_max(live_all[2*p], live_all[2*p+1]);
      end
      wm_min_r   <= seq_min(wm_pair_r[0], wm_pair_r[1]);
      live_max_r <= seq_max(live_pair_r[0], live_pair_r[1]);
    end
  end

  // ===========================================================================
  // Mode boundary
  // ===========================================================================
  mode_bcast_t mode_prev_r;
  logic        flush;
  logic        trig_accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_prev_r <= '{cur: MODE_OFF, nxt: MODE_OFF, c0: '0, pending: 1'b0};
    end else begin
      mode_prev_r <= i_mode;
    end
  end

  // The builder has walked past the last triggered crossing, so whatever
  // still waits here is discarded.
  assign flush = mode_prev_r.pending && !i_mode.pending &&
                 (mode_prev_r.cur == MODE_TRIGGERED) && (i_mode.cur != MODE_TRIGGERED);

  assign trig_accept = i_trig && (mode_of(i_mode, i_now.xing.seq) == MODE_TRIGGERED);

  // First triggered crossing after a change into triggered mode. Crossings
  // before it were off or stream crossings, so a window reaching back there
  // is gone. The mark is dropped once every sector has moved past it, long
  // before the sequence wraps.
  logic trig_start_valid_r;
  seq_t trig_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_start_valid_r <= 1'b0;
      trig_start_r       <= '0;
    end else if (i_mode.pending && (i_mode.nxt == MODE_TRIGGERED) &&
                 (i_mode.cur != MODE_TRIGGERED)) begin
      trig_start_valid_r <= 1'b1;
      trig_start_r       <= i_mode.c0;
    end else if (seq_ge(live_max_r, trig_start_r)) begin
      trig_start_valid_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Window arithmetic
  // ===========================================================================
  logic         [ PIPE_STAGES-1:0] pipe_valid_r;
  trig_pipe_t                      sample_r;
  trig_pipe_t                      split_r;
  trig_pipe_t                      sub_r;
  queue_entry_t                    entry_r;
  logic                            entry_gone_r;

  logic         [FIFTH_PROD_W-1:0] fifth_prod;
  sub_t                            five_words;
  xing_t                           first_xing;
  logic                            queue_full;
  logic                            push;
  logic                            lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else if (flush) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE_STAGES-2:0], trig_accept};
    end
  end

  // sample with the configuration of the trigger cycle
  always_ff @(posedge i_clk) begin
    sample_r           <= '0;
    sample_r.xing      <= i_now.xing;
    sample_r.bcid      <= i_now.bcid;
    sample_r.id        <= i_trig_id;
    sample_r.latency   <= i_cfg.latency;
    sample_r.last_idx  <= win_idx_t'(i_cfg.window - WINDOW_W'(1));
    sample_r.first_seq <= i_now.xing.seq - seq_t'(i_cfg.latency);
  end

  // latency as whole index words and a remainder
  assign fifth_prod = FIFTH_PROD_W'(sample_r.latency) * FIFTH_PROD_W'(FIFTH_MUL);

  always_ff @(posedge i_clk) begin
    split_r           <= sample_r;
    split_r.lat_words <= word_t'(fifth_prod >> FIFTH_SHIFT);
  end

  assign five_words = sub_t'(split_r.lat_words) + sub_t'({split_r.lat_words, 2'b00});

  always_ff @(posedge i_clk) begin
    sub_r          <= split_r;
    sub_r.lat_sub  <= sub_t'(split_r.latency) - five_words;
    sub_r.last_seq <= split_r.first_seq + seq_t'(split_r.last_idx);
  end

  // window start slot, one borrow at most because latency < index depth
  if (SMALL) begin : g_slot_flat
    logic [SLOT_W:0] slot_diff;

    assign slot_diff = {1'b0, sub_r.xing.slot} - (SLOT_W + 1)'(sub_r.latency);

    always_comb begin
      first_xing.seq  = sub_r.first_seq;
      first_xing.slot = slot_diff[SLOT_W-1:0];
      first_xing.wrap = sub_r.xing.wrap;
      if (slot_diff[SLOT_W]) begin
        first_xing.slot = slot_diff[SLOT_W-1:0] + slot_t'(INDEX_DEPTH);
        first_xing.wrap = !sub_r.xing.wrap;
      end
    end

    logic unused_split;
    assign unused_split = ^{sub_r.lat_words, sub_r.lat_sub};
  end else begin : g_slot_packed
    word_t                  slot_word;
    sub_t                   slot_sub;
    logic                   sub_borrow;
    sub_t                   first_sub;
    logic  [INDEX_WORD_W:0] word_diff;

    assign slot_word = sub_r.xing.slot[SLOT_W-1:SLOT_SUB_W];
    assign slot_sub = sub_r.xing.slot[SLOT_SUB_W-1:0];
    assign sub_borrow = (slot_sub < sub_r.lat_sub);
    assign first_sub  = sub_borrow ? slot_sub + sub_t'(SLOTS_PER_WORD) - sub_r.lat_sub
                                   : slot_sub - sub_r.lat_sub;
    assign word_diff  = {1'b0, slot_word} - {1'b0, sub_r.lat_words} - (INDEX_WORD_W + 1)'(sub_borrow);

    always_comb begin
      first_xing.seq  = sub_r.first_seq;
      first_xing.slot = {word_diff[INDEX_WORD_W-1:0], first_sub};
      first_xing.wrap = sub_r.xing.wrap ^ word_diff[INDEX_WORD_W];
      if (word_diff[INDEX_WORD_W]) begin
        first_xing.slot[SLOT_W-1:SLOT_SUB_W] = word_diff[INDEX_WORD_W-1:0] + word_t'(INDEX_WORDS);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r.first <= first_xing;
    entry_r.last_seq <= sub_r.last_seq;
    entry_r.last_idx <= sub_r.last_idx;
    entry_r.id <= sub_r.id;
    entry_r.bcid <= sub_r.bcid;
    entry_gone_r <= !seq_ge(
        first_xing.seq, live_max_r
    ) || (trig_start_valid_r && !seq_ge(
        first_xing.seq, trig_start_r
    ));
  end

  // ===========================================================================
  // Trigger queue
  // ===========================================================================
  queue_entry_t [  QUEUE_DEPTH-1:0] queue_r;
  logic         [  QUEUE_DEPTH-1:0] queue_valid_r;
  logic         [  QUEUE_DEPTH-1:0] queue_gone_r;
  logic         [  QUEUE_PTR_W-1:0] head_r;
  logic         [  QUEUE_PTR_W-1:0] tail_r;
  logic         [QUEUE_COUNT_W-1:0] count_r;

  queue_entry_t                     head;
  logic                             head_gone;
  logic                             head_closed;
  logic                             active_full;
  logic                             release_job;

  assign queue_full  = (count_r == QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign push        = pipe_valid_r[PIPE_STAGES-1] && !queue_full && !flush;
  assign lost        = pipe_valid_r[PIPE_STAGES-1] && queue_full && !flush;

  assign head        = queue_r[head_r];
  assign head_gone   = queue_gone_r[head_r] || !seq_ge(head.first.seq, live_max_r);
  assign head_closed = seq_ge(wm_min_r, head.last_seq);

  // served in arrival order, a gone window start releases at once
  assign o_job_valid = (count_r != '0) && !flush && !active_full && (head_gone || head_closed);
  assign release_job = o_job_valid && i_job_ready;

  always_comb begin
    o_job          = '0;
    o_job.first    = head.first;
    o_job.last_idx = head.last_idx;
    o_job.id       = head.id;
    o_job.bcid     = head.bcid;
    o_job.timeout  = head_gone;
  end

  always_ff @(posedge i_clk) begin
    if (push) queue_r[tail_r] <= entry_r;
  end

  // ===========================================================================
  // Active triggers
  // ===========================================================================
  // A released trigger stays here until the builder reports it done, so its
  // window is held while its records are still being read.
  seq_t [  ACTIVE_DEPTH-1:0] active_seq_r;
  logic [  ACTIVE_DEPTH-1:0] active_valid_r;
  logic [  ACTIVE_DEPTH-1:0] active_need_r;
  logic [  ACTIVE_PTR_W-1:0] active_head_r;
  logic [  ACTIVE_PTR_W-1:0] active_tail_r;
  logic [ACTIVE_COUNT_W-1:0] active_count_r;
  logic                      retire;

  assign active_full = (active_count_r == ACTIVE_COUNT_W'(ACTIVE_DEPTH));
  assign retire      = i_job_done && (active_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (release_job) active_seq_r[active_tail_r] <= head.first.seq;
  end

  // ===========================================================================
  // Window start checks
  // ===========================================================================
  // One comparator per queue entry serves both sets: the queue on even
  // cycles and the active list on odd ones. A window start found gone stays
  // gone, so an entry waiting through a wrap of the sequence never matches
  // new crossings.
  logic                   check_active_r;
  seq_t [QUEUE_DEPTH-1:0] check_seq;
  logic [QUEUE_DEPTH-1:0] check_gone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_active_r <= 1'b0;
    else check_active_r <= !check_active_r;
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      check_seq[i] = queue_r[i].first.seq;
      if (check_active_r && (i < ACTIVE_DEPTH)) check_seq[i] = active_seq_r[i];
      check_gone[i] = !seq_ge(check_seq[i], live_max_r);
    end
  end

  // queue control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_gone_r  <= '0;
      head_r        <= '0;
      tail_r        <= '0;
      count_r       <= '0;
    end else if (flush) begin
      queue_valid_r <= '0;
      queue_gone_r  <= '0;
      head_r        <= tail_r;
      count_r       <= '0;
    end else begin
      if (!check_active_r) begin
        queue_gone_r <= queue_gone_r | (queue_valid_r & check_gone);
      end
      if (release_job) begin
        queue_valid_r[head_r] <= 1'b0;
        head_r                <= head_r + QUEUE_PTR_W'(1);
      end
      if (push) begin
        queue_valid_r[tail_r] <= 1'b1;
        queue_gone_r[tail_r]  <= entry_gone_r;
        tail_r                <= tail_r + QUEUE_PTR_W'(1);
      end
      count_r <= count_r + QUEUE_COUNT_W'(push) - QUEUE_COUNT_W'(release_job);
    end
  end

  // active control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_valid_r <= '0;
      active_need_r  <= '0;
      active_head_r  <= '0;
      active_tail_r  <= '0;
      active_count_r <= '0;
    end else begin
      if (check_active_r) begin
        active_need_r <= active_need_r & ~(active_valid_r & check_gone[ACTIVE_DEPTH-1:0]);
      end
      if (retire) begin
        active_valid_r[active_head_r] <= 1'b0;
        active_need_r[active_head_r]  <= 1'b0;
        active_head_r                 <= active_head_r + ACTIVE_PTR_W'(1);
      end
      if (release_job) begin
        active_valid_r[active_tail_r] <= 1'b1;
        active_need_r[active_tail_r]  <= !head_gone;
        active_tail_r                 <= active_tail_r + ACTIVE_PTR_W'(1);
      end
      active_count_r <= active_count_r + ACTIVE_COUNT_W'(release_job) - ACTIVE_COUNT_W'(retire);
    end
  end

  // ===========================================================================
  // Hold
  // ===========================================================================
  // Minimum over every window start still needed, one tree level per cycle.
  // A new trigger enters the tree ten cycles after it is sampled at most (five
  // levels), while its window start cannot be freed before its own crossing
  // has left the capture pipeline, which takes longer.
  hold_t [HOLD_LEAVES-1:0] leaves;
  hold_t [HOLD_LEAVES-1:1] tree_r;

  always_comb begin
    leaves = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      leaves[i].valid = queue_valid_r[i] && !queue_gone_r[i];
      leaves[i].seq   = queue_r[i].first.seq;
    end
    for (int i = 0; i < ACTIVE_DEPTH; i++) begin
      leaves[QUEUE_DEPTH+i].valid = active_valid_r[i] && active_need_r[i];
      leaves[QUEUE_DEPTH+i].seq   = active_seq_r[i];
    end
  end

  // node n has children 2n and 2n + 1, leaves sit at HOLD_LEAVES and up
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int n = 1; n < HOLD_LEAVES; n++) tree_r[n].valid <= 1'b0;
    end else begin
      for (int n = 1; n < HOLD_LEAVES / 2; n++) begin
        tree_r[n] <= hold_min(tree_r[2*n], tree_r[2*n+1]);
      end
      for (int n = HOLD_LEAVES / 2; n < HOLD_LEAVES; n++) begin
        tree_r[n] <= hold_min(leaves[2*n-HOLD_LEAVES], leaves[2*n+1-HOLD_LEAVES]);
      end
    end
  end

  // The tree lags, so the window start of every trigger sampled in the last
  // one or two periods of the recent counter (16 to 32 cycles in the shipped
  // sizes) is also kept in two registers that take turns. A
  // trigger is then held from the second cycle after it was sampled, before
  // a TRG_CFG write made in its cycle can shorten the freeing rule of the
  // buffers.
  logic  [RECENT_COUNT_W-1:0] recent_count_r;
  hold_t                      recent_cand;
  hold_t                      recent_merged;
  hold_t                      recent_new_r;
  hold_t                      recent_old_r;
  hold_t                      hold;

  assign recent_cand.valid = pipe_valid_r[0];
  assign recent_cand.seq   = sample_r.first_seq;
  assign recent_merged     = hold_min(recent_new_r, recent_cand);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_count_r <= '0;
      recent_new_r   <= '0;
      recent_old_r   <= '0;
    end else begin
      recent_count_r <= recent_count_r + RECENT_COUNT_W'(1);
      if (recent_count_r == '1) begin
        recent_old_r <= recent_merged;
        recent_new_r <= '0;
      end else begin
        recent_new_r <= recent_merged;
      end
    end
  end

  assign hold         = hold_min(tree_r[1], hold_min(recent_new_r, recent_old_r));
  assign o_hold_valid = hold.valid;
  assign o_hold_seq   = hold.seq;

  // ===========================================================================
  // Late triggers
  // ===========================================================================
  logic [INC_W-1:0] flush_count;
  logic [INC_W-1:0] late_r;
  logic             lost_r;

  always_comb begin
    flush_count = INC_W'(count_r);
    for (int p = 0; p < PIPE_STAGES; p++) flush_count += INC_W'(pipe_valid_r[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r <= '0;
      lost_r <= 1'b0;
    end else begin
      late_r <= (flush ? flush_count : '0) + INC_W'(lost) + INC_W'(release_job && head_gone);
      lost_r <= lost;
    end
  end

  assign o_trig_lost = lost_r;
  assign o_late_inc  = late_r;

  logic unused_signals;
  assign unused_signals = ^{i_now.cycle, i_cfg, mode_prev_r};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // sizes the logic relies on
  if ((QUEUE_DEPTH != 2 ** QUEUE_PTR_W) || (ACTIVE_DEPTH != 2 ** ACTIVE_PTR_W) ||
      (ACTIVE_DEPTH > QUEUE_DEPTH)) begin : g_depth_error
    $error(
        "dmp_trigger_matcher: depths %0d and %0d do not share the comparators",
        QUEUE_DEPTH,
        ACTIVE_DEPTH
    );
  end

  if ((MAX_LATENCY < 1) || (MAX_LATENCY >= INDEX_DEPTH) ||
      (MAX_LATENCY >= 2 ** FIFTH_SHIFT)) begin : g_latency_error
    $error("dmp_trigger_matcher: latency %0d needs more than one borrow", MAX_LATENCY);
  end

  if (!SMALL && ((INDEX_DEPTH % SLOTS_PER_WORD != 0) ||
                 (INDEX_WORDS > 2 ** INDEX_WORD_W))) begin : g_index_error
    $error("dmp_trigger_matcher: index of %0d does not pack five to a word", INDEX_DEPTH);
  end

`ifndef SYNTHESIS
  // linear slot number, for checking the borrow arithmetic
  function automatic int slot_linear(slot_t slot);
    if (SMALL) return int'(slot);
    return int'(slot[SLOT_W-1:SLOT_SUB_W]) * SLOTS_PER_WORD + int'(slot[SLOT_SUB_W-1:0]);
  endfunction

  // Every push takes the next arrival number, and every release must carry
  // the number after the previous one. The numbers are compared for
  // equality, so they never alias however long the run, and one bit above
  // the queue pointer keeps a stale entry from matching.
  localparam int ARRIVAL_W = QUEUE_PTR_W + 1;

  typedef logic [ARRIVAL_W-1:0] arrival_t;

  arrival_t [QUEUE_DEPTH-1:0] queue_arrival_r;
  arrival_t                   push_number_r;
  arrival_t                   release_number_r;
  xing_t                      entry_xing_r;
  latency_t                   entry_latency_r;
  int                         window_end;

  always_ff @(posedge i_clk) begin
    entry_xing_r    <= sub_r.xing;
    entry_latency_r <= sub_r.latency;
    if (push) queue_arrival_r[tail_r] <= push_number_r;
  end

  assign window_end = slot_linear(entry_r.first.slot) + int'(entry_latency_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_number_r    <= '0;
      release_number_r <= '0;
    end else begin
      if (push) push_number_r <= push_number_r + ARRIVAL_W'(1);
      if (release_job) release_number_r <= release_number_r + ARRIVAL_W'(1);

      // a flush discards every number not yet released
      if (flush) release_number_r <= push_number_r;
    end
  end

  // queue bounds
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      queue_valid_r
  ) == int'(count_r));

  a_active_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active_count_r <= ACTIVE_COUNT_W'(ACTIVE_DEPTH));

  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_done |-> (active_count_r != '0));

  // release order and conditions
  a_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_job |-> (queue_arrival_r[head_r] == release_number_r));

  a_release_from_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> queue_valid_r[head_r]);

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_sector_checks
    a_release_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_job_valid && !o_job.timeout) |-> seq_ge(
        i_wm[s], head.last_seq
    ));
  end

  a_timeout_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && o_job.timeout) |-> head_gone);

  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_ready && !flush) |=> (o_job_valid || flush));

  a_no_accept_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (pipe_valid_r[0] == 1'b0));

  // window arithmetic
  a_latency_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_valid_r[0] |-> ((sample_r.latency >= latency_t'(1)) &&
                         (sample_r.latency <= latency_t'(MAX_LATENCY))));

  a_window_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pipe_valid_r[PIPE_STAGES-1] |-> (
      (entry_r.first.seq + seq_t'(entry_latency_r) == entry_xing_r.seq) &&
      (window_end % INDEX_DEPTH == slot_linear(
      entry_xing_r.slot
  )) && ((entry_r.first.wrap ^ (window_end >= INDEX_DEPTH)) == entry_xing_r.wrap)));

  // The hold covers every window start still needed from the second cycle
  // after its trigger was sampled, through the recent registers until the
  // tree has it.
  a_formal_hold_split :
  assert property (@(posedge i_clk) !i_rst_n || !pipe_valid_r[1] || (o_hold_valid && seq_ge(
      split_r.first_seq, o_hold_seq
  )));

  a_formal_hold_sub :
  assert property (@(posedge i_clk) !i_rst_n || !pipe_valid_r[2] || (o_hold_valid && seq_ge(
      sub_r.first_seq, o_hold_seq
  )));

  a_formal_hold_entry :
  assert property (@(posedge i_clk) !i_rst_n || !pipe_valid_r[3] || (o_hold_valid && seq_ge(
      entry_r.first.seq, o_hold_seq
  )));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queue_hold
    a_formal_hold_queue :
    assert property (@(posedge i_clk) !i_rst_n || !queue_valid_r[i] || queue_gone_r[i] ||
                     (o_hold_valid && seq_ge(
        queue_r[i].first.seq, o_hold_seq
    )));
  end

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_active_hold
    a_formal_hold_active :
    assert property (@(posedge i_clk) !i_rst_n || !active_valid_r[i] || !active_need_r[i] ||
                     (o_hold_valid && seq_ge(
        active_seq_r[i], o_hold_seq
    )));
  end

  // one-expression forms for the formal proof
  a_formal_queue_bound :
  assert property (@(posedge i_clk) !i_rst_n || (count_r <= QUEUE_COUNT_W'(QUEUE_DEPTH)));

  a_formal_queue_count :
  assert property (@(posedge i_clk) !i_rst_n || ($countones(queue_valid_r) == int'(count_r)));

  a_formal_active_bound :
  assert property (@(posedge i_clk) !i_rst_n || (active_count_r <= ACTIVE_COUNT_W'(ACTIVE_DEPTH)));

  a_formal_release_order :
  assert property (@(posedge i_clk) !i_rst_n || !release_job ||
                   (queue_arrival_r[head_r] == release_number_r));

  // a head that may leave waits only for the builder or the active list
  a_formal_head_blocked :
  assert property (@(posedge i_clk) !i_rst_n || (count_r == '0) || !(head_gone || head_closed) ||
                   release_job || flush || !i_job_ready || active_full);

  a_formal_release_closed :
  assert property (@(posedge i_clk) !i_rst_n || !o_job_valid || o_job.timeout || seq_ge(
      wm_min_r, head.last_seq
  ));

  a_formal_no_push_full :
  assert property (@(posedge i_clk) !i_rst_n || !push || !queue_full);
`endif

endmodule
