// =============================================================================
// dmp_fv_cf_encode.sv : proof harness of the cluster finder encoder
// =============================================================================

module dmp_fv_cf_encode
  import dmp_cf_pkg::*;
#(
    localparam int QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // records from the walk
    input logic        i_valid,
    input record_t     i_rec,
    input logic        i_raw,
    input raw_reason_e i_reason,
    input logic        i_first,
    input logic        i_last,
    input logic        i_end,

    // output side
    input logic i_ready
);

  localparam int PIECE_COUNT_W = $clog2(PIECE_MAX + 1);

  typedef logic [PIECE_COUNT_W-1:0] piece_count_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Walk contract
  // ===========================================================================
  // Items are a raw record alone or a piece of at most PIECE_MAX records in
  // the frame of its first record, and a load ends with the last record of
  // an item.
  logic         ready;
  logic         take;
  logic         open_r;
  piece_count_t count_r;
  record_t      first_r;

  assign take = i_valid && ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      count_r <= '0;
    end else if (take) begin
      open_r  <= !i_last;
      count_r <= i_last ? '0 : count_r + piece_count_t'(1);
    end
    if (take && i_first) first_r <= i_rec;
  end

  always_comb a_env_first : assume (!i_valid || (i_first == !open_r));

  always_comb a_env_raw : assume (!i_valid || !i_raw || (i_first && i_last));

  always_comb a_env_reason : assume (!i_valid || (i_raw == (i_reason != RAW_NONE)));

  always_comb a_env_size : assume (!i_valid || i_last || (32'(count_r) < PIECE_MAX - 1));

  always_comb a_env_end : assume (!i_valid || !i_end || i_last);

  always_comb a_env_frame : assume (!i_valid || i_first || (
      (int'(record_dcolumn(i_rec)) - int'(record_dcolumn(first_r)) <= 1) &&
      (int'(record_dcolumn(first_r)) - int'(record_dcolumn(i_rec)) <= 1) &&
      (int'(i_rec.grow) - int'(first_r.grow) <= 1) && (int'(first_r.grow) - int'(i_rec.grow) <= 1)));

  // ===========================================================================
  // Design
  // ===========================================================================
  logic        out_valid;
  word_t       out_data;
  kind_e       out_kind;
  raw_reason_e out_reason;
  logic        out_end;
  logic        busy;

  dmp_cf_encode #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .o_ready (ready),
      .i_rec   (i_rec),
      .i_raw   (i_raw),
      .i_reason(i_reason),
      .i_first (i_first),
      .i_last  (i_last),
      .i_end   (i_end),
      .o_valid (out_valid),
      .i_ready (i_ready),
      .o_data  (out_data),
      .o_kind  (out_kind),
      .o_reason(out_reason),
      .o_end   (out_end),
      .o_busy  (busy)
  );

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  // Items held, oldest first: the item whose last word or record waits in the
  // output register, the decided items, the item in the word stage, and the
  // built frames, the generating one first. Records are held in the same
  // order, and the words of the decided items lie in the word queue in runs
  // that end with the item's last word.
  localparam int REF_DEPTH = 2 ** $clog2(QUEUE_DEPTH + 2);
  localparam int PIECE_LIMIT = (PIECE_MAX < QUEUE_DEPTH) ? PIECE_MAX : QUEUE_DEPTH;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);
  localparam int REF_PTR_W = $clog2(REF_DEPTH);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_BUILD = 2'd1;
  localparam logic [1:0] STATE_READY = 2'd2;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [REF_PTR_W-1:0] ref_ptr_t;

  logic       gen_sel;
  logic       build_sel;
  logic [1:0] gen_state;
  logic [1:0] other_state;
  logic [1:0] build_state;
  int         ready_frames;
  int         out_only;
  logic       out_partial;
  int         items_held;
  int         out_extra;
  int         head_done;
  int         stage_index;
  int         committed_r;
  int         uncommitted_r;

  assign gen_sel      = u_dut.gen_sel_r;
  assign build_sel    = u_dut.build_sel_r;
  assign gen_state    = u_dut.frame_state_r[gen_sel];
  assign other_state  = u_dut.frame_state_r[!gen_sel];
  assign build_state  = u_dut.frame_state_r[build_sel];
  assign ready_frames = int'(gen_state == STATE_READY) + int'(other_state == STATE_READY);
  assign out_only     = int'(u_dut.out_valid_r && u_dut.u_fv_checks.item_last_r);
  assign out_partial  = u_dut.out_valid_r && !u_dut.u_fv_checks.item_last_r;
  assign items_held   = out_only + int'(u_dut.dec_count_r) + int'(u_dut.stage_done_r) +
      ready_frames;
  assign stage_index  = out_only + int'(u_dut.dec_count_r);
  assign out_extra    = !u_dut.out_valid_r ? 0 : (u_dut.out_kind_r == KIND_RECORD) ? 1 :
      (u_dut.u_fv_checks.item_last_r ? ref_count(0) : 0);

  // words of the head item sent or in the output register
  assign head_done    = int'(u_dut.u_fv_checks.words_r) +
      int'(out_partial && (u_dut.out_kind_r == KIND_CLUSTER));

  // true occupancy of the word queue, which its pointers give only modulo
  // its depth
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r   <= 0;
      uncommitted_r <= 0;
    end else begin
      if (u_dut.stage_done_r) begin
        committed_r   <= committed_r - int'(u_dut.word_pop) +
            (u_dut.stage_words_r ? uncommitted_r + int'(u_dut.word_push) : 0);
        uncommitted_r <= 0;
      end else begin
        committed_r   <= committed_r - int'(u_dut.word_pop);
        uncommitted_r <= uncommitted_r + int'(u_dut.word_push);
      end
    end
  end

  function automatic int ref_count(int k);
    return int'(u_dut.u_fv_checks.item_count_r[ref_ptr_t'(
        int'(u_dut.u_fv_checks.item_head_r) + k)]);
  endfunction

  function automatic logic ref_raw(int k);
    return u_dut.u_fv_checks.item_raw_r[ref_ptr_t'(int'(u_dut.u_fv_checks.item_head_r) + k)];
  endfunction

  function automatic logic ref_end(int k);
    return u_dut.u_fv_checks.item_end_r[ref_ptr_t'(int'(u_dut.u_fv_checks.item_head_r) + k)];
  endfunction

  // decided items against the reference
  function automatic logic decisions_ok();
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (j < int'(u_dut.dec_count_r)) begin
        if (int'(u_dut.dec_mem_r[ptr_t'(int'(u_dut.dec_rd_r) + j)].count) !=
            ref_count(out_only + j))
          ok = 1'b0;
        if (u_dut.dec_mem_r[ptr_t'(int'(u_dut.dec_rd_r) + j)].load_end != ref_end(out_only + j))
          ok = 1'b0;
        if (u_dut.dec_mem_r[ptr_t'(int'(u_dut.dec_rd_r) + j)].words && ref_raw(out_only + j))
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // records of the record queue against the reference, with the last record
  // of each item marked
  function automatic logic records_ok();
    logic ok;
    int   start;
    int   length;
    int   held;
    int   position;
    logic last;
    logic load_end;
    ok = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < int'(u_dut.rec_count_r)) begin
        position = out_extra + i;
        if (u_dut.rec_mem_r[ptr_t'(int'(u_dut.rec_rd_r) + i)].rec !=
            u_dut.u_fv_checks.rec_ref_r[ref_ptr_t'(int'(u_dut.u_fv_checks.rec_head_r) + position)])
          ok = 1'b0;
        start    = 0;
        last     = 1'b0;
        load_end = 1'b0;
        held     = 0;
        for (int k = 0; k < REF_DEPTH; k++) begin
          if (k < int'(u_dut.u_fv_checks.item_used_r)) begin
            length = ref_count(k) - ((k == 0) ? int'(u_dut.u_fv_checks.records_r) : 0);
            if ((position >= start) && (position < start + length)) begin
              held     = 1;
              last     = (position == start + length - 1);
              load_end = last && ref_end(k);
            end
            start = start + length;
          end
        end
        if (u_dut.rec_mem_r[ptr_t'(int'(u_dut.rec_rd_r) + i)].item_last != last) ok = 1'b0;
        if (u_dut.rec_mem_r[ptr_t'(int'(u_dut.rec_rd_r) + i)].load_end != load_end) ok = 1'b0;
        if ((held == 0) && (position < start)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic int records_of_items();
    int total;
    total = 0;
    for (int k = 0; k < REF_DEPTH; k++) begin
      if (k < int'(u_dut.u_fv_checks.item_used_r)) begin
        total = total + ref_count(k) - ((k == 0) ? int'(u_dut.u_fv_checks.records_r) : 0);
      end
    end
    return total;
  endfunction

  // committed words in runs, one per decided item sent as words
  function automatic logic words_ok();
    logic ok;
    int   j;
    int   run;
    ok  = 1'b1;
    j   = 0;
    run = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < committed_r) begin
        // skip the items sent as records
        for (int skip = 0; skip < QUEUE_DEPTH; skip++) begin
          if ((j < int'(u_dut.dec_count_r)) &&
              !u_dut.dec_mem_r[ptr_t'(int'(u_dut.dec_rd_r) + j)].words)
            j = j + 1;
        end
        if (j >= int'(u_dut.dec_count_r)) ok = 1'b0;
        run = run + 1;
        if (run + (((j == 0) && (out_only == 0)) ? head_done : 0) > ref_count(out_only + j))
          ok = 1'b0;
        if (u_dut.word_mem_r[ptr_t'(int'(u_dut.word_rd_r) + i)].item_last) begin
          j   = j + 1;
          run = 0;
        end
      end else if (i < committed_r + uncommitted_r) begin
        if (u_dut.word_mem_r[ptr_t'(int'(u_dut.word_rd_r) + i)].item_last) ok = 1'b0;
      end
    end
    if (run != 0) ok = 1'b0;
    for (int skip = 0; skip < QUEUE_DEPTH; skip++) begin
      if ((j < int'(u_dut.dec_count_r)) && !u_dut.dec_mem_r[ptr_t'(int'(u_dut.dec_rd_r) + j)].words)
        j = j + 1;
    end
    if (j != int'(u_dut.dec_count_r)) ok = 1'b0;
    return ok;
  endfunction

  // every held item has between one record and what the record queue holds
  function automatic logic items_ok();
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < REF_DEPTH; k++) begin
      if (k < int'(u_dut.u_fv_checks.item_used_r)) begin
        if ((ref_count(k) < 1) || (ref_count(k) > PIECE_LIMIT)) ok = 1'b0;
        if (ref_raw(k) && (ref_count(k) != 1)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  always_comb
    a_formal_reference :
    assert (!i_rst_n || ((int'(u_dut.u_fv_checks.item_used_r) <= REF_DEPTH) &&
            (int'(u_dut.u_fv_checks.rec_used_r) <= REF_DEPTH) && items_ok() &&
            (int'(count_r) <= PIECE_LIMIT)));

  // frames
  always_comb
    a_formal_frames :
    assert (!i_rst_n || ((u_dut.frame_state_r[0] != 2'd3) && (u_dut.frame_state_r[1] != 2'd3) &&
            ((build_sel != gen_sel) ? ((gen_state == STATE_READY) && (build_state != STATE_READY)) :
             (((gen_state == STATE_READY) && (other_state == STATE_READY)) ||
              ((other_state == STATE_FREE) && (build_state != STATE_READY))))));

  always_comb
    a_formal_build :
    assert (!i_rst_n || ((open_r == (build_state == STATE_BUILD)) &&
            (u_dut.u_fv_checks.build_count_r == count_r) && (open_r || (count_r == '0)) &&
            (!open_r || (u_dut.count_r[build_sel] == count_r))));

  always_comb
    a_formal_gen_frame :
    assert (!i_rst_n || (gen_state != STATE_READY) || (
            (int'(u_dut.count_r[gen_sel]) == ref_count(stage_index + int'(u_dut.stage_done_r))) &&
            (u_dut.raw_r[gen_sel] == ref_raw(stage_index + int'(u_dut.stage_done_r))) &&
            (u_dut.load_end_r[gen_sel] == ref_end(stage_index + int'(u_dut.stage_done_r))) &&
            (!u_dut.raw_r[gen_sel] || (u_dut.count_r[gen_sel] == 1))));

  always_comb
    a_formal_other_frame :
    assert (!i_rst_n || (other_state != STATE_READY) || (
            (int'(u_dut.count_r[!gen_sel]) == ref_count(stage_index + int'(u_dut.stage_done_r) + 1)) &&
            (u_dut.raw_r[!gen_sel] == ref_raw(stage_index + int'(u_dut.stage_done_r) + 1)) &&
            (u_dut.load_end_r[!gen_sel] == ref_end(stage_index + int'(u_dut.stage_done_r) + 1)) &&
            (!u_dut.raw_r[!gen_sel] || (u_dut.count_r[!gen_sel] == 1))));

  always_comb
    a_formal_generation :
    assert (!i_rst_n || ((gen_state == STATE_READY) ?
            (u_dut.words_r <= u_dut.count_r[gen_sel]) : (u_dut.words_r == '0)));

  // items and records
  function automatic int ends_held();
    int total;
    total = 0;
    for (int k = 0; k < REF_DEPTH; k++) begin
      if ((k < int'(u_dut.u_fv_checks.item_used_r)) && ref_end(k)) total = total + 1;
    end
    return total;
  endfunction

  always_comb
    a_formal_items :
    assert (!i_rst_n || ((int'(u_dut.u_fv_checks.item_used_r) == items_held) &&
            (int'(u_dut.u_fv_checks.ends_r) == ends_held())));

  always_comb
    a_formal_stage :
    assert (!i_rst_n || !u_dut.stage_done_r || (
            (int'(u_dut.stage_count_r) == ref_count(stage_index)) &&
            (u_dut.stage_load_end_r == ref_end(stage_index)) &&
            (!u_dut.stage_words_r || !ref_raw(stage_index)) &&
            (u_dut.stage_words_r == u_dut.stage_write_r) && (u_dut.words_r == '0)));

  always_comb a_formal_decisions : assert (!i_rst_n || decisions_ok());

  always_comb
    a_formal_queues :
    assert (!i_rst_n || ((int'(u_dut.rec_count_r) <= QUEUE_DEPTH) &&
            (int'(u_dut.dec_count_r) <= QUEUE_DEPTH) &&
            (u_dut.rec_wr_r == ptr_t'(u_dut.rec_rd_r + ptr_t'(u_dut.rec_count_r))) &&
            (u_dut.dec_wr_r == ptr_t'(u_dut.dec_rd_r + ptr_t'(u_dut.dec_count_r))) &&
            (int'(u_dut.dec_count_r) <= int'(u_dut.rec_count_r))));

  always_comb
    a_formal_records :
    assert (!i_rst_n || ((int'(u_dut.u_fv_checks.rec_used_r) == out_extra +
            int'(u_dut.rec_count_r)) && (int'(u_dut.u_fv_checks.rec_used_r) ==
            records_of_items() + int'(u_dut.u_fv_checks.build_count_r)) && records_ok()));

  always_comb
    a_formal_out_record :
    assert (!i_rst_n || !u_dut.out_valid_r || (u_dut.out_kind_r != KIND_RECORD) ||
            (u_dut.out_data_r == word_t'(u_dut.u_fv_checks.rec_ref_r[u_dut.u_fv_checks.rec_head_r])));

  // the item at the output
  always_comb
    a_formal_output :
    assert (!i_rst_n || (u_dut.out_valid_r ? (
            ((u_dut.out_kind_r == KIND_RECORD) || (u_dut.out_kind_r == KIND_CLUSTER)) &&
            (u_dut.out_end_r == (u_dut.u_fv_checks.item_last_r && ref_end(0))) &&
            (!out_partial || ((u_dut.dec_count_r != '0) &&
             (u_dut.out_kind_r == (u_dut.dec_head.words ? KIND_CLUSTER : KIND_RECORD)))) &&
            ((u_dut.out_kind_r == KIND_RECORD) ? ((u_dut.u_fv_checks.words_r == '0) &&
             ((int'(u_dut.u_fv_checks.records_r) + 1 + int'(out_partial)) <= ref_count(0)) &&
             (u_dut.u_fv_checks.item_last_r ==
              (int'(u_dut.u_fv_checks.records_r) + 1 == ref_count(0)))) :
             ((u_dut.u_fv_checks.records_r == '0) && !ref_raw(0) &&
              ((int'(u_dut.u_fv_checks.words_r) + 1) <= ref_count(0))))) :
            ((u_dut.u_fv_checks.words_r == '0) && (u_dut.u_fv_checks.records_r == '0))));

  // words
  always_comb
    a_formal_word_pointers :
    assert (!i_rst_n || ((committed_r >= 0) && (uncommitted_r >= 0) &&
            (committed_r + uncommitted_r <= QUEUE_DEPTH) &&
            (u_dut.word_base_r == ptr_t'(int'(u_dut.word_rd_r) + committed_r)) &&
            (u_dut.word_wr_r == ptr_t'(int'(u_dut.word_base_r) + uncommitted_r))));

  always_comb
    a_formal_uncommitted :
    assert (!i_rst_n || (u_dut.stage_done_r ?
            ((uncommitted_r + int'(u_dut.stage_write_r)) <= int'(u_dut.stage_count_r)) &&
            (!u_dut.stage_words_r || ((uncommitted_r + int'(u_dut.stage_write_r)) >= 1)) :
            ((uncommitted_r + int'(u_dut.stage_write_r)) == int'(u_dut.words_r))));

  always_comb a_formal_words : assert (!i_rst_n || words_ok());

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb begin
    if (i_rst_n) begin
      c_fallback : cover (u_dut.gen_active && u_dut.gen_fallback && !u_dut.raw_r[u_dut.gen_sel_r] &&
                          u_dut.gen_any);
      c_two_words : cover (u_dut.gen_write && (u_dut.words_r == 4'd1));
      c_record_queue_full : cover (u_dut.rec_count_r == 3'(QUEUE_DEPTH));
      c_word_queue_full : cover (committed_r == QUEUE_DEPTH);
      c_frames_ready : cover ((gen_state == STATE_READY) && (other_state == STATE_READY));
    end
  end

endmodule
