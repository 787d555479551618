// =============================================================================
// dmp_asm_lost.sv : orphan data edge grouping and lost-word count
// =============================================================================

module dmp_asm_lost
  import dmp_pkg::*;
#(
    parameter int REACH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [  MERGE_DIST_W-1:0] i_merge_dist,
    input edge_t [         2*REACH:0] i_refs,
    input logic  [BINS_PER_CYCLE-1:0] i_data_map,

    output logic [INC_W-1:0] o_lost_inc
);

  localparam int ROUNDS = $clog2(BINS_PER_CYCLE);
  localparam int HOPS_W = BIN_W;

  typedef logic [BINS_PER_CYCLE-1:0] bin_map_t;
  typedef logic [BINS_PER_CYCLE-1:0][BIN_W-1:0] bin_table_t;
  typedef logic [BINS_PER_CYCLE-1:0][HOPS_W-1:0] hop_table_t;

  typedef struct packed {
    logic             found;
    logic [BIN_W-1:0] bin;
  } first_t;

  typedef first_t [BINS_PER_CYCLE-1:0] first_table_t;

  // ---------------------------------------------------------------------------
  // Orphan map
  // ---------------------------------------------------------------------------
  // A data bin is covered when a reference edge lies within merge_dist bins.
  bin_map_t covered_map;
  bin_map_t orphan_r;

  always_comb begin
    covered_map = '0;
    for (int b = 0; b < BINS_PER_CYCLE; b++) begin
      for (int p = -REACH; p <= REACH; p++) begin
        if (i_refs[REACH-p].valid && (bin_distance(
                p, BIN_W'(b), i_refs[REACH-p].bin
            ) <= DIST_W'(i_merge_dist))) begin
          covered_map[b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) orphan_r <= '0;
    else orphan_r <= i_data_map & ~covered_map;
  end

  // ---------------------------------------------------------------------------
  // Next group start after each bin
  // ---------------------------------------------------------------------------
  // A group started at bin b covers b to b + merge_dist, so the next group of
  // the same cycle starts at the first orphan past that. Bins with no later
  // start point to themselves and take zero hops.
  bin_table_t jump_first;
  hop_table_t hops_first;

  always_comb begin
    for (int b = 0; b < BINS_PER_CYCLE; b++) begin
      jump_first[b] = BIN_W'(b);
      hops_first[b] = '0;
      for (int i = BINS_PER_CYCLE - 1; i > b; i--) begin
        if (orphan_r[i] && (DIST_W'(i_merge_dist) < DIST_W'(i - b))) begin
          jump_first[b] = BIN_W'(i);
          hops_first[b] = HOPS_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer doubling
  // ---------------------------------------------------------------------------
  // Round k leaves, for every bin, the last start reached within 2^(k+1)
  // hops and the number of hops taken. Four rounds covered_map a full cycle.
  bin_table_t [ROUNDS:0] jump_r;
  hop_table_t [ROUNDS:0] hops_r;
  bin_map_t   [ROUNDS:0] orphan_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      jump_r[0]         <= '0;
      hops_r[0]         <= '0;
      orphan_delay_r[0] <= '0;
    end else begin
      jump_r[0]         <= jump_first;
      hops_r[0]         <= hops_first;
      orphan_delay_r[0] <= orphan_r;
    end
  end

  for (genvar k = 0; k < ROUNDS; k++) begin : g_round
    bin_table_t jump_nxt;
    hop_table_t hops_nxt;

    always_comb begin
      for (int b = 0; b < BINS_PER_CYCLE; b++) begin
        jump_nxt[b] = jump_r[k][jump_r[k][b]];
        hops_nxt[b] = hops_r[k][b] + hops_r[k][jump_r[k][b]];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        jump_r[k+1]         <= '0;
        hops_r[k+1]         <= '0;
        orphan_delay_r[k+1] <= '0;
      end else begin
        jump_r[k+1]         <= jump_nxt;
        hops_r[k+1]         <= hops_nxt;
        orphan_delay_r[k+1] <= orphan_delay_r[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First orphan at or after each bin
  // ---------------------------------------------------------------------------
  first_table_t first_nxt;
  first_table_t first_r;
  bin_table_t   last_r;
  hop_table_t   extra_r;

  always_comb begin
    for (int k = 0; k < BINS_PER_CYCLE; k++) begin
      first_nxt[k] = '0;
      for (int i = BINS_PER_CYCLE - 1; i >= k; i--) begin
        if (orphan_delay_r[ROUNDS-1][i]) begin
          first_nxt[k].found = 1'b1;
          first_nxt[k].bin   = BIN_W'(i);
        end
      end
    end
  end

  // The first-orphan table is built one stage before the last round ends, so
  // it lines up with the final jump table.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) first_r <= '0;
    else first_r <= first_nxt;
  end

  assign last_r  = jump_r[ROUNDS];
  assign extra_r = hops_r[ROUNDS];

  // ---------------------------------------------------------------------------
  // Group carry across cycles
  // ---------------------------------------------------------------------------
  // covered_r is the number of leading bins of the current cycle that belong
  // to a group opened earlier.
  logic   [MERGE_DIST_W-1:0] covered_r;
  logic   [MERGE_DIST_W-1:0] covered_nxt;
  logic   [       INC_W-1:0] lost_inc_r;
  logic   [       INC_W-1:0] lost_inc_nxt;
  first_t                    start;
  logic   [      DIST_W-1:0] reach_end;

  always_comb begin
    start = '0;
    if (covered_r < MERGE_DIST_W'(BINS_PER_CYCLE)) start = first_r[covered_r[BIN_W-1:0]];

    reach_end    = DIST_W'(last_r[start.bin]) + DIST_W'(i_merge_dist) + DIST_W'(1);
    lost_inc_nxt = '0;
    if (start.found) begin
      lost_inc_nxt = INC_W'(extra_r[start.bin]) + INC_W'(1);
      covered_nxt  = (reach_end > DIST_W'(BINS_PER_CYCLE)) ?
          MERGE_DIST_W'(reach_end - DIST_W'(BINS_PER_CYCLE)) : '0;
    end else begin
      covered_nxt = (covered_r > MERGE_DIST_W'(BINS_PER_CYCLE)) ?
          covered_r - MERGE_DIST_W'(BINS_PER_CYCLE) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      covered_r  <= '0;
      lost_inc_r <= '0;
    end else begin
      covered_r  <= covered_nxt;
      lost_inc_r <= lost_inc_nxt;
    end
  end

  assign o_lost_inc = lost_inc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lost_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_inc <= INC_W'(BINS_PER_CYCLE));

  // every counted group needs an orphan at its start bin
  a_start_is_orphan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start.found |-> orphan_delay_r[ROUNDS][start.bin]);

  a_jump_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    start.found |-> last_r[start.bin] >= start.bin);
`endif

endmodule
