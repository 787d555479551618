// =============================================================================
// dmp_word_assembler.sv : word windows, merge checks and ordered hold
// =============================================================================

module dmp_word_assembler
  import dmp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cfg_t    i_cfg,
    input edges_t  i_edges,
    input stamp_t  i_stamp,
    input marker_t i_marker,
    input logic    i_guard,
    input logic    i_stuck_any,

    output logic   o_rec_valid,
    output entry_t o_rec,
    output logic   o_close_valid,
    output logic   o_close_first,
    output xing_t  o_close_xing,

    output logic [INC_W-1:0] o_parity_inc,
    output logic [INC_W-1:0] o_merged_inc,
    output logic [INC_W-1:0] o_lost_inc
);

  // ---------------------------------------------------------------------------
  // Frame history
  // ---------------------------------------------------------------------------
  // Frame k holds the inputs of k + 1 cycles ago. The window stage sits on
  // frame CENTER, so REACH cycles of look-ahead are on hand for the largest
  // merge_dist (63 bins).
  localparam int REACH = 4;
  localparam int CENTER = REACH;
  localparam int LINE_FRAMES = CENTER + 2;
  localparam int REF_FRAMES = 2 * REACH + 1;
  localparam int MAP_FRAMES = CENTER + REACH + 2;
  localparam int STAMP_FRAMES = CENTER + 3;
  localparam int FLAG_FRAMES = CENTER + 1;

  // input port to output port, every item alike
  localparam int HOLD_CYCLES = CENTER + 4;

  typedef logic [BINS_PER_CYCLE-1:0] bin_map_t;

  typedef struct packed {
    logic                      valid;
    logic [BIN_W-1:0]          bin;
    logic [NUM_DATA_LINES-1:0] bits;
    logic                      merged;
    logic                      stuck;
  } window_t;

  typedef struct packed {
    logic                      valid;
    logic [BIN_W-1:0]          bin;
    logic [NUM_DATA_LINES-1:0] bits;
    logic                      parity_err;
    logic                      merged;
    logic                      stuck;
  } word_t;

  function automatic bin_map_t bin_onehot(logic valid, logic [BIN_W-1:0] bin);
    bin_map_t result;
    result = '0;
    result[bin] = valid;
    return result;
  endfunction

  // bit k of the collected word is data line k + 1
  function automatic logic data_bit(logic [NUM_DATA_LINES-1:0] bits, int line);
    return bits[line-1];
  endfunction

  edges_t   [ LINE_FRAMES-1:0] line_hist_r;
  edge_t    [  REF_FRAMES-1:0] ref_hist_r;
  bin_map_t [  MAP_FRAMES-1:1] data_map_r;
  bin_map_t [  MAP_FRAMES-1:1] multi_map_r;
  stamp_t   [STAMP_FRAMES-1:0] stamp_hist_r;
  marker_t  [STAMP_FRAMES-1:0] marker_hist_r;
  logic     [ FLAG_FRAMES-1:0] guard_hist_r;
  logic     [ FLAG_FRAMES-1:0] stuck_hist_r;

  bin_map_t                    data_map;
  bin_map_t                    multi_map;

  // occupancy of the data lines in frame 0
  always_comb begin
    data_map  = '0;
    multi_map = '0;
    for (int l = 1; l < NUM_LINES; l++) begin
      data_map |= bin_onehot(line_hist_r[0][l].valid, line_hist_r[0][l].bin);
      multi_map |= bin_onehot(
          line_hist_r[0][l].valid && line_hist_r[0][l].multi, line_hist_r[0][l].bin
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_hist_r   <= '0;
      ref_hist_r    <= '0;
      data_map_r    <= '0;
      multi_map_r   <= '0;
      stamp_hist_r  <= '0;
      marker_hist_r <= '0;
      guard_hist_r  <= '0;
      stuck_hist_r  <= '0;
    end else begin
      line_hist_r   <= {line_hist_r[LINE_FRAMES-2:0], i_edges};
      ref_hist_r    <= {ref_hist_r[REF_FRAMES-2:0], i_edges[LINE_REF]};
      stamp_hist_r  <= {stamp_hist_r[STAMP_FRAMES-2:0], i_stamp};
      marker_hist_r <= {marker_hist_r[STAMP_FRAMES-2:0], i_marker};
      guard_hist_r  <= {guard_hist_r[FLAG_FRAMES-2:0], i_guard};
      stuck_hist_r  <= {stuck_hist_r[FLAG_FRAMES-2:0], i_stuck_any};

      // frame 0 has no map, it is built on the way to frame 1
      data_map_r    <= {data_map_r[MAP_FRAMES-2:1], data_map};
      multi_map_r   <= {multi_map_r[MAP_FRAMES-2:1], multi_map};
    end
  end

  // ---------------------------------------------------------------------------
  // Window stage, reference in frame CENTER
  // ---------------------------------------------------------------------------
  edge_t   window_ref;
  window_t window_nxt;
  window_t window_r;
  logic    ref_pair;
  logic    line_twice;

  always_comb begin
    window_ref = ref_hist_r[CENTER];

    // collect one bit per data line
    window_nxt.bits = '0;
    line_twice      = 1'b0;
    for (int l = 1; l < NUM_LINES; l++) begin
      for (int p = -1; p <= 1; p++) begin
        if (line_hist_r[CENTER-p][l].valid && (bin_distance(
                p, window_ref.bin, line_hist_r[CENTER-p][l].bin
            ) <= DIST_W'(i_cfg.asm_window))) begin
          line_twice |= window_nxt.bits[l-1];
          window_nxt.bits[l-1] = 1'b1;
        end
      end
    end

    // another reference closer than merge_dist
    ref_pair = 1'b0;
    for (int p = -REACH; p <= REACH; p++) begin
      if ((p != 0) && ref_hist_r[CENTER-p].valid && (bin_distance(
              p, window_ref.bin, ref_hist_r[CENTER-p].bin
          ) < DIST_W'(i_cfg.merge_dist))) begin
        ref_pair = 1'b1;
      end
    end

    window_nxt.valid  = window_ref.valid;
    window_nxt.bin    = window_ref.bin;
    window_nxt.merged = window_ref.multi || ref_pair || line_twice || guard_hist_r[CENTER];
    window_nxt.stuck  = stuck_hist_r[CENTER];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) window_r <= '0;
    else window_r <= window_nxt;
  end

  // ---------------------------------------------------------------------------
  // Check stage, reference in frame CENTER + 1
  // ---------------------------------------------------------------------------
  // Merge checks run on the per-cycle occupancy maps, one bin at a time, so
  // their cost does not grow with the number of lines.
  localparam int CHECK = CENTER + 1;

  word_t              check_nxt;
  word_t              check_r;
  logic               near_hit;
  logic               spread_hit;
  logic               multi_hit;
  logic               parity_a_err;
  logic               parity_b_err;
  logic  [DIST_W-1:0] distance;

  always_comb begin
    near_hit   = 1'b0;
    spread_hit = 1'b0;
    multi_hit  = 1'b0;
    distance   = '0;
    for (int p = -REACH; p <= REACH; p++) begin
      for (int b = 0; b < BINS_PER_CYCLE; b++) begin
        distance = bin_distance(p, window_r.bin, BIN_W'(b));
        if (data_map_r[CHECK-p][b]) begin
          if (distance > DIST_W'(i_cfg.asm_window)) begin
            if (distance <= DIST_W'(i_cfg.merge_dist)) near_hit = 1'b1;
          end else if (distance > DIST_W'(i_cfg.spread)) begin
            spread_hit = 1'b1;
          end
        end
        if (multi_map_r[CHECK-p][b] && (distance <= DIST_W'(i_cfg.asm_window))) begin
          multi_hit = 1'b1;
        end
      end
    end

    // parity A odd over the address, parity B even over pattern and flag
    parity_a_err = ~^{window_r.bits[LINE_ADDR-1+:GROUP_W], data_bit(window_r.bits, LINE_PAR_A)};
    parity_b_err = ^{window_r.bits[LINE_PAT-1+:PATTERN_W], data_bit(window_r.bits, LINE_FLAG),
                     data_bit(window_r.bits, LINE_PAR_B)};

    check_nxt.valid = window_r.valid;
    check_nxt.bin = window_r.bin;
    check_nxt.bits = window_r.bits;
    check_nxt.parity_err = parity_a_err || parity_b_err;
    check_nxt.merged = window_r.merged || near_hit || spread_hit || multi_hit;
    check_nxt.stuck = window_r.stuck;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_r <= '0;
    else check_r <= check_nxt;
  end

  // ---------------------------------------------------------------------------
  // Output stage, reference in frame CENTER + 2
  // ---------------------------------------------------------------------------
  localparam int EMIT = CENTER + 2;

  marker_t             emit_marker;
  stamp_t              emit_stamp;
  entry_t              rec_nxt;
  logic                rec_valid_r;
  entry_t              rec_r;
  logic                close_valid_r;
  logic                close_first_r;
  xing_t               close_xing_r;
  logic    [INC_W-1:0] parity_inc_r;
  logic    [INC_W-1:0] merged_inc_r;

  assign emit_marker = marker_hist_r[EMIT];
  assign emit_stamp  = stamp_hist_r[EMIT];

  always_comb begin
    rec_nxt.group      = check_r.bits[LINE_ADDR-1+:GROUP_W];
    rec_nxt.pattern    = check_r.bits[LINE_PAT-1+:PATTERN_W];
    rec_nxt.flag       = data_bit(check_r.bits, LINE_FLAG);
    rec_nxt.fine       = emit_stamp.fine;
    rec_nxt.parity_err = check_r.parity_err;
    rec_nxt.merged     = check_r.merged;
    rec_nxt.stuck      = check_r.stuck;
    rec_nxt.tag        = xing_tag(emit_stamp.xing);
  end

  // A lower reference offset can let a crossing marker pass words of the
  // crossing before it. Such a word is late: it is dropped and counted as a
  // lost word, so that every record is still written under its own crossing.
  seq_t open_seq_r;
  logic close_first;
  seq_t rec_open_seq;
  logic rec_late;
  logic rec_late_r;

  assign close_first  = emit_marker.valid && (!check_r.valid || (emit_marker.bin <= check_r.bin));
  assign rec_open_seq = close_first ? emit_marker.xing.seq : open_seq_r;
  assign rec_late     = check_r.valid && (emit_stamp.xing.seq != rec_open_seq);

  // An edge at the marker's own bin belongs to the crossing that starts, so
  // the close goes first on a tie.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_seq_r    <= '0;
      rec_valid_r   <= 1'b0;
      rec_late_r    <= 1'b0;
      close_valid_r <= 1'b0;
      close_first_r <= 1'b0;
      parity_inc_r  <= '0;
      merged_inc_r  <= '0;
    end else begin
      if (emit_marker.valid) open_seq_r <= emit_marker.xing.seq;
      rec_valid_r   <= check_r.valid && !rec_late;
      rec_late_r    <= rec_late;
      close_valid_r <= emit_marker.valid;
      close_first_r <= close_first;
      parity_inc_r  <= INC_W'(check_r.valid && !rec_late && check_r.parity_err);
      merged_inc_r  <= INC_W'(check_r.valid && !rec_late && check_r.merged);
    end
  end

  // payload, not reset
  always_ff @(posedge i_clk) begin
    rec_r        <= rec_nxt;
    close_xing_r <= emit_marker.xing;
  end

  assign o_rec_valid   = rec_valid_r;
  assign o_rec         = rec_r;
  assign o_close_valid = close_valid_r;
  assign o_close_first = close_first_r;
  assign o_close_xing  = close_xing_r;
  assign o_parity_inc  = parity_inc_r;
  assign o_merged_inc  = merged_inc_r;

  // ---------------------------------------------------------------------------
  // Lost words
  // ---------------------------------------------------------------------------
  logic [INC_W-1:0] orphan_inc;

  dmp_asm_lost #(
      .REACH(REACH)
  ) u_lost (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_merge_dist(i_cfg.merge_dist),
      .i_refs      (ref_hist_r),
      .i_data_map  (data_map_r[CENTER]),
      .o_lost_inc  (orphan_inc)
  );

  assign o_lost_inc = orphan_inc + INC_W'(rec_late_r);

  // configuration and stamp fields used elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg.min_width, i_cfg.stuck_limit, i_cfg.latency, i_cfg.window,
                           emit_stamp.bcid};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // cycles since reset, saturating at the hold depth
  localparam int SETTLED_W = $clog2(HOLD_CYCLES + 1);
  localparam logic [SETTLED_W-1:0] SETTLED = SETTLED_W'(HOLD_CYCLES);

  logic [SETTLED_W-1:0] settled_r;
  logic [    BIN_W-1:0] rec_bin_r;
  logic [    BIN_W-1:0] close_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settled_r <= '0;
    else if (settled_r != SETTLED) settled_r <= settled_r + 1'b1;
    rec_bin_r   <= check_r.bin;
    close_bin_r <= emit_marker.bin;
  end

  a_rec_hold_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r == SETTLED) |-> (o_rec_valid || rec_late_r) == $past(
      i_edges[LINE_REF].valid, HOLD_CYCLES
  ));

  a_close_hold_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r == SETTLED) |-> o_close_valid == $past(
      i_marker.valid, HOLD_CYCLES
  ));

  a_close_xing_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r == SETTLED) && o_close_valid |-> o_close_xing == $past(
      i_marker.xing, HOLD_CYCLES
  ));

  a_fine_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (settled_r == SETTLED) && o_rec_valid |-> o_rec.fine == $past(
      i_stamp.fine, HOLD_CYCLES
  ));

  // records and closes of one cycle leave in time order, the close first on a tie
  a_same_cycle_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_close_valid && o_rec_valid |-> o_close_first == (close_bin_r <= rec_bin_r));

  a_close_first_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close_first |-> o_close_valid);

  a_parity_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_r.valid |-> check_r.parity_err ==
      ((^{check_r.bits[LINE_ADDR-1+:GROUP_W], check_r.bits[LINE_PAR_A-1]} == 1'b0) ||
       (^{check_r.bits[LINE_PAT-1+:PATTERN_W], check_r.bits[LINE_FLAG-1],
          check_r.bits[LINE_PAR_B-1]} == 1'b1)));

  a_parity_inc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_parity_inc == INC_W'(o_rec_valid && o_rec.parity_err));

  a_merged_inc_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_merged_inc == INC_W'(o_rec_valid && o_rec.merged));

  a_guard_merges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_nxt.valid && guard_hist_r[CENTER] |=> window_r.merged);
`endif

endmodule
