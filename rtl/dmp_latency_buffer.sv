// =============================================================================
// dmp_latency_buffer.sv : per-sector record ring with crossing index
// =============================================================================

module dmp_latency_buffer
  import dmp_pkg::*;
#(
    parameter build_e BUILD              = BUILD_LARGE,
    parameter int     RING_DEPTH         = build_ring_depth(BUILD),
    parameter int     INDEX_DEPTH        = build_index_depth(BUILD),
    parameter int     MAX_LATENCY        = build_max_latency(BUILD),
    parameter int     EVICT_GUARD        = 8,
    parameter int     READOUT_FIFO_DEPTH = READOUT_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input mode_bcast_t i_mode,
    input cfg_t        i_cfg,

    // assembler
    input logic   i_rec_valid,
    input entry_t i_rec,
    input logic   i_close_valid,
    input logic   i_close_first,
    input xing_t  i_close_xing,

    // first window crossing of the oldest queued or active trigger
    input logic i_hold_valid,
    input seq_t i_hold_seq,

    // crossing state
    output seq_t o_wm,
    output seq_t o_live,

    // read requests and descriptors
    input  logic       i_rq_valid,
    input  read_req_t  i_rq,
    output logic       o_rq_ready,
    output logic       o_desc_valid,
    output read_desc_t o_desc,
    input  logic       i_desc_pop,

    // readout FIFO
    output logic   o_rd_valid,
    output entry_t o_rd,
    input  logic   i_rd_pop,

    // counters
    output logic [INC_W-1:0] o_overflow_inc,
    output logic             o_evict_drop
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int PTR_W = RING_ADDR_W + 1;
  localparam int INDEX_W = RING_ADDR_W + 1;
  localparam int MAX_COUNT = (RING_DEPTH <= 2 ** COUNT_W) ? RING_DEPTH - 1 : 2 ** COUNT_W - 1;
  localparam int EVICT_DIST = INDEX_DEPTH - EVICT_GUARD;
  localparam int WQ_DEPTH = 2;
  localparam int REQ_DEPTH = 2;  // head and tail registers
  localparam int DESC_DEPTH = 4;
  localparam int JOB_DEPTH = 4;
  localparam int LAG_W = $clog2(MAX_LATENCY + 2 ** WINDOW_W);

  if ((RING_DEPTH < 2) || (2 ** RING_ADDR_W != RING_DEPTH)) begin : g_bad_ring
    $error("dmp_latency_buffer: ring depth %0d is not a power of two", RING_DEPTH);
  end

  if ((EVICT_GUARD < 2) || (EVICT_GUARD >= INDEX_DEPTH)) begin : g_bad_guard
    $error("dmp_latency_buffer: guard %0d does not fit %0d slots", EVICT_GUARD, INDEX_DEPTH);
  end

  typedef logic [RING_ADDR_W-1:0] addr_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [LAG_W-1:0] lag_t;

  // Index entry of slot(c), written when crossing c starts: the overflow bit
  // of crossing c - 1 and the ring address of the first record of c.
  typedef struct packed {
    logic  overflow;
    addr_t start;
  } index_t;

  typedef struct packed {
    entry_t entry;
    addr_t  addr;
  } wq_t;

  // An evict op frees the oldest live crossing, at the index limit or by the
  // triggered-mode rule.
  typedef enum logic [1:0] {
    OP_PREFETCH = 2'd0,
    OP_REQUEST = 2'd1,
    OP_EVICT = 2'd2,
    OP_ANSWER = 2'd3
  } op_e;

  typedef struct packed {
    logic  valid;
    op_e   kind;
    xing_t xing;
    logic  keep;
    logic  chain;
    logic  stream;
  } op_t;

  // ring order: a at or before b
  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
  endfunction

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  logic   rec_valid_r;
  entry_t rec_r;
  logic   close_valid_r;
  logic   close_first_r;
  xing_t  close_xing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r   <= 1'b0;
      close_valid_r <= 1'b0;
    end else begin
      rec_valid_r   <= i_rec_valid;
      close_valid_r <= i_close_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r         <= i_rec;
    close_first_r <= i_close_first;
    close_xing_r  <= i_close_xing;
  end

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------
  xing_t                           wr_xing_r;
  logic                            wr_overflow_r;
  count_t                          wr_count_r;
  ptr_t                            wr_ptr_r;
  ptr_t                            wr_start_r;
  seq_t                            wm_r;
  ptr_t                            free_ptr_r;

  logic                            idx_wr_valid_r;
  slot_t                           idx_wr_slot_r;
  index_t                          idx_wr_data_r;

  logic                            rec_in_next;
  xing_t                           rec_xing;
  logic                            rec_on;
  count_t                          rec_count;
  logic                            ring_full;
  logic                            rec_accept;
  logic                            rec_drop;
  ptr_t                            ptr_after;
  index_t                          close_entry;

  logic                            wq_empty;
  wq_t                             wq_head;
  logic                            wq_full;
  logic   [$clog2(WQ_DEPTH+1)-1:0] wq_count;

  // crossing that the record of this cycle belongs to
  assign rec_in_next = close_valid_r && close_first_r;
  assign rec_xing = rec_in_next ? close_xing_r : wr_xing_r;
  assign rec_count = rec_in_next ? '0 : wr_count_r;
  assign rec_on = (mode_of(i_mode, rec_xing.seq) != MODE_OFF);

  // A record is also dropped when its crossing already holds MAX_COUNT
  // records, because the descriptor count could not say more. A ring of fewer
  // than 16 entries lowers the limit to RING_DEPTH - 1, so that the span of
  // a crossing fits the ring address.
  assign ring_full    = (wr_ptr_r[RING_ADDR_W] != free_ptr_r[RING_ADDR_W]) &&
                        (wr_ptr_r[RING_ADDR_W-1:0] == free_ptr_r[RING_ADDR_W-1:0]);
  assign rec_accept = rec_valid_r && rec_on && !ring_full && (rec_count != count_t'(MAX_COUNT));
  assign rec_drop = rec_valid_r && rec_on && !rec_accept;
  assign ptr_after = wr_ptr_r + ptr_t'(rec_accept);

  always_comb begin
    if (close_first_r) begin
      close_entry.overflow = wr_overflow_r;
      close_entry.start    = wr_ptr_r[RING_ADDR_W-1:0];
    end else begin
      close_entry.overflow = wr_overflow_r || rec_drop;
      close_entry.start    = ptr_after[RING_ADDR_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_xing_r     <= '0;
      wr_overflow_r <= 1'b0;
      wr_count_r    <= '0;
      wr_ptr_r      <= '0;
      wr_start_r    <= '0;
      wm_r          <= '1;
    end else begin
      wr_ptr_r <= ptr_after;
      if (close_valid_r) begin
        wr_xing_r     <= close_xing_r;
        wr_overflow_r <= close_first_r && rec_drop;
        wr_count_r    <= close_first_r ? count_t'(rec_accept) : '0;
        wr_start_r    <= close_first_r ? wr_ptr_r : ptr_after;
        wm_r          <= wr_xing_r.seq;
      end else begin
        wr_overflow_r <= wr_overflow_r || rec_drop;
        wr_count_r    <= wr_count_r + count_t'(rec_accept);
      end
    end
  end

  // Slot 0 is written coming out of reset, because crossing 0 has no close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idx_wr_valid_r <= 1'b1;
      idx_wr_slot_r  <= slot_first();
      idx_wr_data_r  <= '0;
    end else begin
      idx_wr_valid_r <= close_valid_r;
      idx_wr_slot_r  <= close_xing_r.slot;
      idx_wr_data_r  <= close_entry;
    end
  end

  // write queue, drained whenever it holds a record
  dmp_fifo #(
      .WIDTH($bits(wq_t)),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rec_accept),
      .i_data ({rec_r, wr_ptr_r[RING_ADDR_W-1:0]}),
      .o_full (wq_full),
      .i_pop  (!wq_empty),
      .o_data (wq_head),
      .o_empty(wq_empty),
      .o_count(wq_count)
  );

  assign o_wm = wm_r;

  // ---------------------------------------------------------------------------
  // Index
  // ---------------------------------------------------------------------------
  logic   store_rd_valid;
  slot_t  store_rd_slot;
  logic   store_rd_ready;
  logic   store_data_valid;
  index_t store_data;

  dmp_slot_store #(
      .BUILD      (BUILD),
      .INDEX_DEPTH(INDEX_DEPTH),
      .DATA_W     (INDEX_W)
  ) u_index (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_valid(idx_wr_valid_r),
      .i_wr_slot (idx_wr_slot_r),
      .i_wr_data (idx_wr_data_r),
      .i_rd_valid(store_rd_valid),
      .i_rd_slot (store_rd_slot),
      .o_rd_ready(store_rd_ready),
      .o_rd_valid(store_data_valid),
      .o_rd_data (store_data)
  );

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

  assign close_stream = (mode_of(i_mode, wr_xing_r.seq) == MODE_STREAM);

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
      end else if (close_valid_r) begin
        stream_r[wr_xing_r.slot[SLOT_W-1:SLOT_SUB_W]][wr_xing_r.slot[SLOT_SUB_W-1:0]] <= close_stream;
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
      end else if (close_valid_r) begin
        stream_r[wr_xing_r.slot[FLAT_W-1:0]] <= close_stream;
      end
    end

    localparam int READ_SLOTS = 2 ** LOOK_W;

    assign stream_read = READ_SLOTS'(stream_r);
  end

  assign next_stored[NEXT_STAY] = stream_read[next_live[NEXT_STAY].slot[LOOK_W-1:0]];
  assign next_stored[NEXT_STEP] = stream_read[next_live[NEXT_STEP].slot[LOOK_W-1:0]];

  // a close in this cycle writes the bit looked up for the next
  for (genvar choice = 0; choice < NEXT_CHOICES; choice++) begin : g_next_stream
    assign next_stream[choice] = (close_valid_r && (wr_xing_r.slot == next_live[choice].slot)) ?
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
    if (close_valid_r && (wr_xing_r.slot == rq_tail_nxt.after.slot)) begin
      rq_tail_nxt.stream = close_stream;
    end

    rq_head_nxt = rq_out;
    if (close_valid_r && (wr_xing_r.slot == rq_out.after.slot)) rq_head_nxt.stream = close_stream;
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

  // ---------------------------------------------------------------------------
  // Lookup issue
  // ---------------------------------------------------------------------------
  // Every lookup reads slot(c + 1) for the end of crossing c. The start comes
  // from the previous lookup when it was for c - 1, otherwise from a prefetch
  // of slot(c) issued the cycle before.
  seq_t                               evict_at_r;
  logic                               last_valid_r;
  seq_t                               last_next_seq_r;
  logic                               pair_r;
  op_e                                pair_kind_r;
  xing_t                              pair_xing_r;
  logic                               pair_keep_r;
  op_t                                s1_r;
  op_t                                s2_r;

  logic                               evict_due;
  logic                               free_due;
  logic                               head_old;
  logic                               room;
  logic                               sel_valid;
  op_e                                sel_kind;
  xing_t                              sel_xing;
  logic                               sel_keep;
  logic                               sel_chain;
  logic                               chain_live;
  logic                               chain_head;
  logic                               sel_read;
  logic                               sel_prefetch;
  logic                               issue;
  logic                               issue_main;
  logic                               desc_full;
  logic                               desc_empty;
  logic    [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic    [ $clog2(JOB_DEPTH+1)-1:0] job_count;
  logic    [                     1:0] desc_inflight;
  logic    [                     1:0] job_inflight;

  // ---------------------------------------------------------------------------
  // Live crossing checks
  // ---------------------------------------------------------------------------
  // The stream bit, the eviction limit, the watermark checks and the hold
  // check of the live crossing are registered. Each is evaluated for the
  // three values that live_r can take next and picked with the select of
  // live_r, because the stream lookup alone takes half the period. The age
  // of the FIFO head against the live crossing is registered too, after the
  // first cycle of each head.
  seq_t    [        NEXT_CHOICES-1:0] next_evict_at;
  seq_t                               wm_nxt;
  seq_t                               free_limit_nxt;
  logic    [        NEXT_CHOICES-1:0] next_due;
  logic    [        NEXT_CHOICES-1:0] next_held;
  logic    [        NEXT_CHOICES-1:0] next_free;
  choice_t                            live_choice;
  xing_t                              live_nxt;
  seq_t                               evict_at_nxt;
  logic                               evict_due_nxt;
  logic                               free_ok_nxt;
  logic                               live_stream_nxt;
  logic                               evict_due_r;
  logic                               free_ok_r;
  logic                               live_stream_r;
  logic                               head_old_direct;
  logic                               head_old_nxt;
  logic                               head_old_r;
  logic                               head_fresh_r;

  // A request that skips live crossings is at the FIFO head, also while it
  // waits as the pair, because the head is popped only when it issues.
  assign next_live[NEXT_STAY]     = live_r;
  assign next_live[NEXT_STEP]     = xing_next(BUILD, INDEX_DEPTH, live_r);
  assign next_live[NEXT_SKIP]     = rq_out.after;
  assign next_evict_at[NEXT_STAY] = evict_at_r;
  assign next_evict_at[NEXT_STEP] = evict_at_r + seq_t'(1);
  assign next_evict_at[NEXT_SKIP] = rq_out.evict_at;

  assign wm_nxt                   = close_valid_r ? wr_xing_r.seq : wm_r;
  assign free_limit_nxt           = wm_r - seq_t'(lag_r);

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
  assign head_old = head_fresh_r ? head_old_direct : head_old_r;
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
  assign evict_due = evict_due_r;
  assign free_due = free_ok_r && rq_empty;

  // descriptor and job space for everything already in the pipeline
  assign desc_inflight = 2'((s1_r.valid && (s1_r.kind inside {OP_REQUEST, OP_ANSWER}))) +
                         2'((s2_r.valid && (s2_r.kind inside {OP_REQUEST, OP_ANSWER})));
  assign job_inflight  = 2'((s1_r.valid && (s1_r.kind == OP_REQUEST))) +
                         2'((s2_r.valid && (s2_r.kind == OP_REQUEST)));
  assign room = (32'(desc_count) + 32'(desc_inflight) < DESC_DEPTH) &&
                (32'(job_count) + 32'(job_inflight) < JOB_DEPTH);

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
      sel_valid = (pair_kind_r == OP_EVICT) || room;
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
      sel_valid = room;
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
  assign issue        = sel_valid && (!sel_read || store_rd_ready);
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
  assign store_rd_slot  = sel_prefetch ? sel_xing.slot : slot_next(BUILD, INDEX_DEPTH, sel_xing.slot);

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

  assign o_live = live_r.seq;

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
  op_t s0_op;

  always_comb begin
    s0_op.valid  = issue;
    s0_op.kind   = sel_prefetch ? OP_PREFETCH : sel_kind;
    s0_op.xing   = sel_xing;
    s0_op.keep   = sel_keep;
    s0_op.chain  = sel_chain;
    s0_op.stream = live_stream_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= s0_op.valid;
      s2_r.valid <= s1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r.kind   <= s0_op.kind;
    s1_r.xing   <= s0_op.xing;
    s1_r.keep   <= s0_op.keep;
    s1_r.chain  <= s0_op.chain;
    s1_r.stream <= s0_op.stream;
    s2_r.kind   <= s1_r.kind;
    s2_r.xing   <= s1_r.xing;
    s2_r.keep   <= s1_r.keep;
    s2_r.chain  <= s1_r.chain;
    s2_r.stream <= s1_r.stream;
  end

  // ---------------------------------------------------------------------------
  // Lookup result
  // ---------------------------------------------------------------------------
  addr_t      prefetch_start_r;
  addr_t      last_end_r;
  ptr_t       claim_end_r;

  logic       s2_main;
  addr_t      look_start;
  addr_t      look_end;
  addr_t      look_span;
  count_t     look_count;
  addr_t      claim_gap;
  addr_t      claim_span;
  logic       claim;
  logic       desc_push;
  read_desc_t desc_data;
  logic       job_push;
  ptr_t       job_start;
  logic       evict_drop;
  count_t     evict_count;

  assign s2_main    = s2_r.valid && (s2_r.kind inside {OP_REQUEST, OP_EVICT});
  assign look_start = s2_r.chain ? last_end_r : prefetch_start_r;
  assign look_end   = store_data.start;
  assign look_span  = look_end - look_start;
  assign look_count = count_t'(look_span);

  // claims are contiguous in ring order, so the full pointer is rebuilt from
  // the last claim
  assign claim_gap  = look_start - claim_end_r[RING_ADDR_W-1:0];
  assign claim_span = look_end - claim_end_r[RING_ADDR_W-1:0];
  assign claim      = s2_main && ((s2_r.kind == OP_EVICT) || !s2_r.keep);

  always_comb begin
    desc_push          = s2_r.valid && (s2_r.kind inside {OP_REQUEST, OP_ANSWER});
    desc_data.xing     = s2_r.xing;
    desc_data.count    = (s2_r.kind == OP_REQUEST) ? look_count : '0;
    desc_data.overflow = (s2_r.kind == OP_REQUEST) && store_data.overflow;
    desc_data.evicted  = (s2_r.kind == OP_ANSWER);

    job_push           = s2_r.valid && (s2_r.kind == OP_REQUEST) && (look_count != '0);
    job_start          = claim_end_r + ptr_t'(claim_gap);

    evict_count        = (s2_main && (s2_r.kind == OP_EVICT) && s2_r.stream) ? look_count : '0;
    evict_drop         = (evict_count != '0);
  end

  always_ff @(posedge i_clk) begin
    if (s2_r.valid && (s2_r.kind == OP_PREFETCH)) prefetch_start_r <= store_data.start;
    if (s2_main) last_end_r <= look_end;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_end_r <= '0;
    end else if (claim) begin
      claim_end_r <= claim_end_r + ptr_t'(claim_span);
    end
  end

  dmp_fifo #(
      .WIDTH($bits(read_desc_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_data),
      .o_full (desc_full),
      .i_pop  (i_desc_pop),
      .o_data (o_desc),
      .o_empty(desc_empty),
      .o_count(desc_count)
  );

  assign o_desc_valid = !desc_empty;

  // ---------------------------------------------------------------------------
  // Copy
  // ---------------------------------------------------------------------------
  logic   copy_read;
  ptr_t   copy_ptr;
  entry_t ring_rdata;

  dmp_lb_copy #(
      .BUILD             (BUILD),
      .RING_DEPTH        (RING_DEPTH),
      .JOB_DEPTH         (JOB_DEPTH),
      .READOUT_FIFO_DEPTH(READOUT_FIFO_DEPTH)
  ) u_copy (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_request_issue(issue_main && (sel_kind == OP_REQUEST)),
      .i_request_empty(s2_r.valid && (s2_r.kind == OP_REQUEST) && !job_push),
      .i_job_push     (job_push),
      .i_job_start    (job_start),
      .i_job_count    (look_count),
      .i_job_free     (!s2_r.keep),
      .o_job_count    (job_count),
      .i_claim_end    (claim_end_r),
      .o_free_ptr     (free_ptr_r),
      .i_ring_idle    (wq_empty),
      .o_ring_read    (copy_read),
      .o_ring_ptr     (copy_ptr),
      .i_ring_rdata   (ring_rdata),
      .o_rd_valid     (o_rd_valid),
      .o_rd           (o_rd),
      .i_rd_pop       (i_rd_pop)
  );

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------
  logic  ring_ce;
  logic  ring_we;
  addr_t ring_addr;

  assign ring_we   = !wq_empty;
  assign ring_ce   = ring_we || copy_read;
  assign ring_addr = ring_we ? wq_head.addr : copy_ptr[RING_ADDR_W-1:0];

  dmp_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_ce   (ring_ce),
      .i_we   (ring_we),
      .i_addr (ring_addr),
      .i_wdata(wq_head.entry),
      .o_rdata(ring_rdata)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic [INC_W-1:0] overflow_inc_r;
  logic             evict_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_inc_r <= '0;
      evict_drop_r   <= 1'b0;
    end else begin
      overflow_inc_r <= INC_W'(rec_drop) + INC_W'(evict_count);
      evict_drop_r   <= evict_drop;
    end
  end

  assign o_overflow_inc = overflow_inc_r;
  assign o_evict_drop   = evict_drop_r;

  logic unused_signals;
  assign unused_signals = ^{i_cfg, wq_full, wq_count, desc_full};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // slots index the stream bits, so they must be legal encodings
  a_live_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid(BUILD, INDEX_DEPTH, live_r.slot));

  a_write_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid(BUILD, INDEX_DEPTH, wr_xing_r.slot));

  a_lookup_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid(BUILD, INDEX_DEPTH, next_live[live_choice].slot));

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

  ptr_t occupancy;
  assign occupancy = wr_ptr_r - free_ptr_r;

  // records promised by descriptors and not yet copied
  logic copy_data_r;
  int   promised_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_data_r <= 1'b0;
      promised_r  <= 0;
    end else begin
      copy_data_r <= copy_read;
      promised_r  <= promised_r + (desc_push ? int'(desc_data.count) : 0) - int'(copy_data_r);
    end
  end

  // Write mode by sequence number and requests that skip live crossings. A
  // skip may only pass triggered or off crossings.
  bit   stream_seq_r[2**SEQ_W];
  logic skip_s1_r;
  logic skip_s2_r;
  logic skip_stream;

  always_ff @(posedge i_clk) begin
    if (close_valid_r) stream_seq_r[wr_xing_r.seq] <= close_stream;
    skip_s1_r <= issue_main && (sel_xing.seq != live_r.seq);
    skip_s2_r <= skip_s1_r;
  end

  always_comb begin
    skip_stream = 1'b0;
    if (issue_main && (sel_kind == OP_REQUEST) && !sel_keep) begin
      for (seq_t seq = live_r.seq; seq != sel_xing.seq; seq++) begin
        if (stream_seq_r[seq]) skip_stream = 1'b1;
      end
    end
  end

  a_check_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_valid_r |-> (rec_r.tag == xing_tag(
      rec_xing
  )));

  a_close_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_valid_r |-> (close_xing_r == xing_next(
      BUILD, INDEX_DEPTH, wr_xing_r
  )));

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= ptr_t'(RING_DEPTH));

  a_free_before_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(free_ptr_r, wr_ptr_r));

  a_free_only_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_le(
      free_ptr_r, claim_end_r
  ) && ptr_le(
      claim_end_r, wr_start_r
  ));

  a_copy_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_read |-> (ptr_le(
      free_ptr_r, copy_ptr
  ) && ptr_le(
      copy_ptr + ptr_t'(1), wr_start_r
  )));

  // one-expression forms for the formal proof
  a_formal_occupancy :
  assert property (@(posedge i_clk) !i_rst_n || (occupancy <= ptr_t'(RING_DEPTH)));

  a_formal_free_closed :
  assert property (@(posedge i_clk) !i_rst_n || ptr_le(free_ptr_r, wr_start_r));

  a_formal_evict_closed :
  assert property (@(posedge i_clk) !i_rst_n || !(issue_main && (sel_kind == OP_EVICT)) || seq_ge(
      wm_r, sel_xing.seq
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
      wm_r, i_rq.xing.seq
  ));

  a_request_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rq_valid && !o_rq_ready) |=> (i_rq_valid && $stable(
      i_rq
  )));

  a_index_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue && sel_read) |-> seq_ge(
      sel_xing.seq + seq_t'(INDEX_DEPTH - EVICT_GUARD / 2), wm_r
  ));

  a_lookup_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s2_r.valid && (s2_r.kind != OP_ANSWER)) |-> store_data_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_main |-> (look_span <= addr_t'(MAX_COUNT)));

  a_nothing_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (claim && !skip_s2_r) |-> (claim_gap == '0));

  a_records_promised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_data_r |-> (promised_r > 0));

  a_write_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_count <= 1);

  a_desc_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> o_desc_valid);

  a_live_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (evict_due_r == seq_ge(
      wm_r, evict_at_r
  )) && (live_stream_r == next_stored[NEXT_STAY]) &&
      (free_ok_r == (!live_stream_r && !(hold_valid_r && seq_ge(
      live_r.seq, hold_seq_r
  )) && seq_ge(
      wm_r, live_r.seq
  ) && seq_ge(
      free_limit_r, live_r.seq
  ))));

  a_head_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rq_empty |-> (head_old == !seq_ge(
      rq_head.xing.seq, live_r.seq
  )));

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_ge(wm_r + seq_t'(1), live_r.seq));
`endif

endmodule
