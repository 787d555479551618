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
  localparam int WQ_DEPTH = 2;
  localparam int DESC_DEPTH = 4;
  localparam int JOB_DEPTH = 4;

  if ((RING_DEPTH < 2) || (2 ** RING_ADDR_W != RING_DEPTH)) begin : g_bad_ring
    $error("dmp_latency_buffer: ring depth %0d is not a power of two", RING_DEPTH);
  end

  typedef logic [RING_ADDR_W-1:0] addr_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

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
  // Requests, live crossing and lookup issue
  // ---------------------------------------------------------------------------
  lookup_op_t                            s0_op;
  seq_t                                  live;
  lookup_op_t                            s1_r;
  lookup_op_t                            s2_r;
  logic                                  room;
  logic                                  desc_full;
  logic                                  desc_empty;
  logic       [$clog2(DESC_DEPTH+1)-1:0] desc_count;
  logic       [ $clog2(JOB_DEPTH+1)-1:0] job_count;
  logic       [                     1:0] desc_inflight;
  logic       [                     1:0] job_inflight;

  // descriptor and job space for everything already in the pipeline
  assign desc_inflight = 2'((s1_r.valid && (s1_r.kind inside {OP_REQUEST, OP_ANSWER}))) +
                         2'((s2_r.valid && (s2_r.kind inside {OP_REQUEST, OP_ANSWER})));
  assign job_inflight  = 2'((s1_r.valid && (s1_r.kind == OP_REQUEST))) +
                         2'((s2_r.valid && (s2_r.kind == OP_REQUEST)));
  assign room = (32'(desc_count) + 32'(desc_inflight) < DESC_DEPTH) &&
                (32'(job_count) + 32'(job_inflight) < JOB_DEPTH);

  dmp_lb_request #(
      .BUILD      (BUILD),
      .INDEX_DEPTH(INDEX_DEPTH),
      .MAX_LATENCY(MAX_LATENCY),
      .EVICT_GUARD(EVICT_GUARD)
  ) u_request (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mode       (i_mode),
      .i_cfg        (i_cfg),
      .i_close_valid(close_valid_r),
      .i_write_xing (wr_xing_r),
      .i_wm         (wm_r),
      .i_hold_valid (i_hold_valid),
      .i_hold_seq   (i_hold_seq),
      .i_rq_valid   (i_rq_valid),
      .i_rq         (i_rq),
      .o_rq_ready   (o_rq_ready),
      .i_room       (room),
      .i_index_ready(store_rd_ready),
      .o_index_read (store_rd_valid),
      .o_index_slot (store_rd_slot),
      .o_issue      (s0_op),
      .o_live       (live)
  );

  assign o_live = live;

  // ---------------------------------------------------------------------------
  // Lookup pipeline
  // ---------------------------------------------------------------------------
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
      .i_request_issue(s0_op.valid && (s0_op.kind == OP_REQUEST)),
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
  assign unused_signals = ^{wq_full, wq_count, desc_full};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the write slot indexes the stream bits, so it must be a legal encoding
  a_write_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid(
      BUILD, INDEX_DEPTH, wr_xing_r.slot
  ));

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

  // lookups that skip live crossings
  logic skip_s1_r;
  logic skip_s2_r;

  always_ff @(posedge i_clk) begin
    skip_s1_r <= s0_op.valid && (s0_op.kind inside {OP_REQUEST, OP_EVICT}) && (s0_op.xing.seq != live);
    skip_s2_r <= skip_s1_r;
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
`endif

endmodule
