// =============================================================================
// dmp_cluster_finder.sv : cluster finder top level
// =============================================================================

module dmp_cluster_finder
  import dmp_cf_pkg::*;
#(
  parameter  int LOAD_ENTRIES       = LOAD_MAX,
  parameter  int ENCODE_QUEUE_DEPTH = ENCODE_DEPTH,
  parameter  int HDR_QUEUE_DEPTH    = HDR_DEPTH,
  localparam int QUEUE_LEVEL_W      = $clog2(HDR_QUEUE_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // input stream, EOC format
  input  logic              i_valid,
  output logic              o_ready,
  input  logic [WORD_W-1:0] i_data,
  input  logic              i_ctrl,

  // output stream
  output logic              o_valid,
  input  logic              i_ready,
  output logic [WORD_W-1:0] o_data,
  output logic [       1:0] o_kind,

  // APB
  input  logic                  i_psel,
  input  logic                  i_penable,
  input  logic                  i_pwrite,
  input  logic [APB_ADDR_W-1:0] i_paddr,
  input  logic [APB_DATA_W-1:0] i_pwdata,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic                  o_pready,
  output logic                  o_pslverr
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;

  // ---------------------------------------------------------------------------
  // Shared nets
  // ---------------------------------------------------------------------------
  cf_cfg_t                                           cfg;
  logic        [   NUM_COUNTS-1:0]                   count;

  // input to table and output
  logic                                              rec_valid;
  logic                                              rec_ready;
  record_t                                           rec;
  cf_cfg_t                                           rec_cfg;
  logic                                              rec_last;
  logic                                              load_close;
  logic                                              hdr_valid;
  logic                                              hdr_ready;
  word_t                                             hdr;
  load_seq_t                                         hdr_tag;
  logic                                              load_open;

  // table to walk
  logic                                              drain_valid;
  logic        [       BANK_W-1:0]                   drain_bank;
  logic                                              next_valid;
  logic        [       BANK_W-1:0]                   next_bank;
  logic                                              bank_release;
  record_t     [    NUM_BANKS-1:0][LOAD_ENTRIES-1:0] bank_entry;
  entries_t    [    NUM_BANKS-1:0]                   bank_valid;
  entries_t    [    NUM_BANKS-1:0]                   bank_raw;
  logic        [    NUM_BANKS-1:0]                   bank_disabled;
  entries_t    [    NUM_BANKS-1:0][LOAD_ENTRIES-1:0] bank_member;
  entries_t    [    NUM_BANKS-1:0][LOAD_ENTRIES-1:0] bank_frame;
  logic        [ BANK_COUNT_W-1:0]                   banks_busy;

  // walk to encoder
  logic                                              walk_valid;
  logic                                              walk_ready;
  record_t                                           walk_rec;
  logic                                              walk_raw;
  raw_reason_e                                       walk_reason;
  logic                                              walk_first;
  logic                                              walk_last;
  logic                                              walk_end;

  // encoder to output
  logic                                              item_valid;
  logic                                              item_ready;
  word_t                                             item_data;
  kind_e                                             item_kind;
  raw_reason_e                                       item_reason;
  logic                                              item_end;
  logic                                              encode_busy;
  logic        [  HDR_LEVEL_W-1:0]                   hdr_level;
  logic        [QUEUE_LEVEL_W-1:0]                   queue_level;

  kind_e                                             out_kind;
  logic                                              out_valid;

  // ---------------------------------------------------------------------------
  // Input
  // ---------------------------------------------------------------------------
  dmp_cf_input #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_input (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .o_ready       (o_ready),
      .i_data        (i_data),
      .i_ctrl        (i_ctrl),
      .i_cfg         (cfg),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (rec_ready),
      .o_rec         (rec),
      .o_rec_cfg     (rec_cfg),
      .o_rec_last    (rec_last),
      .o_close       (load_close),
      .o_hdr_valid   (hdr_valid),
      .i_hdr_ready   (hdr_ready),
      .o_hdr         (hdr),
      .o_hdr_tag     (hdr_tag),
      .o_load_open   (load_open),
      .o_count_record(count[COUNT_RECORDS]),
      .o_count_header(count[COUNT_HEADERS]),
      .o_count_cut   (count[COUNT_LOADS_CUT]),
      .o_count_stall (count[COUNT_STALLS])
  );

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  dmp_cf_table #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_rec_cfg    (rec_cfg),
      .i_rec_last   (rec_last),
      .i_close      (load_close),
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
      .o_banks_busy (banks_busy)
  );

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  dmp_cf_walk #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_walk (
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
      .o_valid      (walk_valid),
      .i_ready      (walk_ready),
      .o_rec        (walk_rec),
      .o_raw        (walk_raw),
      .o_reason     (walk_reason),
      .o_first      (walk_first),
      .o_last       (walk_last),
      .o_end        (walk_end),
      .o_count_piece(count[COUNT_PIECES])
  );

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  dmp_cf_encode #(
      .QUEUE_DEPTH(ENCODE_QUEUE_DEPTH)
  ) u_encode (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (walk_valid),
      .o_ready (walk_ready),
      .i_rec   (walk_rec),
      .i_raw   (walk_raw),
      .i_reason(walk_reason),
      .i_first (walk_first),
      .i_last  (walk_last),
      .i_end   (walk_end),
      .o_valid (item_valid),
      .i_ready (item_ready),
      .o_data  (item_data),
      .o_kind  (item_kind),
      .o_reason(item_reason),
      .o_end   (item_end),
      .o_busy  (encode_busy)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  dmp_cf_output #(
      .HDR_QUEUE_DEPTH(HDR_QUEUE_DEPTH)
  ) u_output (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_hdr_valid         (hdr_valid),
      .o_hdr_ready         (hdr_ready),
      .i_hdr               (hdr),
      .i_hdr_tag           (hdr_tag),
      .o_hdr_level         (queue_level),
      .i_item_valid        (item_valid),
      .o_item_ready        (item_ready),
      .i_item_data         (item_data),
      .i_item_kind         (item_kind),
      .i_item_reason       (item_reason),
      .i_item_end          (item_end),
      .o_valid             (out_valid),
      .i_ready             (i_ready),
      .o_data              (o_data),
      .o_kind              (out_kind),
      .o_count_cluster     (count[COUNT_CLUSTERS]),
      .o_count_raw_error   (count[COUNT_RAW_ERROR]),
      .o_count_raw_disabled(count[COUNT_RAW_DISABLED]),
      .o_count_raw_fallback(count[COUNT_RAW_FALLBACK])
  );

  assign hdr_level = HDR_LEVEL_W'(queue_level);

  // gated so that the first cycle of a reset already shows no word
  assign o_valid = out_valid && i_rst_n;
  assign o_kind = out_kind;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  dmp_cf_regfile u_regfile (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_cfg        (cfg),
      .i_count      (count),
      .i_load_open  (load_open),
      .i_banks_busy (banks_busy),
      .i_encode_busy(encode_busy),
      .i_hdr_level  (hdr_level)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The output rules (held data and kind, idle words, kinds sent) are
  // asserted in the output unit, which drives the port directly.
  // Loads closed at the table and not yet through to the output buffer. The
  // header tags rely on this bound, with the two input slots added.
  localparam int LOADS_HELD_MAX = LOADS_IN_FLIGHT - 2;

  int loads_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_held_r <= 0;
    end else begin
      loads_held_r <= loads_held_r + int'(load_close || (rec_valid && rec_ready && rec_last)) -
          int'(item_valid && item_ready && item_end);
    end
  end

  a_ports_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid && !o_ready && !o_pready && !o_pslverr);

  a_loads_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (loads_held_r >= 0) && (loads_held_r <= LOADS_HELD_MAX));
`endif

endmodule
