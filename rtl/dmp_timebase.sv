// =============================================================================
// dmp_timebase.sv : crossing counters, BC reset and mode boundary
// =============================================================================

module dmp_timebase
  import dmp_pkg::*;
#(
  parameter build_e BUILD = BUILD_LARGE
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  input  logic        i_bc_rst,
  input  logic        i_bc_rst_reg,
  input  logic        i_mode_wr_valid,
  input  mode_e       i_mode_wr,
  input  seq_t        i_walk_seq,

  output now_t        o_now,
  output logic        o_xing_first,
  output logic        o_marker_valid,
  output logic        o_offsets_take,
  output logic        o_apply,
  output mode_bcast_t o_mode
);

  // ---------------------------------------------------------------------------
  // Crossing counters
  // ---------------------------------------------------------------------------
  localparam int APPLY_MIN_CYCLES = 4;

  now_t        now_r;
  now_t        now_nxt;
  logic        started_r;
  logic        apply_ok_r;
  logic        bc_rst;
  logic        xing_end;

  assign bc_rst   = i_bc_rst | i_bc_rst_reg;
  assign xing_end = bc_rst || (now_r.cycle == CYCLE_W'(CYCLES_PER_XING - 1));

  always_comb begin
    now_nxt = now_r;
    if (xing_end) begin
      now_nxt.cycle = '0;
      now_nxt.xing  = xing_next(BUILD, build_index_depth(BUILD), now_r.xing);
      now_nxt.bcid  = bc_rst ? '0 : now_r.bcid + bcid_t'(1);
    end else begin
      now_nxt.cycle = now_r.cycle + CYCLE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r      <= '0;
      started_r  <= 1'b0;
      apply_ok_r <= 1'b1;
    end else begin
      now_r     <= now_nxt;
      started_r <= 1'b1;
      if (xing_end) apply_ok_r <= (now_r.cycle >= CYCLE_W'(APPLY_MIN_CYCLES - 1));
    end
  end

  assign o_now          = now_r;
  assign o_xing_first   = (now_r.cycle == '0);
  assign o_marker_valid = (now_r.cycle == '0) && started_r;

  // New offsets wait for a crossing start that follows a crossing of at
  // least four cycles. Two markers closer than that could swap in deskew if
  // the reference offset changed between them. The pulse is delayed by the
  // extractor latency, so the new offsets act from the crossing start on.
  // The offsets are sampled at the crossing start, so a write that lands
  // while the pulse is in flight waits for the next crossing.
  logic [EXTRACT_LATENCY-2:0] apply_pipe_r;

  assign o_offsets_take = (now_r.cycle == '0) && apply_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apply_pipe_r <= '0;
    else apply_pipe_r <= {apply_pipe_r[EXTRACT_LATENCY-3:0], o_offsets_take};
  end

  assign o_apply = apply_pipe_r[EXTRACT_LATENCY-2];

  // ---------------------------------------------------------------------------
  // Mode boundary
  // ---------------------------------------------------------------------------
  // The new mode applies from the crossing after the one running at the
  // write. It stays pending until the builder has walked up to that crossing.
  mode_bcast_t mode_r;
  mode_bcast_t mode_nxt;

  always_comb begin
    mode_nxt = mode_r;
    if (mode_r.pending && (i_walk_seq == mode_r.c0)) begin
      mode_nxt.cur     = mode_r.nxt;
      mode_nxt.pending = 1'b0;
    end else if (i_mode_wr_valid && !mode_r.pending) begin
      mode_nxt.nxt     = i_mode_wr;
      mode_nxt.c0      = now_r.xing.seq + seq_t'(1);
      mode_nxt.pending = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= '{cur: MODE_OFF, nxt: MODE_OFF, c0: '0, pending: 1'b0};
    end else begin
      mode_r <= mode_nxt;
    end
  end

  assign o_mode = mode_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cycle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    now_r.cycle < CYCLE_W'(CYCLES_PER_XING));

  a_seq_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    xing_end |=> (now_r.xing.seq == $past(now_r.xing.seq) + seq_t'(1)));

  a_no_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_wr_valid |-> !mode_r.pending);
`endif

endmodule
