// =============================================================================
// dmp_fv_mc_merge.sv : proof harness of the concentrator event merge
// =============================================================================

module dmp_fv_mc_merge
  import dmp_mc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [1:0] i_chip_en,
    input logic [1:0] i_chip_down,

    // head of the trigger queue and new IDs in its map
    input logic           i_head_valid,
    input trig_id_t       i_head_id,
    input logic           i_head_trig_lost,
    input logic           i_head_expired,
    input logic     [7:0] i_map_set,

    // descriptors entering each chip's queue
    input logic        [1:0] i_push,
    input descriptor_t [1:0] i_push_desc,

    // chip buffers and the framer
    input logic  [1:0] i_read_ready,
    input word_t [1:0] i_read_data,
    input logic        i_ready
);

  localparam int NUM_CHIPS = 2;
  localparam int QUEUE_DEPTH = 2;
  localparam int BUFFER_WORDS = 8;
  localparam int DECIDE_WAIT = 2;
  localparam int DISCARD_WAIT = 2;

  // Trigger IDs are drawn from the first ID_SPAN values, twice the
  // descriptors that the queues hold, so the map is 8 bits wide here.
  localparam int ID_SPAN = 8;

  localparam int TAG_W = 3;

  typedef logic [NUM_CHIPS-1:0] chips_t;
  typedef logic [TAG_W-1:0] tag_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Trigger queue contract
  // ===========================================================================
  // The head holds until the merge pops it, and its ID is queued. A popped
  // ID leaves the map in the next cycle, and other IDs only enter it. This
  // is what the trigger queue proof shows of the unit.
  logic                     head_pop;
  logic                     head_valid_r;
  trig_id_t                 head_id_r;
  logic                     head_lost_r;
  logic                     head_expired_r;
  logic                     head_pop_r;
  logic     [ID_SPAN-1:0]   map_r;
  logic     [NUM_IDS-1:0]   id_map;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      head_pop_r   <= 1'b0;
      map_r        <= '0;
    end else begin
      head_valid_r <= i_head_valid;
      head_pop_r   <= head_pop;
      map_r        <= (map_r | i_map_set) &
          ~((head_pop && i_head_valid) ? ID_SPAN'(1) << i_head_id[2:0] : '0);
    end
    head_id_r      <= i_head_id;
    head_lost_r    <= i_head_trig_lost;
    head_expired_r <= i_head_expired;
  end

  assign id_map = NUM_IDS'(map_r);

  always_comb a_env_head_span : assume (i_head_id < ID_W'(ID_SPAN));

  always_comb a_env_head_queued : assume (!i_rst_n || !i_head_valid || id_map[i_head_id]);

  always_comb
    a_env_head_held :
    assume (!i_rst_n || !started_r || head_pop_r || !head_valid_r ||
            (i_head_valid && (i_head_id == head_id_r) && (i_head_trig_lost == head_lost_r) &&
             (i_head_expired || !head_expired_r)));

  always_comb a_env_head_reset : assume (i_rst_n || !i_head_valid);

  // ===========================================================================
  // Descriptor queues and chip buffers
  // ===========================================================================
  // Each chip has a queue of 2 descriptors and a buffer of 8 words. A queue
  // entry is pushed only with room, a fragment only with room for its words,
  // and a flush empties both. Entries carry a tag that the harness checks.
  chips_t                         desc_pop;
  chips_t                         flush;
  chips_t                         read;
  chips_t                         skip;
  buf_len_t    [NUM_CHIPS-1:0]    skip_length;
  chips_t                         desc_valid;
  descriptor_t [NUM_CHIPS-1:0]    desc_head;
  chips_t                         read_ready;
  chips_t                         read_valid_r;
  descriptor_t [NUM_CHIPS-1:0][QUEUE_DEPTH-1:0] queue_r;
  tag_t        [NUM_CHIPS-1:0][QUEUE_DEPTH-1:0] queue_tag_r;
  logic        [NUM_CHIPS-1:0]                  queue_head_r;
  logic        [NUM_CHIPS-1:0][1:0]             queue_count_r;
  tag_t        [NUM_CHIPS-1:0]                  tag_next_r;
  logic        [NUM_CHIPS-1:0][4:0]             held_r;
  logic        [NUM_CHIPS-1:0][4:0]             queued_words;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_chip
    logic push;
    logic pop;
    logic tail;
    logic [4:0] words_in;
    logic [4:0] words_out;

    assign push = i_push[chip] && !flush[chip];
    assign pop = desc_pop[chip] && (queue_count_r[chip] != '0);
    assign tail = queue_head_r[chip] + queue_count_r[chip][0];
    assign words_in = (push && !i_push_desc[chip].drop) ? 5'(i_push_desc[chip].length) : '0;
    assign words_out = 5'(read[chip] && read_ready[chip]) + (skip[chip] ? 5'(skip_length[chip]) : '0);

    always_comb
      a_env_push_room :
      assume (!i_push[chip] || ((queue_count_r[chip] < 2'(QUEUE_DEPTH)) &&
                                ({1'b0, held_r[chip]} + {1'b0, words_in} <= 6'(BUFFER_WORDS))));

    always_comb
      a_env_push_form :
      assume (!i_push[chip] || ((i_push_desc[chip].trig_id < ID_W'(ID_SPAN)) &&
                                (i_push_desc[chip].drop ? (i_push_desc[chip].length == '0) :
                                 ((i_push_desc[chip].length != '0) &&
                                  (i_push_desc[chip].length <= buf_len_t'(BUFFER_WORDS))))));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || flush[chip]) begin
        queue_head_r[chip]  <= '0;
        queue_count_r[chip] <= '0;
        held_r[chip]        <= '0;
      end else begin
        if (pop) queue_head_r[chip] <= queue_head_r[chip] + 1'b1;
        queue_count_r[chip] <= queue_count_r[chip] + 2'(push) - 2'(pop);
        held_r[chip] <= held_r[chip] + words_in - words_out;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) tag_next_r[chip] <= '0;
      else if (push) tag_next_r[chip] <= tag_next_r[chip] + 1'b1;
      if (push) begin
        queue_r[chip][tail]     <= i_push_desc[chip];
        queue_tag_r[chip][tail] <= tag_next_r[chip];
      end
    end

    assign desc_valid[chip] = (queue_count_r[chip] != '0);
    assign desc_head[chip] = queue_r[chip][queue_head_r[chip]];
    assign queued_words[chip] =
        ((queue_count_r[chip] != '0) && !queue_r[chip][queue_head_r[chip]].drop ?
         5'(queue_r[chip][queue_head_r[chip]].length) : '0) +
        ((queue_count_r[chip] == 2'd2) && !queue_r[chip][!queue_head_r[chip]].drop ?
         5'(queue_r[chip][!queue_head_r[chip]].length) : '0);

    // A word is read only while the buffer holds one, and returns a cycle later.
    assign read_ready[chip] = i_read_ready[chip] && (held_r[chip] != '0) && !flush[chip];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) read_valid_r[chip] <= 1'b0;
      else read_valid_r[chip] <= read[chip] && read_ready[chip];
    end
  end

  // ===========================================================================
  // Merge and checks
  // ===========================================================================
  merge_events_t [NUM_CHIPS-1:0] events;
  logic                          valid;
  word_t                         data;

  dmp_mc_merge #(
      .NUM_CHIPS(NUM_CHIPS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chip_en       (i_chip_en),
      .i_chip_down     (i_chip_down),
      .i_head_valid    (i_head_valid),
      .i_head_id       (i_head_id),
      .i_head_trig_lost(i_head_trig_lost),
      .i_head_expired  (i_head_expired),
      .o_head_pop      (head_pop),
      .i_id_map        (id_map),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc_head),
      .o_desc_pop      (desc_pop),
      .o_flush         (flush),
      .o_read          (read),
      .i_read_ready    (read_ready),
      .i_read_valid    (read_valid_r),
      .i_read_data     (i_read_data),
      .o_skip          (skip),
      .o_skip_length   (skip_length),
      .o_events        (events),
      .o_valid         (valid),
      .i_ready         (i_ready),
      .o_data          (data)
  );

  dmp_fv_mc_merge_checks #(
      .NUM_CHIPS   (NUM_CHIPS),
      .DECIDE_WAIT (DECIDE_WAIT),
      .DISCARD_WAIT(DISCARD_WAIT)
  ) u_checks (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_head_valid (i_head_valid),
      .o_head_pop   (head_pop),
      .i_desc_valid (desc_valid),
      .i_desc       (desc_head),
      .o_desc_pop   (desc_pop),
      .o_read       (read),
      .i_read_ready (read_ready),
      .o_skip       (skip),
      .o_skip_length(skip_length),
      .start        (u_dut.start),
      .deciding     (u_dut.state_r == 2'd1),
      .header_push  (u_dut.header_push),
      .enabled_r    (u_dut.enabled_r),
      .decided_r    (u_dut.decided_r),
      .pop_now      (u_dut.pop_now)
  );

  logic unused_outputs;
  assign unused_outputs = ^{events, valid, data};

  // ===========================================================================
  // Harness checks
  // ===========================================================================
  // The descriptor popped is the one examined, by tag, and the words that the
  // merge reads or skips were stored.
  tag_t [NUM_CHIPS-1:0] examined_tag_r;
  chips_t               tag_same;
  chips_t               words_stored;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_check
    always_ff @(posedge i_clk) examined_tag_r[chip] <= queue_tag_r[chip][queue_head_r[chip]];

    assign tag_same[chip] = !desc_pop[chip] ||
        (examined_tag_r[chip] == queue_tag_r[chip][queue_head_r[chip]]);
    assign words_stored[chip] = !skip[chip] || (5'(skip_length[chip]) <= held_r[chip]);
  end

  always_comb a_formal_pop_tag : assert (!i_rst_n || (tag_same == '1));

  always_comb a_formal_skip_stored : assert (!i_rst_n || (words_stored == '1));

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // encodings of the merge states
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_DECIDE = 2'd1;
  localparam logic [1:0] STATE_COPY = 2'd2;
  localparam logic [1:0] STATE_WAIT_POP = 2'd3;

  logic   [1:0] state;
  chips_t       take_done;
  chips_t       words_match;
  chips_t       reads_match;
  logic   [2:0] reads_in_flight;
  logic   [2:0] lasts_queued;

  assign state = u_dut.state_r;

  // A chip took a fragment in the event and its descriptor has left, so the
  // buffer owes the fragment's words less those read.
  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_invariant
    logic copying;

    assign take_done[chip] = u_dut.enabled_r[chip] && u_dut.decided_r[chip] &&
        !u_dut.empty_r[chip] && !u_dut.desc_pop_r[chip];
    assign copying = u_dut.copy_active_r && u_dut.copy_chip_r[chip];

    assign words_match[chip] =
        (held_r[chip] == 5'(u_checks.owed_r[chip]) + queued_words[chip]) &&
        (u_checks.owed_r[chip] + u_checks.reads_r[chip] == u_checks.taken_r[chip]) &&
        (u_checks.taken_r[chip] == (take_done[chip] ? u_dut.length_r[chip] : '0));

    assign reads_match[chip] =
        ((state == STATE_DECIDE) && (u_checks.reads_r[chip] == '0)) ||
        (copying && (u_checks.reads_r[chip] + u_dut.read_left_r == u_dut.length_r[chip])) ||
        (!copying && (state == STATE_COPY) && u_dut.remaining_r[chip] &&
         (u_checks.reads_r[chip] == '0)) ||
        (!copying && (state != STATE_DECIDE) &&
         !((state == STATE_COPY) && u_dut.remaining_r[chip]) &&
         (u_checks.reads_r[chip] == u_checks.taken_r[chip]));
  end

  always_comb begin
    lasts_queued = '0;
    for (int entry = 0; entry < 4; entry++) begin
      if ((3'(entry) < 3'(u_dut.out_count)) &&
          u_dut.u_out_queue.mem_r[(u_dut.u_out_queue.rd_ptr_r + 2'(entry))][WORD_W])
        lasts_queued = lasts_queued + 3'd1;
    end
  end

  assign reads_in_flight = 3'($countones(read_valid_r)) + 3'(u_dut.return_valid_r);

  always_comb a_formal_words : assert (!i_rst_n || (words_match == '1));

  always_comb a_formal_reads : assert (!i_rst_n || (reads_match == '1));

  always_comb
    a_formal_in_flight :
    assert (!i_rst_n || ((3'(u_dut.in_flight_r) == reads_in_flight) &&
                         ((read_valid_r & ~u_dut.copy_chip_r) == '0) &&
                         (!u_dut.copy_active_r ? (reads_in_flight == '0) :
                          (u_dut.return_left_r == u_dut.read_left_r + buf_len_t'(reads_in_flight)))));

  always_comb
    a_formal_copy :
    assert (!i_rst_n || !u_dut.copy_active_r ||
            ((state == STATE_COPY) && ($countones(u_dut.copy_chip_r) == 1) &&
             ((u_dut.copy_chip_r & u_dut.remaining_r & u_dut.enabled_r & ~u_dut.empty_r &
               u_dut.decided_r) == u_dut.copy_chip_r) &&
             (u_dut.return_left_r != '0) && (u_dut.return_left_r <= u_dut.length_r[u_dut.copy_index]) &&
             (u_dut.return_first_r == (u_dut.return_left_r == u_dut.length_r[u_dut.copy_index]))));

  always_comb
    a_formal_remaining :
    assert (!i_rst_n || (((state == STATE_COPY) ? (u_dut.remaining_r & ~u_dut.enabled_r) :
                          u_dut.remaining_r) == '0));

  always_comb
    a_formal_decided :
    assert (!i_rst_n || (state == STATE_DECIDE) ||
            ((u_dut.decided_r | ~u_dut.enabled_r) == '1) || (u_dut.enabled_r == '0));

  always_comb
    a_formal_lengths :
    assert (!i_rst_n || ((take_done[0] ? ((u_dut.length_r[0] != '0) &&
                                           (u_dut.length_r[0] <= buf_len_t'(BUFFER_WORDS))) : 1'b1) &&
                         (take_done[1] ? ((u_dut.length_r[1] != '0) &&
                                           (u_dut.length_r[1] <= buf_len_t'(BUFFER_WORDS))) : 1'b1)));

  always_comb
    a_formal_headers :
    assert (!i_rst_n || ((state == STATE_DECIDE) ? (u_checks.headers_r == '0) :
                         (state == STATE_IDLE) ? 1'b1 : (u_checks.headers_r == 2'd1)));

  always_comb
    a_formal_lasts :
    assert (!i_rst_n || ((state == STATE_WAIT_POP) ?
                         (((3'(lasts_queued) + 3'(u_dut.head_pop_r)) == 3'd1) &&
                          (u_dut.head_pop_r ? (u_dut.out_count == '0) :
                           u_dut.u_out_queue.mem_r[u_dut.u_out_queue.wr_ptr_r-2'd1][WORD_W])) :
                         ((lasts_queued == '0) && !u_dut.head_pop_r &&
                          (((state != STATE_IDLE) && (state != STATE_DECIDE)) ||
                           (u_dut.out_count == '0)))));

  // Each chip not yet decided is examined within two cycles per descriptor
  // discarded so far, and one more cycle while its discard leaves the queue.
  chips_t decide_due;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_due
    assign decide_due[chip] = u_dut.decided_r[chip] || !u_dut.enabled_r[chip] ||
        ({1'b0, u_checks.wait_r} <= (u_dut.desc_pop_r[chip] ? 7'd2 : 7'd1) +
                                    {1'b0, u_checks.discards_r, 1'b0});
  end

  always_comb
    a_formal_decide_due :
    assert (!i_rst_n || (state != STATE_DECIDE) || !u_checks.present_r ||
            ((u_checks.wait_r != '0) && (decide_due == '1)));

  always_comb
    a_formal_out_pointers :
    assert (!i_rst_n || ((u_dut.u_out_queue.wr_ptr_r ==
                          u_dut.u_out_queue.rd_ptr_r + 2'(u_dut.u_out_queue.count_r)) &&
                         (u_dut.u_out_queue.count_r <= 3'd4) &&
                         (3'(u_dut.out_count) + 3'(u_dut.in_flight_r) <= 3'd4)));

  always_comb
    a_formal_event_pops :
    assert (!i_rst_n || (state == STATE_DECIDE) || ((u_dut.desc_pop_r | u_dut.skip_r) == '0));

  always_comb
    a_formal_head_kept : assert (!i_rst_n || (state == STATE_IDLE) || i_head_valid);

  // Queued entries have the pushed form and tags in push order.
  chips_t entries_form;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_entries
    always_comb begin
      entries_form[chip] = 1'b1;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (2'(entry) < queue_count_r[chip]) begin
          if (queue_r[chip][queue_head_r[chip]+1'(entry)].trig_id >= ID_W'(ID_SPAN))
            entries_form[chip] = 1'b0;
          if (queue_r[chip][queue_head_r[chip]+1'(entry)].drop ?
              (queue_r[chip][queue_head_r[chip]+1'(entry)].length != '0) :
              ((queue_r[chip][queue_head_r[chip]+1'(entry)].length == '0) ||
               (queue_r[chip][queue_head_r[chip]+1'(entry)].length > buf_len_t'(BUFFER_WORDS))))
            entries_form[chip] = 1'b0;
          if (queue_tag_r[chip][queue_head_r[chip]+1'(entry)] !=
              tag_next_r[chip] - TAG_W'(queue_count_r[chip]) + TAG_W'(entry))
            entries_form[chip] = 1'b0;
        end
      end
    end
  end

  always_comb a_formal_queue_entries : assert (!i_rst_n || (entries_form == '1));

  // A pop in flight removes the head the merge decided on: a taken fragment
  // of the length kept for its copy, a drop entry, or a discard.
  chips_t pop_pending;

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_pending
    assign pop_pending[chip] = (!u_dut.empty_r[chip] || u_dut.decided_r[chip]) &&
        (!u_dut.skip_r[chip] || u_dut.desc_pop_r[chip]) &&
        (!u_dut.desc_pop_r[chip] ||
         (desc_valid[chip] &&
          (u_dut.decided_r[chip] ?
           (!u_dut.empty_r[chip] ? (!desc_head[chip].drop &&
                                    (desc_head[chip].length == u_dut.length_r[chip])) :
            desc_head[chip].drop) :
           (u_dut.skip_r[chip] == !desc_head[chip].drop))));
  end

  always_comb a_formal_pop_pending : assert (!i_rst_n || (pop_pending == '1));

  always_comb
    a_formal_queue_form :
    assert (!i_rst_n || ((queue_count_r[0] <= 2'd2) && (queue_count_r[1] <= 2'd2) &&
                         (held_r[0] <= 5'(BUFFER_WORDS)) && (held_r[1] <= 5'(BUFFER_WORDS))));

  // ===========================================================================
  // Cover
  // ===========================================================================
  logic [1:0] events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) events_r <= '0;
    else if (head_pop && (events_r != '1)) events_r <= events_r + 2'd1;
  end

  always_comb c_take_both : cover (i_rst_n && head_pop && (u_checks.taken_r[0] != '0) && (u_checks.taken_r[1] != '0));
  always_comb c_stale_then_take : cover (i_rst_n && head_pop && (u_checks.discards_r != '0) && (u_checks.taken_r[0] != '0));
  always_comb c_decide_wait_max : cover (i_rst_n && u_dut.header_push && u_checks.present_r && (u_checks.discards_r == 5'd2) && (u_checks.wait_r == 6'(DECIDE_WAIT + 2 * DISCARD_WAIT)));
  always_comb c_two_events : cover (i_rst_n && head_pop && (events_r == 2'd1));

endmodule
