// =============================================================================
// dmp_cf_output.sv : header queue, item order and output register
// =============================================================================

module dmp_cf_output
  import dmp_cf_pkg::*;
#(
  parameter  int HDR_QUEUE_DEPTH = HDR_DEPTH,
  localparam int LEVEL_W         = $clog2(HDR_QUEUE_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // headers from the input
  input  logic                    i_hdr_valid,
  output logic                    o_hdr_ready,
  input  word_t                   i_hdr,
  input  load_seq_t               i_hdr_tag,
  output logic      [LEVEL_W-1:0] o_hdr_level,

  // words from the encoder
  input  logic        i_item_valid,
  output logic        o_item_ready,
  input  word_t       i_item_data,
  input  kind_e       i_item_kind,
  input  raw_reason_e i_item_reason,
  input  logic        i_item_end,

  // output port
  output logic  o_valid,
  input  logic  i_ready,
  output word_t o_data,
  output kind_e o_kind,

  // counter events
  output logic o_count_cluster,
  output logic o_count_raw_error,
  output logic o_count_raw_disabled,
  output logic o_count_raw_fallback
);

  localparam int HDR_ENTRY_W = LOAD_SEQ_W + WORD_W;

  // ---------------------------------------------------------------------------
  // Header queue
  // ---------------------------------------------------------------------------
  logic                        hdr_push;
  logic                        hdr_pop;
  logic                        hdr_full;
  logic                        hdr_empty;
  logic      [HDR_ENTRY_W-1:0] hdr_head;
  word_t                       hdr_word;
  load_seq_t                   hdr_tag;

  assign hdr_push    = i_hdr_valid && !hdr_full;
  assign o_hdr_ready = !hdr_full;

  dmp_fifo #(
      .WIDTH(HDR_ENTRY_W),
      .DEPTH(HDR_QUEUE_DEPTH)
  ) u_hdr_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (hdr_push),
      .i_data ({i_hdr_tag, i_hdr}),
      .o_full (hdr_full),
      .i_pop  (hdr_pop),
      .o_data (hdr_head),
      .o_empty(hdr_empty),
      .o_count(o_hdr_level)
  );

  assign hdr_tag  = hdr_head[HDR_ENTRY_W-1-:LOAD_SEQ_W];
  assign hdr_word = hdr_head[WORD_W-1:0];

  // ---------------------------------------------------------------------------
  // Load order
  // ---------------------------------------------------------------------------
  // A header is tagged with the number of loads closed before it, its own
  // load included. It leaves once that many loads have left. The count can
  // never pass the tag of a waiting header, because the loads behind a header
  // only enter the table after it is queued.
  load_seq_t loads_done_r;
  logic      hdr_due;
  logic      load;
  logic      item_take;

  assign hdr_due      = !hdr_empty && (hdr_tag == loads_done_r);
  assign hdr_pop      = load && hdr_due;
  assign o_item_ready = load && !hdr_due;
  assign item_take    = i_item_valid && o_item_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loads_done_r <= '0;
    end else if (item_take && i_item_end) begin
      loads_done_r <= loads_done_r + LOAD_SEQ_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  // The port register drives the port, and a spare register takes the word
  // accepted in a cycle in which the port stalls. The buffer takes a word
  // whenever the spare is empty, so i_ready reaches register enables only.
  logic        valid_r;
  word_t       data_r;
  kind_e       kind_r;
  raw_reason_e reason_r;
  logic        spare_valid_r;
  word_t       spare_data_r;
  kind_e       spare_kind_r;
  raw_reason_e spare_reason_r;
  logic        word_in;
  word_t       in_data;
  kind_e       in_kind;
  raw_reason_e in_reason;
  logic        port_free;
  logic        transfer;

  assign load      = !spare_valid_r;
  assign word_in   = hdr_pop || item_take;
  assign port_free = !valid_r || i_ready;

  // due header, else encoder word, else idle fill
  always_comb begin
    if (hdr_due) begin
      in_data   = hdr_word;
      in_kind   = KIND_CONTROL;
      in_reason = RAW_NONE;
    end else if (i_item_valid) begin
      in_data   = i_item_data;
      in_kind   = i_item_kind;
      in_reason = i_item_reason;
    end else begin
      in_data   = '0;
      in_kind   = KIND_CONTROL;
      in_reason = RAW_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= 1'b0;
      data_r        <= '0;
      kind_r        <= KIND_CONTROL;
      reason_r      <= RAW_NONE;
      spare_valid_r <= 1'b0;
    end else begin
      valid_r <= 1'b1;
      if (port_free) begin
        spare_valid_r <= 1'b0;
        if (spare_valid_r) begin
          data_r   <= spare_data_r;
          kind_r   <= spare_kind_r;
          reason_r <= spare_reason_r;
        end else begin
          data_r   <= in_data;
          kind_r   <= in_kind;
          reason_r <= in_reason;
        end
      end else if (word_in) begin
        spare_valid_r <= 1'b1;
      end
    end
  end

  // spare payload, not reset
  always_ff @(posedge i_clk) begin
    if (word_in) begin
      spare_data_r   <= in_data;
      spare_kind_r   <= in_kind;
      spare_reason_r <= in_reason;
    end
  end

  // gated so that the first cycle of a reset already shows no word
  assign o_valid              = valid_r && i_rst_n;
  assign o_data               = data_r;
  assign o_kind               = kind_r;

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  assign transfer             = o_valid && i_ready;

  assign o_count_cluster      = transfer && (kind_r == KIND_CLUSTER);
  assign o_count_raw_error    = transfer && (kind_r == KIND_RECORD) && (reason_r == RAW_ERROR);
  assign o_count_raw_disabled = transfer && (kind_r == KIND_RECORD) && (reason_r == RAW_DISABLED);
  assign o_count_raw_fallback = transfer && (kind_r == KIND_RECORD) && (reason_r == RAW_FALLBACK);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Tags are compared modulo their width, and any distance under half the
  // range counts as not behind.
  localparam load_seq_t TAG_SPAN = load_seq_t'(2 ** (LOAD_SEQ_W - 1));

  load_seq_t last_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_tag_r <= '0;
    else if (hdr_push) last_tag_r <= i_hdr_tag;
  end

  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid);

  a_valid_after_reset :
  assert property (@(posedge i_clk) (i_rst_n && $past(i_rst_n)) |-> o_valid);

  a_hold_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> ($stable(
      o_data
  ) && $stable(
      o_kind
  )));

  a_idle_word_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && (o_kind == KIND_CONTROL) && (header_type_e'(o_data[WORD_W-1-:2]) == HDR_IDLE)) |->
      (o_data == '0));

  a_kind_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> ((o_kind == KIND_RECORD) || (o_kind == KIND_CONTROL) || (o_kind == KIND_CLUSTER)));

  a_item_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_valid |-> ((i_item_kind == KIND_RECORD) || (i_item_kind == KIND_CLUSTER)));

  a_spare_behind_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_valid_r |-> valid_r);

  a_spare_only_when_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (word_in && !port_free) |-> !spare_valid_r);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_push |-> !hdr_full);

  a_queue_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_pop |-> !hdr_empty);

  // Any number of loads can close between two headers, so tags are ordered
  // only among the headers held at one time.
  a_tags_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hdr_push && !hdr_empty) |-> (load_seq_t'(i_hdr_tag - last_tag_r) < TAG_SPAN));

  a_loads_behind_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !hdr_empty |-> (load_seq_t'(hdr_tag - loads_done_r) < TAG_SPAN));

  a_loads_behind_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hdr_push |-> (load_seq_t'(i_hdr_tag - loads_done_r) < TAG_SPAN));

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_item_valid && !o_item_ready) |=>
      (i_item_valid && $stable(
      i_item_data
  ) && $stable(
      i_item_kind
  ) && $stable(
      i_item_end
  )));
`endif

endmodule
