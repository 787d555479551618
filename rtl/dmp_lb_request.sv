// =============================================================================
// dmp_lb_request.sv : request FIFO, live crossing checks and lookup issue
// =============================================================================

module dmp_lb_request
  import dmp_pkg::*;
#(
    parameter build_e BUILD       = BUILD_LARGE,
    parameter int     INDEX_DEPTH = build_index_depth(BUILD),
    parameter int     MAX_LATENCY = build_max_latency(BUILD),
    parameter int     EVICT_GUARD = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input mode_bcast_t i_mode,
    input cfg_t        i_cfg,

    // crossing being written, its close and the watermark
    input logic  i_close_valid,
    input xing_t i_write_xing,
    input seq_t  i_wm,

    // first window crossing of the oldest queued or active trigger
    input logic i_hold_valid,
    input seq_t i_hold_seq,

    // read requests
    input  logic      i_rq_valid,
    input  read_req_t i_rq,
    output logic      o_rq_ready,

    // index reads and lookups
    input  logic       i_room,
    input  logic       i_index_ready,
    output logic       o_index_read,
    output slot_t      o_index_slot,
    output lookup_op_t o_issue,

    // oldest crossing not yet freed or evicted
    output seq_t o_live
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int EVICT_DIST = INDEX_DEPTH - EVICT_GUARD;
  localparam int REQ_DEPTH = 2;  // head and tail registers
  localparam int LAG_W = $clog2(MAX_LATENCY + 2 ** WINDOW_W);

  if ((EVICT_GUARD < 2) || (EVICT_GUARD >= INDEX_DEPTH)) begin : g_bad_guard
    $error("dmp_lb_request: guard %0d does not fit %0d slots", EVICT_GUARD, INDEX_DEPTH);
  end

  typedef logic [LAG_W-1:0] lag_t;

  // ---------------------------------------------------------------------------
  // Write mode of every live crossing
  // ---------------------------------------------------------------------------
  // Set at the close of each crossing, because mode_of gives the new mode for
  // older crossings too once a change has committed. The bit is looked up
  // for every crossing that live_r can hold next cycle.
  localparam int NEXT_STAY = 0;
  localparam int NEXT_STEP = 1;
  localparam int NEXT_SKIP = 2;
  localparam int NEXT_CHOICES = 3;

  typedef logic [$clog2(NEXT_CHOICES)-1:0] choice_t;

  // slot bits that address the padded copy of the stream bits
  localparam int WORD_ADDR_W = (INDEX_DEPTH / SLOTS_PER_WORD > 1) ? $clog2(
      INDEX_DEPTH / SLOTS_PER_WORD
  ) : 1;
  localparam int FLAT_W = (INDEX_DEPTH > 1) ? $clog2(INDEX_DEPTH) : 1;
  localparam int LOOK_W = (BUILD == BUILD_LARGE) ? WORD_ADDR_W + SLOT_SUB_W : FLAT_W;

  xing_t                    live_r;
  logic                     close_stream;
  logic  [   2**LOOK_W-1:0] stream_read;
  xing_t [NEXT_CHOICES-1:0] next_live;
  logic  [NEXT_CHOICES-1:0] next_stored;
  logic  [NEXT_CHOICES-1:0] next_stream;

  assign close_stream = (mode_of(i_mode, i_write_xing.seq) == MODE_STREAM);

  // The lookups read a copy padded with zeros to every value of the slot
  // fields, so that no slot can index past the end. The padding is constant
  // and only narrows the select.
  if (BUILD == BUILD_LARGE) begin : g_stream_packed
    localparam int WORDS = INDEX_DEPTH / SLOTS_PER_WORD;
    localparam int READ_WORDS = 2 ** WORD_ADDR_W;
    localparam int READ_SUBS = 2 ** SLOT_SUB_W;

    typedef logic [READ_SUBS-1:0] subs_t;

    logic  [     WORDS-1:0][SLOTS_PER_WORD-1:0] stream_r;
    subs_t [READ_WORDS-1:0]                     stream_words;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stream_r <= '0;
      end else if (i_close_valid) begin
        stream_r[i_write_xing.slot[SLOT_W-1:SLOT_SUB_W]][i_write_xing.slot[SLOT_SUB_W-1:0]] <= close_stream;
      end
    end

    always_comb begin
      stream_words = '0;
      for (int word = 0; word < WORDS; word++) stream_words[word] = subs_t'(stream_r[word]);
    end

    assign stream_read = stream_words;
  end else begin : g_stream_flat
    logic [INDEX_DEPTH-1:0] stream_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stream_r <= '0;
      end else if (i_close_valid) begin
        stream_r[i_write_xing.slot[FLAT_W-1:0]] <= close_stream;
      end
    end

    localparam int READ_SLOTS = 2 ** LOOK_W;

    assign stream_read = READ_SLOTS'(stream_r);
  end

  assign next_stored[NEXT_STAY] = stream_read[next_live[NEXT_STAY].slot[LOOK_W-1:0]];
  assign next_stored[NEXT_STEP] = stream_read[next_live[NEXT_STEP].slot[LOOK_W-1:0]];

  // a close in this cycle writes the bit looked up for the next
  for (genvar choice = 0; choice < NEXT_CHOICES; choice++) begin : g_next_stream
    assign next_stream[choice] = (i_close_valid && (i_write_xing.slot == next_live[choice].slot)) ?
                                 close_stream : next_stored[choice];
  end

  // ---------------------------------------------------------------------------
  // Triggered freeing
  // ---------------------------------------------------------------------------
  // Crossing c may go once the watermark has reached c + latency + window - 1.
  // The limit lags the watermark by a cycle, which only delays freeing.
  lag_t lag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_r <= '0;
    end else begin
      lag_r <= lag_t'(i_cfg.latency) + lag_t'(i_cfg.window) - lag_t'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Request FIFO
  // ---------------------------------------------------------------------------
  // Each request also carries the live crossing and the eviction limit that
  // it leaves behind if it skips live crossings, to keep the adds off the
  // issue path. The stream bit of that crossing is looked up at the push and
  // follows every later close of its slot, because the lookup does not fit
  // behind the FIFO read.
  typedef struct packed {
    read_req_t req;
    xing_t     after;
    seq_t      evict_at;
    logic      stream;
  } rq_entry_t;

  typedef logic [$clog2(REQ_DEPTH+1)-1:0] rq_count_t;

  rq_entry_t rq_in;
  rq_entry_t rq_out;
  rq_entry_t rq_tail_r;
  rq_entry_t rq_tail_nxt;
  rq_entry_t rq_head_nxt;
  rq_count_t rq_count_r;
  logic      rq_full;
  logic      rq_empty;
  read_req_t rq_head;
  logic      rq_pop;
  logic      request_push;

  assign request_push   = i_rq_valid && o_rq_ready;
  assign rq_in.req      = i_rq;
  assign rq_in.after    = xing_next(BUILD, INDEX_DEPTH, i_rq.xing);
  assign rq_in.evict_at = i_rq.xing.seq + seq_t'(EVICT_DIST + 1);
  assign rq_in.stream   = stream_read[rq_in.after.slot[LOOK_W-1:0]];

  // The two entries are held as the head and the last request pushed, which
  // is the second entry when both are in use. The head is a register of its
  // own, so that no read select lies on the issue path.
  always_comb begin
    rq_tail_nxt = request_push ? rq_in : rq_tail_r;
    if (i_close_valid && (i_write_xing.slot == rq_tail_nxt.after.slot)) begin
      rq_tail_nxt.stream = close_stream;
    end

    rq_head_nxt = rq_out;
    if (i_close_valid && (i_write_xing.slot == rq_out.after.slot))
      rq_head_nxt.stream = close_stream;
    if (rq_pop || rq_empty) rq_head_nxt = rq_tail_nxt;
  end

  // payload, not reset
  always_ff @(posedge i_clk) begin
    rq_tail_r <= rq_tail_nxt;
    rq_out    <= rq_head_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_count_r <= '0;
    end else begin
      rq_count_r <= rq_count_r + rq_count_t'(request_push) - rq_count_t'(rq_pop);
    end
  end

  assign rq_empty   = (rq_count_r == '0);
  assign rq_full    = (rq_count_r == rq_count_t'(REQ_DEPTH));
  assign rq_head    = rq_out.req;
  assign o_rq_ready = i_rst_n && !rq_full;

  assign next_stored[NEXT_SKIP] = rq_out.stream;

  // A request can wait in the FIFO for any number of crossings. Each entry
  // keeps a sticky far bit, because the age check of a new head is a sequence
  // compare. The head takes the bit of the tail that moves up.
  logic head_far_r;
  logic tail_far_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_far_r <= 1'b0;
      tail_far_r <= 1'b0;
    end else begin
      tail_far_r <= !request_push && (tail_far_r || seq_far(
          far_tag(rq_tail_r.req.xing.seq), live_r.seq
      ));
      if (rq_pop || rq_empty) head_far_r <= rq_full && tail_far_r;
      else if (seq_far(far_tag(rq_head.xing.seq), live_r.seq)) head_far_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup issue
  // ---------------------------------------------------------------------------
  // Every lookup reads slot(c + 1) for the end of crossing c. The start comes
  // from the previous lookup when it was for c - 1, otherwise from a prefetch
  // of slot(c) issued the cycle before.
  seq_t                          evict_at_r;
  logic                          last_valid_r;
  seq_t                          last_next_seq_r;
  logic                          pair_r;
  lookup_op_e                    pair_kind_r;
  xing_t                         pair_xing_r;
  logic                          pair_keep_r;

  logic                          evict_due;
  logic                          free_due;
  logic                          head_old;
  logic                          sel_valid;
  lookup_op_e                    sel_kind;
  xing_t                         sel_xing;
  logic                          sel_keep;
  logic                          sel_chain;
  logic                          chain_live;
  logic                          chain_head;
  logic                          sel_read;
  logic                          sel_prefetch;
  logic                          issue;
  logic                          issue_main;
  logic                          store_rd_valid;
  slot_t                         store_rd_slot;

  // ---------------------------------------------------------------------------
  // Live crossing checks
  // ---------------------------------------------------------------------------
  // The stream bit, the eviction limit, the watermark checks and the hold
  // check of the live crossing are registered. Each is evaluated for the
  // three values that live_r can take next and picked with the select of
  // live_r, because the stream lookup alone takes half the period. The age
  // of the FIFO head against the live crossing is registered too, after the
  // first cycle of each head.
  seq_t       [NEXT_CHOICES-1:0] next_evict_at;
  seq_t                          wm_nxt;
  seq_t                          free_limit_nxt;
  logic       [NEXT_CHOICES-1:0] next_due;
  logic       [NEXT_CHOICES-1:0] next_held;
  logic       [NEXT_CHOICES-1:0] next_free;
  choice_t                       live_choice;
  xing_t                         live_nxt;
  seq_t                          evict_at_nxt;
  logic                          evict_due_nxt;
  logic                          free_ok_nxt;
  logic                          live_stream_nxt;
  logic                          evict_due_r;
  logic                          free_ok_r;
  logic                          live_stream_r;
  logic                          head_old_direct;
  logic                          head_old_nxt;
  logic                          head_old_r;
  logic                          head_fresh_r;

  // A request that skips live crossings is at the FIFO head, also while it
  // waits as the pair, because the head is popped only when it issues.
  assign next_live[NEXT_STAY]     = live_r;
  assign next_live[NEXT_STEP]     = xing_next(BUILD, INDEX_DEPTH, live_r);
  assign next_live[NEXT_SKIP]     = rq_out.after;
  assign next_evict_at[NEXT_STAY] = evict_at_r;
  assign next_evict_at[NEXT_STEP] = evict_at_r + seq_t'(1);
  assign next_evict_at[NEXT_SKIP] = rq_out.evict_at;

  assign wm_nxt                   = i_close_valid ? i_write_xing.seq : i_wm;
  assign free_limit_nxt           = i_wm - seq_t'(lag_r);

  for (genvar choice = 0; choice < NEXT_CHOICES; choice++) begin : g_next_checks
    assign next_due[choice] = seq_ge(wm_nxt, next_evict_at[choice]);
    assign next_held[choice] = i_hold_valid && seq_ge(next_live[choice].seq, i_hold_seq);
    assign next_free[choice] = !next_stream[choice] && !next_held[choice] && seq_ge(
        wm_nxt, next_live[choice].seq
    ) && seq_ge(
        free_limit_nxt, next_live[choice].seq
    );
  end

  // Age of the head. A new head is compared with live_r in its first cycle,
  // from flops, because the request input arrives late. Later a step of
  // live_r ages it only when it is for live_r itself, which is an equality,
  // so no compare follows the issue select.
  assign head_old_direct = !seq_ge(rq_head.xing.seq, live_r.seq);
  assign head_old = head_far_r || (head_fresh_r ? head_old_direct : head_old_r);
  assign head_old_nxt    = (live_choice == choice_t'(NEXT_STEP)) ?
                           (head_old || (rq_head.xing.seq == live_r.seq)) : head_old;

  // picked by the move of live_r
  always_comb begin
    live_nxt        = next_live[NEXT_STAY];
    evict_at_nxt    = next_evict_at[NEXT_STAY];
    evict_due_nxt   = next_due[NEXT_STAY];
    free_ok_nxt     = next_free[NEXT_STAY];
    live_stream_nxt = next_stream[NEXT_STAY];
    if (live_choice == choice_t'(NEXT_STEP)) begin
      live_nxt        = next_live[NEXT_STEP];
      evict_at_nxt    = next_evict_at[NEXT_STEP];
      evict_due_nxt   = next_due[NEXT_STEP];
      free_ok_nxt     = next_free[NEXT_STEP];
      live_stream_nxt = next_stream[NEXT_STEP];
    end else if (live_choice == choice_t'(NEXT_SKIP)) begin
      live_nxt        = next_live[NEXT_SKIP];
      evict_at_nxt    = next_evict_at[NEXT_SKIP];
      evict_due_nxt   = next_due[NEXT_SKIP];
      free_ok_nxt     = next_free[NEXT_SKIP];
      live_stream_nxt = next_stream[NEXT_SKIP];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_due_r   <= 1'b0;
      free_ok_r     <= 1'b0;
      live_stream_r <= 1'b0;
      head_old_r    <= 1'b0;
      head_fresh_r  <= 1'b1;
    end else begin
      evict_due_r   <= evict_due_nxt;
      free_ok_r     <= free_ok_nxt;
      live_stream_r <= live_stream_nxt;
      head_old_r    <= head_old_nxt;
      head_fresh_r  <= rq_pop || rq_empty;
    end
  end

  // A triggered or off crossing goes once it is closed, past the latency
  // rule and the hold, and no request waits. Copies still pending keep their
  // records through the free pointer.
  assign evict_due  = evict_due_r;
  assign free_due   = free_ok_r && rq_empty;

  // A lookup chains on the previous one when it is for the next crossing.
  // Both candidates are compared ahead of the select to keep it short.
  assign chain_live = last_valid_r && (live_r.seq == last_next_seq_r);
  assign chain_head = last_valid_r && (rq_head.xing.seq == last_next_seq_r);

  // eviction first, so that an index slot is never read after its reuse, and
  // triggered freeing last
  always_comb begin
    sel_valid = 1'b0;
    sel_kind  = OP_ANSWER;
    sel_xing  = rq_head.xing;
    sel_keep  = rq_head.keep;
    sel_chain = chain_head;
    if (pair_r) begin
      sel_valid = (pair_kind_r == OP_EVICT) || i_room;
      sel_kind  = pair_kind_r;
      sel_xing  = pair_xing_r;
      sel_keep  = pair_keep_r;
      sel_chain = 1'b0;
    end else if (evict_due) begin
      sel_valid = 1'b1;
      sel_kind  = OP_EVICT;
      sel_xing  = live_r;
      sel_keep  = 1'b0;
      sel_chain = chain_live;
    end else if (!rq_empty) begin
      sel_valid = i_room;
      sel_kind  = head_old ? OP_ANSWER : OP_REQUEST;
    end else if (free_due) begin
      sel_valid = 1'b1;
      sel_kind  = OP_EVICT;
      sel_xing  = live_r;
      sel_keep  = 1'b0;
      sel_chain = chain_live;
    end
  end

  assign sel_read     = (sel_kind != OP_ANSWER);
  assign sel_prefetch = sel_read && !pair_r && !sel_chain;
  assign issue        = sel_valid && (!sel_read || i_index_ready);
  assign issue_main   = issue && !sel_prefetch && sel_read;
  assign rq_pop       = issue && !sel_prefetch && (sel_kind != OP_EVICT);

  // a stream request moves the oldest live crossing past itself and frees
  // the triggered or off crossings that it skips
  always_comb begin
    if (issue_main && (sel_kind == OP_EVICT)) begin
      live_choice = choice_t'(NEXT_STEP);
    end else if (issue_main && (sel_kind == OP_REQUEST) && !sel_keep) begin
      live_choice = choice_t'(NEXT_SKIP);
    end else begin
      live_choice = choice_t'(NEXT_STAY);
    end
  end

  assign store_rd_valid = sel_valid && sel_read;
  assign store_rd_slot = sel_prefetch ? sel_xing.slot : slot_next(
      BUILD, INDEX_DEPTH, sel_xing.slot
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r          <= '0;
      evict_at_r      <= seq_t'(EVICT_DIST);
      last_valid_r    <= 1'b0;
      last_next_seq_r <= '0;
      pair_r          <= 1'b0;
      pair_kind_r     <= OP_ANSWER;
      pair_xing_r     <= '0;
      pair_keep_r     <= 1'b0;
    end else begin
      if (issue && sel_prefetch) begin
        pair_r      <= 1'b1;
        pair_kind_r <= sel_kind;
        pair_xing_r <= sel_xing;
        pair_keep_r <= sel_keep;
      end else if (issue) begin
        pair_r <= 1'b0;
      end

      if (issue_main) begin
        last_valid_r    <= 1'b1;
        last_next_seq_r <= sel_xing.seq + seq_t'(1);
      end

      live_r     <= live_nxt;
      evict_at_r <= evict_at_nxt;
    end
  end

  assign o_index_read = store_rd_valid;
  assign o_index_slot = store_rd_slot;
  assign o_live       = live_r.seq;

  always_comb begin
    o_issue.valid  = issue;
    o_issue.kind   = sel_prefetch ? OP_PREFETCH : sel_kind;
    o_issue.xing   = sel_xing;
    o_issue.keep   = sel_keep;
    o_issue.chain  = sel_chain;
    o_issue.stream = live_stream_r;
  end

  logic unused_signals;
  assign unused_signals = ^{i_cfg, i_write_xing.wrap};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // slots index the stream bits, so they must be legal encodings
  a_live_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid(
      BUILD, INDEX_DEPTH, live_r.slot
  ));

  a_lookup_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid(
      BUILD, INDEX_DEPTH, next_live[live_choice].slot
  ));

  // the lag register is sized for the largest latency the register file takes
  a_latency_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_cfg.latency <= LATENCY_W'(MAX_LATENCY)));

  // registered live checks against their direct forms
  seq_t free_limit_r;
  logic hold_valid_r;
  seq_t hold_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_limit_r <= '1;
      hold_valid_r <= 1'b1;
      hold_seq_r   <= '0;
    end else begin
      free_limit_r <= free_limit_nxt;
      hold_valid_r <= i_hold_valid;
      hold_seq_r   <= i_hold_seq;
    end
  end

  // Write mode by sequence number and requests that skip live crossings. A
  // skip may only pass triggered or off crossings.
  bit   stream_seq_r[2**SEQ_W];
  logic skip_stream;

  always_ff @(posedge i_clk) begin
    if (i_close_valid) stream_seq_r[i_write_xing.seq] <= close_stream;
  end

  always_comb begin
    skip_stream = 1'b0;
    if (issue_main && (sel_kind == OP_REQUEST) && !sel_keep) begin
      for (seq_t seq = live_r.seq; seq != sel_xing.seq; seq++) begin
        if (stream_seq_r[seq]) skip_stream = 1'b1;
      end
    end
  end

  a_formal_evict_closed :
  assert property (@(posedge i_clk) !i_rst_n || !(issue_main && (sel_kind == OP_EVICT)) || seq_ge(
      i_wm, sel_xing.seq
  ));

  a_evict_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && (sel_kind == OP_EVICT)) |-> (sel_xing == live_r));

  a_stream_only_evicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && !pair_r && (sel_kind == OP_EVICT) && live_stream_r) |-> evict_due);

  a_free_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && !pair_r && (sel_kind == OP_EVICT) && !evict_due) |->
    !(hold_valid_r && seq_ge(
      live_r.seq, hold_seq_r
  )));

  a_stream_not_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !skip_stream);

  a_request_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rq_valid && o_rq_ready) |-> seq_ge(
      i_wm, i_rq.xing.seq
  ));

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rq_valid && !o_rq_ready) |=> (i_rq_valid && $stable(
      i_rq
  )));

  a_index_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue && sel_read) |-> seq_ge(
      sel_xing.seq + seq_t'(INDEX_DEPTH - EVICT_GUARD / 2), i_wm
  ));

  a_live_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (evict_due_r == seq_ge(
      i_wm, evict_at_r
  )) && (live_stream_r == next_stored[NEXT_STAY]) &&
      (free_ok_r == (!live_stream_r && !(hold_valid_r && seq_ge(
      live_r.seq, hold_seq_r
  )) && seq_ge(
      i_wm, live_r.seq
  ) && seq_ge(
      free_limit_r, live_r.seq
  ))));

  // Crossing numbers that do not wrap, for checks that hold however long a
  // request waits. A request is placed against the live crossing as it is
  // pushed, which a_request_near keeps within reach of seq_ge.
  longint live_abs_r;
  longint head_abs_r;
  longint tail_abs_r;
  longint tail_abs_nxt;
  seq_t   push_lead;

  assign push_lead    = i_rq.xing.seq - live_r.seq;
  assign tail_abs_nxt = request_push ? live_abs_r + longint'($signed(push_lead)) : tail_abs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_abs_r <= 0;
    end else begin
      live_abs_r <= live_abs_r + longint'(seq_t'(live_nxt.seq - live_r.seq));
      tail_abs_r <= tail_abs_nxt;
      if (rq_pop || rq_empty) head_abs_r <= tail_abs_nxt;
    end
  end

  a_request_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_push |-> seq_ge(
      i_rq.xing.seq + seq_t'(3 << FAR_SHIFT), live_r.seq
  ));

  a_live_near :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_ge(
      live_r.seq + seq_t'(INDEX_DEPTH), i_wm
  ));

  a_head_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rq_empty |-> (head_old == (head_abs_r < live_abs_r)));

  a_far_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !rq_empty |-> (!head_far_r || (head_abs_r + longint'(INDEX_DEPTH) < live_abs_r)));

  // request FIFO, with its stream bits against a direct lookup
  a_request_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_pop |-> !rq_empty);

  a_request_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_count_r <= rq_count_t'(REQ_DEPTH));

  a_request_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rq_empty |-> ((rq_out.stream == stream_read[
      rq_out.after.slot[LOOK_W-1:0]
  ]) && (rq_tail_r.stream == stream_read[
      rq_tail_r.after.slot[LOOK_W-1:0]
  ])));

  a_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid |-> sel_chain == (!pair_r && last_valid_r && (sel_xing.seq == last_next_seq_r)));

  a_skip_from :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (live_choice == choice_t'(NEXT_SKIP)) |->
    ((next_live[NEXT_SKIP] == xing_next(
      BUILD, INDEX_DEPTH, sel_xing
  )) && (next_evict_at[NEXT_SKIP] == sel_xing.seq + seq_t'(EVICT_DIST + 1))));

  a_live_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_ge(i_wm + seq_t'(1), live_r.seq));
`endif

endmodule
