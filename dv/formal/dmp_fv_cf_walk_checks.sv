// =============================================================================
// dmp_fv_cf_walk_checks.sv : item and handover checks of the walk
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifdef FORMAL
`define CF_CHECK(label, expr) always_comb label : assert (expr);
`else
`define CF_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif

// Bound into every dmp_cf_walk for simulation and read by the proof, so each
// assertion is one expression.
module dmp_fv_cf_walk_checks
  import dmp_cf_pkg::*;
#(
    parameter int LOAD_ENTRIES = LOAD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_drain_valid,
    input logic [BANK_W-1:0]       i_drain_bank,
    input logic                    o_release,
    input logic [NUM_BANKS-1:0]    start_bank,
    input logic [NUM_BANKS-1:0]    source_bank,
    input logic [LOAD_ENTRIES-1:0] source_entry,
    input logic                    load,
    input logic                    bypass,

    input logic [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   i_entry_valid,
    input logic [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   i_entry_raw,
    input logic [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] i_member,
    input logic [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] i_frame,

    input logic o_valid,
    input logic i_ready,
    input logic o_raw,
    input logic o_first,
    input logic o_last,
    input logic o_end
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;
  typedef logic [NUM_BANKS-1:0] bank_vec_t;

  function automatic entries_t lowest_of(entries_t entries);
    entries_t lowest;
    lowest = '0;
    for (int i = LOAD_ENTRIES - 1; i >= 0; i--) if (entries[i]) lowest = entries_t'(1) << i;
    return lowest;
  endfunction

  function automatic entries_t row_of(logic [LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] rows,
                                      entries_t select);
    entries_t row;
    row = '0;
    for (int i = 0; i < LOAD_ENTRIES; i++) if (select[i]) row |= rows[i];
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry in the output register and entries handed over
  // ---------------------------------------------------------------------------
  entries_t                   handed_entry_r;
  bank_vec_t                  handed_bank_r;
  entries_t  [NUM_BANKS-1:0]  sent_r;
  logic                       item_open_r;
  entries_t                   item_sent_r;
  entries_t                   item_piece_r;
  entries_t                   item_first_r;

  bank_vec_t                  drain;
  entries_t                   valid;
  entries_t                   sent;
  entries_t                   unsent;
  entries_t                   piece;
  logic                       take;

  always_comb begin
    drain = '0;
    for (int b = 0; b < NUM_BANKS; b++) drain[b] = (i_drain_bank == BANK_W'(b));
  end

  assign valid  = i_entry_valid[i_drain_bank];
  assign sent   = sent_r[i_drain_bank];
  assign unsent = valid & ~sent;
  assign take   = o_valid && i_ready;

  // unsent members of the cluster of the entry, within its frame
  assign piece  = row_of(i_member[i_drain_bank], handed_entry_r) &
      row_of(i_frame[i_drain_bank], handed_entry_r) & unsent;

  always_ff @(posedge i_clk) begin
    if (load) begin
      handed_entry_r <= bypass ? entries_t'(1) : source_entry;
      handed_bank_r  <= bypass ? start_bank : source_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      item_open_r <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (o_release && drain[b]) sent_r[b] <= '0;
        else if (take && drain[b]) sent_r[b] <= sent_r[b] | handed_entry_r;
      end
      if (take) item_open_r <= !o_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      item_sent_r <= (o_first ? '0 : item_sent_r) | handed_entry_r;
      if (o_first) begin
        item_piece_r <= piece;
        item_first_r <= handed_entry_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Every entry once
  // ---------------------------------------------------------------------------
  `CF_CHECK(a_from_drain_bank, !i_rst_n || !o_valid || (i_drain_valid &&
                   (handed_bank_r == drain)))

  `CF_CHECK(a_sent_once, !i_rst_n || !o_valid || (($countones(handed_entry_r) == 1) &&
                   ((handed_entry_r & ~unsent) == '0)))

  `CF_CHECK(a_end_after_all, !i_rst_n || !o_valid || (o_end == (unsent == handed_entry_r)))

  `CF_CHECK(a_release_at_end, !i_rst_n || (o_release == (take && o_end)))

  // ---------------------------------------------------------------------------
  // Items
  // ---------------------------------------------------------------------------
  // An item starts at the lowest entry not yet sent. A raw entry is an item
  // of its own, and a piece holds the unsent members of the cluster of its
  // first entry that lie in its frame.
  `CF_CHECK(a_item_first, !i_rst_n || !o_valid || (o_first == !item_open_r))

  `CF_CHECK(a_item_lowest, !i_rst_n || !o_valid || !o_first ||
                   (handed_entry_r == lowest_of(unsent)))

  `CF_CHECK(a_item_raw, !i_rst_n || !o_valid ||
                   (o_raw == ((handed_entry_r & i_entry_raw[i_drain_bank]) != '0)))

  `CF_CHECK(a_raw_alone, !i_rst_n || !o_valid || !o_raw || (o_first && o_last))

  `CF_CHECK(a_item_in_piece, !i_rst_n || !o_valid || o_first ||
                   ((handed_entry_r & ~item_piece_r) == '0))

  `CF_CHECK(a_item_whole, !i_rst_n || !o_valid || !o_last || (o_first ?
                   (piece == handed_entry_r) : ((item_sent_r | handed_entry_r) == item_piece_r)))

endmodule

`undef CF_CHECK

bind dmp_cf_walk dmp_fv_cf_walk_checks #(.LOAD_ENTRIES(LOAD_ENTRIES)) u_fv_checks (.*);
