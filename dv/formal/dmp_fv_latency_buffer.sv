// =============================================================================
// dmp_fv_latency_buffer.sv : proof harness of the latency buffer
// =============================================================================

module dmp_fv_latency_buffer
  import dmp_pkg::*;
#(
    parameter  bit     NO_REQUESTS    = 1'b0,
    localparam build_e BUILD          = BUILD_SMALL,
    localparam int     RING_DEPTH     = 4,
    localparam int     INDEX_DEPTH    = 4,
    localparam int     MAX_LATENCY    = 3,
    localparam int     EVICT_GUARD    = 2,
    localparam int     READOUT_FIFO   = 4,
    localparam int     CLOSE_GAP      = 3,
    localparam int     FREE_LAG       = 8,
    localparam int     PTR_W          = $clog2(RING_DEPTH) + 1,
    localparam int     BACK_W         = $clog2(INDEX_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input mode_e i_mode,
    input cfg_t  i_cfg,

    // assembler
    input logic   i_rec_valid,
    input entry_t i_rec,
    input logic   i_close_valid,
    input logic   i_close_first,

    // trigger matcher, hold as a distance back from the next crossing
    input logic              i_hold_valid,
    input logic [BACK_W-1:0] i_hold_back,

    // event builder, triggered request as a distance back from the watermark
    input logic              i_rq_valid,
    input logic [BACK_W-1:0] i_rq_back,
    input logic              i_desc_pop,
    input logic              i_rd_pop,

    // record followed through the ring
    input logic i_pick
);

  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int INDEX_ADDR_W = $clog2(INDEX_DEPTH);
  localparam int LAG_COUNT_W = 4;
  localparam int WRAP_COUNT_W = 2;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [RING_ADDR_W-1:0] addr_t;

  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
  endfunction

  // the index depth is a power of two, so slot and wrap follow the sequence
  function automatic xing_t xing_of(seq_t seq);
    xing_t xing;
    xing.seq  = seq;
    xing.slot = slot_t'(seq[INDEX_ADDR_W-1:0]);
    xing.wrap = seq[INDEX_ADDR_W];
    return xing;
  endfunction

  logic                   rq_ready;
  logic                   desc_valid;
  read_desc_t             desc;
  logic                   rd_valid;
  entry_t                 rd;
  seq_t                   wm;
  seq_t                   live;
  logic       [INC_W-1:0] overflow_inc;
  logic                   evict_drop;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic                   started_r = 1'b0;
  logic                   run_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    run_r     <= i_rst_n;
  end

  a_env_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ===========================================================================
  // Mode and configuration, fixed for the run
  // ===========================================================================
  mode_e       mode_r;
  cfg_t        cfg_r;
  mode_bcast_t mode;

  always_ff @(posedge i_clk) begin
    mode_r <= i_mode;
    cfg_r  <= i_cfg;
  end

  assign mode = '{cur: i_mode, nxt: i_mode, c0: '0, pending: 1'b0};

  a_env_mode :
  assume property (@(posedge i_clk) (i_mode inside {MODE_OFF, MODE_STREAM, MODE_TRIGGERED}) &&
                   (!started_r || (i_mode == mode_r)));

  a_env_cfg :
  assume property (@(posedge i_clk) (i_cfg.latency >= LATENCY_W'(1)) &&
                   (i_cfg.latency <= LATENCY_W'(MAX_LATENCY)) &&
                   (i_cfg.window >= WINDOW_W'(1)) && (i_cfg.window <= WINDOW_W'(4)) &&
                   (!started_r || (i_cfg == cfg_r)));

  // ===========================================================================
  // Assembler
  // ===========================================================================
  // Crossings close in order from crossing 0, at least CLOSE_GAP cycles
  // apart.
  xing_t close_xing_r;
  xing_t close_xing;
  logic [1:0] since_close_r;

  assign close_xing = xing_next(BUILD, INDEX_DEPTH, close_xing_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_xing_r  <= '0;
      since_close_r <= '1;
    end else if (i_close_valid) begin
      close_xing_r  <= close_xing;
      since_close_r <= '0;
    end else if (since_close_r != '1) begin
      since_close_r <= since_close_r + 2'd1;
    end
  end

  a_env_close_gap :
  assume property (@(posedge i_clk) !i_close_valid || (32'(since_close_r) >= CLOSE_GAP - 1));

  // ===========================================================================
  // Event builder
  // ===========================================================================
  // Stream requests walk the crossings in order with keep low. Triggered
  // requests keep their records and may be for any closed crossing of the
  // last two index turns. Off crossings are never requested.
  xing_t     walk_r;
  logic      rq_wait_r;
  seq_t      rq_seq_r;
  seq_t      rq_seq;
  read_req_t rq;
  seq_t      hold_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r    <= '0;
      rq_wait_r <= 1'b0;
    end else begin
      if (i_rq_valid && rq_ready && (i_mode == MODE_STREAM)) begin
        walk_r <= xing_next(BUILD, INDEX_DEPTH, walk_r);
      end
      rq_wait_r <= i_rq_valid && !rq_ready;
    end
    rq_seq_r <= rq_seq;
  end

  assign rq_seq   = rq_wait_r ? rq_seq_r : wm - seq_t'(i_rq_back);
  assign rq.xing  = (i_mode == MODE_STREAM) ? walk_r : xing_of(rq_seq);
  assign rq.keep  = (i_mode != MODE_STREAM);
  assign hold_seq = wm + seq_t'(1) - seq_t'(i_hold_back);

  a_env_request :
  assume property (@(posedge i_clk) !i_rq_valid || ((i_mode != MODE_OFF) && !wm[SEQ_W-1] &&
                   !rq.xing.seq[SEQ_W-1] && (rq.xing.seq <= wm) &&
                   ((wm - rq.xing.seq) < seq_t'(2 * INDEX_DEPTH))));

  a_env_request_stable :
  assume property (@(posedge i_clk) !rq_wait_r || i_rq_valid);

  // the deep run has no requests, so stream records leave by eviction
  a_env_no_requests :
  assume property (@(posedge i_clk) !NO_REQUESTS || !i_rq_valid);

  a_env_desc_pop :
  assume property (@(posedge i_clk) !i_desc_pop || desc_valid);

  a_env_rd_pop :
  assume property (@(posedge i_clk) !i_rd_pop || rd_valid);

  // ===========================================================================
  // Design
  // ===========================================================================
  dmp_latency_buffer #(
      .BUILD             (BUILD),
      .RING_DEPTH        (RING_DEPTH),
      .INDEX_DEPTH       (INDEX_DEPTH),
      .MAX_LATENCY       (MAX_LATENCY),
      .EVICT_GUARD       (EVICT_GUARD),
      .READOUT_FIFO_DEPTH(READOUT_FIFO)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (mode),
      .i_cfg         (i_cfg),
      .i_rec_valid   (i_rec_valid),
      .i_rec         (i_rec),
      .i_close_valid (i_close_valid),
      .i_close_first (i_close_first),
      .i_close_xing  (close_xing),
      .i_hold_valid  (i_hold_valid),
      .i_hold_seq    (hold_seq),
      .o_wm          (wm),
      .o_live        (live),
      .i_rq_valid    (i_rq_valid),
      .i_rq          (rq),
      .o_rq_ready    (rq_ready),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_pop    (i_desc_pop),
      .o_rd_valid    (rd_valid),
      .o_rd          (rd),
      .i_rd_pop      (i_rd_pop),
      .o_overflow_inc(overflow_inc),
      .o_evict_drop  (evict_drop)
  );

  // ===========================================================================
  // Ring pointers
  // ===========================================================================
  ptr_t free_prev_r;

  always_ff @(posedge i_clk) free_prev_r <= u_dut.free_ptr_r;

  a_formal_occupancy :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((u_dut.wr_ptr_r - u_dut.free_ptr_r) <= ptr_t'(RING_DEPTH)));

  a_formal_free_closed :
  assert property (@(posedge i_clk) !i_rst_n || ptr_le(u_dut.free_ptr_r, u_dut.wr_start_r));

  a_formal_free_claim :
  assert property (@(posedge i_clk) !i_rst_n || (ptr_le(
      u_dut.free_ptr_r, u_dut.claim_end_r
  ) && ptr_le(
      u_dut.claim_end_r, u_dut.wr_start_r
  )));

  a_formal_free_forward :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || ptr_le(free_prev_r, u_dut.free_ptr_r));

  a_formal_copy_closed :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_read || (ptr_le(
      u_dut.free_ptr_r, u_dut.copy_ptr
  ) && ptr_le(
      u_dut.copy_ptr + ptr_t'(1), u_dut.wr_start_r
  )));

  // ===========================================================================
  // Crossings and lookups
  // ===========================================================================
  logic hold_valid_r;
  seq_t hold_seq_r;

  always_ff @(posedge i_clk) begin
    hold_valid_r <= i_hold_valid;
    hold_seq_r   <= hold_seq;
  end

  a_formal_evict_closed :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.u_request.issue_main &&
                   (u_dut.u_request.sel_kind == OP_EVICT)) || seq_ge(
      u_dut.wm_r, u_dut.u_request.sel_xing.seq
  ));

  a_formal_live_closed :
  assert property (@(posedge i_clk) !i_rst_n || seq_ge(
      u_dut.wm_r + seq_t'(1), u_dut.u_request.live_r.seq
  ));

  a_formal_free_not_held :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || !(u_dut.u_request.issue && !u_dut.u_request.pair_r &&
                   (u_dut.u_request.sel_kind == OP_EVICT) && !u_dut.u_request.evict_due) ||
                   !(hold_valid_r && seq_ge(
      u_dut.u_request.live_r.seq, hold_seq_r
  )));

  a_formal_index_not_reused :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.u_request.issue && u_dut.u_request.sel_read) || seq_ge(
      u_dut.u_request.sel_xing.seq + seq_t'(INDEX_DEPTH - EVICT_GUARD / 2), u_dut.wm_r
  ));

  a_formal_write_queue :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.wq_count <= 1));

  a_formal_lookup_aligned :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.s2_r.valid &&
                   (u_dut.s2_r.kind != OP_ANSWER)) || u_dut.store_data_valid);

  // ===========================================================================
  // One record followed through the ring
  // ===========================================================================
  // The record accepted in a cycle with i_pick is followed from its write to
  // its free. Any record may be picked, so each property holds for all.
  logic   tracked_r;
  ptr_t   track_ptr_r;
  entry_t track_data_r;
  seq_t   track_seq_r;
  logic   track_freed_r;
  logic   track_read_r;
  logic   track_copied_r;
  logic   track_counted_r;
  logic   track_job_reads_r;

  logic   track_used;
  logic   track_alive;
  logic   track_read;
  logic   track_in_lookup;
  logic   track_counted;
  logic   track_free_now;

  assign track_used = (track_ptr_r - u_dut.free_ptr_r) < (u_dut.wr_ptr_r - u_dut.free_ptr_r);
  assign track_alive = tracked_r && !track_freed_r && track_used;
  assign track_free_now = tracked_r && !track_freed_r && !track_used;
  assign track_read = track_alive && u_dut.copy_read && (u_dut.copy_ptr == track_ptr_r);
  assign track_in_lookup = addr_t'(track_ptr_r[RING_ADDR_W-1:0] - u_dut.look_start) <
                           u_dut.look_span;
  assign track_counted = track_alive && u_dut.s2_main && track_in_lookup &&
                         (u_dut.evict_count != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracked_r         <= 1'b0;
      track_freed_r     <= 1'b0;
      track_read_r      <= 1'b0;
      track_copied_r    <= 1'b0;
      track_counted_r   <= 1'b0;
      track_job_reads_r <= 1'b0;
    end else begin
      if (u_dut.rec_accept && i_pick && !tracked_r) begin
        tracked_r    <= 1'b1;
        track_ptr_r  <= u_dut.wr_ptr_r;
        track_data_r <= u_dut.rec_r;
        track_seq_r  <= u_dut.rec_xing.seq;
      end
      if (track_free_now) track_freed_r <= 1'b1;
      track_read_r <= track_read;
      if (track_read && u_dut.u_copy.copy_free_r) track_copied_r <= 1'b1;
      if (track_counted) track_counted_r <= 1'b1;
      if (u_dut.u_copy.job_pop) track_job_reads_r <= 1'b0;
      else if (track_read) track_job_reads_r <= 1'b1;
    end
  end

  // content, read once per copy
  a_formal_copy_data :
  assert property (@(posedge i_clk) !i_rst_n || !track_read_r ||
                   (u_dut.ring_rdata == track_data_r));

  a_formal_read_once :
  assert property (@(posedge i_clk) !i_rst_n || !(track_read && track_job_reads_r));

  // every lookup finds the record in exactly its own crossing
  a_formal_crossing_order :
  assert property (@(posedge i_clk) !i_rst_n || !(track_alive && u_dut.s2_main) ||
                   (track_in_lookup == (u_dut.s2_r.xing.seq == track_seq_r)));

  // A stream record is freed once, copied or counted as dropped, and a
  // triggered one silently.
  a_formal_counted_once :
  assert property (@(posedge i_clk) !i_rst_n || !track_counted ||
                   !(track_counted_r || track_copied_r));

  a_formal_free_accounted :
  assert property (@(posedge i_clk) !i_rst_n || !track_free_now ||
                   ((i_mode == MODE_STREAM) ? (track_copied_r ^ track_counted_r) :
                                              !(track_copied_r || track_counted_r)));

  // ===========================================================================
  // Triggered free lag
  // ===========================================================================
  // Counted from the cycle in which the close of crossing c + latency +
  // window - 1 reaches the buffer, while every older crossing is freed and
  // no request, pending copy or hold on c is seen. No further close comes
  // in the count, as with the 12-cycle crossing. The index write of a close
  // one or two cycles later would delay the free lookup by a cycle.
  logic                   lag_quiet;
  logic                   lag_rule;
  logic                   lag_armed_r;
  logic [LAG_COUNT_W-1:0] lag_count_r;

  assign lag_quiet = !i_rq_valid && u_dut.u_request.rq_empty && (u_dut.u_copy.pending_r == '0) &&
                     !(i_hold_valid && seq_ge(
      track_seq_r, hold_seq
  ));
  assign lag_rule = (i_mode == MODE_TRIGGERED) && track_alive && i_close_valid &&
                    (close_xing.seq == track_seq_r + seq_t'(i_cfg.latency) +
                     seq_t'(i_cfg.window)) && (u_dut.u_request.live_r.seq == track_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_armed_r <= 1'b0;
      lag_count_r <= '0;
    end else if (lag_rule && lag_quiet) begin
      lag_armed_r <= 1'b1;
      lag_count_r <= LAG_COUNT_W'(1);
    end else if (lag_armed_r && lag_quiet && !i_close_valid && (lag_count_r != '1)) begin
      lag_count_r <= lag_count_r + LAG_COUNT_W'(1);
    end else begin
      lag_armed_r <= 1'b0;
    end
  end

  a_formal_free_lag :
  assert property (@(posedge i_clk) !i_rst_n || !(lag_armed_r && lag_quiet &&
                   (lag_count_r == LAG_COUNT_W'(FREE_LAG)) && track_alive));

  // ===========================================================================
  // Reach of the bounded run
  // ===========================================================================
  logic [WRAP_COUNT_W-1:0] ring_wraps_r;
  logic                    index_wrapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_wraps_r    <= '0;
      index_wrapped_r <= 1'b0;
    end else begin
      if (u_dut.rec_accept && (u_dut.wr_ptr_r[RING_ADDR_W-1:0] == addr_t'(RING_DEPTH - 1)) &&
          (ring_wraps_r != '1)) begin
        ring_wraps_r <= ring_wraps_r + WRAP_COUNT_W'(1);
      end
      if (u_dut.close_valid_r && u_dut.close_xing_r.wrap) index_wrapped_r <= 1'b1;
    end
  end

  c_ring_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.rec_valid_r && u_dut.rec_on && u_dut.ring_full);

  c_index_wrap :
  cover property (@(posedge i_clk) i_rst_n && index_wrapped_r && u_dut.s2_main);

  c_evict :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_request.issue_main && (u_dut.u_request.sel_kind == OP_EVICT) &&
                  u_dut.u_request.evict_due);

  c_triggered_free :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_request.issue_main && (u_dut.u_request.sel_kind == OP_EVICT) &&
                  !u_dut.u_request.evict_due && (i_mode == MODE_TRIGGERED));

  c_free_lag :
  cover property (@(posedge i_clk) i_rst_n && lag_armed_r && lag_quiet &&
                  (lag_count_r == LAG_COUNT_W'(FREE_LAG - 1)) && track_alive);

  if (NO_REQUESTS) begin : g_deep_covers
    c_ring_wraps :
    cover property (@(posedge i_clk) i_rst_n && (ring_wraps_r == WRAP_COUNT_W'(2)));

    c_evict_drop :
    cover property (@(posedge i_clk) i_rst_n && track_counted);

    c_drop_freed :
    cover property (@(posedge i_clk) i_rst_n && track_free_now && track_counted_r);
  end else begin : g_covers
    c_ring_reuse :
    cover property (@(posedge i_clk) i_rst_n && u_dut.rec_accept && u_dut.wr_ptr_r[PTR_W-1]);

    c_copy_data :
    cover property (@(posedge i_clk) i_rst_n && track_read_r && track_copied_r);
  end

  logic unused_outputs;
  assign unused_outputs = ^{desc, rd, live, overflow_inc, evict_drop};

endmodule
