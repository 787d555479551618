// =============================================================================
// dmp_cf_input.sv : input buffer, load open and close, CTRL capture
// =============================================================================

module dmp_cf_input
  import dmp_cf_pkg::*;
#(
  parameter  int LOAD_ENTRIES  = LOAD_MAX,
  localparam int ENTRY_INDEX_W = $clog2(LOAD_ENTRIES)
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  // input port
  input  logic        i_valid,
  output logic        o_ready,
  input  word_t       i_data,
  input  logic        i_ctrl,

  // CTRL in force
  input  cf_cfg_t     i_cfg,

  // records to the table
  output logic        o_rec_valid,
  input  logic        i_rec_ready,
  output record_t     o_rec,
  output cf_cfg_t     o_rec_cfg,
  output logic        o_rec_last,
  output logic        o_close,

  // headers to the output
  output logic        o_hdr_valid,
  input  logic        i_hdr_ready,
  output word_t       o_hdr,
  output load_seq_t   o_hdr_tag,

  // status and counter events
  output logic        o_load_open,
  output logic        o_count_record,
  output logic        o_count_header,
  output logic        o_count_cut,
  output logic        o_count_stall
);

  localparam int BUF_DEPTH = 2;

  // one word held between the port and the table or header queue
  typedef struct packed {
    word_t     data;
    logic      record;
    logic      header;
    logic      last;
    logic      closes;
    cf_cfg_t   cfg;
    load_seq_t tag;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Port side load tracking
  // ---------------------------------------------------------------------------
  // Loads are opened, cut and closed here as words transfer, so that the CTRL
  // value a load captures does not depend on how long its words wait.
  logic                 port_take;
  logic                 port_record;
  logic                 port_header;
  logic                 port_open;
  logic                 port_opens;
  logic                 port_last;
  logic                 port_closes;
  logic [ENTRY_INDEX_W-1:0] port_count_r;
  cf_cfg_t              port_cfg_r;
  load_seq_t            port_seq_r;
  load_seq_t            port_seq_nxt;
  slot_t                slot_in;
  logic                 ready_r;

  assign port_take    = i_valid && o_ready;
  assign port_record  = !i_ctrl;
  assign port_header  = i_ctrl && (i_data[WORD_W-1-:2] != HDR_IDLE);
  assign port_open    = (port_count_r != '0);
  assign port_opens   = port_record && !port_open;
  assign port_last    = port_record && (port_count_r == ENTRY_INDEX_W'(LOAD_ENTRIES - 1));
  assign port_closes  = !port_record && port_open;

  assign port_seq_nxt = port_seq_r + LOAD_SEQ_W'(port_last || port_closes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_count_r <= '0;
      port_cfg_r   <= CFG_RESET;
      port_seq_r   <= '0;
    end else if (port_take) begin
      // the count wraps to 0 after the last record of a load
      port_count_r <= port_record ? port_count_r + ENTRY_INDEX_W'(1) : '0;
      if (port_opens) port_cfg_r <= i_cfg;
      port_seq_r <= port_seq_nxt;
    end
  end

  always_comb begin
    slot_in.data   = i_data;
    slot_in.record = port_record;
    slot_in.header = port_header;
    slot_in.last   = port_last;
    slot_in.closes = port_closes;
    slot_in.cfg    = port_opens ? i_cfg : port_cfg_r;
    slot_in.tag    = port_seq_nxt;
  end

  // ---------------------------------------------------------------------------
  // Two-word buffer
  // ---------------------------------------------------------------------------
  // Slot 0 is the head, so every output to the table and the header queue
  // comes straight from flops.
  slot_t [BUF_DEPTH-1:0] slot_r;
  slot_t [BUF_DEPTH-1:0] slot_nxt;
  logic  [BUF_DEPTH-1:0] held_r;
  logic  [BUF_DEPTH-1:0] held_nxt;
  slot_t                 head;
  logic                  head_valid;
  logic                  pop;

  assign head       = slot_r[0];
  assign head_valid = held_r[0];

  always_comb begin
    // idle words leave at once
    pop      = head_valid && (head.record ? i_rec_ready : (head.header ? i_hdr_ready : 1'b1));
    slot_nxt = slot_r;
    held_nxt = held_r;

    if (pop) begin
      slot_nxt[0] = slot_r[1];
      held_nxt    = {1'b0, held_r[1]};
    end

    if (port_take) begin
      if (!held_nxt[0]) begin
        slot_nxt[0] = slot_in;
        held_nxt[0] = 1'b1;
      end else begin
        slot_nxt[1] = slot_in;
        held_nxt[1] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      ready_r <= 1'b1;
    end else begin
      held_r  <= held_nxt;
      ready_r <= !held_nxt[BUF_DEPTH-1];
    end
  end

  // payload, not reset
  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
  end

  // gated so that the first cycle of a reset already takes no word
  assign o_ready = ready_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Head
  // ---------------------------------------------------------------------------
  // A header closes its load in its first cycle at the head, whether or not
  // the header queue has room, and then waits there for the queue.
  logic closed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= 1'b0;
    end else begin
      closed_r <= !pop && (closed_r || o_close);
    end
  end

  assign o_rec_valid = head_valid && head.record;
  assign o_rec       = record_t'(head.data);
  assign o_rec_cfg   = head.cfg;
  assign o_rec_last  = head.last;
  assign o_close     = head_valid && head.closes && !closed_r;

  assign o_hdr_valid = head_valid && head.header;
  assign o_hdr       = head.data;
  assign o_hdr_tag   = head.tag;

  // ---------------------------------------------------------------------------
  // Open loads
  // ---------------------------------------------------------------------------
  // Counts loads opened at the port and not yet closed at the head. There are
  // at most two, because a second load can only open behind the word that
  // closes the first.
  logic [1:0] open_count_r;
  logic       head_closes;

  assign head_closes = o_close || (o_rec_valid && i_rec_ready && o_rec_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
    end else begin
      open_count_r <= open_count_r + 2'(port_take && port_opens) - 2'(head_closes);
    end
  end

  assign o_load_open = (open_count_r != '0);

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  assign o_count_record = port_take && port_record;
  assign o_count_header = port_take && port_header;
  assign o_count_cut    = port_take && port_last;
  assign o_count_stall  = i_valid && !ready_r && i_rst_n;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_take |-> !held_r[BUF_DEPTH-1]);

  a_held_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[1] |-> held_r[0]);

  a_close_not_with_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_close && o_rec_valid));

  a_close_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |=> !o_close);

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rec_valid && !i_rec_ready) |=>
      (o_rec_valid && $stable(
      o_rec
  ) && $stable(
      o_rec_cfg
  ) && $stable(
      o_rec_last
  )));

  a_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hdr_valid && !i_hdr_ready) |=> (o_hdr_valid && $stable(
      o_hdr
  ) && $stable(
      o_hdr_tag
  )));

  a_header_closed_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hdr_valid && head.closes) |-> (o_close || closed_r));

  a_open_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count_r <= 2'(BUF_DEPTH));

  a_no_close_without_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_closes |-> (open_count_r != '0));
`endif

endmodule
