// =============================================================================
// dmp_cf_table_walk.sv : cluster finder table and walk as one layout unit
// =============================================================================

// The bank contents join the table and the walk with over 9,000 wires, more
// than the pins that a unit of either size can hold, so the two are laid out
// together. The nets are those of dmp_cluster_finder.
module dmp_cf_table_walk
  import dmp_cf_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // records from the input
  input  logic    i_rec_valid,
  output logic    o_rec_ready,
  input  record_t i_rec,
  input  cf_cfg_t i_rec_cfg,
  input  logic    i_rec_last,
  input  logic    i_close,

  // records to the encoder
  output logic        o_valid,
  input  logic        i_ready,
  output record_t     o_rec,
  output logic        o_raw,
  output raw_reason_e o_reason,
  output logic        o_first,
  output logic        o_last,
  output logic        o_end,

  // status and counter events
  output logic [BANK_COUNT_W-1:0] o_banks_busy,
  output logic                    o_count_piece
);

  // ---------------------------------------------------------------------------
  // Bank nets
  // ---------------------------------------------------------------------------
  logic                                     drain_valid;
  logic       [   BANK_W-1:0]               drain_bank;
  logic                                     next_valid;
  logic       [   BANK_W-1:0]               next_bank;
  logic                                     bank_release;
  record_t    [NUM_BANKS-1:0][LOAD_MAX-1:0] bank_entry;
  entry_vec_t [NUM_BANKS-1:0]               bank_valid;
  entry_vec_t [NUM_BANKS-1:0]               bank_raw;
  logic       [NUM_BANKS-1:0]               bank_disabled;
  entry_vec_t [NUM_BANKS-1:0][LOAD_MAX-1:0] bank_member;
  entry_vec_t [NUM_BANKS-1:0][LOAD_MAX-1:0] bank_frame;

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  dmp_cf_table u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .o_rec_ready  (o_rec_ready),
      .i_rec        (i_rec),
      .i_rec_cfg    (i_rec_cfg),
      .i_rec_last   (i_rec_last),
      .i_close      (i_close),
      .o_drain_valid(drain_valid),
      .o_drain_bank (drain_bank),
      .o_next_valid (next_valid),
      .o_next_bank  (next_bank),
      .i_release    (bank_release),
      .o_entry      (bank_entry),
      .o_entry_valid(bank_valid),
      .o_entry_raw  (bank_raw),
      .o_disabled   (bank_disabled),
      .o_member     (bank_member),
      .o_frame      (bank_frame),
      .o_banks_busy (o_banks_busy)
  );

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  dmp_cf_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain_valid(drain_valid),
      .i_drain_bank (drain_bank),
      .i_next_valid (next_valid),
      .i_next_bank  (next_bank),
      .o_release    (bank_release),
      .i_entry      (bank_entry),
      .i_entry_valid(bank_valid),
      .i_entry_raw  (bank_raw),
      .i_disabled   (bank_disabled),
      .i_member     (bank_member),
      .i_frame      (bank_frame),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_rec        (o_rec),
      .o_raw        (o_raw),
      .o_reason     (o_reason),
      .o_first      (o_first),
      .o_last       (o_last),
      .o_end        (o_end),
      .o_count_piece(o_count_piece)
  );

endmodule
