// =============================================================================
// dmp_fv_mc_link.sv : proof harness of the concentrator framer and link
// =============================================================================

module dmp_fv_mc_link
  import dmp_mc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input link_cfg_t i_cfg,

    // payload from the merge
    input logic  i_valid,
    input word_t i_data,

    // uplink and return words
    input logic  i_ready,
    input logic  i_ret_valid,
    input word_t i_ret_data,
    input logic  i_ret_error
);

  // 4 slots of 4 rows, so the replay buffer and the SEQ window wrap within a
  // few frames
  localparam int REPLAY_ROWS = 16;
  localparam int REPLAY_SLOTS = REPLAY_ROWS / ROWS_PER_SLOT;
  localparam int ROW_ADDR_W = $clog2(REPLAY_ROWS);
  localparam int HEADER_WAIT = 3;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Settings
  // ===========================================================================
  // Legal values, held from reset on.
  link_cfg_t cfg_r;

  always_ff @(posedge i_clk) cfg_r <= i_cfg;

  always_comb a_env_cfg_held : assume (!started_r || !i_rst_n || (i_cfg == cfg_r));

  always_comb
    a_env_cfg_range :
    assume ((i_cfg.frame_max != '0) && (i_cfg.frame_max <= FRAME_LEN_W'(FRAME_PAYLOAD_MAX)) &&
            (i_cfg.flush != '0) && (i_cfg.link_window != '0) && (i_cfg.replay_timeout != '0) &&
            (i_cfg.replay_limit != '0) && (i_cfg.restart_quiet != '0));

  // ===========================================================================
  // Payload contract
  // ===========================================================================
  // An offered word is held until the framer takes it, as the merge's output
  // queue does.
  logic  ready;
  logic  offer_held_r;
  word_t offer_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) offer_held_r <= 1'b0;
    else offer_held_r <= i_valid && !ready;
    offer_data_r <= i_data;
  end

  always_comb
    a_env_payload_held :
    assume (!i_rst_n || !offer_held_r || (i_valid && (i_data == offer_data_r)));

  // ===========================================================================
  // Framer, link and checks
  // ===========================================================================
  logic                     row_write;
  logic    [ROW_ADDR_W-1:0] row_addr;
  row_t                     row_data;
  logic                     frame_commit;
  logic    [FRAME_LEN_W-1:0] frame_length;
  seq_t                     frame_seq;
  logic                     slot_free;
  logic                     slot_free_next;
  logic                     valid;
  word_t                    data;
  logic                     first;
  logic                     last;
  link_events_t             events;
  link_status_t             status;

  dmp_mc_framer #(
      .REPLAY_ROWS(REPLAY_ROWS)
  ) u_framer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_valid        (i_valid),
      .o_ready        (ready),
      .i_data         (i_data),
      .i_seq          (frame_seq),
      .i_free         (slot_free),
      .i_free_next    (slot_free_next),
      .o_row_write    (row_write),
      .o_row_addr     (row_addr),
      .o_row_data     (row_data),
      .o_commit       (frame_commit),
      .o_commit_length(frame_length)
  );

  dmp_mc_link #(
      .REPLAY_ROWS(REPLAY_ROWS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_row_write    (row_write),
      .i_row_addr     (row_addr),
      .i_row_data     (row_data),
      .i_commit       (frame_commit),
      .i_commit_length(frame_length),
      .o_seq          (frame_seq),
      .o_free         (slot_free),
      .o_free_next    (slot_free_next),
      .o_valid        (valid),
      .i_ready        (i_ready),
      .o_data         (data),
      .o_first        (first),
      .o_last         (last),
      .i_ret_valid    (i_ret_valid),
      .i_ret_data     (i_ret_data),
      .i_ret_error    (i_ret_error),
      .o_events       (events),
      .o_status       (status)
  );

  dmp_fv_mc_link_checks #(
      .REPLAY_ROWS(REPLAY_ROWS),
      .HEADER_WAIT(HEADER_WAIT)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cfg      (i_cfg),
      .i_row_write(row_write),
      .i_row_addr (row_addr),
      .i_commit   (frame_commit),
      .o_valid    (valid),
      .i_ready    (i_ready),
      .o_first    (first),
      .commit     (u_dut.commit),
      .base_r     (u_dut.base_r),
      .hi_r       (u_dut.hi_r),
      .send_r     (u_dut.send_r),
      .top_r      (u_dut.top_r),
      .rd_active_r(u_dut.rd_active_r),
      .rd_seq_r   (u_dut.rd_seq_r)
  );

  logic unused_outputs;
  assign unused_outputs = ^{data, last, events, status};

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Slot use is the span from the oldest unacknowledged frame, or from the
  // frame being read if it is older, to the framer's frame. The free flags
  // hold it for the current state, and a framer inside a frame holds a slot
  // that neither span reaches.
  localparam seq_t SLOTS_SEQ = SEQ_W'(REPLAY_SLOTS);

  seq_t in_use_base;
  seq_t in_use_read;
  seq_t in_use;
  logic framer_busy;

  assign in_use_base = u_dut.top_r - u_dut.base_r;
  assign in_use_read = u_dut.top_r - u_dut.rd_seq_r;
  assign in_use = (u_dut.rd_active_r && (in_use_read > in_use_base)) ? in_use_read : in_use_base;
  assign framer_busy = (u_framer.phase_r != '0);

  always_comb
    a_formal_free :
    assert (!i_rst_n || ((u_dut.free_r == (in_use < SLOTS_SEQ)) &&
                         (u_dut.free_next_r == (in_use < SLOTS_SEQ - SEQ_W'(1)))));

  always_comb
    a_formal_read_span :
    assert (!i_rst_n || !u_dut.rd_active_r ||
            ((in_use_read != '0) && (in_use_read <= SLOTS_SEQ)));

  always_comb
    a_formal_framer_slot : assert (!i_rst_n || !framer_busy || (in_use < SLOTS_SEQ));

  always_comb
    a_formal_write_in_frame : assert (!i_rst_n || !u_framer.write_r || framer_busy);

  // A frame read waits for its header in the header register, then in the
  // output register, and the skid entry holds a word only in the first cycle.
  // encodings of L_UP and RS_NONE in the link
  localparam logic [1:0] PHASE_UP = 2'd2;
  localparam logic [1:0] RESTART_NONE = 2'd0;

  logic header_in_output;

  assign header_in_output = u_dut.out_valid_r && u_dut.out_first_r && !u_dut.skid_valid_r;

  always_comb
    a_formal_wait_up :
    assert (!i_rst_n || !u_checks.waiting_r ||
            ((u_checks.wait_r != '0) && (u_dut.phase_r == PHASE_UP) &&
             (u_dut.restart_words_r == RESTART_NONE)));

  always_comb
    a_formal_wait_stage :
    assert (!i_rst_n || !u_checks.waiting_r || !u_checks.ready_held_r ||
            (u_dut.header_pending_r &&
             ((u_checks.wait_r == 4'd1) || ((u_checks.wait_r == 4'd2) && !u_dut.skid_valid_r))) ||
            (!u_dut.header_pending_r && header_in_output && (u_checks.wait_r <= 4'd3)));

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb c_window_full : cover (i_rst_n && (u_checks.unacked == SEQ_W'(REPLAY_SLOTS - 1)));
  always_comb c_slots_full : cover (i_rst_n && ((u_dut.top_r - u_dut.base_r) == SEQ_W'(REPLAY_SLOTS)));
  always_comb c_replay : cover (i_rst_n && events.replay && (u_dut.send_r != u_dut.hi_r));
  always_comb c_header_sent : cover (i_rst_n && u_checks.header_sent && (u_dut.top_r[1:0] == 2'd2));
  always_comb c_header_wait_max : cover (i_rst_n && u_checks.header_sent && u_checks.waiting_r && u_checks.ready_held_r && (u_checks.wait_r == 4'(HEADER_WAIT)));

endmodule
