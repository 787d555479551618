// =============================================================================
// dmp_fv_cf_top_checks.sv : header order, tag range and handover latency
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifdef FORMAL
`define CF_CHECK(label, expr) always_comb label : assert (expr);
`else
`define CF_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif

// Bound into every dmp_cluster_finder for simulation and read by the proof,
// so each assertion is one expression.
module dmp_fv_cf_top_checks
  import dmp_cf_pkg::*;
#(
    parameter  int LOAD_ENTRIES       = LOAD_MAX,
    parameter  int ENCODE_QUEUE_DEPTH = ENCODE_DEPTH,
    parameter  int HDR_QUEUE_DEPTH    = HDR_DEPTH,
    localparam int HDR_REF_DEPTH      = 2 ** $clog2(HDR_QUEUE_DEPTH + 4),
    localparam int HDR_REF_W          = $clog2(HDR_REF_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ports
    input logic  i_valid,
    input logic  o_ready,
    input word_t i_data,
    input logic  i_ctrl,
    input logic  o_valid,
    input logic  i_ready,
    input word_t o_data,
    input kind_e o_kind,

    // walk to encoder
    input logic walk_valid,
    input logic walk_ready,
    input logic walk_first,
    input logic walk_end,

    // output unit
    input logic      hdr_queued,
    input load_seq_t hdr_head_tag,
    input load_seq_t loads_done
);

  // Loads closed behind a queued header keep records in the input buffer,
  // the banks, the encoder's record queue or its output register.
  localparam int LOADS_MAX = 2 + NUM_BANKS + ENCODE_QUEUE_DEPTH + 1;
  localparam int TAG_SPAN = 2 ** (LOAD_SEQ_W - 1);

  // handover bound of the datasheet
  localparam int HANDOVER_LATENCY = 6;

  localparam int LOAD_COUNT_W = $clog2(LOAD_ENTRIES + 1);
  localparam int WAIT_W = $clog2(HANDOVER_LATENCY + 2);

  typedef logic [HDR_REF_W-1:0] hdr_ptr_t;
  typedef logic [HDR_REF_W:0] hdr_count_t;

  // ---------------------------------------------------------------------------
  // Input port
  // ---------------------------------------------------------------------------
  logic                    port_take;
  logic                    port_record;
  logic                    port_header;
  logic                    port_closes;
  logic                    out_take;
  logic                    out_header;
  logic [LOAD_COUNT_W-1:0] port_count_r;
  load_seq_t               loads_closed_r;

  assign port_take   = i_valid && o_ready;
  assign port_record = !i_ctrl;
  assign port_header = i_ctrl && (header_type_e'(i_data[WORD_W-1-:2]) != HDR_IDLE);
  assign port_closes = port_take && (port_record ?
      (port_count_r == LOAD_COUNT_W'(LOAD_ENTRIES - 1)) : (port_count_r != '0));
  assign out_take    = o_valid && i_ready;
  assign out_header  = out_take && (o_kind == KIND_CONTROL) && (o_data != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_count_r   <= '0;
      loads_closed_r <= '0;
    end else begin
      if (port_take) begin
        port_count_r <= (port_record && !port_closes) ? port_count_r + LOAD_COUNT_W'(1) : '0;
      end
      loads_closed_r <= loads_closed_r + load_seq_t'(port_closes);
    end
  end

  // ---------------------------------------------------------------------------
  // Header order
  // ---------------------------------------------------------------------------
  // Headers are queued here as they transfer at the input, and each header
  // sent must be the oldest.
  word_t      [HDR_REF_DEPTH-1:0] hdr_ref_r;
  hdr_ptr_t                       hdr_head_r;
  hdr_count_t                     hdr_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_head_r <= '0;
      hdr_used_r <= '0;
    end else begin
      hdr_head_r <= hdr_head_r + hdr_ptr_t'(out_header);
      hdr_used_r <= hdr_used_r + hdr_count_t'(port_take && port_header) - hdr_count_t'(out_header);
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_take && port_header) hdr_ref_r[hdr_head_r+hdr_ptr_t'(hdr_used_r)] <= i_data;
  end

  `CF_CHECK(a_header_in_order, !i_rst_n || !out_header || ((hdr_used_r != '0) &&
            (o_data == hdr_ref_r[hdr_head_r])))

  `CF_CHECK(a_header_room, !i_rst_n || !(port_take && port_header) ||
            (32'(hdr_used_r) < HDR_REF_DEPTH))

  // ---------------------------------------------------------------------------
  // Tag range
  // ---------------------------------------------------------------------------
  `CF_CHECK(a_loads_in_flight, !i_rst_n || (32'(load_seq_t'(loads_closed_r - loads_done)) <=
            LOADS_MAX))

  `CF_CHECK(a_head_tag_range, !i_rst_n || !hdr_queued || ((load_seq_t'(
            hdr_head_tag - loads_done) <= load_seq_t'(loads_closed_r - loads_done)) &&
            (32'(load_seq_t'(hdr_head_tag - loads_done)) < TAG_SPAN)))

  // ---------------------------------------------------------------------------
  // Handover latency
  // ---------------------------------------------------------------------------
  // The next load to start waits once it is closed at the input and the load
  // before it has been handed over whole. The count holds only while the
  // encoder takes every entry offered.
  logic                         walk_take;
  logic                         walk_load_first;
  logic                         walk_between_r;
  load_seq_t                    loads_started_r;
  logic                         waiting;
  logic                         stalled_r;
  logic      [    WAIT_W-1:0]  wait_r;

  assign walk_take       = walk_valid && walk_ready;
  assign walk_load_first = walk_take && walk_between_r;
  assign waiting         = (loads_closed_r != loads_started_r) && walk_between_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_between_r  <= 1'b1;
      loads_started_r <= '0;
      stalled_r       <= 1'b0;
      wait_r          <= '0;
    end else begin
      if (walk_take) walk_between_r <= walk_end;
      loads_started_r <= loads_started_r + load_seq_t'(walk_load_first);
      if (!waiting || walk_load_first) begin
        stalled_r <= 1'b0;
        wait_r    <= '0;
      end else begin
        stalled_r <= stalled_r || (walk_valid && !walk_ready);
        if (wait_r != '1) wait_r <= wait_r + WAIT_W'(1);
      end
    end
  end

  `CF_CHECK(a_handover_latency, !i_rst_n || !waiting || stalled_r || (walk_valid && !walk_ready) ||
            (32'(wait_r) < HANDOVER_LATENCY))

  `CF_CHECK(a_handover_first, !i_rst_n || !walk_load_first || walk_first)

endmodule

`undef CF_CHECK
