// =============================================================================
// dmp_fv_cf_output.sv : proof harness of the cluster finder header path
// =============================================================================

module dmp_fv_cf_output
  import dmp_cf_pkg::*;
#(
    localparam int LOAD_ENTRIES       = 4,
    localparam int ENCODE_QUEUE_DEPTH = 4,
    localparam int HDR_QUEUE_DEPTH    = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // ports
    input logic    i_valid,
    input word_t   i_data,
    input logic    i_ctrl,
    input cf_cfg_t i_cfg,
    input logic    i_ready,

    // table and encoder, in place of the units
    input logic        i_rec_ready,
    input logic        i_item_valid,
    input word_t       i_item_data,
    input kind_e       i_item_kind,
    input raw_reason_e i_item_reason,
    input logic        i_item_end
);

  // Loads held between the input buffer and the output buffer: a filling,
  // waiting or draining bank each, and the encoder's record queue and output
  // register.
  localparam int HELD_MAX = NUM_BANKS + ENCODE_QUEUE_DEPTH + 1;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                                   ready;
  logic                                   rec_valid;
  record_t                                rec;
  cf_cfg_t                                rec_cfg;
  logic                                   rec_last;
  logic                                   load_close;
  logic                                   hdr_valid;
  logic                                   hdr_ready;
  word_t                                  hdr;
  load_seq_t                              hdr_tag;
  logic                                   load_open;
  logic      [                       3:0] count;
  logic      [$clog2(HDR_QUEUE_DEPTH+1)-1:0] hdr_level;
  logic                                   item_ready;
  logic                                   out_valid;
  word_t                                  out_data;
  kind_e                                  out_kind;
  logic      [                       3:0] out_count;

  dmp_cf_input #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_input (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .o_ready       (ready),
      .i_data        (i_data),
      .i_ctrl        (i_ctrl),
      .i_cfg         (i_cfg),
      .o_rec_valid   (rec_valid),
      .i_rec_ready   (i_rec_ready),
      .o_rec         (rec),
      .o_rec_cfg     (rec_cfg),
      .o_rec_last    (rec_last),
      .o_close       (load_close),
      .o_hdr_valid   (hdr_valid),
      .i_hdr_ready   (hdr_ready),
      .o_hdr         (hdr),
      .o_hdr_tag     (hdr_tag),
      .o_load_open   (load_open),
      .o_count_record(count[0]),
      .o_count_header(count[1]),
      .o_count_cut   (count[2]),
      .o_count_stall (count[3])
  );

  dmp_cf_output #(
      .HDR_QUEUE_DEPTH(HDR_QUEUE_DEPTH)
  ) u_output (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_hdr_valid         (hdr_valid),
      .o_hdr_ready         (hdr_ready),
      .i_hdr               (hdr),
      .i_hdr_tag           (hdr_tag),
      .o_hdr_level         (hdr_level),
      .i_item_valid        (i_item_valid),
      .o_item_ready        (item_ready),
      .i_item_data         (i_item_data),
      .i_item_kind         (i_item_kind),
      .i_item_reason       (i_item_reason),
      .i_item_end          (i_item_end),
      .o_valid             (out_valid),
      .i_ready             (i_ready),
      .o_data              (out_data),
      .o_kind              (out_kind),
      .o_count_cluster     (out_count[0]),
      .o_count_raw_error   (out_count[1]),
      .o_count_raw_disabled(out_count[2]),
      .o_count_raw_fallback(out_count[3])
  );

  dmp_fv_cf_top_checks #(
      .LOAD_ENTRIES      (LOAD_ENTRIES),
      .ENCODE_QUEUE_DEPTH(ENCODE_QUEUE_DEPTH),
      .HDR_QUEUE_DEPTH   (HDR_QUEUE_DEPTH)
  ) u_checks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .o_ready     (ready),
      .i_data      (i_data),
      .i_ctrl      (i_ctrl),
      .o_valid     (out_valid),
      .i_ready     (i_ready),
      .o_data      (out_data),
      .o_kind      (out_kind),
      .walk_valid  (1'b0),
      .walk_ready  (1'b1),
      .walk_first  (1'b0),
      .walk_end    (1'b0),
      .hdr_queued  (!u_output.hdr_empty),
      .hdr_head_tag(u_output.hdr_tag),
      .loads_done  (u_output.loads_done_r)
  );

  // ===========================================================================
  // Table and encoder contract
  // ===========================================================================
  // A load ends at the output only once it has closed at the table, and the
  // loads held between never exceed the banks and the encoder's queue.
  logic      table_close;
  logic      table_open_r;
  load_seq_t loads_in_r;
  load_seq_t loads_held;

  assign table_close = load_close || (rec_valid && i_rec_ready && rec_last);
  assign loads_held  = load_seq_t'(loads_in_r - u_output.loads_done_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_open_r <= 1'b0;
      loads_in_r   <= '0;
    end else begin
      if (table_close) table_open_r <= 1'b0;
      else if (rec_valid && i_rec_ready) table_open_r <= 1'b1;
      loads_in_r <= loads_in_r + load_seq_t'(table_close);
    end
  end

  always_comb a_env_end_closed : assume (!i_rst_n || !i_item_valid || !i_item_end || (loads_held != '0));

  // a filling load holds a bank
  always_comb a_env_held : assume (!i_rst_n || !(rec_valid && i_rec_ready && !table_open_r) ||
                   (32'(loads_held) < HELD_MAX));

  always_comb a_env_item_kind : assume (!i_item_valid || (i_item_kind == KIND_RECORD) ||
                   (i_item_kind == KIND_CLUSTER));

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  // Headers held, oldest first: the port register, the spare register, the
  // header queue from its read pointer, and the two input slots. Load counts
  // are compared as distances ahead of the loads done.
  localparam int HDR_REF_DEPTH = 2 ** $clog2(HDR_QUEUE_DEPTH + 4);
  localparam int HDR_REF_W = $clog2(HDR_REF_DEPTH);
  localparam int LOADS_MAX = 2 + HELD_MAX;

  typedef logic [HDR_REF_W-1:0] hdr_ptr_t;

  logic      port_header;
  logic      spare_header;
  int        slot_headers;
  int        headers_held;
  load_seq_t closed_ahead;
  load_seq_t in_ahead;
  int        younger_closes;
  int        pending_closes;

  function automatic load_seq_t ahead(load_seq_t count);
    return load_seq_t'(count - u_output.loads_done_r);
  endfunction

  function automatic logic closes_load(int i);
    return u_input.slot_r[i].closes || (u_input.slot_r[i].record && u_input.slot_r[i].last);
  endfunction

  function automatic word_t hdr_ref(int k);
    return u_checks.hdr_ref_r[hdr_ptr_t'(int'(u_checks.hdr_head_r) + k)];
  endfunction

  function automatic logic [HDR_QUEUE_DEPTH-1:0] queue_ptr(int k);
    return (int'(u_output.u_hdr_queue.rd_ptr_r) + k) % HDR_QUEUE_DEPTH;
  endfunction

  function automatic word_t queue_word(int k);
    return u_output.u_hdr_queue.mem_r[queue_ptr(k)][WORD_W-1:0];
  endfunction

  function automatic load_seq_t queue_tag(int k);
    return u_output.u_hdr_queue.mem_r[queue_ptr(k)][WORD_W+LOAD_SEQ_W-1:WORD_W];
  endfunction

  assign port_header  = u_output.valid_r && (u_output.kind_r == KIND_CONTROL) &&
      (u_output.data_r != '0);
  assign spare_header = u_output.spare_valid_r && (u_output.spare_kind_r == KIND_CONTROL) &&
      (u_output.spare_data_r != '0);
  assign slot_headers = int'(u_input.held_r[0] && u_input.slot_r[0].header) +
      int'(u_input.held_r[1] && u_input.slot_r[1].header);
  assign headers_held = int'(port_header) + int'(spare_header) +
      int'(u_output.u_hdr_queue.count_r) + slot_headers;
  assign closed_ahead = ahead(u_checks.loads_closed_r);
  assign in_ahead     = ahead(loads_in_r);
  assign younger_closes = int'(u_input.held_r[1] && closes_load(1));

  // loads closed at the port and not yet at the table
  assign pending_closes = int'(u_input.held_r[0] && ((u_input.slot_r[0].closes &&
      !u_input.closed_r) || (u_input.slot_r[0].record && u_input.slot_r[0].last))) +
      int'(u_input.held_r[1] && closes_load(1));

  function automatic logic headers_ok();
    logic ok;
    int   k;
    ok = 1'b1;
    k  = 0;
    if (port_header) begin
      if (u_output.data_r != hdr_ref(k)) ok = 1'b0;
      k = k + 1;
    end
    if (spare_header) begin
      if (u_output.spare_data_r != hdr_ref(k)) ok = 1'b0;
      k = k + 1;
    end
    for (int q = 0; q < HDR_QUEUE_DEPTH; q++) begin
      if (q < int'(u_output.u_hdr_queue.count_r)) begin
        if (queue_word(q) != hdr_ref(k)) ok = 1'b0;
        k = k + 1;
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (u_input.held_r[i] && u_input.slot_r[i].header) begin
        if (u_input.slot_r[i].data != hdr_ref(k)) ok = 1'b0;
        k = k + 1;
      end
    end
    for (int r = 0; r < HDR_REF_DEPTH; r++) begin
      if ((r < int'(u_checks.hdr_used_r)) && (hdr_ref(r)[WORD_W-1-:2] == HDR_IDLE)) ok = 1'b0;
    end
    return ok;
  endfunction

  // queued tags in order, then the tags of the input slots
  function automatic logic tags_ok();
    logic      ok;
    load_seq_t floor;
    ok    = 1'b1;
    floor = '0;
    for (int q = 0; q < HDR_QUEUE_DEPTH; q++) begin
      if (q < int'(u_output.u_hdr_queue.count_r)) begin
        if (ahead(queue_tag(q)) < floor) ok = 1'b0;
        floor = ahead(queue_tag(q));
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (u_input.held_r[i] && u_input.slot_r[i].header) begin
        if (ahead(u_input.slot_r[i].tag) < floor) ok = 1'b0;
        if (ahead(u_input.slot_r[i].tag) < in_ahead) ok = 1'b0;
      end
    end
    if (closed_ahead < floor) ok = 1'b0;
    return ok;
  endfunction

  // slot fields, for traces
  logic      [1:0] slot_record;
  logic      [1:0] slot_header;
  logic      [1:0] slot_last;
  logic      [1:0] slot_closes;
  load_seq_t [1:0] slot_tag;

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      slot_record[i] = u_input.slot_r[i].record;
      slot_header[i] = u_input.slot_r[i].header;
      slot_last[i]   = u_input.slot_r[i].last;
      slot_closes[i] = u_input.slot_r[i].closes;
      slot_tag[i]    = u_input.slot_r[i].tag;
    end
  end

  always_comb
    a_formal_input :
    assert (!i_rst_n || ((!u_input.held_r[1] || u_input.held_r[0]) &&
            (u_input.ready_r == !u_input.held_r[1]) &&
            (u_checks.port_count_r == u_input.port_count_r) &&
            (u_checks.loads_closed_r == u_input.port_seq_r) &&
            (!u_input.closed_r || (u_input.held_r[0] && u_input.slot_r[0].closes)) &&
            (!u_input.held_r[0] || slot_ok(0)) && (!u_input.held_r[1] || slot_ok(1))));

  function automatic logic slot_ok(int i);
    return (!u_input.slot_r[i].closes || !u_input.slot_r[i].record) &&
        (!u_input.slot_r[i].last || u_input.slot_r[i].record) &&
        (u_input.slot_r[i].header == (!u_input.slot_r[i].record &&
         (u_input.slot_r[i].data[WORD_W-1-:2] != HDR_IDLE)));
  endfunction

  // the youngest word held tells whether a load is open at the port
  always_comb
    a_formal_port_load :
    assert (!i_rst_n || ((!u_input.held_r[0] || ((u_input.held_r[1] ?
            (u_input.slot_r[1].record && !u_input.slot_r[1].last) :
            (u_input.slot_r[0].record && !u_input.slot_r[0].last)) ==
            (u_input.port_count_r != '0))) && (!u_input.held_r[1] || !(u_input.slot_r[1].closes ||
            (u_input.slot_r[1].record && u_input.slot_r[1].last)) ||
            (u_input.slot_r[0].record && !u_input.slot_r[0].last))));

  always_comb
    a_formal_slot_words :
    assert (!i_rst_n || ((!u_input.held_r[1] || u_input.slot_r[1].record || (u_input.slot_r[1].closes ==
             (u_input.slot_r[0].record && !u_input.slot_r[0].last)))));

  // a slot's tag counts the loads closed up to its word
  always_comb
    a_formal_slot_tags :
    assert (!i_rst_n || (
            (!u_input.held_r[1] || (u_input.slot_r[1].tag == u_input.port_seq_r)) &&
            (!u_input.held_r[0] || (u_input.slot_r[0].tag ==
             load_seq_t'(u_input.port_seq_r - load_seq_t'(younger_closes))))));

  always_comb
    a_formal_loads :
    assert (!i_rst_n || ((u_input.port_seq_r == load_seq_t'(loads_in_r +
            load_seq_t'(pending_closes))) && (32'(in_ahead) + 32'(table_open_r) <= HELD_MAX)));

  // Which held records open a load, shifted as the input shifts its slots.
  logic [1:0] opens_r;
  logic [1:0] opens_shifted;

  assign opens_shifted = u_input.pop ? {1'b0, opens_r[1]} : opens_r;

  always_ff @(posedge i_clk) begin
    opens_r <= opens_shifted;
    if (u_input.port_take) begin
      if (!(u_input.pop ? u_input.held_r[1] : u_input.held_r[0])) opens_r[0] <= u_input.port_opens;
      else opens_r[1] <= u_input.port_opens;
    end
  end

  // A load is open at the table once a record of it is written and until
  // its close reaches the table.
  always_comb
    a_formal_table_open :
    assert (!i_rst_n || (table_open_r == (u_input.held_r[0] ?
            ((u_input.slot_r[0].closes && !u_input.closed_r) || (u_input.slot_r[0].record &&
             (u_input.slot_r[0].last || !opens_r[0]))) : (u_input.port_count_r != '0))));

  always_comb
    a_formal_opens :
    assert (!i_rst_n || (
            (!u_input.held_r[0] || !opens_r[0] || u_input.slot_r[0].record) &&
            (!u_input.held_r[1] || (opens_r[1] == (u_input.slot_r[1].record &&
             !(u_input.slot_r[0].record && !u_input.slot_r[0].last)))) &&
            (!u_input.held_r[0] || u_input.held_r[1] || !u_input.slot_r[0].record ||
             u_input.slot_r[0].last || (opens_r[0] == (u_input.port_count_r == 2'd1))) &&
            (!u_input.held_r[1] || !u_input.slot_r[1].record || u_input.slot_r[1].last ||
             (opens_r[1] == (u_input.port_count_r == 2'd1))) &&
            (!u_input.held_r[1] || !u_input.slot_r[1].record || u_input.slot_r[1].last ||
             opens_r[1] || !u_input.slot_r[0].record || u_input.slot_r[0].last ||
             (opens_r[0] == (u_input.port_count_r == 2'd2)))));

  always_comb
    a_formal_output :
    assert (!i_rst_n || ((!u_output.spare_valid_r || u_output.valid_r) &&
            (int'(u_output.u_hdr_queue.count_r) <= HDR_QUEUE_DEPTH) &&
            (u_output.u_hdr_queue.wr_ptr_r == queue_ptr(int'(u_output.u_hdr_queue.count_r)))));

  always_comb
    a_formal_headers :
    assert (!i_rst_n || ((int'(u_checks.hdr_used_r) == headers_held) && headers_ok()));

  always_comb
    a_formal_tags :
    assert (!i_rst_n || (tags_ok() && (32'(closed_ahead) <= LOADS_MAX) &&
            (in_ahead <= closed_ahead) && ((u_output.u_hdr_queue.count_r == '0) ||
             (in_ahead <= closed_ahead))));

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb begin
    if (i_rst_n) begin
      c_header_queue_full : cover (u_output.hdr_full && hdr_valid);
      c_full_header_sent : cover (u_output.hdr_full && hdr_valid && u_output.hdr_pop);
      c_loads_held_max : cover (32'(loads_held) == HELD_MAX);
    end
  end

endmodule
