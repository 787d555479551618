// =============================================================================
// dmp_fv_mc_merge_checks.sv : descriptor use, block words and decision wait
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifndef MC_CHECK
`ifdef FORMAL
`define MC_CHECK(label, expr) always_comb label : assert (expr);
`else
`define MC_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif
`endif

// Bound into every dmp_mc_merge for simulation and read by the proof.
module dmp_fv_mc_merge_checks
  import dmp_mc_pkg::*;
#(
    parameter int NUM_CHIPS = NUM_CHIPS_MAX,

    // cycles from an event start to its header with every chip's descriptor
    // at the head, plus DISCARD_WAIT for each descriptor discarded meanwhile
    parameter int DECIDE_WAIT  = 2,
    parameter int DISCARD_WAIT = 2
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_head_valid,
    input logic                           o_head_pop,
    input logic        [NUM_CHIPS-1:0]    i_desc_valid,
    input descriptor_t [NUM_CHIPS-1:0]    i_desc,
    input logic        [NUM_CHIPS-1:0]    o_desc_pop,
    input logic        [NUM_CHIPS-1:0]    o_read,
    input logic        [NUM_CHIPS-1:0]    i_read_ready,
    input logic        [NUM_CHIPS-1:0]    o_skip,
    input buf_len_t    [NUM_CHIPS-1:0]    o_skip_length,
    input logic                           start,
    input logic                           deciding,
    input logic                           header_push,
    input logic        [NUM_CHIPS-1:0]    enabled_r,
    input logic        [NUM_CHIPS-1:0]    decided_r,
    input logic        [NUM_CHIPS-1:0]    pop_now
);

  localparam int WAIT_W = 6;
  localparam int STALE_W = 5;

  // The wait is measured for up to DISCARD_LIMIT discards, so the counters
  // never saturate while it is.
  localparam int DISCARD_LIMIT = 16;

  typedef logic [NUM_CHIPS-1:0] chips_t;

  // ---------------------------------------------------------------------------
  // Descriptor at each decision
  // ---------------------------------------------------------------------------
  // A pop must remove the descriptor examined in the cycle before, which the
  // queue still shows at its head.
  logic        [NUM_CHIPS-1:0] examined_valid_r;
  descriptor_t [NUM_CHIPS-1:0] examined_r;
  chips_t                      pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      examined_valid_r <= '0;
      pop_r            <= '0;
    end else begin
      examined_valid_r <= pop_now & i_desc_valid;
      pop_r            <= o_desc_pop;
    end
    examined_r <= i_desc;
  end

  // ---------------------------------------------------------------------------
  // Words owed to the merge
  // ---------------------------------------------------------------------------
  // A popped fragment owes its length in words, which reads and skips pay off.
  // Reads of an event also count against the fragment taken for it.
  buf_len_t [NUM_CHIPS-1:0] owed_r;
  buf_len_t [NUM_CHIPS-1:0] reads_r;
  buf_len_t [NUM_CHIPS-1:0] taken_r;
  buf_len_t [NUM_CHIPS-1:0] owed_in;
  buf_len_t [NUM_CHIPS-1:0] owed_out;
  chips_t                   read_take;
  chips_t                   popped_take;
  chips_t                   owed_ok;
  chips_t                   settled;
  chips_t                   pop_same;
  chips_t                   skip_same;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_owed
    assign read_take[chip] = o_read[chip] && i_read_ready[chip];
    assign popped_take[chip] = o_desc_pop[chip] && !o_skip[chip] && !i_desc[chip].drop;
    assign owed_in[chip] = (o_desc_pop[chip] && !i_desc[chip].drop) ? i_desc[chip].length : '0;
    assign owed_out[chip] = buf_len_t'(read_take[chip]) + (o_skip[chip] ? o_skip_length[chip] : '0);
    assign owed_ok[chip] = ({1'b0, owed_out[chip]} <= ({1'b0, owed_r[chip]} + {1'b0, owed_in[chip]}));
    assign settled[chip] = (owed_r[chip] == '0) && (reads_r[chip] == taken_r[chip]);
    assign pop_same[chip] = !o_desc_pop[chip] ||
        (examined_valid_r[chip] && i_desc_valid[chip] && (i_desc[chip] == examined_r[chip]));
    assign skip_same[chip] = !o_skip[chip] || (o_desc_pop[chip] && !i_desc[chip].drop &&
        (o_skip_length[chip] == i_desc[chip].length));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owed_r[chip]  <= '0;
        reads_r[chip] <= '0;
        taken_r[chip] <= '0;
      end else begin
        owed_r[chip] <= owed_r[chip] + owed_in[chip] - owed_out[chip];
        if (start) begin
          reads_r[chip] <= '0;
          taken_r[chip] <= '0;
        end else begin
          if (read_take[chip]) reads_r[chip] <= reads_r[chip] + buf_len_t'(1);
          if (popped_take[chip]) taken_r[chip] <= taken_r[chip] + i_desc[chip].length;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [1:0] headers_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) headers_r <= '0;
    else if (header_push && (headers_r != '1)) headers_r <= headers_r + 2'd1;
  end

  // ---------------------------------------------------------------------------
  // Decision wait
  // ---------------------------------------------------------------------------
  // Counted from the event start while every enabled chip not yet decided
  // has a descriptor at its head, with the descriptors discarded meanwhile.
  logic [ WAIT_W-1:0] wait_r;
  logic [STALE_W-1:0] discards_r;
  logic               present_r;
  logic               present;
  logic [STALE_W-1:0] discards_now;

  assign present = &(i_desc_valid | decided_r | ~enabled_r);
  assign discards_now = STALE_W'($countones(o_desc_pop & ~decided_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r     <= '0;
      discards_r <= '0;
      present_r  <= 1'b0;
    end else if (start) begin
      wait_r     <= WAIT_W'(1);
      discards_r <= '0;
      present_r  <= 1'b1;
    end else if (deciding) begin
      if (wait_r != '1) wait_r <= wait_r + WAIT_W'(1);
      if (discards_r != '1) discards_r <= discards_r + discards_now;
      present_r <= present_r && present && (discards_r < STALE_W'(DISCARD_LIMIT));
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `MC_CHECK(a_pop_examined, !i_rst_n || (pop_same == '1))
  `MC_CHECK(a_pop_apart, !i_rst_n || ((o_desc_pop & pop_r) == '0))
  `MC_CHECK(a_skip_length, !i_rst_n || (skip_same == '1))
  `MC_CHECK(a_words_owed, !i_rst_n || (owed_ok == '1))
  `MC_CHECK(a_event_settled, !i_rst_n || !o_head_pop || (settled == '1))
  `MC_CHECK(a_event_once, !i_rst_n || !o_head_pop || (headers_r == 2'd1))
  `MC_CHECK(a_decide_wait, !i_rst_n || !deciding || !present_r || !present ||
                           (wait_r <= WAIT_W'(DECIDE_WAIT) + WAIT_W'(DISCARD_WAIT) * WAIT_W'(discards_r)))

endmodule
