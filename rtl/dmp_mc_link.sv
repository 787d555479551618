// =============================================================================
// dmp_mc_link.sv : replay buffer, send pipeline and retry
// =============================================================================

module dmp_mc_link
  import dmp_mc_pkg::*;
#(
  parameter  int REPLAY_ROWS  = REPLAY_DEPTH,
  localparam int REPLAY_SLOTS = REPLAY_ROWS / ROWS_PER_SLOT,
  localparam int SLOT_BITS    = $clog2(REPLAY_SLOTS),
  localparam int ROW_ADDR_W   = $clog2(REPLAY_ROWS)
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input link_cfg_t i_cfg,

  // rows and headers from the framer
  input  logic                   i_row_write,
  input  logic [ ROW_ADDR_W-1:0] i_row_addr,
  input  row_t                   i_row_data,
  input  logic                   i_commit,
  input  logic [FRAME_LEN_W-1:0] i_commit_length,
  output seq_t                   o_seq,
  output logic                   o_free,
  output logic                   o_free_next,

  // uplink
  output logic  o_valid,
  input  logic  i_ready,
  output word_t o_data,
  output logic  o_first,
  output logic  o_last,

  // return words
  input logic  i_ret_valid,
  input word_t i_ret_data,
  input logic  i_ret_error,

  // counters and STATUS
  output link_events_t o_events,
  output link_status_t o_status
);

  localparam int POS_W = $clog2(ROW_WORDS);
  localparam int ROW_INDEX_W = $clog2(ROWS_PER_SLOT);
  localparam int WORDS_W = POS_W + 1;
  localparam int TIMER_W = 16;
  localparam int REWINDS_W = 8;
  localparam seq_t SEQ_ONE = SEQ_W'(1);
  localparam seq_t SEQ_HALF = SEQ_W'(NUM_SEQ / 2);

  typedef enum logic [1:0] {
    L_QUIET,
    L_RESTART,
    L_UP
  } phase_e;

  // RESTART frame words still to be pushed
  typedef enum logic [1:0] {
    RS_NONE,
    RS_CRC,
    RS_HEADER
  } restart_words_e;

  function automatic word_t restart_header();
    frame_header_t header;
    header         = '0;
    header.marker  = FRAME_MARKER;
    header.restart = 1'b1;
    return header;
  endfunction

  localparam word_t RESTART_HEADER = restart_header();
  localparam word_t RESTART_CRC = crc32_word(CRC32_INIT, RESTART_HEADER);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  phase_e                           phase_r;
  restart_words_e                   restart_words_r;
  logic           [    TIMER_W-1:0] quiet_r;
  logic           [    TIMER_W-1:0] timer_r;
  logic           [  REWINDS_W-1:0] rewinds_r;

  seq_t                             base_r;
  seq_t                             hi_r;
  seq_t                             send_r;
  seq_t                             top_r;
  seq_t                             unacked;

  logic                             ret_valid_r;
  word_t                            ret_data_r;
  logic                             ret_error_r;

  logic                             rd_active_r;
  seq_t                             rd_seq_r;
  logic           [ROW_INDEX_W-1:0] rd_row_r;
  logic           [ROW_INDEX_W-1:0] rd_last_row_r;
  logic           [    WORDS_W-1:0] rd_last_words_r;

  logic                             load_r;
  logic                             load_last_r;
  logic           [    WORDS_W-1:0] load_words_r;
  row_t                             ram_rdata;

  row_t                             row_r;
  logic           [    WORDS_W-1:0] row_count_r;
  logic           [      POS_W-1:0] row_pos_r;
  logic                             row_last_r;

  logic                             header_pending_r;
  word_t                            header_word_r;
  logic           [FRAME_LEN_W-1:0] header_length;

  logic                             out_valid_r;
  word_t                            out_data_r;
  logic                             out_first_r;
  logic                             out_last_r;
  logic                             skid_valid_r;
  word_t                            skid_data_r;
  logic                             skid_first_r;
  logic                             skid_last_r;

  logic           [FRAME_LEN_W-1:0] length_r         [REPLAY_SLOTS];

  assign unacked = hi_r - base_r;

  // ---------------------------------------------------------------------------
  // Return words
  // ---------------------------------------------------------------------------
  // A return word is registered at the port and acts in the next cycle.
  return_word_t ret_word;
  logic         ret_good;
  seq_t         ret_distance;
  logic         ret_ack;
  logic         ret_nak;
  logic         ret_restart_ack;
  logic         ret_release;
  logic         ret_rewind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_ret_valid;
    end
  end

  // return word, not reset
  always_ff @(posedge i_clk) begin
    if (i_ret_valid) begin
      ret_data_r  <= i_ret_data;
      ret_error_r <= i_ret_error;
    end
  end

  assign ret_word = return_word_t'(ret_data_r);
  assign ret_good = ret_valid_r && !ret_error_r && (crc8_return(ret_data_r[31:8]) == ret_word.crc);
  assign ret_distance = ret_word.seq - base_r;
  assign ret_ack         = ret_good && (phase_r == L_UP) && (ret_word.rtype == RET_ACK) &&
                           (ret_distance < unacked);
  assign ret_nak         = ret_good && (phase_r == L_UP) && (ret_word.rtype == RET_NAK) &&
                           (ret_distance <= unacked);
  assign ret_restart_ack = ret_good && (phase_r == L_RESTART) && (ret_word.rtype == RET_RESTART_ACK);
  assign ret_release = ret_ack || (ret_nak && (ret_distance != '0));
  assign ret_rewind = ret_nak;

  // ---------------------------------------------------------------------------
  // Phase, quiet time and replay timer
  // ---------------------------------------------------------------------------
  // The timer runs while frames are unacknowledged, or while the RESTART frame
  // waits for its acknowledgement, and restarts at every release and rewind.
  logic timer_run;
  logic timer_due;
  logic timeout;
  logic restart_repeat;
  logic counted_rewind;

  assign timer_run = ((phase_r == L_UP) && (unacked != '0)) ||
                     ((phase_r == L_RESTART) && (restart_words_r == RS_NONE));
  assign timer_due = timer_run && (timer_r + TIMER_W'(1) >= i_cfg.replay_timeout);
  assign timeout = timer_due && (phase_r == L_UP) && !ret_release && !ret_rewind;
  assign restart_repeat = timer_due && (phase_r == L_RESTART) && !ret_restart_ack;
  assign counted_rewind = timeout || (ret_nak && !ret_release);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= L_QUIET;
      quiet_r   <= '0;
      timer_r   <= '0;
      rewinds_r <= '0;
    end else begin
      unique case (phase_r)
        L_QUIET: begin
          quiet_r <= quiet_r + TIMER_W'(1);
          if (quiet_r + TIMER_W'(1) >= i_cfg.restart_quiet) phase_r <= L_RESTART;
        end
        L_RESTART: if (ret_restart_ack) phase_r <= L_UP;
        L_UP: ;
        default: phase_r <= L_QUIET;
      endcase

      if (!timer_run || ret_release || ret_rewind || timer_due || ret_restart_ack) begin
        timer_r <= '0;
      end else begin
        timer_r <= timer_r + TIMER_W'(1);
      end

      if (ret_release) begin
        rewinds_r <= '0;
      end else if (counted_rewind && (rewinds_r != '1)) begin
        rewinds_r <= rewinds_r + REWINDS_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register and skid entry
  // ---------------------------------------------------------------------------
  // A word is pushed only while the skid entry is empty, so i_ready reaches
  // register enables only.
  logic  room;
  logic  pop;
  logic  push;
  word_t push_data;
  logic  push_first;
  logic  push_last;

  assign room = !skid_valid_r;
  assign pop  = out_valid_r && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (!out_valid_r || pop) begin
        out_valid_r  <= skid_valid_r || push;
        skid_valid_r <= 1'b0;
      end else if (push) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  // output words, not reset
  always_ff @(posedge i_clk) begin
    if (!out_valid_r || pop) begin
      if (skid_valid_r) begin
        out_data_r  <= skid_data_r;
        out_first_r <= skid_first_r;
        out_last_r  <= skid_last_r;
      end else begin
        out_data_r  <= push_data;
        out_first_r <= push_first;
        out_last_r  <= push_last;
      end
    end else if (push) begin
      skid_data_r  <= push_data;
      skid_first_r <= push_first;
      skid_last_r  <= push_last;
    end
  end

  // gated so that the first cycle of a reset already shows no word, and the
  // frame marks are known before the first word, whose registers are not reset
  assign o_valid = out_valid_r && i_rst_n;
  assign o_data  = out_data_r;
  assign o_first = out_valid_r && out_first_r;
  assign o_last  = out_valid_r && out_last_r;

  // ---------------------------------------------------------------------------
  // Word sources
  // ---------------------------------------------------------------------------
  // RESTART frame, data header, row register, or word 0 of the row landing
  // from the replay buffer in this cycle.
  logic  push_restart;
  logic  push_header;
  logic  push_row;
  logic  push_landing;
  word_t row_word;

  assign push_restart = room && (restart_words_r != RS_NONE);
  assign push_header = room && (restart_words_r == RS_NONE) && header_pending_r;
  assign push_row     = room && (restart_words_r == RS_NONE) && !header_pending_r &&
                        (row_count_r != '0);
  assign push_landing = room && (restart_words_r == RS_NONE) && !header_pending_r &&
                        (row_count_r == '0) && load_r;
  assign push = push_restart || push_header || push_row || push_landing;
  assign row_word = row_r[row_pos_r*WORD_W+:WORD_W];

  always_comb begin
    push_data  = row_word;
    push_first = 1'b0;
    push_last  = row_last_r && (row_count_r == WORDS_W'(1));
    if (restart_words_r == RS_HEADER) begin
      push_data  = RESTART_HEADER;
      push_first = 1'b1;
      push_last  = 1'b0;
    end else if (restart_words_r == RS_CRC) begin
      push_data = RESTART_CRC;
      push_last = 1'b1;
    end else if (header_pending_r) begin
      push_data  = header_word_r;
      push_first = 1'b1;
      push_last  = 1'b0;
    end else if (row_count_r == '0) begin
      push_data = ram_rdata[WORD_W-1:0];
      push_last = load_last_r && (load_words_r == WORDS_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_words_r <= RS_NONE;
    end else if ((phase_r == L_QUIET) && (quiet_r + TIMER_W'(1) >= i_cfg.restart_quiet)) begin
      restart_words_r <= RS_HEADER;
    end else if (restart_repeat) begin
      restart_words_r <= RS_HEADER;
    end else if (push_restart) begin
      restart_words_r <= (restart_words_r == RS_HEADER) ? RS_CRC : RS_NONE;
    end else if (ret_restart_ack) begin
      // a repeat not yet started is dropped once the link is up
      restart_words_r <= RS_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay buffer reads
  // ---------------------------------------------------------------------------
  // A row is read when the row register will be empty after this cycle, and
  // lands in the next. The framer's writes take the port first. A frame is
  // committed to the wire when its first row is read.
  logic                  row_empty_after;
  logic                  can_commit;
  logic                  issue;
  logic                  commit;
  logic [ROW_ADDR_W-1:0] read_addr;
  logic [ROW_ADDR_W-1:0] ram_addr;
  logic                  ram_ce;

  assign row_empty_after = load_r ? (push_landing && (load_words_r == WORDS_W'(1))) :
                                    ((row_count_r == '0) ||
                                     ((row_count_r == WORDS_W'(1)) && push_row));
  assign can_commit      = (phase_r == L_UP) && (restart_words_r == RS_NONE) && !rd_active_r &&
                           (send_r != top_r) &&
                           ((send_r != hi_r) || (unacked < SEQ_W'(i_cfg.link_window)));
  assign issue = !i_row_write && row_empty_after && (rd_active_r || can_commit);
  assign commit = issue && !rd_active_r;
  assign header_length = length_r[send_r[SLOT_BITS-1:0]];
  assign read_addr       = commit ? {send_r[SLOT_BITS-1:0], ROW_INDEX_W'(0)} :
                                    {rd_seq_r[SLOT_BITS-1:0], rd_row_r};
  assign ram_addr = i_row_write ? i_row_addr : read_addr;
  assign ram_ce = i_rst_n && (i_row_write || issue);

  dmp_ram_sp #(
      .DEPTH(REPLAY_ROWS),
      .WIDTH(ROW_W)
  ) u_replay (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (i_row_write),
      .i_addr (ram_addr),
      .i_wdata(i_row_data),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r      <= 1'b0;
      load_r           <= 1'b0;
      header_pending_r <= 1'b0;
    end else begin
      load_r <= issue;
      if (commit) begin
        rd_active_r      <= (header_length[POS_W+:ROW_INDEX_W] != '0);
        header_pending_r <= 1'b1;
      end else begin
        if (issue && (rd_row_r == rd_last_row_r)) rd_active_r <= 1'b0;
        if (push_header) header_pending_r <= 1'b0;
      end
    end
  end

  // frame being read, not reset
  always_ff @(posedge i_clk) begin
    if (commit) begin
      rd_seq_r <= send_r;
      rd_row_r <= ROW_INDEX_W'(1);
      rd_last_row_r <= header_length[POS_W+:ROW_INDEX_W];
      rd_last_words_r <= WORDS_W'(header_length[POS_W-1:0]) + WORDS_W'(1);
      header_word_r <= {FRAME_MARKER, 1'b0, 14'd0, header_length, send_r};
      load_last_r <= (header_length[POS_W+:ROW_INDEX_W] == '0);
      load_words_r    <= (header_length[POS_W+:ROW_INDEX_W] == '0) ?
                         WORDS_W'(header_length[POS_W-1:0]) + WORDS_W'(1) : WORDS_W'(ROW_WORDS);
    end else if (issue) begin
      rd_row_r     <= rd_row_r + ROW_INDEX_W'(1);
      load_last_r  <= (rd_row_r == rd_last_row_r);
      load_words_r <= (rd_row_r == rd_last_row_r) ? rd_last_words_r : WORDS_W'(ROW_WORDS);
    end
  end

  // ---------------------------------------------------------------------------
  // Row register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_count_r <= '0;
      row_pos_r   <= '0;
    end else if (load_r) begin
      row_count_r <= push_landing ? load_words_r - WORDS_W'(1) : load_words_r;
      row_pos_r   <= push_landing ? POS_W'(1) : '0;
    end else if (push_row) begin
      row_count_r <= row_count_r - WORDS_W'(1);
      row_pos_r   <= row_pos_r + POS_W'(1);
    end
  end

  // row data, not reset
  always_ff @(posedge i_clk) begin
    if (load_r) begin
      row_r      <= ram_rdata;
      row_last_r <= load_last_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  // base: oldest unacknowledged, hi: next new frame, send: next frame to read,
  // top: next frame of the framer. Return words act after this cycle's read.
  seq_t send_after;
  seq_t hi_after;
  seq_t base_nxt;
  seq_t send_nxt;
  seq_t top_nxt;
  seq_t ack_lead;

  assign send_after = commit ? send_r + SEQ_ONE : send_r;
  assign hi_after   = (commit && (send_r == hi_r)) ? hi_r + SEQ_ONE : hi_r;
  assign ack_lead   = ret_word.seq - send_after;
  assign top_nxt    = i_commit ? top_r + SEQ_ONE : top_r;

  always_comb begin
    base_nxt = base_r;
    send_nxt = send_after;
    if (ret_ack) begin
      base_nxt = ret_word.seq + SEQ_ONE;
      // frames behind the send pointer released: go on at base
      if (ack_lead < SEQ_HALF) send_nxt = ret_word.seq + SEQ_ONE;
    end else if (ret_nak) begin
      base_nxt = ret_word.seq;
      send_nxt = ret_word.seq;
    end else if (timeout) begin
      send_nxt = base_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r <= SEQ_ONE;
      hi_r   <= SEQ_ONE;
      send_r <= SEQ_ONE;
      top_r  <= SEQ_ONE;
    end else begin
      base_r <= base_nxt;
      hi_r   <= hi_after;
      send_r <= send_nxt;
      top_r  <= top_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Headers and slot state
  // ---------------------------------------------------------------------------
  // A slot is in use from its frame's first row to its release, and longer
  // while a released frame is still read. The framer is told whether the
  // slots of its frame and of the one after it are free.
  seq_t rd_seq_nxt;
  logic rd_active_nxt;
  seq_t in_use_base;
  seq_t in_use_read;
  seq_t in_use;
  logic free_r;
  logic free_next_r;

  assign rd_seq_nxt = commit ? send_r : rd_seq_r;
  assign rd_active_nxt = commit ? (header_length[POS_W+:ROW_INDEX_W] != '0) :
                                  (rd_active_r && !(issue && (rd_row_r == rd_last_row_r)));
  assign in_use_base = top_nxt - base_nxt;
  assign in_use_read = top_nxt - rd_seq_nxt;
  assign in_use = (rd_active_nxt && (in_use_read > in_use_base)) ? in_use_read : in_use_base;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r      <= 1'b1;
      free_next_r <= 1'b1;
    end else begin
      free_r      <= (in_use < SEQ_W'(REPLAY_SLOTS));
      free_next_r <= (in_use < SEQ_W'(REPLAY_SLOTS - 1));
    end
  end

  // slot lengths, not reset
  always_ff @(posedge i_clk) begin
    if (i_commit) length_r[top_r[SLOT_BITS-1:0]] <= i_commit_length;
  end

  assign o_seq               = top_r;
  assign o_free              = free_r;
  assign o_free_next         = free_next_r;

  // ---------------------------------------------------------------------------
  // Counter events and STATUS
  // ---------------------------------------------------------------------------
  assign o_events.frame      = commit && (send_r == hi_r);
  assign o_events.replay     = (commit && (send_r != hi_r)) || restart_repeat;
  assign o_events.nak        = ret_nak;
  assign o_events.timeout    = timeout || restart_repeat;
  assign o_events.bad_return = ret_valid_r && !ret_good;
  assign o_events.ignored    = ret_good && !ret_ack && !ret_nak && !ret_restart_ack;

  // framing settings belong to the framer
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.frame_max, i_cfg.flush, ret_word.reserved};

  assign o_status.link_fail_set = counted_rewind && (rewinds_r + REWINDS_W'(1) >= i_cfg.replay_limit);
  assign o_status.link_up = (phase_r == L_UP);
  assign o_status.unacked = unacked[WINDOW_W-1:0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                   out_in_frame_r;
  logic [FRAME_LEN_W+1:0] out_left_r;
  logic                   transfer;

  assign transfer = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_in_frame_r <= 1'b0;
      out_left_r     <= '0;
    end else if (transfer) begin
      if (o_first) begin
        out_in_frame_r <= 1'b1;
        out_left_r     <= (FRAME_LEN_W + 2)'(o_data[12:8]) + (FRAME_LEN_W + 2)'(1);
      end else begin
        out_in_frame_r <= !o_last;
        out_left_r     <= out_left_r - (FRAME_LEN_W + 2)'(1);
      end
    end
  end

  a_output_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_first
  ) && $stable(
      o_last
  ));

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer |-> (o_first == !out_in_frame_r));

  a_last_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      transfer && out_in_frame_r |-> (o_last == (out_left_r == (FRAME_LEN_W + 2)'(1))));

  a_first_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !(o_first && o_last));

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit && (send_r == hi_r) |-> (unacked < SEQ_W'(i_cfg.link_window)));

  a_window_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unacked < SEQ_W'(REPLAY_SLOTS));

  a_pointers_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((send_r - base_r) <= unacked) && (unacked <= (top_r - base_r)) &&
      ((top_r - base_r) <= SEQ_W'(REPLAY_SLOTS)));

  a_read_committed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> (send_r != top_r));

  // the frame written is the framer's, whose slot holds no frame that is
  // unacknowledged or still read
  a_slot_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_write |-> (i_row_addr[ROW_ADDR_W-1-:SLOT_BITS] == top_r[SLOT_BITS-1:0]) &&
                      ((top_r - base_r) < SEQ_W'(REPLAY_SLOTS)));

  a_slot_write_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_row_write |-> !(rd_active_r && (rd_seq_r[SLOT_BITS-1:0] == top_r[SLOT_BITS-1:0])));

  a_header_after_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit |-> ((top_r - base_r) < SEQ_W'(REPLAY_SLOTS)) &&
                   !(rd_active_r && (rd_seq_r[SLOT_BITS-1:0] == top_r[SLOT_BITS-1:0])));

  a_row_free_on_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r |-> (row_count_r == '0));

  a_no_data_before_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> (phase_r == L_UP));

  a_state_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(
      {phase_r, out_valid_r, skid_valid_r, load_r, rd_active_r, issue}
  ));
`endif

endmodule
