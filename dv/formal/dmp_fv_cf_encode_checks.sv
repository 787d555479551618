// =============================================================================
// dmp_fv_cf_encode_checks.sv : item checks of the encoder
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifdef FORMAL
`define CF_CHECK(label, expr) always_comb label : assert (expr);
`else
`define CF_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif

// Bound into every dmp_cf_encode for simulation and read by the proof, so each
// assertion is one expression.
module dmp_fv_cf_encode_checks
  import dmp_cf_pkg::*;
#(
    parameter  int QUEUE_DEPTH = ENCODE_DEPTH,
    localparam int REF_DEPTH   = 2 ** $clog2(QUEUE_DEPTH + 2),
    localparam int REF_PTR_W   = $clog2(REF_DEPTH),
    localparam int REF_COUNT_W = REF_PTR_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // records taken
    input logic    take,
    input record_t i_rec,
    input logic    i_raw,
    input logic    i_last,
    input logic    i_end,

    // output register
    input logic  out_load,
    input logic  dec_pop,
    input logic  o_valid,
    input logic  i_ready,
    input word_t o_data,
    input kind_e o_kind,
    input logic  o_end
);

  localparam int PIECE_COUNT_W = $clog2(PIECE_MAX + 1);

  typedef logic [REF_PTR_W-1:0] ref_ptr_t;
  typedef logic [REF_COUNT_W-1:0] ref_count_t;
  typedef logic [PIECE_COUNT_W-1:0] piece_count_t;

  // ---------------------------------------------------------------------------
  // Reference queues
  // ---------------------------------------------------------------------------
  // Records and items enter as they are taken and leave as their last word
  // or record transfers at the output.
  record_t      [REF_DEPTH-1:0] rec_ref_r;
  ref_ptr_t                     rec_head_r;
  ref_count_t                   rec_used_r;
  piece_count_t [REF_DEPTH-1:0] item_count_r;
  logic         [REF_DEPTH-1:0] item_raw_r;
  logic         [REF_DEPTH-1:0] item_end_r;
  ref_ptr_t                     item_head_r;
  ref_count_t                   item_used_r;
  piece_count_t                 build_count_r;
  ref_count_t                   ends_r;

  logic                         item_last_r;
  logic                         transfer;
  logic                         word_out;
  logic                         record_out;
  logic                         item_out;
  piece_count_t                 item_count;
  logic                         item_raw;
  logic                         item_end;
  piece_count_t                 words_r;
  piece_count_t                 records_r;
  ref_count_t                   rec_leave;

  assign transfer   = o_valid && i_ready;
  assign word_out   = transfer && (o_kind == KIND_CLUSTER);
  assign record_out = transfer && (o_kind == KIND_RECORD);
  assign item_out   = transfer && item_last_r;
  assign item_count = item_count_r[item_head_r];
  assign item_raw   = item_raw_r[item_head_r];
  assign item_end   = item_end_r[item_head_r];
  assign rec_leave  = record_out ? ref_count_t'(1) : (item_out ? ref_count_t'(item_count) : '0);

  always_ff @(posedge i_clk) begin
    if (out_load) item_last_r <= dec_pop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_head_r    <= '0;
      rec_used_r    <= '0;
      item_head_r   <= '0;
      item_used_r   <= '0;
      build_count_r <= '0;
      ends_r        <= '0;
      words_r       <= '0;
      records_r     <= '0;
    end else begin
      rec_head_r  <= rec_head_r + ref_ptr_t'(rec_leave);
      rec_used_r  <= rec_used_r + ref_count_t'(take) - rec_leave;
      item_head_r <= item_head_r + ref_ptr_t'(item_out);
      item_used_r <= item_used_r + ref_count_t'(take && i_last) - ref_count_t'(item_out);
      if (take) build_count_r <= i_last ? '0 : build_count_r + piece_count_t'(1);
      ends_r <= ends_r + ref_count_t'(take && i_end) - ref_count_t'(item_out && item_end);
      if (transfer) begin
        words_r   <= item_last_r ? '0 : words_r + piece_count_t'(word_out);
        records_r <= item_last_r ? '0 : records_r + piece_count_t'(record_out);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) rec_ref_r[rec_head_r+ref_ptr_t'(rec_used_r)] <= i_rec;
    if (take && i_last) begin
      item_count_r[item_head_r+ref_ptr_t'(item_used_r)] <= build_count_r + piece_count_t'(1);
      item_raw_r[item_head_r+ref_ptr_t'(item_used_r)]   <= i_raw;
      item_end_r[item_head_r+ref_ptr_t'(item_used_r)]   <= i_end;
    end
  end

  // ---------------------------------------------------------------------------
  // Items
  // ---------------------------------------------------------------------------
  // Every output word belongs to the oldest item not yet sent. A piece sends
  // at most as many words as it has records, and either words or records.
  `CF_CHECK(a_item_known, !i_rst_n || !transfer || (item_used_r != '0))

  `CF_CHECK(a_kind_sent, !i_rst_n || !o_valid || (o_kind == KIND_CLUSTER) ||
            (o_kind == KIND_RECORD))

  `CF_CHECK(a_words_within_records, !i_rst_n || !word_out || (words_r < item_count))

  `CF_CHECK(a_words_then_words, !i_rst_n || !record_out || (words_r == '0))

  `CF_CHECK(a_records_then_records, !i_rst_n || !word_out || (records_r == '0))

  `CF_CHECK(a_raw_as_record, !i_rst_n || !transfer || !item_raw || (o_kind == KIND_RECORD))

  // every record of an item sent as records leaves unchanged and in order
  `CF_CHECK(a_record_in_order, !i_rst_n || !record_out || ((rec_used_r != '0) &&
            (o_data == word_t'(rec_ref_r[rec_head_r]))))

  `CF_CHECK(a_records_whole, !i_rst_n || !record_out || !item_last_r ||
            ((records_r + piece_count_t'(1)) == item_count))

  `CF_CHECK(a_records_within_item, !i_rst_n || !record_out || item_last_r ||
            ((records_r + piece_count_t'(1)) < item_count))

  `CF_CHECK(a_load_end, !i_rst_n || !transfer || (o_end == (item_last_r && item_end)))

  // every load whose last item is taken keeps a record queued or its last
  // word in the output register until that word leaves
  `CF_CHECK(a_loads_held, !i_rst_n || (32'(ends_r) <= QUEUE_DEPTH + 1))

  `CF_CHECK(a_reference_room, !i_rst_n || !take || (32'(rec_used_r) < REF_DEPTH))

endmodule

`undef CF_CHECK

bind dmp_cf_encode dmp_fv_cf_encode_checks #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_fv_checks (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .take      (take),
    .i_rec     (i_rec),
    .i_raw     (i_raw),
    .i_last    (i_last),
    .i_end     (i_end),
    .out_load  (out_load),
    .dec_pop   (dec_pop),
    .o_valid   (o_valid),
    .i_ready   (i_ready),
    .o_data    (o_data),
    .o_kind    (o_kind),
    .o_end     (o_end)
);
