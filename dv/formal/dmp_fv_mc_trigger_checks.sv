// =============================================================================
// dmp_fv_mc_trigger_checks.sv : trigger queue order and ID map checks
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

// Bound into every dmp_mc_trigger for simulation and read by the proof. The
// reference queue decides acceptance from its own contents, not from the map.
module dmp_fv_mc_trigger_checks
  import dmp_mc_pkg::*;
#(
    parameter  int QUEUE_DEPTH = TRIG_DEPTH,
    localparam int PTR_W       = $clog2(QUEUE_DEPTH)
) (
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_trig,
    input trig_id_t                i_trig_id,
    input logic                    i_enable,
    input logic                    i_head_pop,
    input logic                    o_head_valid,
    input trig_id_t                o_head_id,
    input logic                    o_head_trig_lost,
    input logic [     NUM_IDS-1:0] o_id_map,
    input logic [TRIG_LEVEL_W-1:0] o_level,
    input logic                    o_trig_lost_event
);

  typedef logic [PTR_W-1:0] ptr_t;

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------
  trig_id_t                    reference_id_r  [QUEUE_DEPTH];
  logic                        reference_lost_r[QUEUE_DEPTH];
  ptr_t                        reference_head_r;
  logic     [TRIG_LEVEL_W-1:0] reference_count_r;
  logic                        reference_pending_r;

  logic                        reference_full;
  logic                        reference_queued;
  logic                        reference_accept;
  logic                        reference_lose;
  logic                        reference_pop;
  logic     [     NUM_IDS-1:0] reference_map;
  ptr_t                        reference_tail;

  always_comb begin
    reference_queued = 1'b0;
    reference_map    = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (TRIG_LEVEL_W'(entry) < reference_count_r) begin
        if (reference_id_r[reference_head_r+ptr_t'(entry)] == i_trig_id) reference_queued = 1'b1;
        reference_map[reference_id_r[reference_head_r+ptr_t'(entry)]] = 1'b1;
      end
    end
  end

  assign reference_full   = (reference_count_r == TRIG_LEVEL_W'(QUEUE_DEPTH));
  assign reference_accept = i_trig && i_enable && !reference_full && !reference_queued;
  assign reference_lose   = i_trig && i_enable && (reference_full || reference_queued);
  assign reference_pop    = i_head_pop && (reference_count_r != '0);
  assign reference_tail   = reference_head_r + PTR_W'(reference_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference_head_r    <= '0;
      reference_count_r   <= '0;
      reference_pending_r <= 1'b0;
    end else begin
      if (reference_pop) reference_head_r <= reference_head_r + ptr_t'(1);
      reference_count_r <= reference_count_r + TRIG_LEVEL_W'(reference_accept) -
          TRIG_LEVEL_W'(reference_pop);
      if (reference_lose) reference_pending_r <= 1'b1;
      else if (reference_accept) reference_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reference_accept) begin
      reference_id_r[reference_tail]   <= i_trig_id;
      reference_lost_r[reference_tail] <= reference_pending_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // The head offered to the merge is always the oldest accepted trigger, with
  // its TRIG_LOST flag, and it leaves only at a pop, so events follow trigger
  // order with one head per accepted trigger.
  `MC_CHECK(a_lost_exact, !i_rst_n || (o_trig_lost_event == reference_lose))
  `MC_CHECK(a_level_exact, !i_rst_n || (o_level == reference_count_r))
  `MC_CHECK(a_head_valid_exact, !i_rst_n || (o_head_valid == (reference_count_r != '0)))
  `MC_CHECK(a_head_order, !i_rst_n || !o_head_valid || (o_head_id == reference_id_r[reference_head_r]))
  `MC_CHECK(a_head_lost_flag,
            !i_rst_n || !o_head_valid || (o_head_trig_lost == reference_lost_r[reference_head_r]))
  `MC_CHECK(a_map_queued, !i_rst_n || (o_id_map == reference_map))

endmodule
