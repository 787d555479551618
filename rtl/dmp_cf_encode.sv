// =============================================================================
// dmp_cf_encode.sv : piece frames, cluster words and fallback
// =============================================================================

module dmp_cf_encode
  import dmp_cf_pkg::*;
#(
  parameter int QUEUE_DEPTH = ENCODE_DEPTH
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  // records from the walk
  input  logic        i_valid,
  output logic        o_ready,
  input  record_t     i_rec,
  input  logic        i_raw,
  input  raw_reason_e i_reason,
  input  logic        i_first,
  input  logic        i_last,
  input  logic        i_end,

  // words to the output
  output logic        o_valid,
  input  logic        i_ready,
  output word_t       o_data,
  output kind_e       o_kind,
  output raw_reason_e o_reason,
  output logic        o_end,

  output logic        o_busy
);

  localparam int NUM_FRAMES = 2;
  localparam int FRAME_SLOTS = 3;
  localparam int FRAME_PIXELS = FRAME_COLUMNS * FRAME_ROWS;
  localparam int SLOT_W = 2;
  localparam int LOCAL_COLUMN_W = $clog2(FRAME_COLUMNS);
  localparam int LOCAL_ROW_W = $clog2(FRAME_ROWS);
  localparam int PIECE_COUNT_W = $clog2(PIECE_MAX + 1);

  // Every queued decision and word belongs to an item whose records are
  // still in the record queue, so one depth bounds all three queues.
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [FRAME_PIXELS-1:0] frame_map_t;
  typedef logic [PIECE_COUNT_W-1:0] piece_count_t;
  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  localparam queue_count_t QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);

  typedef enum logic [1:0] {
    FRAME_FREE  = 2'd0,
    FRAME_BUILD = 2'd1,
    FRAME_READY = 2'd2
  } frame_state_e;

  // A piece record is only ever sent by a fallback, so its reason is
  // RAW_FALLBACK from the start.
  typedef struct packed {
    record_t     rec;
    raw_reason_e reason;
    logic        item_last;
    logic        load_end;
  } rec_entry_t;

  typedef struct packed {
    cluster_t word;
    logic     item_last;
  } word_entry_t;

  typedef struct packed {
    logic         words;
    piece_count_t count;
    logic         load_end;
  } decision_t;

  // ---------------------------------------------------------------------------
  // Frame map helpers
  // ---------------------------------------------------------------------------
  function automatic int pixel_index(int column, int row);
    return row * FRAME_COLUMNS + column;
  endfunction

  // pattern of one group placed at its slot of the 3 x 3 frame
  function automatic frame_map_t place_pattern(
      logic [PATTERN_W-1:0] pattern, logic [SLOT_W-1:0] slot_column, logic [SLOT_W-1:0] slot_row);
    frame_map_t map;
    int         column;
    int         row;
    map = '0;
    for (int cs = 0; cs < FRAME_SLOTS; cs++) begin
      for (int rs = 0; rs < FRAME_SLOTS; rs++) begin
        for (int b = 0; b < PATTERN_W; b++) begin
          column = cs * GROUP_COLUMNS + b / GROUP_ROWS;
          row    = rs * GROUP_ROWS + b % GROUP_ROWS;
          if (slot_column == SLOT_W'(cs) && slot_row == SLOT_W'(rs)) begin
            map[pixel_index(column, row)] = pattern[b];
          end
        end
      end
    end
    return map;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  frame_state_e [NUM_FRAMES-1:0] frame_state_r;
  frame_state_e [NUM_FRAMES-1:0] frame_state_nxt;
  logic                          build_sel_r;
  logic                          gen_sel_r;
  piece_count_t                  words_r;
  piece_count_t                  words_nxt;

  frame_map_t   [NUM_FRAMES-1:0] map_r;
  fine_t        [NUM_FRAMES-1:0] fine_r;
  dcolumn_t     [NUM_FRAMES-1:0] dcolumn_r;
  grow_t        [NUM_FRAMES-1:0] grow_r;
  piece_count_t [NUM_FRAMES-1:0] count_r;
  logic         [NUM_FRAMES-1:0] load_end_r;
  logic         [NUM_FRAMES-1:0] raw_r;

  queue_count_t                  rec_count_r;
  logic                          rec_room;
  logic                          take;

  assign rec_room = (rec_count_r != QUEUE_FULL);
  assign o_ready  = (frame_state_r[build_sel_r] != FRAME_READY) && rec_room;
  assign take     = i_valid && o_ready;

  // ---------------------------------------------------------------------------
  // Frame build
  // ---------------------------------------------------------------------------
  // Records of a piece lie within one group of the first, so the low two bits
  // of the differences give the slot.
  dcolumn_t          take_dcolumn;
  logic [SLOT_W-1:0] column_slot;
  logic [SLOT_W-1:0] row_slot;
  frame_map_t        placed;

  assign take_dcolumn = record_dcolumn(i_rec);
  assign column_slot  = i_first ? SLOT_W'(1) :
      SLOT_W'(take_dcolumn) - SLOT_W'(dcolumn_r[build_sel_r]) + SLOT_W'(1);
  assign row_slot     = i_first ? SLOT_W'(1) :
      SLOT_W'(i_rec.grow) - SLOT_W'(grow_r[build_sel_r]) + SLOT_W'(1);
  assign placed       = place_pattern(i_rec.pattern, column_slot, row_slot);

  // ---------------------------------------------------------------------------
  // Word generation
  // ---------------------------------------------------------------------------
  // One word per cycle on the frame at gen_sel_r: lowest set bit of the map
  // in row-major order, the MAP bits around it, and the map without them.
  frame_map_t                        gen_map;
  frame_map_t                        gen_prefix;
  frame_map_t                        gen_anchor;
  frame_map_t                        gen_cover;
  frame_map_t                        gen_left;
  logic         [         MAP_W-1:0] gen_anchor_map;
  logic         [LOCAL_COLUMN_W-1:0] gen_column;
  logic         [   LOCAL_ROW_W-1:0] gen_row;
  logic                              gen_active;
  logic                              gen_any;
  logic                              gen_fallback;
  logic                              gen_done;
  logic                              gen_write;
  piece_count_t                      gen_count;

  always_comb begin
    gen_map    = map_r[gen_sel_r];

    // first hit pixel, by a log-depth prefix OR
    gen_prefix = gen_map;
    for (int s = 1; s < FRAME_PIXELS; s = s * 2) gen_prefix = gen_prefix | (gen_prefix << s);
    gen_anchor = gen_map & ~(gen_prefix << 1);

    // neighbours inside the frame, never wrapping into the next row
    gen_anchor_map = '0;
    gen_cover      = gen_anchor;
    gen_column     = '0;
    gen_row        = '0;
    for (int r = 0; r < FRAME_ROWS; r++) begin
      for (int c = 0; c < FRAME_COLUMNS; c++) begin
        if (gen_anchor[pixel_index(c, r)]) begin
          gen_column = gen_column | LOCAL_COLUMN_W'(c);
          gen_row    = gen_row | LOCAL_ROW_W'(r);
        end
        for (int k = 0; k < MAP_W; k++) begin
          if (c + MAP_COLUMN_OFFSET[k] >= 0 && c + MAP_COLUMN_OFFSET[k] < FRAME_COLUMNS &&
              r + MAP_ROW_OFFSET[k] < FRAME_ROWS) begin
            gen_anchor_map[k] = gen_anchor_map[k] | (gen_anchor[pixel_index(c, r)] &&
                gen_map[pixel_index(c + MAP_COLUMN_OFFSET[k], r + MAP_ROW_OFFSET[k])]);
            gen_cover[pixel_index(c + MAP_COLUMN_OFFSET[k], r + MAP_ROW_OFFSET[k])] =
                gen_cover[pixel_index(c + MAP_COLUMN_OFFSET[k], r + MAP_ROW_OFFSET[k])] |
                gen_anchor[pixel_index(c, r)];
          end
        end
      end
    end
    gen_left = gen_map & ~gen_cover;
  end

  // Generation stops at the word after the R-th, which decides the fallback.
  // A raw item and a piece without a hit pixel also leave as records.
  assign gen_active   = (frame_state_r[gen_sel_r] == FRAME_READY);
  assign gen_count    = count_r[gen_sel_r];
  assign gen_any      = |gen_map;
  assign gen_fallback = raw_r[gen_sel_r] || !gen_any || (words_r == gen_count);
  assign gen_done     = gen_fallback || (gen_left == '0);
  assign gen_write    = gen_active && !gen_fallback;

  assign words_nxt    = !gen_active ? words_r : gen_done ? '0 : words_r + piece_count_t'(1);

  // ---------------------------------------------------------------------------
  // Frame registers
  // ---------------------------------------------------------------------------
  always_comb begin
    frame_state_nxt = frame_state_r;
    if (take) frame_state_nxt[build_sel_r] = i_last ? FRAME_READY : FRAME_BUILD;
    if (gen_active && gen_done) frame_state_nxt[gen_sel_r] = FRAME_FREE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_state_r <= {NUM_FRAMES{FRAME_FREE}};
      build_sel_r   <= 1'b0;
      gen_sel_r     <= 1'b0;
      words_r       <= '0;
    end else begin
      frame_state_r <= frame_state_nxt;
      build_sel_r   <= build_sel_r ^ (take && i_last);
      gen_sel_r     <= gen_sel_r ^ (gen_active && gen_done);
      words_r       <= words_nxt;
    end
  end

  // frame contents, not reset
  always_ff @(posedge i_clk) begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (take && build_sel_r == 1'(f)) begin
        map_r[f]      <= (i_first ? '0 : map_r[f]) | placed;
        count_r[f]    <= i_first ? piece_count_t'(1) : count_r[f] + piece_count_t'(1);
        load_end_r[f] <= i_end;
        raw_r[f]      <= i_raw;
        if (i_first || i_rec.fine < fine_r[f]) fine_r[f] <= i_rec.fine;
        if (i_first) begin
          dcolumn_r[f] <= take_dcolumn;
          grow_r[f]    <= i_rec.grow;
        end
      end else if (gen_active && gen_sel_r == 1'(f)) begin
        map_r[f] <= gen_left;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word stage
  // ---------------------------------------------------------------------------
  // Matrix coordinates of the anchor, one cycle after generation to keep the
  // adds off the generation loop.
  logic                              stage_write_r;
  logic                              stage_done_r;
  logic                              stage_words_r;
  piece_count_t                      stage_count_r;
  logic                              stage_load_end_r;
  dcolumn_t                          stage_dcolumn_r;
  grow_t                             stage_grow_r;
  fine_t                             stage_fine_r;
  logic         [LOCAL_COLUMN_W-1:0] stage_column_r;
  logic         [   LOCAL_ROW_W-1:0] stage_row_r;
  logic         [         MAP_W-1:0] stage_map_r;
  cluster_t                          stage_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_write_r <= 1'b0;
      stage_done_r  <= 1'b0;
    end else begin
      stage_write_r <= gen_write;
      stage_done_r  <= gen_active && gen_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_active) begin
      stage_words_r    <= !gen_fallback;
      stage_count_r    <= gen_count;
      stage_load_end_r <= load_end_r[gen_sel_r];
      stage_dcolumn_r  <= dcolumn_r[gen_sel_r];
      stage_grow_r     <= grow_r[gen_sel_r];
      stage_fine_r     <= fine_r[gen_sel_r];
      stage_column_r   <= gen_column;
      stage_row_r      <= gen_row;
      stage_map_r      <= gen_anchor_map;
    end
  end

  // The frame starts one group before the first record. At the matrix edge
  // the missing slot holds no pixel, so the sum never goes below zero.
  assign stage_word.column = COLUMN_W'({stage_dcolumn_r, 1'b0}) + COLUMN_W'(stage_column_r) -
      COLUMN_W'(GROUP_COLUMNS);
  assign stage_word.row    = ROW_W'({stage_grow_r, 2'b00}) + ROW_W'(stage_row_r) -
      ROW_W'(GROUP_ROWS);
  assign stage_word.fine   = stage_fine_r;
  assign stage_word.map    = stage_map_r;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  // Records enter at the input. Words enter behind a base pointer that a
  // fallback rewinds to, and a decision per item tells the output which
  // of the two to send.
  rec_entry_t   [QUEUE_DEPTH-1:0] rec_mem_r;
  queue_ptr_t                     rec_wr_r;
  queue_ptr_t                     rec_rd_r;
  queue_ptr_t                     rec_rd_nxt;
  queue_count_t                   rec_count_nxt;
  queue_count_t                   rec_pop_count;
  rec_entry_t                     rec_in;
  rec_entry_t                     rec_head;

  word_entry_t  [QUEUE_DEPTH-1:0] word_mem_r;
  queue_ptr_t                     word_wr_r;
  queue_ptr_t                     word_wr_nxt;
  queue_ptr_t                     word_base_r;
  queue_ptr_t                     word_rd_r;
  logic                           word_push;
  logic                           word_pop;
  logic                           word_rewind;
  word_entry_t                    word_head;

  decision_t    [QUEUE_DEPTH-1:0] dec_mem_r;
  queue_ptr_t                     dec_wr_r;
  queue_ptr_t                     dec_rd_r;
  queue_count_t                   dec_count_r;
  logic                           dec_push;
  logic                           dec_pop;
  decision_t                      dec_in;
  decision_t                      dec_head;

  // record queue
  assign rec_in.rec       = i_rec;
  assign rec_in.reason    = i_raw ? i_reason : RAW_FALLBACK;
  assign rec_in.item_last = i_last;
  assign rec_in.load_end  = i_end;
  assign rec_head         = rec_mem_r[rec_rd_r];
  assign rec_count_nxt    = rec_count_r + QUEUE_COUNT_W'(take) - rec_pop_count;

  always_ff @(posedge i_clk) begin
    if (take) rec_mem_r[rec_wr_r] <= rec_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_wr_r    <= '0;
      rec_rd_r    <= '0;
      rec_count_r <= '0;
    end else begin
      rec_wr_r    <= rec_wr_r + queue_ptr_t'(take);
      rec_rd_r    <= rec_rd_nxt;
      rec_count_r <= rec_count_nxt;
    end
  end

  // word queue
  assign word_push   = stage_write_r;
  assign word_rewind = stage_done_r && !stage_words_r;
  assign word_head   = word_mem_r[word_rd_r];
  assign word_wr_nxt = word_rewind ? word_base_r : word_wr_r + queue_ptr_t'(word_push);

  always_ff @(posedge i_clk) begin
    if (word_push) word_mem_r[word_wr_r] <= '{word: stage_word, item_last: stage_done_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_wr_r   <= '0;
      word_base_r <= '0;
      word_rd_r   <= '0;
    end else begin
      word_wr_r <= word_wr_nxt;
      word_rd_r <= word_rd_r + queue_ptr_t'(word_pop);
      if (stage_done_r) word_base_r <= word_wr_nxt;
    end
  end

  // decision queue
  assign dec_push        = stage_done_r;
  assign dec_in.words    = stage_words_r;
  assign dec_in.count    = stage_count_r;
  assign dec_in.load_end = stage_load_end_r;
  assign dec_head        = dec_mem_r[dec_rd_r];

  always_ff @(posedge i_clk) begin
    if (dec_push) dec_mem_r[dec_wr_r] <= dec_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_wr_r    <= '0;
      dec_rd_r    <= '0;
      dec_count_r <= '0;
    end else begin
      dec_wr_r    <= dec_wr_r + queue_ptr_t'(dec_push);
      dec_rd_r    <= dec_rd_r + queue_ptr_t'(dec_pop);
      dec_count_r <= dec_count_r + QUEUE_COUNT_W'(dec_push) - QUEUE_COUNT_W'(dec_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic        out_valid_r;
  word_t       out_data_r;
  kind_e       out_kind_r;
  raw_reason_e out_reason_r;
  logic        out_end_r;
  logic        out_load;

  // A piece sent as words drops its records with its last word.
  always_comb begin
    out_load      = (dec_count_r != '0) && (!out_valid_r || i_ready);
    word_pop      = out_load && dec_head.words;
    dec_pop       = out_load && (dec_head.words ? word_head.item_last : rec_head.item_last);
    rec_pop_count = '0;
    if (out_load) begin
      if (!dec_head.words) rec_pop_count = QUEUE_COUNT_W'(1);
      else if (word_head.item_last) rec_pop_count = QUEUE_COUNT_W'(dec_head.count);
    end
    rec_rd_nxt = rec_rd_r + queue_ptr_t'(rec_pop_count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_load || (out_valid_r && !i_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load) begin
      if (dec_head.words) begin
        out_data_r   <= word_t'(word_head.word);
        out_kind_r   <= KIND_CLUSTER;
        out_reason_r <= RAW_NONE;
        out_end_r    <= dec_head.load_end && word_head.item_last;
      end else begin
        out_data_r   <= word_t'(rec_head.rec);
        out_kind_r   <= KIND_RECORD;
        out_reason_r <= rec_head.reason;
        out_end_r    <= rec_head.load_end;
      end
    end
  end

  assign o_valid  = out_valid_r;
  assign o_data   = out_data_r;
  assign o_kind   = out_kind_r;
  assign o_reason = out_reason_r;
  assign o_end    = out_end_r;

  // every item keeps its records queued until its decision leaves
  assign o_busy   = (rec_count_r != '0) || out_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int IN_HOLD_W = $bits(record_t) + $bits(raw_reason_e) + 4;
  localparam int OUT_HOLD_W = WORD_W + $bits(kind_e) + $bits(raw_reason_e) + 1;

  piece_count_t          out_words_r;
  logic                  out_open_words_r;
  logic                  out_open_records_r;
  int                    ends_pending_r;
  queue_count_t          word_count_r;
  queue_ptr_t            word_uncommitted;
  logic                  in_stall_r;
  logic                  out_stall_r;
  logic [ IN_HOLD_W-1:0] in_hold;
  logic [ IN_HOLD_W-1:0] in_hold_r;
  logic [OUT_HOLD_W-1:0] out_hold;
  logic [OUT_HOLD_W-1:0] out_hold_r;

  // handshake snapshots
  assign in_hold  = {i_rec, i_raw, i_reason, i_first, i_last, i_end};
  assign out_hold = {o_data, o_kind, o_reason, o_end};

  always_ff @(posedge i_clk) begin
    in_hold_r  <= in_hold;
    out_hold_r <= out_hold;
    if (!i_rst_n) begin
      in_stall_r  <= 1'b0;
      out_stall_r <= 1'b0;
    end else begin
      in_stall_r  <= i_valid && !o_ready;
      out_stall_r <= o_valid && !i_ready;
    end
  end

  // words held, with those a fallback takes back
  assign word_uncommitted = word_wr_r - word_base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_count_r <= '0;
    end else begin
      word_count_r <= word_count_r + QUEUE_COUNT_W'(word_push) - QUEUE_COUNT_W'(word_pop) -
          (word_rewind ? QUEUE_COUNT_W'(word_uncommitted) : '0);
    end
  end

  // item progress at the output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_words_r        <= '0;
      out_open_words_r   <= 1'b0;
      out_open_records_r <= 1'b0;
      ends_pending_r     <= 0;
    end else begin
      if (out_load) begin
        out_words_r        <= (dec_head.words && !dec_pop) ? out_words_r + piece_count_t'(1) : '0;
        out_open_words_r   <= dec_head.words && !dec_pop;
        out_open_records_r <= !dec_head.words && !dec_pop;
      end
      ends_pending_r <= ends_pending_r + int'(take && i_end) - int'(o_valid && i_ready && o_end);
    end
  end

  // input handshake and item shape
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_stall_r |-> (i_valid && (in_hold == in_hold_r)));

  a_first_opens_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (i_first == (frame_state_r[build_sel_r] == FRAME_FREE)));

  a_raw_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && i_raw) |-> (i_first && i_last));

  a_piece_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && !i_first) |-> (count_r[build_sel_r] < piece_count_t'(PIECE_MAX)));

  a_piece_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && !i_first) |-> ((int'(take_dcolumn) - int'(dcolumn_r[build_sel_r]) <= 1) &&
      (int'(dcolumn_r[build_sel_r]) - int'(take_dcolumn) <= 1) &&
      (int'(i_rec.grow) - int'(grow_r[build_sel_r]) <= 1) &&
      (int'(grow_r[build_sel_r]) - int'(i_rec.grow) <= 1)));

  // a piece never sends more words than records, and never mixes the two
  a_gen_words_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_write |-> (words_r < gen_count));

  a_out_words_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load && dec_head.words) |-> (out_words_r < dec_head.count));

  a_words_then_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load && out_open_words_r) |-> dec_head.words);

  a_records_then_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_load && out_open_records_r) |-> !dec_head.words);

  // output handshake
  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_stall_r |-> (o_valid && (out_hold == out_hold_r)));

  a_cluster_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && (o_kind == KIND_CLUSTER)) |-> (o_reason == RAW_NONE));

  // queues
  a_rec_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> (rec_count_r < QUEUE_FULL));

  a_rec_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_pop_count <= rec_count_r);

  a_word_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_count_r <= QUEUE_FULL);

  a_word_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_pop |-> (word_count_r != '0));

  a_word_rewind_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_rewind |-> !word_push);

  a_dec_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dec_push |-> ((dec_count_r < QUEUE_FULL) || dec_pop));

  a_dec_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_pop |-> (dec_count_r != '0));

  a_dec_within_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_count_r <= rec_count_r);

  // one end per load, nothing left behind once idle
  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && i_ready && o_end) |-> (ends_pending_r > 0));

  a_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy |-> ((ends_pending_r == 0) && (word_count_r == '0) && (dec_count_r == '0)));
`endif

endmodule
