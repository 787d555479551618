// =============================================================================
// dmp_cf_walk.sv : piece selection and record handover
// =============================================================================

module dmp_cf_walk
  import dmp_cf_pkg::*;
#(
  parameter  int LOAD_ENTRIES  = LOAD_MAX,
  localparam int ENTRY_INDEX_W = $clog2(LOAD_ENTRIES)
) (
  input logic i_clk,
  input logic i_rst_n,

  // closed banks from the table
  input  logic              i_drain_valid,
  input  logic [BANK_W-1:0] i_drain_bank,
  input  logic              i_next_valid,
  input  logic [BANK_W-1:0] i_next_bank,
  output logic              o_release,

  input record_t [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   i_entry,
  input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   i_entry_valid,
  input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   i_entry_raw,
  input logic    [NUM_BANKS-1:0]                                     i_disabled,
  input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] i_member,
  input logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] i_frame,

  // records to the encoder
  output logic        o_valid,
  input  logic        i_ready,
  output record_t     o_rec,
  output logic        o_raw,
  output raw_reason_e o_reason,
  output logic        o_first,
  output logic        o_last,
  output logic        o_end,

  output logic o_count_piece
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;
  typedef logic [NUM_BANKS-1:0] bank_vec_t;

  // banks split into items but not yet released, at most the two shown
  localparam int AHEAD_W = 2;

  function automatic bank_vec_t bank_onehot(logic [BANK_W-1:0] index);
    bank_vec_t onehot;
    for (int b = 0; b < NUM_BANKS; b++) onehot[b] = (index == BANK_W'(b));
    return onehot;
  endfunction

  // lowest set bit, through a parallel prefix OR
  function automatic entries_t lowest_entry(entries_t entries);
    entries_t below;
    below = entries;
    for (int level = 0; level < ENTRY_INDEX_W; level++) below |= below << (1 << level);
    return entries & ~(below << 1);
  endfunction

  function automatic raw_reason_e item_reason(logic raw, logic disabled);
    if (!raw) return RAW_NONE;
    return disabled ? RAW_DISABLED : RAW_ERROR;
  endfunction

  // ===========================================================================
  // Piece pick
  // ===========================================================================
  // Each step takes the lowest entry in no item yet and its piece, one piece
  // per cycle, a step ahead of the handover. The first piece of a bank
  // always starts at entry 0, so it is read without the priority pick.
  logic                           pick_active_r;
  bank_vec_t                      pick_bank_r;
  entries_t                       remaining_r;
  logic        [     AHEAD_W-1:0] ahead_r;

  logic                           start_valid;
  bank_vec_t                      start_bank;
  entries_t                       start_pool;
  entries_t                       start_piece;
  logic                           start_raw;
  logic                           start_disabled;
  record_t                        start_record;

  entries_t    [LOAD_ENTRIES-1:0] pick_cluster;
  entries_t                       pick_first;
  entries_t                       pick_piece;
  logic                           pick_raw;
  logic                           pick_disabled;

  logic                           issue_valid;
  entries_t                       issue_piece;
  entries_t                       issue_rest;
  logic                           issue_end;
  logic                           issue_raw;
  raw_reason_e                    issue_reason;
  bank_vec_t                      issue_bank;
  logic                           issue;

  // queued piece
  logic                           piece_valid_r;
  entries_t                       piece_entries_r;
  bank_vec_t                      piece_bank_r;
  logic                           piece_raw_r;
  raw_reason_e                    piece_reason_r;
  logic                           piece_end_r;
  logic                           piece_take;

  // start of a bank, drain bank first
  always_comb begin
    start_valid = 1'b0;
    start_bank  = '0;
    if (!pick_active_r) begin
      if (ahead_r == AHEAD_W'(0)) begin
        start_valid = i_drain_valid;
        start_bank  = bank_onehot(i_drain_bank);
      end else if (ahead_r == AHEAD_W'(1)) begin
        start_valid = i_next_valid;
        start_bank  = bank_onehot(i_next_bank);
      end
    end
  end

  always_comb begin
    start_pool     = '0;
    start_piece    = '0;
    start_raw      = 1'b0;
    start_disabled = 1'b0;
    start_record   = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (start_bank[b]) begin
        start_pool |= i_entry_valid[b];
        start_piece |= i_member[b][0] & i_frame[b][0];
        start_raw |= i_entry_raw[b][0];
        start_disabled |= i_disabled[b];
        start_record |= i_entry[b][0];
      end
    end
    start_piece = (start_piece & start_pool) | entries_t'(1);
  end

  // next piece of the bank in progress
  always_comb begin
    for (int i = 0; i < LOAD_ENTRIES; i++) begin
      pick_cluster[i] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (pick_bank_r[b]) pick_cluster[i] |= i_member[b][i] & i_frame[b][i];
      end
    end
  end

  assign pick_first = lowest_entry(remaining_r);

  always_comb begin
    pick_piece    = '0;
    pick_raw      = 1'b0;
    pick_disabled = |(pick_bank_r & i_disabled);
    for (int i = 0; i < LOAD_ENTRIES; i++) begin
      if (pick_first[i]) pick_piece |= pick_cluster[i];
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pick_bank_r[b]) pick_raw |= |(pick_first & i_entry_raw[b]);
    end
    pick_piece = (pick_piece & remaining_r) | pick_first;
  end

  always_comb begin
    if (pick_active_r) begin
      issue_valid  = 1'b1;
      issue_piece  = pick_piece;
      issue_rest   = remaining_r & ~pick_piece;
      issue_raw    = pick_raw;
      issue_reason = item_reason(pick_raw, pick_disabled);
      issue_bank   = pick_bank_r;
    end else begin
      issue_valid  = start_valid;
      issue_piece  = start_piece;
      issue_rest   = start_pool & ~start_piece;
      issue_raw    = start_raw;
      issue_reason = item_reason(start_raw, start_disabled);
      issue_bank   = start_bank;
    end
    issue_end = (issue_rest == '0);
  end

  assign issue = issue_valid && (!piece_valid_r || piece_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_active_r <= 1'b0;
      pick_bank_r   <= '0;
      remaining_r   <= '0;
    end else if (issue) begin
      pick_active_r <= !issue_end;
      pick_bank_r   <= issue_bank;
      remaining_r   <= issue_rest;
    end
  end

  // ===========================================================================
  // Handover
  // ===========================================================================
  // Records go out lowest first from the piece being sent, else from the
  // queued piece. With neither, a bank starting in this cycle hands its
  // entry 0 straight over, which keeps a one-record load that drains right
  // behind another from costing a bubble.
  logic        send_valid_r;
  entries_t    send_entries_r;
  bank_vec_t   send_bank_r;
  logic        send_raw_r;
  raw_reason_e send_reason_r;
  logic        send_end_r;

  logic        out_valid_r;
  record_t     out_rec_r;
  logic        out_raw_r;
  raw_reason_e out_reason_r;
  logic        out_first_r;
  logic        out_last_r;
  logic        out_end_r;

  logic        out_free;
  logic        bypass;
  logic        load;
  entries_t    source;
  bank_vec_t   source_bank;
  logic        source_raw;
  raw_reason_e source_reason;
  logic        source_end;
  entries_t    source_entry;
  entries_t    source_rest;
  record_t     source_record;
  entries_t    bypass_rest;

  assign out_free   = !out_valid_r || i_ready;
  assign bypass     = out_free && !send_valid_r && !piece_valid_r && !pick_active_r && start_valid;
  assign load       = out_free && (send_valid_r || piece_valid_r || bypass);
  assign piece_take = out_free && !send_valid_r && piece_valid_r;

  always_comb begin
    if (send_valid_r) begin
      source        = send_entries_r;
      source_bank   = send_bank_r;
      source_raw    = send_raw_r;
      source_reason = send_reason_r;
      source_end    = send_end_r;
    end else begin
      source        = piece_entries_r;
      source_bank   = piece_bank_r;
      source_raw    = piece_raw_r;
      source_reason = piece_reason_r;
      source_end    = piece_end_r;
    end
  end

  assign source_entry = lowest_entry(source);
  assign source_rest  = source & ~source_entry;
  assign bypass_rest  = start_piece & ~entries_t'(1);

  always_comb begin
    source_record = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < LOAD_ENTRIES; i++) begin
        if (source_bank[b] && source_entry[i]) source_record |= i_entry[b][i];
      end
    end
  end

  // queued piece
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_valid_r <= 1'b0;
    end else if (issue && !bypass) begin
      piece_valid_r <= 1'b1;
    end else if (piece_take) begin
      piece_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && !bypass) begin
      piece_entries_r <= issue_piece;
      piece_bank_r    <= issue_bank;
      piece_raw_r     <= issue_raw;
      piece_reason_r  <= issue_reason;
      piece_end_r     <= issue_end;
    end
  end

  // piece being sent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_valid_r <= 1'b0;
    end else if (load) begin
      send_valid_r <= bypass ? (bypass_rest != '0) : (source_rest != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      if (bypass) begin
        send_entries_r <= bypass_rest;
        send_bank_r    <= start_bank;
        send_raw_r     <= start_raw;
        send_reason_r  <= issue_reason;
        send_end_r     <= issue_end;
      end else begin
        send_entries_r <= source_rest;
        send_bank_r    <= source_bank;
        send_raw_r     <= source_raw;
        send_reason_r  <= source_reason;
        send_end_r     <= source_end;
      end
    end
  end

  // output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      if (bypass) begin
        out_rec_r    <= start_record;
        out_raw_r    <= start_raw;
        out_reason_r <= issue_reason;
        out_first_r  <= 1'b1;
        out_last_r   <= (bypass_rest == '0);
        out_end_r    <= (bypass_rest == '0) && issue_end;
      end else begin
        out_rec_r    <= source_record;
        out_raw_r    <= source_raw;
        out_reason_r <= source_reason;
        out_first_r  <= !send_valid_r;
        out_last_r   <= (source_rest == '0);
        out_end_r    <= (source_rest == '0) && source_end;
      end
    end
  end

  assign o_valid       = out_valid_r;
  assign o_rec         = out_rec_r;
  assign o_raw         = out_raw_r;
  assign o_reason      = out_reason_r;
  assign o_first       = out_first_r;
  assign o_last        = out_last_r;
  assign o_end         = out_end_r;

  assign o_release     = out_valid_r && i_ready && out_end_r;
  assign o_count_piece = out_valid_r && i_ready && out_first_r && !out_raw_r;

  // ===========================================================================
  // Bank order
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_r <= '0;
    end else begin
      ahead_r <= ahead_r + AHEAD_W'(issue && issue_end) - AHEAD_W'(o_release);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Entry and bank of the record in the output register, and the entries
  // of each bank handed over so far.
  entries_t                  check_entry_r;
  bank_vec_t                 check_bank_r;
  entries_t  [NUM_BANKS-1:0] check_sent_r;
  bank_vec_t                 drain_onehot;

  assign drain_onehot = bank_onehot(i_drain_bank);

  always_ff @(posedge i_clk) begin
    if (load) begin
      check_entry_r <= bypass ? entries_t'(1) : source_entry;
      check_bank_r  <= bypass ? start_bank : source_bank;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_sent_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (o_release && check_bank_r[b]) check_sent_r[b] <= '0;
        else if (o_valid && i_ready && check_bank_r[b])
          check_sent_r[b] <= check_sent_r[b] | check_entry_r;
      end
    end
  end

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_rec
  ) && $stable(
      o_raw
  ) && $stable(
      o_reason
  ) && $stable(
      o_first
  ) && $stable(
      o_last
  ) && $stable(
      o_end
  )));

  a_one_entry_per_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |-> $onehot(
      bypass ? entries_t'(1) : source_entry
  ) && $onehot(
      bypass ? start_bank : source_bank
  ));

  a_from_drain_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> i_drain_valid && (check_bank_r == drain_onehot));

  a_sent_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> ((check_entry_r & (check_sent_r[i_drain_bank] | ~i_entry_valid[i_drain_bank])) == '0));

  a_end_after_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && o_end) |->
      ((check_sent_r[i_drain_bank] | check_entry_r) == i_entry_valid[i_drain_bank]));

  a_end_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && o_end) |-> o_last);

  a_raw_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && o_raw) |-> o_first && o_last);

  a_piece_in_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (issue && pick_active_r) |-> (pick_first != '0) && ((pick_piece & ~remaining_r) == '0) &&
                                 ((pick_first & ~pick_piece) == '0));

  a_ahead_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r <= AHEAD_W'(2));

  a_release_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> i_drain_valid);
`endif

endmodule
