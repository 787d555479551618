// =============================================================================
// dmp_mc_rx.sv : chip word receiver and descriptor queue
// =============================================================================

module dmp_mc_rx
  import dmp_mc_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,

  // chip link
  input logic  i_valid,
  input word_t i_data,
  input logic  i_ctrl,
  input logic  i_error,
  input logic  i_locked,

  // settings and flush
  input logic       i_enable,
  input logic [2:0] i_window,
  input logic [7:0] i_idle_close,
  input logic       i_flush,

  // trigger IDs queued in the trigger unit
  input logic [NUM_IDS-1:0] i_id_map,

  // chip buffer
  output logic                     o_buf_write,
  output buf_addr_t                o_buf_write_addr,
  output word_t                    o_buf_write_data,
  output logic      [BUF_ADDR_W:0] o_buf_limit,
  input  logic      [BUF_ADDR_W:0] i_buf_read_ptr,

  // descriptor queue head
  output logic        o_desc_valid,
  output descriptor_t o_desc,
  input  logic        i_desc_pop,

  // link down as the merge sees it
  output logic o_down,

  output rx_events_t o_events
);

  // Buffer pointers carry a wrap bit, so a full buffer differs from an empty one.
  typedef logic [BUF_ADDR_W:0] ptr_t;

  typedef enum logic [1:0] {
    MODE_RESYNC,
    MODE_PROTOCOL,
    MODE_RUN
  } mode_e;

  typedef struct packed {
    buf_addr_t addr;
    word_t     data;
  } buf_op_t;

  localparam int OP_DEPTH = 3;
  localparam int OP_COUNT_W = 2;
  localparam int OPS_NEW = 3;
  localparam int Q_PTR_W = $clog2(DESC_DEPTH);
  localparam int RATE_GAP = 4;
  localparam ptr_t BUF_FULL = ptr_t'(BUF_DEPTH);

  // ===========================================================================
  // Input registers
  // ===========================================================================
  logic        in_valid_r;
  word_t       in_data_r;
  logic        in_ctrl_r;
  logic        in_error_r;
  logic        in_locked_r;
  logic        in_enable_r;
  logic  [2:0] in_window_r;
  logic  [7:0] in_idle_close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r  <= 1'b0;
      in_locked_r <= 1'b0;
      in_enable_r <= 1'b0;
    end else begin
      in_valid_r  <= i_valid;
      in_locked_r <= i_locked;
      in_enable_r <= i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_data_r  <= i_data;
      in_ctrl_r  <= i_ctrl;
      in_error_r <= i_error;
    end
    in_window_r     <= i_window;
    in_idle_close_r <= i_idle_close;
  end

  // ===========================================================================
  // State
  // ===========================================================================
  mode_e                                  mode_r;
  logic              [               1:0] rate_wait_r;
  logic              [               7:0] idle_run_r;
  logic                                   open_r;
  logic                                   dropped_r;
  trig_id_t                               frag_id_r;
  logic              [               2:0] frag_window_r;
  logic              [               1:0] last_win_r;
  logic                                   complete_r;
  logic              [               1:0] first_win_r;
  bcid_t                                  first_bcid_r;
  logic              [  XING_COUNT_W-1:0] crossings_r;
  chip_flags_t                            flags_r;
  buf_addr_t                              xing_addr_r;
  bcid_t                                  xing_bcid_r;
  logic              [               9:0] xing_low_r;
  logic              [RECORD_COUNT_W-1:0] records_r;
  ptr_t                                   write_ptr_r;
  ptr_t                                   limit_r;

  // second push of a word that closes a fragment and forms a type-3 one
  logic                                   push2_r;
  descriptor_t                            push2_desc_r;

  // descriptor queue
  descriptor_t       [    DESC_DEPTH-1:0] queue_r;
  logic              [       Q_PTR_W-1:0] q_head_r;
  logic              [       Q_PTR_W-1:0] q_tail_r;
  logic              [  DESC_LEVEL_W-1:0] q_count_r;
  logic                                   q_tail_drop_r;

  // buffer writes waiting for the port
  buf_op_t           [      OP_DEPTH-1:0] op_r;
  logic              [    OP_COUNT_W-1:0] op_count_r;

  rx_events_t                             events_r;

  // ===========================================================================
  // Word checks
  // ===========================================================================
  chip_header_word_t                      header;
  logic                                   take;
  logic                                   rate_error;
  logic                                   pass;
  logic                                   decode_error;
  logic                                   good;
  logic                                   is_record;
  logic                                   is_idle;
  logic                                   is_stream;
  logic                                   is_trigger;
  logic                                   is_timeout;
  logic                                   lock_lost;
  logic                                   disabled;

  assign header       = chip_header_word_t'(in_data_r);
  assign take         = in_valid_r && in_locked_r && in_enable_r && !i_flush;
  assign rate_error   = take && (rate_wait_r != '0);
  assign pass         = take && (rate_wait_r == '0);
  assign decode_error = pass && in_error_r;
  assign good         = pass && !in_error_r;
  assign is_record    = good && !in_ctrl_r;
  assign is_idle      = good && in_ctrl_r && (header.htype == HDR_IDLE);
  assign is_stream    = good && in_ctrl_r && (header.htype == HDR_STREAM);
  assign is_trigger   = good && in_ctrl_r && (header.htype == HDR_TRIGGER);
  assign is_timeout   = good && in_ctrl_r && (header.htype == HDR_TIMEOUT);
  assign lock_lost    = in_enable_r && !in_locked_r && !i_flush;
  assign disabled     = !in_enable_r && !i_flush;

  // ===========================================================================
  // Header table
  // ===========================================================================
  logic running;
  logic same_id;
  logic next_win;
  logic continues;
  logic ends_open;
  logic idle_close;
  logic close;
  logic open_new;
  logic form_timeout;
  logic record_in;

  assign running = (mode_r == MODE_RUN);
  assign same_id = (header.trig_id == frag_id_r);
  assign next_win  = (last_win_r != 2'd3) && (header.win_idx == last_win_r + 2'd1) &&
      ({1'b0, header.win_idx} < frag_window_r);
  assign continues = running && open_r && is_trigger && same_id && next_win;

  // A type-2 or type-3 header also ends resync and protocol discard, and no
  // fragment is open in either, so the same rules apply.
  assign ends_open = open_r && ((is_trigger && !continues) || is_timeout || is_stream);
  assign idle_close = running && open_r && complete_r && is_idle &&
      ({1'b0, idle_run_r} + 9'd1 >= {1'b0, in_idle_close_r});
  assign close = (running && (ends_open || idle_close)) || (open_r && lock_lost);

  assign open_new = is_trigger && !continues;
  assign form_timeout = is_timeout && !(open_r && same_id);
  assign record_in = running && is_record;

  // ===========================================================================
  // Room in the buffer and the queue
  // ===========================================================================
  ptr_t                    used;
  logic                    room_one;
  logic                    room_two;
  logic                    close_extends;
  logic                    close_no_entry;
  logic [DESC_LEVEL_W-1:0] queue_level;
  logic                    queue_room;

  assign used           = write_ptr_r - i_buf_read_ptr;
  assign room_one       = (used != BUF_FULL);
  assign room_two       = (used != BUF_FULL) && (used != BUF_FULL - ptr_t'(1));
  assign close_extends  = dropped_r && q_tail_drop_r && (q_count_r >= DESC_LEVEL_W'(2));
  assign close_no_entry = dropped_r && !i_id_map[frag_id_r];
  assign queue_level    = q_count_r + DESC_LEVEL_W'(close && !close_extends && !close_no_entry);
  assign queue_room     = (queue_level < DESC_LEVEL_W'(DESC_FRAGMENT_MAX));

  // ===========================================================================
  // Parse
  // ===========================================================================
  mode_e                                  mode_nxt;
  logic              [               1:0] rate_wait_nxt;
  logic              [               7:0] idle_run_nxt;
  logic                                   open_nxt;
  logic                                   dropped_nxt;
  trig_id_t                               frag_id_nxt;
  logic              [               2:0] frag_window_nxt;
  logic              [               1:0] last_win_nxt;
  logic                                   complete_nxt;
  logic              [               1:0] first_win_nxt;
  bcid_t                                  first_bcid_nxt;
  logic              [  XING_COUNT_W-1:0] crossings_nxt;
  chip_flags_t                            flags_nxt;
  buf_addr_t                              xing_addr_nxt;
  bcid_t                                  xing_bcid_nxt;
  logic              [               9:0] xing_low_nxt;
  logic              [RECORD_COUNT_W-1:0] records_nxt;
  ptr_t                                   write_ptr_nxt;
  ptr_t                                   limit_nxt;
  logic                                   push2_nxt;
  descriptor_t                            push2_desc_nxt;

  logic                                   push;
  descriptor_t                            push_desc;
  buf_op_t           [       OPS_NEW-1:0] op_new;
  logic              [       OPS_NEW-1:0] op_new_valid;
  rx_events_t                             events_nxt;

  chip_flags_t                            close_flags;
  stored_header_t                         reserved_word;
  chip_header_word_t                      xing_word;
  stored_header_t                         timeout_word;
  chip_flags_t                            timeout_flags;

  always_comb begin
    close_flags = flags_r;
    if (lock_lost) close_flags.link = 1'b1;
    if (is_timeout && same_id) close_flags.chip_timeout = 1'b1;

    reserved_word = '0;
    reserved_word.first_win = first_win_r;
    reserved_word.flags = close_flags;
    reserved_word.bcid = first_bcid_r;
    reserved_word.crossings = crossings_r;

    xing_word = chip_header_word_t'({HDR_TRIGGER, xing_bcid_r, records_r, xing_low_r});

    timeout_flags = '0;
    timeout_flags.chip_timeout = 1'b1;
    timeout_word = '0;
    timeout_word.flags = timeout_flags;
    timeout_word.bcid = header.bcid;
  end

  always_comb begin
    mode_nxt        = mode_r;
    rate_wait_nxt   = (rate_wait_r != '0) ? rate_wait_r - 2'd1 : 2'd0;
    idle_run_nxt    = idle_run_r;
    open_nxt        = open_r;
    dropped_nxt     = dropped_r;
    frag_id_nxt     = frag_id_r;
    frag_window_nxt = frag_window_r;
    last_win_nxt    = last_win_r;
    complete_nxt    = complete_r;
    first_win_nxt   = first_win_r;
    first_bcid_nxt  = first_bcid_r;
    crossings_nxt   = crossings_r;
    flags_nxt       = flags_r;
    xing_addr_nxt   = xing_addr_r;
    xing_bcid_nxt   = xing_bcid_r;
    xing_low_nxt    = xing_low_r;
    records_nxt     = records_r;
    write_ptr_nxt   = write_ptr_r;
    limit_nxt       = limit_r;
    push2_nxt       = 1'b0;
    push2_desc_nxt  = push2_desc_r;
    push            = 1'b0;
    push_desc       = '0;
    op_new          = '0;
    op_new_valid    = '0;
    events_nxt      = '0;

    // -------------------------------------------------------------------------
    // Rate and decode checks
    // -------------------------------------------------------------------------
    if (pass) rate_wait_nxt = 2'(RATE_GAP - 1);
    events_nxt.rate = rate_error;

    if (decode_error) begin
      events_nxt.decode = 1'b1;
      idle_run_nxt      = '0;
      if (open_r) flags_nxt.corrupt = 1'b1;
    end

    if (good) begin
      if (is_idle) begin
        if (idle_run_r != 8'hFF) idle_run_nxt = idle_run_r + 8'd1;
      end else begin
        idle_run_nxt = '0;
      end
    end

    // -------------------------------------------------------------------------
    // Discard modes
    // -------------------------------------------------------------------------
    if (good && !is_idle && !is_trigger && !is_timeout) begin
      if (mode_r == MODE_RESYNC) events_nxt.resync = 1'b1;
      if (mode_r == MODE_PROTOCOL) events_nxt.protocol = 1'b1;
    end
    if (is_trigger || is_timeout) mode_nxt = MODE_RUN;
    if (running && is_stream) begin
      mode_nxt            = MODE_PROTOCOL;
      events_nxt.protocol = 1'b1;
    end
    if (running && is_record && !open_r) events_nxt.protocol = 1'b1;
    if (lock_lost || disabled) mode_nxt = MODE_RESYNC;

    // -------------------------------------------------------------------------
    // Close
    // -------------------------------------------------------------------------
    // The crossing header and the reserved word are written after the
    // descriptor is pushed. Merge reads wait behind every queued write, so
    // they reach the buffer first.
    if (close) begin
      open_nxt             = 1'b0;
      dropped_nxt          = 1'b0;
      push                 = 1'b1;
      push_desc.drop       = dropped_r;
      push_desc.trig_id    = frag_id_r;
      events_nxt.format    = flags_r.format;
      events_nxt.truncated = dropped_r || flags_r.truncated;
      if (!dropped_r) begin
        push_desc.length    = buf_len_t'(write_ptr_r - limit_r);
        limit_nxt           = write_ptr_r;
        op_new[0]           = '{addr: xing_addr_r, data: word_t'(xing_word)};
        op_new[1]           = '{addr: limit_r[BUF_ADDR_W-1:0], data: word_t'(reserved_word)};
        op_new_valid[1:0]   = 2'b11;
        events_nxt.fragment = 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // Open, continue, records
    // -------------------------------------------------------------------------
    // A fragment is given its reserved word and first header slot when it
    // opens. Each crossing header is written once, with its count, when the
    // crossing ends.
    if (open_new) begin
      open_nxt         = 1'b1;
      dropped_nxt      = !(room_two && queue_room);
      frag_id_nxt      = header.trig_id;
      frag_window_nxt  = in_window_r;
      last_win_nxt     = header.win_idx;
      complete_nxt     = ({1'b0, header.win_idx} == in_window_r - 3'd1);
      first_win_nxt    = header.win_idx;
      first_bcid_nxt   = header.bcid;
      crossings_nxt    = XING_COUNT_W'(1);
      flags_nxt        = '0;
      flags_nxt.format = (header.win_idx != '0);
      xing_addr_nxt    = buf_addr_t'(write_ptr_r + ptr_t'(1));
      xing_bcid_nxt    = header.bcid;
      xing_low_nxt     = header[9:0];
      records_nxt      = '0;
      if (room_two && queue_room) write_ptr_nxt = write_ptr_r + ptr_t'(2);
    end

    if (continues) begin
      last_win_nxt = header.win_idx;
      if ({1'b0, header.win_idx} == frag_window_r - 3'd1) complete_nxt = 1'b1;
      xing_bcid_nxt = header.bcid;
      xing_low_nxt  = header[9:0];
      records_nxt   = '0;
      if (!dropped_r && room_one) begin
        op_new[0]       = '{addr: xing_addr_r, data: word_t'(xing_word)};
        op_new_valid[0] = 1'b1;
        xing_addr_nxt   = write_ptr_r[BUF_ADDR_W-1:0];
        write_ptr_nxt   = write_ptr_r + ptr_t'(1);
        crossings_nxt   = crossings_r + XING_COUNT_W'(1);
      end else if (!dropped_r) begin
        dropped_nxt   = 1'b1;
        write_ptr_nxt = limit_r;
      end
    end

    if (record_in && open_r && !dropped_r) begin
      if (records_r == 8'(RECORD_COUNT_MAX)) begin
        flags_nxt.truncated = 1'b1;
      end else if (room_one) begin
        op_new[2]       = '{addr: write_ptr_r[BUF_ADDR_W-1:0], data: in_data_r};
        op_new_valid[2] = 1'b1;
        write_ptr_nxt   = write_ptr_r + ptr_t'(1);
        records_nxt     = records_r + 8'd1;
      end else begin
        dropped_nxt   = 1'b1;
        write_ptr_nxt = limit_r;
      end
    end

    // -------------------------------------------------------------------------
    // Type-3 fragment of its own
    // -------------------------------------------------------------------------
    // Its descriptor follows in the next cycle, behind that of the fragment
    // the same header closed.
    if (form_timeout) begin
      push2_nxt              = 1'b1;
      push2_desc_nxt.trig_id = header.trig_id;
      if (room_one && queue_room) begin
        push2_desc_nxt.drop   = 1'b0;
        push2_desc_nxt.length = buf_len_t'(1);
        op_new[2]             = '{addr: write_ptr_r[BUF_ADDR_W-1:0], data: word_t'(timeout_word)};
        op_new_valid[2]       = 1'b1;
        write_ptr_nxt         = write_ptr_r + ptr_t'(1);
      end else begin
        push2_desc_nxt.drop   = 1'b1;
        push2_desc_nxt.length = '0;
      end
    end

    if (push2_r) begin
      events_nxt.fragment  = !push2_desc_r.drop;
      events_nxt.truncated = push2_desc_r.drop;
      if (!push2_desc_r.drop) limit_nxt = write_ptr_r;
    end

    // -------------------------------------------------------------------------
    // Disable and flush
    // -------------------------------------------------------------------------
    // A disabled chip's open fragment is discarded without a trace. Writes of
    // it still queued land in free space.
    if (disabled) begin
      open_nxt    = 1'b0;
      dropped_nxt = 1'b0;
      if (open_r) write_ptr_nxt = limit_r;
    end

    if (i_flush) begin
      mode_nxt      = MODE_RESYNC;
      idle_run_nxt  = '0;
      open_nxt      = 1'b0;
      dropped_nxt   = 1'b0;
      write_ptr_nxt = '0;
      limit_nxt     = '0;
      push2_nxt     = 1'b0;
      push          = 1'b0;
      op_new_valid  = '0;
      events_nxt    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r      <= MODE_RESYNC;
      rate_wait_r <= '0;
      idle_run_r  <= '0;
      open_r      <= 1'b0;
      dropped_r   <= 1'b0;
      write_ptr_r <= '0;
      limit_r     <= '0;
      push2_r     <= 1'b0;
      events_r    <= '0;
    end else begin
      mode_r      <= mode_nxt;
      rate_wait_r <= rate_wait_nxt;
      idle_run_r  <= idle_run_nxt;
      open_r      <= open_nxt;
      dropped_r   <= dropped_nxt;
      write_ptr_r <= write_ptr_nxt;
      limit_r     <= limit_nxt;
      push2_r     <= push2_nxt;
      events_r    <= events_nxt;
    end
  end

  // fragment fields, read only while a fragment is open
  always_ff @(posedge i_clk) begin
    frag_id_r     <= frag_id_nxt;
    frag_window_r <= frag_window_nxt;
    last_win_r    <= last_win_nxt;
    complete_r    <= complete_nxt;
    first_win_r   <= first_win_nxt;
    first_bcid_r  <= first_bcid_nxt;
    crossings_r   <= crossings_nxt;
    flags_r       <= flags_nxt;
    xing_addr_r   <= xing_addr_nxt;
    xing_bcid_r   <= xing_bcid_nxt;
    xing_low_r    <= xing_low_nxt;
    records_r     <= records_nxt;
    push2_desc_r  <= push2_desc_nxt;
  end

  assign o_events = events_r;

  // ===========================================================================
  // Buffer writes
  // ===========================================================================
  // At most three writes enter per word, and words are four cycles apart. A
  // loss of lock in the cycle after a word adds two, so three entries hold
  // the worst case.
  buf_op_t [OP_DEPTH-1:0] op_nxt;
  logic [OP_COUNT_W-1:0] op_count_nxt;

  always_comb begin
    op_nxt       = op_r;
    op_count_nxt = op_count_r;
    if (op_count_r != '0) begin
      for (int slot = 0; slot < OP_DEPTH - 1; slot++) op_nxt[slot] = op_r[slot+1];
      op_count_nxt = op_count_r - OP_COUNT_W'(1);
    end
    for (int index = 0; index < OPS_NEW; index++) begin
      if (op_new_valid[index] && op_count_nxt < OP_COUNT_W'(OP_DEPTH)) begin
        op_nxt[op_count_nxt] = op_new[index];
        op_count_nxt         = op_count_nxt + OP_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) op_count_r <= '0;
    else op_count_r <= op_count_nxt;
  end

  always_ff @(posedge i_clk) op_r <= op_nxt;

  assign o_buf_write      = (op_count_r != '0);
  assign o_buf_write_addr = op_r[0].addr;
  assign o_buf_write_data = op_r[0].data;
  assign o_buf_limit      = limit_r;

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================
  // A drop entry behind another drop entry takes its place, unless that entry
  // is the head, which the merge may be deciding on. A drop whose trigger is
  // not queued leaves no entry, because the merge would find it stale and the
  // triggers of the drops before it would lose their TRUNCATED flag.
  logic        q_push;
  descriptor_t q_desc;
  logic        q_pop;
  logic        q_extend;

  assign q_push   = (push || push2_r) && !(q_desc.drop && !i_id_map[q_desc.trig_id]);
  assign q_desc   = push2_r ? push2_desc_r : push_desc;
  assign q_pop    = i_desc_pop && (q_count_r != '0);
  assign q_extend = q_push && q_desc.drop && q_tail_drop_r && (q_count_r >= DESC_LEVEL_W'(2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      q_head_r      <= '0;
      q_tail_r      <= '0;
      q_count_r     <= '0;
      q_tail_drop_r <= 1'b0;
    end else begin
      if (q_push && !q_extend) begin
        q_tail_r      <= q_tail_r + Q_PTR_W'(1);
        q_tail_drop_r <= q_desc.drop;
      end
      if (q_pop) q_head_r <= q_head_r + Q_PTR_W'(1);
      q_count_r <= q_count_r + DESC_LEVEL_W'(q_push && !q_extend) - DESC_LEVEL_W'(q_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_extend) queue_r[q_tail_r-Q_PTR_W'(1)].trig_id <= q_desc.trig_id;
    else if (q_push) queue_r[q_tail_r] <= q_desc;
  end

  assign o_desc_valid = (q_count_r != '0);
  assign o_desc       = queue_r[q_head_r];

  // ===========================================================================
  // Link down
  // ===========================================================================
  // The merge must not see the lock fall before the fragment that the loss
  // closes is queued, or that fragment turns stale. The chip is down only
  // with no fragment open and no descriptor on its way to the queue.
  assign o_down       = !in_locked_r && !open_r && !push2_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [2:0] check_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) check_gap_r <= 3'(RATE_GAP);
    else if (pass) check_gap_r <= 3'd1;
    else if (check_gap_r != 3'(RATE_GAP)) check_gap_r <= check_gap_r + 3'd1;
  end

  a_rate_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass |-> check_gap_r == 3'(RATE_GAP));

  a_queue_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_count_r <= DESC_LEVEL_W'(DESC_DEPTH));

  a_queue_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_push && !q_extend |-> q_count_r < DESC_LEVEL_W'(DESC_DEPTH));

  a_queue_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> o_desc_valid);

  a_queue_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(push && push2_r));

  a_fragment_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_push && !q_desc.drop |-> q_count_r < DESC_LEVEL_W'(DESC_FRAGMENT_MAX));

  a_desc_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_push |-> q_desc.drop ? (q_desc.length == '0) :
                 (q_desc.length != '0 && q_desc.length <= buf_len_t'(BUF_DEPTH)));

  a_op_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(op_count_r) - int'(op_count_r != '0) + $countones(
      op_new_valid
  ) <= OP_DEPTH);

  a_records_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      op_new_valid[2] && record_in |-> records_r < 8'(RECORD_COUNT_MAX));

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_ptr_r - i_buf_read_ptr) <= BUF_FULL);

  a_limit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (write_ptr_r - limit_r) <= BUF_FULL &&
      (limit_r - i_buf_read_ptr) <= BUF_FULL);

  a_closed_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!open_r || dropped_r) && !push2_r |-> write_ptr_r == limit_r);

  a_open_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> mode_r == MODE_RUN);

  a_crossings_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r |-> crossings_r >= XING_COUNT_W'(1) && crossings_r <= XING_COUNT_W'(WINDOW_MAX));

  a_down_after_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r && lock_lost && !dropped_r |=> o_desc_valid);

  a_down_no_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_down |-> !q_push);

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !$isunknown(
      {in_data_r, in_ctrl_r, in_error_r}
  ));
`endif

endmodule
