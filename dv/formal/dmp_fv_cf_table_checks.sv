// =============================================================================
// dmp_fv_cf_table_checks.sv : membership and bank checks of the table
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifdef FORMAL
`define CF_CHECK(label, expr) always_comb label : assert (expr);
`else
`define CF_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif

// Bound into every dmp_cf_table for simulation and read by the proof, so each
// assertion is one expression.
module dmp_fv_cf_table_checks
  import dmp_cf_pkg::*;
#(
    parameter int LOAD_ENTRIES = LOAD_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input cf_cfg_t                   i_rec_cfg,
    input logic                      write,
    input logic                      open,
    input logic    [NUM_BANKS-1:0]   write_bank,
    input logic    [NUM_BANKS-1:0]   busy_r,
    input logic    [NUM_BANKS-1:0]   closed_r,
    input logic    [NUM_BANKS-1:0]   merge_bank_r,
    input logic    [NUM_BANKS-1:0]   disabled_r,
    input logic                      i_release,
    input logic                      o_drain_valid,

    input record_t [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   entry_r,
    input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   valid_r,
    input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   raw_r,
    input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] member,
    input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] o_frame
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;
  typedef logic [LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] relation_t;

  `include "dmp_fv_cf_reference.svh"

  // ---------------------------------------------------------------------------
  // Configuration of each load
  // ---------------------------------------------------------------------------
  cf_cfg_t [NUM_BANKS-1:0] cfg_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (open && write_bank[b]) cfg_r[b] <= i_rec_cfg;
    end
  end

  // ---------------------------------------------------------------------------
  // Closed banks
  // ---------------------------------------------------------------------------
  // Simulation checks the membership of a bank as it closes, and the bank
  // stays unchanged while closed. The proof checks every closed bank in
  // every cycle.
  logic [NUM_BANKS-1:0] closed_before_r;
  logic [NUM_BANKS-1:0] check_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) closed_before_r <= '0;
    else closed_before_r <= closed_r;
  end

`ifdef FORMAL
  assign check_now = closed_r;
`else
  assign check_now = closed_r & ~closed_before_r;
`endif

  record_t   [NUM_BANKS-1:0][LOAD_ENTRIES-1:0] entry_before_r;
  entries_t  [NUM_BANKS-1:0]                   valid_before_r;
  entries_t  [NUM_BANKS-1:0]                   raw_before_r;
  relation_t [NUM_BANKS-1:0]                   member_before_r;
  relation_t [NUM_BANKS-1:0]                   frame_before_r;
  logic      [NUM_BANKS-1:0]                   disabled_before_r;

  always_ff @(posedge i_clk) begin
    entry_before_r    <= entry_r;
    valid_before_r    <= valid_r;
    raw_before_r      <= raw_r;
    member_before_r   <= member;
    frame_before_r    <= o_frame;
    disabled_before_r <= disabled_r;
  end

  // Entries past the end of a load are never written, so the stability check
  // compares with X equal to X.

  // ---------------------------------------------------------------------------
  // Bank rules
  // ---------------------------------------------------------------------------
  // no bank is written, nor its membership merged, while it waits or drains
  `CF_CHECK(a_write_not_closed, !i_rst_n || !write || ((write_bank & closed_r) == '0))

  `CF_CHECK(a_merge_not_closed, !i_rst_n || ((merge_bank_r & closed_r) == '0))

  `CF_CHECK(a_open_free_bank, !i_rst_n || !open || ((write_bank & busy_r) == '0))

  `CF_CHECK(a_write_one_bank, !i_rst_n || !write || ($countones(write_bank) == 1))

  `CF_CHECK(a_release_closed, !i_rst_n || !i_release || o_drain_valid)

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    `CF_CHECK(a_closed_stable, !i_rst_n || !closed_before_r[b] || !closed_r[b] || (
        (entry_r[b] === entry_before_r[b]) && (valid_r[b] === valid_before_r[b]) &&
        (raw_r[b] === raw_before_r[b]) && (member[b] === member_before_r[b]) &&
        (o_frame[b] === frame_before_r[b]) && (disabled_r[b] === disabled_before_r[b])))

    // membership is an equivalence over the entries of the load, equal to
    // the closure of its links
    `CF_CHECK(a_member_equivalence, !i_rst_n || !check_now[b] ||
                     is_equivalence(member[b], valid_r[b]))

    `CF_CHECK(a_member_closure, !i_rst_n || !check_now[b] || (member_within(
        member[b], valid_r[b]
    ) == closure_of(
        links_of(entry_r[b], valid_r[b], cfg_r[b]), valid_r[b]
    )))

    `CF_CHECK(a_raw_reference, !i_rst_n || !check_now[b] ||
                     ((raw_r[b] & valid_r[b]) == (raw_of(entry_r[b], cfg_r[b]) & valid_r[b])))

    `CF_CHECK(a_disabled_reference, !i_rst_n || !busy_r[b] || (disabled_r[b] == !cfg_r[b].enable))

    // the frame of an entry holds exactly the later entries of adjacent groups
    `CF_CHECK(a_frame_reference, !i_rst_n || !check_now[b] || frame_ok(
        entry_r[b], valid_r[b], o_frame[b]
    ))
  end

endmodule

`undef CF_CHECK

bind dmp_cf_table dmp_fv_cf_table_checks #(.LOAD_ENTRIES(LOAD_ENTRIES)) u_fv_checks (.*);
