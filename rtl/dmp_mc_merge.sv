// =============================================================================
// dmp_mc_merge.sv : event merge of the chip fragments
// =============================================================================

module dmp_mc_merge
  import dmp_mc_pkg::*;
#(
  parameter int NUM_CHIPS = NUM_CHIPS_MAX
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic [NUM_CHIPS-1:0] i_chip_en,
  input logic [NUM_CHIPS-1:0] i_chip_down,

  // head of the trigger queue
  input  logic                   i_head_valid,
  input  trig_id_t               i_head_id,
  input  logic                   i_head_trig_lost,
  input  logic                   i_head_expired,
  output logic                   o_head_pop,
  input  logic     [NUM_IDS-1:0] i_id_map,

  // descriptor queues
  input  logic        [NUM_CHIPS-1:0] i_desc_valid,
  input  descriptor_t [NUM_CHIPS-1:0] i_desc,
  output logic        [NUM_CHIPS-1:0] o_desc_pop,
  output logic        [NUM_CHIPS-1:0] o_flush,

  // chip buffer reads and skips
  output logic     [NUM_CHIPS-1:0] o_read,
  input  logic     [NUM_CHIPS-1:0] i_read_ready,
  input  logic     [NUM_CHIPS-1:0] i_read_valid,
  input  word_t    [NUM_CHIPS-1:0] i_read_data,
  output logic     [NUM_CHIPS-1:0] o_skip,
  output buf_len_t [NUM_CHIPS-1:0] o_skip_length,

  output merge_events_t [NUM_CHIPS-1:0] o_events,

  // payload to the framer
  output logic  o_valid,
  input  logic  i_ready,
  output word_t o_data
);

  // Read data is taken on i_read_valid, so the latency only sizes the output
  // queue: one word per cycle needs the reads in flight, the return register
  // and the word being taken to fit.
  localparam int READ_LATENCY = 1;
  localparam int OUT_DEPTH = READ_LATENCY + 3;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int CHIP_INDEX_W = (NUM_CHIPS > 1) ? $clog2(NUM_CHIPS) : 1;

  typedef logic [NUM_CHIPS-1:0] chips_t;
  typedef logic [CHIP_INDEX_W-1:0] chip_index_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_DECIDE,
    S_COPY,
    S_WAIT_POP
  } state_e;

  function automatic chips_t lowest_chip(chips_t chips);
    chips_t below;
    below = chips;
    for (int level = 0; level < CHIP_INDEX_W; level++) below |= below << (1 << level);
    return chips & ~(below << 1);
  endfunction

  function automatic chip_index_t chip_index(chips_t onehot);
    chip_index_t index;
    index = '0;
    for (int chip = 0; chip < NUM_CHIPS; chip++) begin
      if (onehot[chip]) index |= CHIP_INDEX_W'(chip);
    end
    return index;
  endfunction

  state_e                   state_r;
  chips_t                   enabled_r;
  logic   [            3:0] blocks_r;
  logic                     start;

  // output queue
  logic                     out_push;
  logic   [       WORD_W:0] out_push_data;
  logic                     out_full;
  logic                     out_empty;
  logic   [       WORD_W:0] out_head;
  logic   [OUT_COUNT_W-1:0] out_count;
  logic                     out_take;
  logic   [OUT_COUNT_W-1:0] in_flight_r;

  assign start = (state_r == S_IDLE) && i_head_valid;

  // ===========================================================================
  // Decisions
  // ===========================================================================
  // Every enabled chip is classified in parallel in each cycle of the
  // decision phase until it is decided. A popped descriptor takes two cycles
  // to leave the queue, so the chip is not examined in the cycle of its pop.
  chips_t                        decided_r;
  chips_t                        empty_r;
  chip_flags_t   [NUM_CHIPS-1:0] flags_r;
  buf_len_t      [NUM_CHIPS-1:0] length_r;
  chips_t                        desc_pop_r;
  chips_t                        skip_r;
  buf_len_t      [NUM_CHIPS-1:0] skip_length_r;
  merge_events_t [NUM_CHIPS-1:0] events_r;
  chips_t                        flush_r;

  chips_t                        examine;
  chips_t                        take;
  chips_t                        decide;
  chips_t                        pop_now;
  chips_t                        skip_now;
  chip_flags_t   [NUM_CHIPS-1:0] flags_now;
  merge_events_t [NUM_CHIPS-1:0] events_now;
  logic                          all_decided;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_decide
    logic queued;
    logic match;
    logic stale;
    logic drop_stale;
    logic missing;
    logic drop_here;
    logic drop_behind;
    logic no_link;
    logic late;

    assign examine[chip] = (state_r == S_DECIDE) && enabled_r[chip] && !decided_r[chip] &&
        !desc_pop_r[chip];

    assign queued = i_id_map[i_desc[chip].trig_id];
    assign match = (i_desc[chip].trig_id == i_head_id);

    assign stale = i_desc_valid[chip] && !queued && !i_desc[chip].drop;
    assign drop_stale = i_desc_valid[chip] && !queued && i_desc[chip].drop;
    assign take[chip] = i_desc_valid[chip] && queued && match && !i_desc[chip].drop;
    assign missing = i_desc_valid[chip] && queued && !match && !i_desc[chip].drop;
    assign drop_here = i_desc_valid[chip] && queued && match && i_desc[chip].drop;
    assign drop_behind = i_desc_valid[chip] && queued && !match && i_desc[chip].drop;
    assign no_link = !i_desc_valid[chip] && i_chip_down[chip];
    assign late = !i_desc_valid[chip] && !i_chip_down[chip] && i_head_expired;

    assign decide[chip] = examine[chip] &&
        (take[chip] || missing || drop_here || drop_behind || no_link || late);
    assign pop_now[chip] = examine[chip] && (stale || drop_stale || take[chip] || drop_here);
    assign skip_now[chip] = examine[chip] && stale;

    always_comb begin
      flags_now[chip]           = '0;
      flags_now[chip].stale     = stale;
      flags_now[chip].missing   = missing;
      flags_now[chip].late      = late;
      flags_now[chip].link      = no_link;
      flags_now[chip].truncated = drop_here || drop_behind;
    end

    assign events_now[chip] = '{stale: stale, missing: missing, late: late};
  end

  assign all_decided = &(decided_r | ~enabled_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r  <= '0;
      decided_r  <= '0;
      empty_r    <= '0;
      flags_r    <= '0;
      desc_pop_r <= '0;
      skip_r     <= '0;
      events_r   <= '0;
      flush_r    <= '0;
      blocks_r   <= '0;
    end else begin
      flush_r <= start ? ~i_chip_en : '0;
      if (start) begin
        enabled_r <= i_chip_en;
        blocks_r  <= 4'($countones(i_chip_en));
        decided_r <= '0;
        empty_r   <= '0;
        flags_r   <= '0;
      end else begin
        decided_r <= decided_r | decide;
        empty_r   <= empty_r | (decide & ~take);
        for (int chip = 0; chip < NUM_CHIPS; chip++) begin
          if (examine[chip]) flags_r[chip] <= flags_r[chip] | flags_now[chip];
        end
      end
      desc_pop_r <= pop_now;
      skip_r     <= skip_now;
      for (int chip = 0; chip < NUM_CHIPS; chip++) begin
        events_r[chip] <= examine[chip] ? events_now[chip] : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int chip = 0; chip < NUM_CHIPS; chip++) begin
      skip_length_r[chip] <= i_desc[chip].length;
      if (examine[chip] && take[chip]) length_r[chip] <= i_desc[chip].length;
    end
  end

  assign o_desc_pop    = desc_pop_r;
  assign o_skip        = skip_r;
  assign o_skip_length = skip_length_r;
  assign o_events      = events_r;
  assign o_flush       = flush_r;

  // ===========================================================================
  // Event header
  // ===========================================================================
  logic          header_push;
  event_header_t event_header;

  assign header_push = (state_r == S_DECIDE) && all_decided;

  always_comb begin
    event_header           = '0;
    event_header.marker    = EVENT_MARKER;
    event_header.trig_id   = i_head_id;
    event_header.trig_lost = i_head_trig_lost;
    event_header.empty     = NUM_CHIPS_MAX'(empty_r & enabled_r);
    event_header.blocks    = blocks_r;
  end

  // ===========================================================================
  // Block copy
  // ===========================================================================
  // Blocks go out in chip order. An empty block is its chip header alone.
  // A fragment is read word by word from its buffer, and its reserved first
  // word becomes the chip header. The next block waits until every read of
  // the block before has returned, so the words stay in order.
  chips_t         remaining_r;
  logic           copy_active_r;
  chips_t         copy_chip_r;
  buf_len_t       read_left_r;
  buf_len_t       return_left_r;
  logic           return_first_r;
  logic           return_valid_r;
  word_t          return_data_r;
  logic           reference_valid_r;
  bcid_t          reference_r;

  chips_t         pick;
  chip_index_t    pick_index;
  chip_index_t    copy_index;
  logic           room;
  logic           block_push;
  chip_header_t   empty_header;
  logic           copy_start;
  logic           read_accept;
  logic           return_valid;
  word_t          return_data;
  stored_header_t stored;
  bcid_t          window_start;
  logic           has_crossings;
  chip_header_t   fragment_header;
  logic           return_last;
  logic           event_last;

  assign pick = lowest_chip(remaining_r);
  assign pick_index = chip_index(pick);
  assign copy_index = chip_index(copy_chip_r);
  assign room = (out_count + in_flight_r) < OUT_COUNT_W'(OUT_DEPTH);

  assign block_push = (state_r == S_COPY) && !copy_active_r && (remaining_r != '0) &&
      |(pick & empty_r) && (in_flight_r == '0) && room;
  assign copy_start = (state_r == S_COPY) && !copy_active_r && (remaining_r != '0) &&
      !(|(pick & empty_r)) && (in_flight_r == '0);

  always_comb begin
    empty_header        = '0;
    empty_header.marker = CHIP_MARKER;
    empty_header.chip   = CHIP_W'(pick_index);
    empty_header.flags  = flags_r[pick_index];
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_read
    assign o_read[chip] = copy_active_r && copy_chip_r[chip] && (read_left_r != '0) && room;
  end

  assign read_accept  = |(o_read & i_read_ready);
  assign return_valid = |(i_read_valid & copy_chip_r);
  assign return_data  = i_read_data[copy_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      return_valid_r <= 1'b0;
    end else begin
      return_valid_r <= copy_active_r && return_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (return_valid) return_data_r <= return_data;
  end

  // ---------------------------------------------------------------------------
  // Chip header of a fragment and BCID reference
  // ---------------------------------------------------------------------------
  assign stored        = stored_header_t'(return_data_r);
  assign window_start  = stored.bcid - bcid_t'(stored.first_win);
  assign has_crossings = (stored.crossings != '0);

  logic unused_stored;
  assign unused_stored = ^{stored.reserved_marker, stored.reserved_chip, stored.reserved};

  always_comb begin
    fragment_header = '0;
    fragment_header.marker = CHIP_MARKER;
    fragment_header.chip = CHIP_W'(copy_index);
    fragment_header.flags = stored.flags | flags_r[copy_index];
    fragment_header.flags.bcid = has_crossings && reference_valid_r &&
        (window_start != reference_r);
    fragment_header.bcid = stored.bcid;
    fragment_header.crossings = stored.crossings;
  end

  assign return_last = (return_left_r == buf_len_t'(1));
  assign event_last  = ((remaining_r & ~copy_chip_r) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remaining_r       <= '0;
      copy_active_r     <= 1'b0;
      copy_chip_r       <= '0;
      read_left_r       <= '0;
      return_left_r     <= '0;
      return_first_r    <= 1'b0;
      reference_valid_r <= 1'b0;
      reference_r       <= '0;
    end else begin
      if (header_push) begin
        remaining_r       <= enabled_r;
        reference_valid_r <= 1'b0;
      end else if (block_push) begin
        remaining_r <= remaining_r & ~pick;
      end else if (return_valid_r && return_last) begin
        remaining_r <= remaining_r & ~copy_chip_r;
      end

      if (copy_start) begin
        copy_active_r  <= 1'b1;
        copy_chip_r    <= pick;
        read_left_r    <= length_r[pick_index];
        return_left_r  <= length_r[pick_index];
        return_first_r <= 1'b1;
      end else begin
        if (read_accept) read_left_r <= read_left_r - 1'b1;
        if (return_valid_r) begin
          return_left_r  <= return_left_r - 1'b1;
          return_first_r <= 1'b0;
          if (return_last) copy_active_r <= 1'b0;
        end
      end

      if (return_valid_r && return_first_r && has_crossings && !reference_valid_r) begin
        reference_valid_r <= 1'b1;
        reference_r       <= window_start;
      end
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  always_comb begin
    out_push      = 1'b0;
    out_push_data = '0;
    if (header_push) begin
      out_push      = 1'b1;
      out_push_data = {enabled_r == '0, word_t'(event_header)};
    end else if (block_push) begin
      out_push      = 1'b1;
      out_push_data = {remaining_r == pick, word_t'(empty_header)};
    end else if (return_valid_r) begin
      out_push = 1'b1;
      out_push_data = {
        return_last && event_last, return_first_r ? word_t'(fragment_header) : return_data_r
      };
    end
  end

  dmp_fifo #(
      .WIDTH(WORD_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_push_data),
      .o_full (out_full),
      .i_pop  (out_take),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_valid  = !out_empty;
  assign o_data   = out_head[WORD_W-1:0];
  assign out_take = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      in_flight_r <= in_flight_r + OUT_COUNT_W'(read_accept) - OUT_COUNT_W'(return_valid_r);
    end
  end

  // ===========================================================================
  // Event sequence
  // ===========================================================================
  // The trigger queue pops in the cycle after the last word is taken, and its
  // new head is seen here in the cycle after that, when the next event starts.
  logic head_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_pop_r <= 1'b0;
    end else begin
      head_pop_r <= out_take && out_head[WORD_W];
    end
  end

  assign o_head_pop = head_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE:   if (start) state_r <= S_DECIDE;
        S_DECIDE: if (header_push) state_r <= (enabled_r == '0) ? S_WAIT_POP : S_COPY;
        S_COPY:   if (out_push && out_push_data[WORD_W]) state_r <= S_WAIT_POP;
        default:  if (head_pop_r) state_r <= S_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic     [3:0] check_blocks_r;
  logic     [1:0] check_headers_r;
  logic     [1:0] check_lasts_r;
  buf_len_t       check_reads_r;
  chips_t         check_take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      check_blocks_r  <= '0;
      check_headers_r <= '0;
      check_lasts_r   <= '0;
    end else begin
      if (block_push || (return_valid_r && return_first_r)) check_blocks_r <= check_blocks_r + 1'b1;
      if (header_push) check_headers_r <= check_headers_r + 1'b1;
      if (out_push && out_push_data[WORD_W]) check_lasts_r <= check_lasts_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || copy_start) check_reads_r <= '0;
    else if (read_accept) check_reads_r <= check_reads_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) check_take_r <= '0;
    else check_take_r <= check_take_r | (examine & take);
  end

  a_payload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full);

  a_one_push_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {header_push, block_push, return_valid_r}
  ));

  a_in_flight_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_count + in_flight_r <= OUT_COUNT_W'(OUT_DEPTH));

  a_pop_with_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_desc_pop & ~i_desc_valid) == '0);

  a_descriptor_used_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_desc_pop & $past(o_desc_pop)) == '0);

  a_skip_with_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_skip & ~o_desc_pop) == '0);

  a_enabled_chips_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_desc_pop | o_read) & ~enabled_r) == '0);

  a_flush_disabled_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_flush & enabled_r) == '0);

  a_one_chip_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_read));

  a_read_within_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_read != '0 |-> check_reads_r < length_r[copy_index]);

  a_reads_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    return_valid_r && return_last |-> check_reads_r == length_r[copy_index]);

  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_read_valid != '0) |-> copy_active_r && (i_read_valid == copy_chip_r) &&
        (in_flight_r != '0));

  a_fragment_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    copy_start |-> |(pick & check_take_r) && (length_r[pick_index] != '0));

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != S_IDLE) |-> i_head_valid && $stable(
      i_head_id
  ) && $stable(
      i_head_trig_lost
  ));

  a_pop_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_pop |-> (state_r == S_WAIT_POP) && i_head_valid);

  a_one_header_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_pop |-> (check_headers_r == 2'd1) && (check_lasts_r == 2'd1));

  a_block_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_pop |-> check_blocks_r == 4'($countones(
      enabled_r
  )));

  a_block_count_sampled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != S_IDLE) |-> blocks_r == 4'($countones(
      enabled_r
  )));
`endif

endmodule
