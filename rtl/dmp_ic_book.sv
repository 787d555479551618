// =============================================================================
// dmp_ic_book.sv : calibration booking and pairing of one sector
// =============================================================================

module dmp_ic_book
  import dmp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // extractor events with the calibration span of their raw cycle
    input edges_t i_edges,
    input logic   i_gate,

    // booked words
    output logic     o_head_valid,
    output booking_t o_head,
    input  logic     i_pop,

    output logic [1:0] o_skips,
    output logic       o_busy
);

  // A reference edge in cycle c is judged against cycles c-4 to c+4, which
  // hold every bin within 64 of it. Slot 0 is the newest cycle.
  localparam int SPAN = 4;
  localparam int SLOTS = 2 * SPAN + 1;
  localparam int CENTER = SPAN;
  localparam int TIME_W = $clog2(SLOTS);
  localparam int QUEUE_DEPTH = 2;
  localparam int BOOKING_W = $bits(booking_t);

  // ---------------------------------------------------------------------------
  // Event window
  // ---------------------------------------------------------------------------
  edges_t [SLOTS-1:0] window_r;
  logic   [SLOTS-1:0] gate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int line = 0; line < NUM_LINES; line++) window_r[slot][line].valid <= 1'b0;
      end
    end else begin
      gate_r   <= {gate_r[SLOTS-2:0], i_gate};
      window_r <= {window_r[SLOTS-2:0], i_edges};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: booking and earliest edge of each line
  // ---------------------------------------------------------------------------
  edge_t             center;
  logic              neighbour;
  logic              consider;
  logic              book_a;
  logic  [BIN_W-1:0] ref_bin;

  assign center  = window_r[CENTER][LINE_REF];
  assign ref_bin = center.bin;

  // Slots 1 to 3 and 5 to 7 lie within 63 bins of any centre bin. The end
  // slots are within 64 bins only on the near side of the centre bin.
  always_comb begin
    neighbour = 1'b0;
    for (int slot = 1; slot < SLOTS - 1; slot++) begin
      if (slot != CENTER && window_r[slot][LINE_REF].valid) neighbour = 1'b1;
    end
    if (window_r[0][LINE_REF].valid && (window_r[0][LINE_REF].bin <= ref_bin)) neighbour = 1'b1;
    if (window_r[SLOTS-1][LINE_REF].valid && (window_r[SLOTS-1][LINE_REF].bin >= ref_bin)) begin
      neighbour = 1'b1;
    end
  end

  assign consider = center.valid && gate_r[CENTER];
  assign book_a   = consider && !center.multi && !neighbour;

  // earliest edge, as a time slot counted from the oldest cycle
  logic [NUM_DATA_LINES-1:0]             pick_hit;
  logic [NUM_DATA_LINES-1:0][TIME_W-1:0] pick_time;
  logic [NUM_DATA_LINES-1:0][ BIN_W-1:0] pick_bin;

  always_comb begin
    for (int line = 0; line < NUM_DATA_LINES; line++) begin
      pick_hit[line]  = 1'b0;
      pick_time[line] = '0;
      pick_bin[line]  = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [BIN_W-1:0] bin;
        logic             in_span;
        bin     = window_r[slot][line+1].bin;
        in_span = window_r[slot][line+1].valid;
        if (slot == 0 && bin > ref_bin) in_span = 1'b0;
        if (slot == SLOTS - 1 && bin < ref_bin) in_span = 1'b0;
        // newest first, so the oldest edge in the window is kept
        if (in_span) begin
          pick_hit[line]  = 1'b1;
          pick_time[line] = TIME_W'(SLOTS - 1 - slot);
          pick_bin[line]  = bin;
        end
      end
    end
  end

  logic                                  book_a_r;
  logic                                  skip_a_r;
  logic [         BIN_W-1:0]             ref_bin_a_r;
  logic [NUM_DATA_LINES-1:0]             hit_a_r;
  logic [NUM_DATA_LINES-1:0][TIME_W-1:0] time_a_r;
  logic [NUM_DATA_LINES-1:0][ BIN_W-1:0] bin_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_a_r <= 1'b0;
      skip_a_r <= 1'b0;
    end else begin
      book_a_r <= book_a;
      skip_a_r <= consider && !book_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (book_a) begin
      ref_bin_a_r <= ref_bin;
      hit_a_r     <= pick_hit;
      time_a_r    <= pick_time;
      bin_a_r     <= pick_bin;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: histogram bin
  // ---------------------------------------------------------------------------
  // {time, bin} is the edge's bin counted from the oldest cycle, and the
  // reference sits at 64 + ref_bin, so bin + 31 = {time, bin} - ref_bin - 33.
  localparam int POS_W = TIME_W + BIN_W + 1;
  localparam logic [POS_W-1:0] POS_SHIFT = POS_W'(SPAN * BINS_PER_CYCLE - HIST_CENTER);
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(HIST_EARLY - 1);

  booking_t booking;

  always_comb begin
    booking.hit = hit_a_r;
    for (int line = 0; line < NUM_DATA_LINES; line++) begin
      logic [POS_W-1:0] pos;
      pos = {1'b0, time_a_r[line], bin_a_r[line]} - POS_SHIFT - POS_W'(ref_bin_a_r);
      if (pos[POS_W-1]) booking.bin[line] = HIST_BIN_W'(HIST_EARLY);
      else if (pos > POS_LAST) booking.bin[line] = HIST_BIN_W'(HIST_LATE);
      else booking.bin[line] = HIST_BIN_W'(pos);
    end
  end

  logic     book_b_r;
  booking_t booking_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) book_b_r <= 1'b0;
    else book_b_r <= book_a_r;
  end

  always_ff @(posedge i_clk) begin
    if (book_a_r) booking_b_r <= booking;
  end

  // ---------------------------------------------------------------------------
  // Queue of booked words
  // ---------------------------------------------------------------------------
  logic queue_full;
  logic queue_empty;
  logic push;
  logic drop;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  assign push = book_b_r && !queue_full;
  assign drop = book_b_r && queue_full;

  dmp_fifo #(
      .WIDTH(BOOKING_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (booking_b_r),
      .o_full (queue_full),
      .i_pop  (i_pop),
      .o_data (o_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_head_valid = !queue_empty;
  assign o_skips      = {1'b0, skip_a_r} + {1'b0, drop};
  assign o_busy       = (|gate_r[CENTER:0]) || book_a_r || book_b_r || !queue_empty;

  logic unused_signals;
  assign unused_signals = ^queue_count;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // booked references are more than 64 bins apart
  a_booked_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) book_a |=> !book_a [* 3]);

  a_pop_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid);

  a_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(book_a_r && skip_a_r));
`endif

endmodule
