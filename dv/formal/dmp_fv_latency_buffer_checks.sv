// =============================================================================
// dmp_fv_latency_buffer_checks.sv : ring record checks bound into the buffer
// =============================================================================

module dmp_fv_latency_buffer_checks
  import dmp_pkg::*;
#(
    parameter int RING_DEPTH = 2048,
    parameter int PTR_W      = 12,
    parameter int FREE_LAG   = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // write side
    input logic               rec_accept,
    input logic   [PTR_W-1:0] wr_ptr_r,
    input entry_t             rec_r,
    input seq_t               rec_seq,
    input logic               close_valid_r,
    input seq_t               close_seq,
    input logic               close_stream,
    input logic   [PTR_W-1:0] close_end,

    // copies and free pointer
    input logic               copy_read,
    input logic   [PTR_W-1:0] copy_ptr,
    input entry_t             ring_rdata,
    input logic               copy_free,
    input logic               job_pop,
    input logic   [PTR_W-1:0] free_ptr_r,

    // lookups
    input logic             s2_main,
    input seq_t             s2_seq,
    input logic [PTR_W-2:0] look_start,
    input logic [PTR_W-2:0] look_span,
    input logic             evict_counting,

    // free lag
    input logic triggered_live,
    input seq_t live_seq,
    input logic i_close_valid,
    input seq_t i_close_seq,
    input cfg_t i_cfg,
    input logic i_hold_valid,
    input seq_t i_hold_seq,
    input logic quiet
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [PTR_W-2:0] addr_t;

  localparam int LAG_COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Shadow ring
  // ---------------------------------------------------------------------------
  entry_t data_r      [RING_DEPTH];
  seq_t   seq_r       [RING_DEPTH];
  bit     copied_r    [RING_DEPTH];
  bit     counted_r   [RING_DEPTH];
  bit     job_read_r  [RING_DEPTH];
  bit     stream_r    [  2**SEQ_W];
  ptr_t   end_r       [  2**SEQ_W];
  ptr_t   free_prev_r;
  logic   read_r;
  addr_t  read_addr_r;

  function automatic logic in_use(addr_t addr);
    return ptr_t'(addr_t'(addr - free_ptr_r[PTR_W-2:0])) < ptr_t'(wr_ptr_r - free_ptr_r);
  endfunction

  always_ff @(posedge i_clk) begin
    read_r      <= copy_read;
    read_addr_r <= copy_ptr[PTR_W-2:0];
    free_prev_r <= free_ptr_r;
    if (close_valid_r) begin
      stream_r[close_seq] <= close_stream;
      end_r[close_seq]    <= close_end;
    end
    if (rec_accept) begin
      data_r[wr_ptr_r[PTR_W-2:0]]    <= rec_r;
      seq_r[wr_ptr_r[PTR_W-2:0]]     <= rec_seq;
      copied_r[wr_ptr_r[PTR_W-2:0]]  <= 1'b0;
      counted_r[wr_ptr_r[PTR_W-2:0]] <= 1'b0;
    end
    if (copy_read && copy_free) copied_r[copy_ptr[PTR_W-2:0]] <= 1'b1;
    if (job_pop) begin
      foreach (job_read_r[i]) job_read_r[i] <= 1'b0;
    end else if (copy_read) begin
      job_read_r[copy_ptr[PTR_W-2:0]] <= 1'b1;
    end
    if (s2_main && evict_counting) begin
      for (int i = 0; i < int'(look_span); i++) counted_r[addr_t'(look_start+addr_t'(i))] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record checks
  // ---------------------------------------------------------------------------
  logic lookup_ok;
  logic counted_ok;
  logic freed_ok;

  always_comb begin
    addr_t below;
    addr_t above;
    lookup_ok  = 1'b1;
    counted_ok = 1'b1;
    for (int i = 0; i < int'(look_span); i++) begin
      addr_t addr;
      addr = look_start + addr_t'(i);
      if (in_use(addr) && (seq_r[addr] != s2_seq)) lookup_ok = 1'b0;
      if (in_use(addr) && (counted_r[addr] || copied_r[addr])) counted_ok = 1'b0;
    end
    below = look_start - addr_t'(1);
    above = look_start + look_span;
    if (in_use(below) && (seq_r[below] == s2_seq)) lookup_ok = 1'b0;
    if (in_use(above) && (seq_r[above] == s2_seq)) lookup_ok = 1'b0;
  end

  // A stream record leaves copied or counted as dropped, never both, and a
  // triggered one is never counted.
  always_comb begin
    freed_ok = 1'b1;
    for (ptr_t ptr = free_prev_r; ptr != free_ptr_r; ptr++) begin
      if (copied_r[ptr[PTR_W-2:0]] && counted_r[ptr[PTR_W-2:0]]) freed_ok = 1'b0;
      if (stream_r[seq_r[ptr[PTR_W-2:0]]] && !copied_r[ptr[PTR_W-2:0]] && !counted_r[ptr[PTR_W-2:0]])
        freed_ok = 1'b0;
      if (!stream_r[seq_r[ptr[PTR_W-2:0]]] && counted_r[ptr[PTR_W-2:0]]) freed_ok = 1'b0;
    end
  end

  a_copy_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> (ring_rdata == data_r[read_addr_r]));

  a_read_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_read |-> !job_read_r[copy_ptr[PTR_W-2:0]]);

  a_crossing_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_main |-> lookup_ok);

  a_counted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s2_main && evict_counting) |-> counted_ok);

  a_free_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> freed_ok);

  // ---------------------------------------------------------------------------
  // Triggered free lag
  // ---------------------------------------------------------------------------
  // Counted from the close that meets the rule of the live crossing while no
  // request, pending copy, hold, further close or configuration change is
  // seen.
  cfg_t                   cfg_r;
  logic                   lag_armed_r;
  logic [LAG_COUNT_W-1:0] lag_count_r;
  seq_t                   lag_seq_r;
  logic                   lag_rule;
  logic                   lag_held;

  assign lag_rule = triggered_live && i_close_valid &&
                    (i_close_seq == live_seq + seq_t'(i_cfg.latency) + seq_t'(i_cfg.window));
  assign lag_held = (i_hold_valid && seq_ge(
      lag_armed_r ? lag_seq_r : live_seq, i_hold_seq
  )) || (i_cfg != cfg_r);

  always_ff @(posedge i_clk) cfg_r <= i_cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lag_armed_r <= 1'b0;
      lag_count_r <= '0;
    end else if (lag_rule && quiet && !lag_held) begin
      lag_armed_r <= 1'b1;
      lag_count_r <= LAG_COUNT_W'(1);
      lag_seq_r   <= live_seq;
    end else if (lag_armed_r && quiet && !lag_held && !i_close_valid && (lag_count_r != '1)) begin
      lag_count_r <= lag_count_r + LAG_COUNT_W'(1);
    end else begin
      lag_armed_r <= 1'b0;
    end
  end

  a_free_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lag_armed_r && (lag_count_r == LAG_COUNT_W'(FREE_LAG))) |->
    ((free_ptr_r - end_r[lag_seq_r]) <= ptr_t'(RING_DEPTH)));

endmodule

bind dmp_latency_buffer dmp_fv_latency_buffer_checks #(
    .RING_DEPTH(RING_DEPTH),
    .PTR_W     (RING_ADDR_W + 1)
) u_fv_checks (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .rec_accept    (rec_accept),
    .wr_ptr_r      (wr_ptr_r),
    .rec_r         (rec_r),
    .rec_seq       (rec_xing.seq),
    .close_valid_r (close_valid_r),
    .close_seq     (wr_xing_r.seq),
    .close_stream  (u_request.close_stream),
    .close_end     (close_first_r ? wr_ptr_r : ptr_after),
    .copy_read     (copy_read),
    .copy_ptr      (copy_ptr),
    .ring_rdata    (ring_rdata),
    .copy_free     (u_copy.copy_free_r),
    .job_pop       (u_copy.job_pop),
    .free_ptr_r    (free_ptr_r),
    .s2_main       (s2_main),
    .s2_seq        (s2_r.xing.seq),
    .look_start    (look_start),
    .look_span     (look_span),
    .evict_counting(evict_count != '0),
    .triggered_live(!u_request.live_stream_r),
    .live_seq      (live),
    .i_close_valid (i_close_valid),
    .i_close_seq   (i_close_xing.seq),
    .i_cfg         (i_cfg),
    .i_hold_valid  (i_hold_valid),
    .i_hold_seq    (i_hold_seq),
    .quiet         (!i_rq_valid && u_request.rq_empty && (u_copy.pending_r == '0))
);
