// =============================================================================
// dmp_fv_mc_link_checks.sv : window, slot ownership and header wait checks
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

// Bound into every dmp_mc_link for simulation and read by the proof.
module dmp_fv_mc_link_checks
  import dmp_mc_pkg::*;
#(
    parameter  int REPLAY_ROWS  = REPLAY_DEPTH,
    localparam int REPLAY_SLOTS = REPLAY_ROWS / ROWS_PER_SLOT,
    localparam int SLOT_BITS    = $clog2(REPLAY_SLOTS),
    localparam int ROW_ADDR_W   = $clog2(REPLAY_ROWS),

    // cycles from a frame's first row read to its header leaving, with the
    // uplink ready all along
    parameter int HEADER_WAIT = 3
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input link_cfg_t             i_cfg,
    input logic                  i_row_write,
    input logic [ROW_ADDR_W-1:0] i_row_addr,
    input logic                  i_commit,
    input logic                  o_valid,
    input logic                  i_ready,
    input logic                  o_first,
    input logic                  commit,
    input seq_t                  base_r,
    input seq_t                  hi_r,
    input seq_t                  send_r,
    input seq_t                  top_r,
    input logic                  rd_active_r,
    input seq_t                  rd_seq_r
);

  localparam int WAIT_W = 4;

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // A LINK_WINDOW lowered in use may leave more frames unacknowledged than
  // the new value, until releases bring them below it.
  seq_t                  unacked;
  seq_t                  unacked_r;
  logic [  WINDOW_W-1:0] window_r;
  logic                  window_lowered_r;
  logic [SLOT_BITS-1:0] write_slot;
  logic [SLOT_BITS-1:0] top_slot;
  logic                  top_read;

  assign unacked    = hi_r - base_r;
  assign write_slot = i_row_addr[ROW_ADDR_W-1-:SLOT_BITS];
  assign top_slot   = top_r[SLOT_BITS-1:0];
  assign top_read   = rd_active_r && (rd_seq_r[SLOT_BITS-1:0] == top_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unacked_r        <= '0;
      window_r         <= i_cfg.link_window;
      window_lowered_r <= 1'b0;
    end else begin
      unacked_r <= unacked;
      window_r  <= i_cfg.link_window;
      if (i_cfg.link_window < window_r) window_lowered_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Header wait
  // ---------------------------------------------------------------------------
  // Counted from the cycle of the first row read to the header's transfer,
  // and held only while the uplink has been ready since the read.
  logic              waiting_r;
  logic              ready_held_r;
  logic [WAIT_W-1:0] wait_r;
  logic              header_sent;

  assign header_sent = o_valid && i_ready && o_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r    <= 1'b0;
      ready_held_r <= 1'b0;
      wait_r       <= '0;
    end else if (commit) begin
      waiting_r    <= 1'b1;
      ready_held_r <= 1'b1;
      wait_r       <= WAIT_W'(1);
    end else if (waiting_r) begin
      if (header_sent) waiting_r <= 1'b0;
      ready_held_r <= ready_held_r && i_ready;
      if (wait_r != '1) wait_r <= wait_r + WAIT_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `MC_CHECK(a_window_new, !i_rst_n || !(commit && (send_r == hi_r)) ||
                          (unacked < SEQ_W'(i_cfg.link_window)))
  `MC_CHECK(a_window_growth, !i_rst_n || (unacked <= unacked_r) || (unacked <= SEQ_W'(window_r)))
  `MC_CHECK(a_window_held, !i_rst_n || window_lowered_r || (unacked <= SEQ_W'(i_cfg.link_window)))
  `MC_CHECK(a_pointers_order, !i_rst_n ||
                              (((send_r - base_r) <= unacked) && (unacked <= (top_r - base_r)) &&
                               ((top_r - base_r) <= SEQ_W'(REPLAY_SLOTS))))
  `MC_CHECK(a_write_own_slot, !i_rst_n || !i_row_write || (write_slot == top_slot))
  `MC_CHECK(a_write_not_unacked, !i_rst_n || !(i_row_write || i_commit) ||
                                 ((top_r - base_r) < SEQ_W'(REPLAY_SLOTS)))
  `MC_CHECK(a_write_not_read, !i_rst_n || !(i_row_write || i_commit) || !top_read)
  `MC_CHECK(a_header_wait, !i_rst_n || !waiting_r || !ready_held_r ||
                           (wait_r <= WAIT_W'(HEADER_WAIT)))

endmodule
