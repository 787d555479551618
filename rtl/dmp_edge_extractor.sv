// =============================================================================
// dmp_edge_extractor.sv : leading edges, pulse width and stuck lines
// =============================================================================

module dmp_edge_extractor
  import dmp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input samp_t i_samp_p,
  input samp_t i_samp_n,
  input now_t  i_now,
  input logic  i_marker_valid,
  input cfg_t  i_cfg,

  output edges_t                  o_edges,
  output stamp_t                  o_stamp,
  output marker_t                 o_marker,
  output logic    [NUM_LINES-1:0] o_stuck,
  output logic    [    INC_W-1:0] o_stuck_inc
);

  // Events of raw cycle t leave at t+4, qualified with cycle t+1 as
  // look-ahead. o_stuck and o_stuck_inc leave with the events of the cycle
  // that set them.

  localparam int MAX_WIDTH = BINS_PER_CYCLE - 1;
  localparam int LOOK_W = 2 * BINS_PER_CYCLE;
  localparam int GROUP_SIZE = 4;
  localparam int NUM_GROUPS = NUM_LINES / GROUP_SIZE;
  localparam int GROUP_COUNT_W = $clog2(GROUP_SIZE + 1);
  localparam logic [STUCK_LIMIT_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Stage 1: bin merge
  // ---------------------------------------------------------------------------
  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] merged;

  // P side falls on a hit, so its samples are inverted
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      for (int k = 0; k < SAMP_W; k++) begin
        merged[line][2*k]   = ~i_samp_p[line][k];
        merged[line][2*k+1] = i_samp_n[line][k];
      end
    end
  end

  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] bins1_r;
  now_t                                     now1_r;
  logic                                     valid1_r;
  logic                                     marker1_r;

  always_ff @(posedge i_clk) begin
    bins1_r <= merged;
    now1_r  <= i_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r  <= 1'b0;
      marker1_r <= 1'b0;
    end else begin
      valid1_r  <= 1'b1;
      marker1_r <= i_marker_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration copies
  // ---------------------------------------------------------------------------
  // need_r[j] is set when bin b+j must be high for an edge at bin b
  logic [    MAX_WIDTH-1:0] need_r;
  logic [    MAX_WIDTH-1:0] need_nxt;
  logic [STUCK_LIMIT_W-1:0] limit_r;

  always_comb begin
    need_nxt[0] = 1'b1;
    for (int j = 1; j < MAX_WIDTH; j++) begin
      need_nxt[j] = (MIN_WIDTH_W'(j) < i_cfg.min_width);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      need_r  <= MAX_WIDTH'(1);
      limit_r <= COUNT_MAX;
    end else begin
      need_r  <= need_nxt;
      limit_r <= i_cfg.stuck_limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: qualify edges, stuck tracking
  // ---------------------------------------------------------------------------
  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] bins2_r;
  logic [NUM_LINES-1:0]                     last2_r;
  now_t                                     now2_r;
  logic                                     valid2_r;
  logic                                     marker2_r;

  always_ff @(posedge i_clk) begin
    bins2_r <= bins1_r;
    now2_r  <= now1_r;
  end

  // The last bin of the cycle before resets high, so a line that is already
  // high when reset ends gives no edge in the first bin.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r  <= 1'b0;
      marker2_r <= 1'b0;
      last2_r   <= '1;
    end else begin
      valid2_r  <= valid1_r;
      marker2_r <= marker1_r;
      if (valid2_r) begin
        for (int line = 0; line < NUM_LINES; line++) begin
          last2_r[line] <= bins2_r[line][BINS_PER_CYCLE-1];
        end
      end
    end
  end

  // leading edges with width test
  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] qualified;
  logic [NUM_LINES-1:0][        LOOK_W-1:0] window;
  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] prior;
  logic [NUM_LINES-1:0]                     stuck_r;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      window[line] = {bins1_r[line], bins2_r[line]};
      prior[line]  = {bins2_r[line][BINS_PER_CYCLE-2:0], last2_r[line]};
      for (int b = 0; b < BINS_PER_CYCLE; b++) begin
        qualified[line][b] = window[line][b] && !prior[line][b] && !stuck_r[line];
        for (int j = 1; j < MAX_WIDTH; j++) begin
          if (need_r[j] && !window[line][b+j]) qualified[line][b] = 1'b0;
        end
      end
    end
  end

  // stuck count and status
  logic [NUM_LINES-1:0][STUCK_LIMIT_W-1:0] count_r;
  logic [NUM_LINES-1:0][STUCK_LIMIT_W-1:0] count_nxt;
  logic [NUM_LINES-1:0]                    stuck_nxt;
  logic [NUM_LINES-1:0]                    became;
  logic [NUM_LINES-1:0]                    all_high;
  logic [NUM_LINES-1:0]                    exceeds;

  // Comparing the count before this cycle keeps the rule exact at the
  // largest limit, where the saturated count could never exceed it.
  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      all_high[line] = &bins2_r[line];
      exceeds[line]  = (count_r[line] >= limit_r);
      if (!all_high[line]) begin
        count_nxt[line] = '0;
      end else if (count_r[line] == COUNT_MAX) begin
        count_nxt[line] = count_r[line];
      end else begin
        count_nxt[line] = count_r[line] + STUCK_LIMIT_W'(1);
      end
      stuck_nxt[line] = all_high[line] && (stuck_r[line] || exceeds[line]);
      became[line]    = all_high[line] && !stuck_r[line] && exceeds[line];
    end
  end

  logic [NUM_LINES-1:0] became3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      stuck_r   <= '0;
      became3_r <= '0;
    end else if (valid2_r) begin
      count_r   <= count_nxt;
      stuck_r   <= stuck_nxt;
      became3_r <= became;
    end else begin
      became3_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first edge, multi flag, stuck count
  // ---------------------------------------------------------------------------
  logic [NUM_LINES-1:0][BINS_PER_CYCLE-1:0] qualified3_r;
  now_t                                     now3_r;
  logic                                     valid3_r;
  logic                                     marker3_r;

  always_ff @(posedge i_clk) begin
    qualified3_r <= qualified;
    now3_r       <= now2_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid3_r  <= 1'b0;
      marker3_r <= 1'b0;
    end else begin
      valid3_r  <= valid2_r;
      marker3_r <= marker2_r;
    end
  end

  function automatic logic [BIN_W-1:0] first_bin(logic [BINS_PER_CYCLE-1:0] vector);
    logic [BIN_W-1:0] result;
    result = '0;
    for (int b = BINS_PER_CYCLE - 1; b >= 0; b--) begin
      if (vector[b]) result = BIN_W'(b);
    end
    return result;
  endfunction

  edges_t edges;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      edges[line].valid = valid3_r && (|qualified3_r[line]);
      edges[line].multi = valid3_r
                       && (|(qualified3_r[line] & (qualified3_r[line] - BINS_PER_CYCLE'(1))));
      edges[line].bin = valid3_r ? first_bin(qualified3_r[line]) : '0;
    end
  end

  // stuck-line count as a two-level adder tree
  logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [     INC_W-1:0]                    stuck_inc;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_count[g] = '0;
      for (int k = 0; k < GROUP_SIZE; k++) begin
        group_count[g] = group_count[g] + GROUP_COUNT_W'(became3_r[g*GROUP_SIZE+k]);
      end
    end
    stuck_inc = (INC_W'(group_count[0]) + INC_W'(group_count[1]))
              + (INC_W'(group_count[2]) + INC_W'(group_count[3]))
              + (INC_W'(group_count[4]) + INC_W'(group_count[5]));
  end

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------
  edges_t                  edges_r;
  stamp_t                  stamp_r;
  marker_t                 marker_r;
  logic    [NUM_LINES-1:0] stuck_out_r;
  logic    [    INC_W-1:0] stuck_inc_r;

  always_ff @(posedge i_clk) begin
    stamp_r.xing <= now3_r.xing;
    stamp_r.bcid <= now3_r.bcid;
    stamp_r.fine <= {now3_r.cycle, edges[LINE_REF].bin};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edges_r     <= '0;
      marker_r    <= '0;
      stuck_out_r <= '0;
      stuck_inc_r <= '0;
    end else begin
      edges_r        <= edges;
      marker_r.valid <= marker3_r;
      marker_r.bin   <= '0;
      marker_r.xing  <= now3_r.xing;
      stuck_out_r    <= stuck_r;
      stuck_inc_r    <= stuck_inc;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.asm_window, i_cfg.spread, i_cfg.merge_dist,
                        i_cfg.latency, i_cfg.window};

  assign o_edges = edges_r;
  assign o_stamp = stamp_r;
  assign o_marker = marker_r;
  assign o_stuck = stuck_out_r;
  assign o_stuck_inc = stuck_inc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NUM_LINES == NUM_GROUPS * GROUP_SIZE && NUM_GROUPS == 6)
    else $fatal(1, "stuck count tree expects 24 lines");
    assert (FINE_W == CYCLE_W + BIN_W)
    else $fatal(1, "fine time must be cycle and bin concatenated");
  end

  a_stuck_inc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stuck_inc <= INC_W'(NUM_LINES));

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_checks
    a_stuck_line_silent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_stuck[line] |=> !o_edges[line].valid));

    a_multi_has_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_edges[line].multi |-> o_edges[line].valid));
  end

  a_marker_bin_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_marker.valid |-> (o_marker.bin == '0)));

  a_fine_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_edges[LINE_REF].valid |-> (o_stamp.fine < FINE_W'(BINS_PER_XING))));
`endif

endmodule
