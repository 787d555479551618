// =============================================================================
// dmp_fv_latency_buffer.sv : proof harness of the latency buffer
// =============================================================================

module dmp_fv_latency_buffer
  import dmp_pkg::*;
#(
    localparam build_e BUILD      = BUILD_SMALL,
    localparam int     RING_DEPTH = build_ring_depth(BUILD),
    localparam int     PTR_W      = $clog2(RING_DEPTH) + 1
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

    // trigger matcher
    input logic i_hold_valid,
    input seq_t i_hold_seq,

    // event builder
    input logic      i_rq_valid,
    input read_req_t i_rq,
    input logic      i_desc_pop,
    input logic      i_rd_pop
);

  localparam int INDEX_DEPTH = build_index_depth(BUILD);

  // lookup kinds of the buffer pipeline
  localparam logic [1:0] OP_EVICT = 2'd2;
  localparam logic [1:0] OP_ANSWER = 2'd3;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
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
  // Assembler, configuration and event builder
  // ===========================================================================
  // Crossings close in order from crossing 0. A bounded run stays well below
  // the index depth, so a requested crossing has its sequence as its slot.
  xing_t close_xing_r;
  xing_t close_xing;
  logic rq_wait_r;
  read_req_t rq_r;

  assign close_xing = xing_next(BUILD, INDEX_DEPTH, close_xing_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_xing_r <= '0;
      rq_wait_r    <= 1'b0;
    end else begin
      if (i_close_valid) close_xing_r <= close_xing;
      rq_wait_r <= i_rq_valid && !rq_ready;
    end
    rq_r <= i_rq;
  end

  a_env_latency :
  assume property (@(posedge i_clk) i_cfg.latency <= LATENCY_W'(build_max_latency(BUILD)));

  a_env_window :
  assume property (@(posedge i_clk) (i_cfg.window >= WINDOW_W'(1)) && (i_cfg.window <= WINDOW_W'(4)));

  a_env_request_closed :
  assume property (@(posedge i_clk) !i_rq_valid || (seq_ge(
      wm, i_rq.xing.seq
  ) && !i_rq.xing.seq[SEQ_W-1] && (i_rq.xing.slot == slot_t'(i_rq.xing.seq)) &&
      (i_rq.xing.seq < seq_t'(INDEX_DEPTH)) && !i_rq.xing.wrap));

  a_env_request_stable :
  assume property (@(posedge i_clk) !rq_wait_r || (i_rq_valid && (i_rq == rq_r)));

  a_env_desc_pop :
  assume property (@(posedge i_clk) !i_desc_pop || desc_valid);

  a_env_rd_pop :
  assume property (@(posedge i_clk) !i_rd_pop || rd_valid);

  // ===========================================================================
  // Design
  // ===========================================================================
  dmp_latency_buffer #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (i_mode),
      .i_cfg         (i_cfg),
      .i_rec_valid   (i_rec_valid),
      .i_rec         (i_rec),
      .i_close_valid (i_close_valid),
      .i_close_first (i_close_first),
      .i_close_xing  (close_xing),
      .i_hold_valid  (i_hold_valid),
      .i_hold_seq    (i_hold_seq),
      .o_wm          (wm),
      .o_live        (live),
      .i_rq_valid    (i_rq_valid),
      .i_rq          (i_rq),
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
  // Properties
  // ===========================================================================
  ptr_t free_prev_r;

  always_ff @(posedge i_clk) free_prev_r <= u_dut.free_ptr_r;

  // occupancy and ring order of the pointers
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

  // copies read closed records that are not freed
  a_formal_copy_closed :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_read || (ptr_le(
      u_dut.free_ptr_r, u_dut.copy_ptr
  ) && ptr_le(
      u_dut.copy_ptr + ptr_t'(1), u_dut.wr_start_r
  )));

  // crossings are freed only once closed
  a_formal_evict_closed :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.issue_main &&
                   (u_dut.sel_kind == OP_EVICT)) || seq_ge(
      u_dut.wm_r, u_dut.sel_xing.seq
  ));

  a_formal_live_closed :
  assert property (@(posedge i_clk) !i_rst_n || seq_ge(u_dut.wm_r + seq_t'(1), u_dut.live_r.seq));

  // write queue and lookup pipeline
  a_formal_write_queue :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.wq_count <= 1));

  a_formal_lookup_aligned :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.s2_r.valid &&
                   (u_dut.s2_r.kind != OP_ANSWER)) || u_dut.store_data_valid);

  // reach of the bounded run
  c_copy :
  cover property (@(posedge i_clk) i_rst_n && u_dut.copy_read);

  c_evict :
  cover property (@(posedge i_clk) i_rst_n && u_dut.issue_main && (u_dut.sel_kind == OP_EVICT));

  c_free_moves :
  cover property (@(posedge i_clk) i_rst_n && run_r && (u_dut.free_ptr_r != free_prev_r));

  logic unused_outputs;
  assign unused_outputs = ^{desc, rd, live, overflow_inc, evict_drop};

endmodule
