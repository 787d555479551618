// =============================================================================
// dmp_fv_trigger_matcher_checks.sv : queue checks bound into the trigger matcher
// =============================================================================

module dmp_fv_trigger_matcher_checks
  import dmp_pkg::*;
#(
    parameter int QUEUE_DEPTH  = TRIG_QUEUE_DEPTH,
    parameter int ACTIVE_DEPTH = 8,
    parameter int PIPE_STAGES  = 4,

    // builder allowance under which the progress bound is checked
    parameter int READY_WAIT = 64,
    parameter int DONE_WAIT  = 1024,

    localparam int QUEUE_PTR_W    = $clog2(QUEUE_DEPTH),
    localparam int QUEUE_COUNT_W  = $clog2(QUEUE_DEPTH + 1),
    localparam int ACTIVE_PTR_W   = $clog2(ACTIVE_DEPTH),
    localparam int ACTIVE_COUNT_W = $clog2(ACTIVE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_job_ready,
    input logic i_job_done,
    input logic o_job_valid,
    input trig_job_t o_job,
    input logic o_trig_lost,
    input logic queue_full,
    input logic push,
    input logic flush,
    input logic release_job,
    input logic head_gone,
    input logic head_closed,
    input seq_t wm_min_r,
    input seq_t live_max_r,
    input logic [PIPE_STAGES-1:0] pipe_valid_r,
    input logic [QUEUE_PTR_W-1:0] head_r,
    input logic [QUEUE_PTR_W-1:0] tail_r,
    input logic [QUEUE_COUNT_W-1:0] count_r,
    input logic [QUEUE_DEPTH-1:0] queue_valid_r,
    input logic [QUEUE_DEPTH-1:0][$bits(
xing_t
)+$bits(
seq_t
)+WIN_IDX_W+TRIG_ID_W+BCID_W-1:0] queue_r,
    input logic [ACTIVE_PTR_W-1:0] active_head_r,
    input logic [ACTIVE_PTR_W-1:0] active_tail_r,
    input logic [ACTIVE_COUNT_W-1:0] active_count_r,
    input logic [ACTIVE_DEPTH-1:0] active_valid_r
);

  localparam int HEAD_WAIT = DONE_WAIT + READY_WAIT - 2;
  localparam int CLOSE_WAIT = QUEUE_DEPTH * (HEAD_WAIT + 1) - 1;
  localparam int WAIT_W = $clog2(CLOSE_WAIT + 2);

  typedef logic [WAIT_W-1:0] wait_t;

  // queue entry as the matcher packs it
  typedef struct packed {
    xing_t                first;
    seq_t                 last_seq;
    logic [WIN_IDX_W-1:0] last_idx;
    logic [TRIG_ID_W-1:0] id;
    bcid_t                bcid;
  } entry_t;

  entry_t [QUEUE_DEPTH-1:0] entries;

  assign entries = queue_r;

  // ===========================================================================
  // Queue and active list
  // ===========================================================================
  a_lost_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_trig_lost && $past(
      i_rst_n
  )) |-> $past(
      queue_full
  ));

  a_queue_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == QUEUE_PTR_W'(
      head_r + QUEUE_PTR_W'(count_r)
  ));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    a_queue_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[i] == (QUEUE_COUNT_W'(
        QUEUE_PTR_W'(QUEUE_PTR_W'(i) - head_r)
    ) < count_r));
  end

  a_active_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_tail_r == ACTIVE_PTR_W'(
      active_head_r + ACTIVE_PTR_W'(active_count_r)
  ));

  for (genvar i = 0; i < ACTIVE_DEPTH; i++) begin : g_active
    a_active_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) active_valid_r[i] == (ACTIVE_COUNT_W'(
        ACTIVE_PTR_W'(ACTIVE_PTR_W'(i) - active_head_r)
    ) < active_count_r));
  end

  // ===========================================================================
  // Freed window starts
  // ===========================================================================
  // A window start is freed once the live crossing seen by the matcher has
  // passed it, and it stays freed.
  logic [QUEUE_DEPTH-1:0] freed_r;
  logic [QUEUE_DEPTH-1:0] freed_now;
  logic [QUEUE_DEPTH-1:0] closed_now;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      freed_now[i]  = freed_r[i] || !seq_ge(entries[i].first.seq, live_max_r);
      closed_now[i] = seq_ge(wm_min_r, entries[i].last_seq) || freed_now[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
    end else begin
      freed_r <= queue_valid_r & freed_now;
      if (push) freed_r[tail_r] <= 1'b0;
    end
  end

  a_release_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !o_job.timeout) |-> !freed_now[head_r]);

  // ===========================================================================
  // Progress
  // ===========================================================================
  // The waits are checked only while the builder keeps its allowance and
  // TRG_CFG is not written with triggers in the matcher.
  wait_t                    offer_wait_r;
  wait_t                    head_wait_r;
  wait_t [ QUEUE_DEPTH-1:0] close_wait_r;
  wait_t [ACTIVE_DEPTH-1:0] done_wait_r;
  logic  [   LATENCY_W-1:0] latency_r;
  logic  [    WINDOW_W-1:0] window_r;
  logic                     allowance_r;
  logic                     head_may_leave;
  logic                     builder_late;
  logic                     cfg_moved;

  assign head_may_leave = (count_r != '0) && (head_gone || head_closed);
  assign builder_late = (o_job_valid && !i_job_ready && (offer_wait_r >= wait_t'(READY_WAIT - 1))) ||
      (active_valid_r[active_head_r] && !i_job_done &&
       (done_wait_r[active_head_r] >= wait_t'(DONE_WAIT - 1)));
  assign cfg_moved = ((i_cfg.latency != latency_r) || (i_cfg.window != window_r)) &&
      ((count_r != '0) || (pipe_valid_r != '0));

  always_ff @(posedge i_clk) begin
    latency_r <= i_cfg.latency;
    window_r  <= i_cfg.window;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_wait_r <= '0;
      head_wait_r  <= '0;
      close_wait_r <= '0;
      done_wait_r  <= '0;
      allowance_r  <= 1'b1;
    end else begin
      if (builder_late || cfg_moved) allowance_r <= 1'b0;
      offer_wait_r <= (o_job_valid && !i_job_ready) ? offer_wait_r + wait_t'(1) : '0;
      head_wait_r  <= (head_may_leave && !release_job && !flush) ? head_wait_r + wait_t'(1) : '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (!queue_valid_r[i] || flush || (release_job && (head_r == QUEUE_PTR_W'(i))))
          close_wait_r[i] <= '0;
        else if (closed_now[i] && (close_wait_r[i] != '1))
          close_wait_r[i] <= close_wait_r[i] + wait_t'(1);
      end
      for (int i = 0; i < ACTIVE_DEPTH; i++) begin
        if (done_wait_r[i] != '1) done_wait_r[i] <= done_wait_r[i] + wait_t'(1);
      end
      if (release_job) done_wait_r[active_tail_r] <= '0;
    end
  end

  a_formal_head_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    allowance_r |-> (head_wait_r <= wait_t'(HEAD_WAIT)));

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_close_wait
    a_formal_close_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      allowance_r |-> (close_wait_r[i] <= wait_t'(CLOSE_WAIT)));
  end

  logic unused_signals;
  assign unused_signals = ^{i_cfg, o_job};

endmodule

bind dmp_trigger_matcher dmp_fv_trigger_matcher_checks #(
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .ACTIVE_DEPTH(ACTIVE_DEPTH)
) u_fv_checks (.*);
