// =============================================================================
// dmp_deskew.sv : per-line bin offsets with exit-cycle slots
// =============================================================================

module dmp_deskew
  import dmp_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  input logic     i_apply,
  input offsets_t i_offsets,

  input edges_t  i_edges,
  input stamp_t  i_stamp,
  input marker_t i_marker,

  output edges_t  o_edges,
  output stamp_t  o_stamp,
  output marker_t o_marker,
  output logic    o_guard
);

  // An event entering at cycle t leaves at t + 1 + ((bin + offset) >> 4).
  // Slot k holds the events that leave k cycles after the next edge, and
  // slot 0 drives the outputs. o_guard is high in the 8 output cycles from
  // the first one that can carry an event deskewed with newly applied
  // offsets (apply at t gives guard in t+2 to t+9).

  localparam int SUM_W = OFFSET_W + 1;
  localparam int DELAY_W = SUM_W - BIN_W;
  localparam int NUM_SLOTS = ((BINS_PER_CYCLE - 1 + (1 << OFFSET_W) - 1) >> BIN_W) + 1;
  localparam int GUARD_CYCLES = 8;
  localparam int GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam logic [OFFSET_W-1:0] OFFSET_RESET = OFFSET_W'(32);

  // ---------------------------------------------------------------------------
  // Offsets in use
  // ---------------------------------------------------------------------------
  offsets_t offsets_r;
  logic     changed;
  logic     changed_r;

  assign changed = i_apply && (i_offsets != offsets_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int line = 0; line < NUM_LINES; line++) begin
        offsets_r[line] <= OFFSET_RESET;
      end
      changed_r <= 1'b0;
    end else begin
      if (i_apply) offsets_r <= i_offsets;
      changed_r <= changed;
    end
  end

  // ---------------------------------------------------------------------------
  // Exit time of every incoming event
  // ---------------------------------------------------------------------------
  logic [NUM_LINES-1:0][  BIN_W-1:0] exit_bin;
  logic [NUM_LINES-1:0][DELAY_W-1:0] exit_delay;
  logic [    BIN_W-1:0]              marker_bin;
  logic [  DELAY_W-1:0]              marker_delay;

  always_comb begin
    for (int line = 0; line < NUM_LINES; line++) begin
      logic [SUM_W-1:0] sum;
      sum              = SUM_W'(i_edges[line].bin) + SUM_W'(offsets_r[line]);
      exit_bin[line]   = sum[BIN_W-1:0];
      exit_delay[line] = sum[SUM_W-1:BIN_W];
    end
  end

  always_comb begin
    logic [SUM_W-1:0] sum;
    sum          = SUM_W'(i_marker.bin) + SUM_W'(offsets_r[LINE_REF]);
    marker_bin   = sum[BIN_W-1:0];
    marker_delay = sum[SUM_W-1:BIN_W];
  end

  // ---------------------------------------------------------------------------
  // Slot arrays
  // ---------------------------------------------------------------------------
  edges_t  [NUM_SLOTS-1:0] slot_r;
  edges_t  [NUM_SLOTS-1:0] slot_nxt;
  stamp_t  [NUM_SLOTS-1:0] stamp_slot_r;
  stamp_t  [NUM_SLOTS-1:0] stamp_slot_nxt;
  marker_t [NUM_SLOTS-1:0] marker_slot_r;
  marker_t [NUM_SLOTS-1:0] marker_slot_nxt;
  logic                    marker_collision;

  // Two events for one exit cycle fold into the earlier one, with multi set.
  // On a tie the event already held is kept, along with its stamp.
  always_comb begin
    marker_collision = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      edge_t   held;
      stamp_t  held_stamp;
      marker_t held_marker;
      logic    arrive;
      logic    take_new;

      held_stamp  = (k < NUM_SLOTS - 1) ? stamp_slot_r[k+1] : i_stamp;
      held_marker = (k < NUM_SLOTS - 1) ? marker_slot_r[k+1] : '0;

      for (int line = 0; line < NUM_LINES; line++) begin
        held                    = (k < NUM_SLOTS - 1) ? slot_r[k+1][line] : '0;
        arrive                  = i_edges[line].valid && (exit_delay[line] == DELAY_W'(k));
        take_new                = arrive && (!held.valid || (exit_bin[line] < held.bin));

        slot_nxt[k][line].valid = held.valid || arrive;
        slot_nxt[k][line].multi = held.multi || (arrive && (held.valid || i_edges[line].multi));
        slot_nxt[k][line].bin   = take_new ? exit_bin[line] : held.bin;

        if (line == LINE_REF) begin
          stamp_slot_nxt[k] = take_new ? i_stamp : held_stamp;
        end
      end

      marker_slot_nxt[k] = held_marker;
      if (i_marker.valid && (marker_delay == DELAY_W'(k))) begin
        marker_collision         = held_marker.valid;
        marker_slot_nxt[k].valid = 1'b1;
        marker_slot_nxt[k].bin   = marker_bin;
        marker_slot_nxt[k].xing  = i_marker.xing;
      end
    end
  end

  // stamps are payload and stay unreset
  always_ff @(posedge i_clk) begin
    stamp_slot_r <= stamp_slot_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r        <= '0;
      marker_slot_r <= '0;
    end else begin
      slot_r        <= slot_nxt;
      marker_slot_r <= marker_slot_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Guard span
  // ---------------------------------------------------------------------------
  logic [GUARD_W-1:0] guard_count_r;
  logic [GUARD_W-1:0] guard_count_nxt;
  logic               guard_r;

  always_comb begin
    if (changed_r) begin
      guard_count_nxt = GUARD_W'(GUARD_CYCLES);
    end else if (guard_count_r != '0) begin
      guard_count_nxt = guard_count_r - GUARD_W'(1);
    end else begin
      guard_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_count_r <= '0;
      guard_r       <= 1'b0;
    end else begin
      guard_count_r <= guard_count_nxt;
      guard_r       <= (guard_count_nxt != '0);
    end
  end

  assign o_edges  = slot_r[0];
  assign o_stamp  = stamp_slot_r[0];
  assign o_marker = marker_slot_r[0];
  assign o_guard  = guard_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (NUM_SLOTS == 5)
    else $fatal(1, "deskew expects five exit slots");
  end

  // markers are a crossing apart, so two can never meet in one slot
  a_marker_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !marker_collision);

  a_delay_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (marker_delay < DELAY_W'(NUM_SLOTS)));

  for (genvar line = 0; line < NUM_LINES; line++) begin : g_line_checks
    a_line_delay_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_edges[line].valid |-> (exit_delay[line] < DELAY_W'(NUM_SLOTS))));

    a_multi_has_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_edges[line].multi |-> o_edges[line].valid));
  end

  a_guard_after_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (changed |=> ##1 o_guard [* GUARD_CYCLES]));
`endif

endmodule
