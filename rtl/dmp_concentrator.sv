// =============================================================================
// dmp_concentrator.sv : module data concentrator top level
// =============================================================================

module dmp_concentrator
  import dmp_mc_pkg::*;
#(
  parameter int NUM_CHIPS = NUM_CHIPS_MAX
) (
  input logic i_clk,
  input logic i_rst_n,

  // chip links
  input logic  [NUM_CHIPS-1:0] i_chip_valid,
  input word_t [NUM_CHIPS-1:0] i_chip_data,
  input logic  [NUM_CHIPS-1:0] i_chip_ctrl,
  input logic  [NUM_CHIPS-1:0] i_chip_error,
  input logic  [NUM_CHIPS-1:0] i_chip_locked,

  // triggers
  input logic     i_trig,
  input trig_id_t i_trig_id,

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

  // APB
  input  logic         i_psel,
  input  logic         i_penable,
  input  logic         i_pwrite,
  input  logic  [19:0] i_paddr,
  input  word_t        i_pwdata,
  output word_t        o_prdata,
  output logic         o_pready,
  output logic         o_pslverr
);

  // ---------------------------------------------------------------------------
  // Settings and counter events
  // ---------------------------------------------------------------------------
  intake_cfg_t                      intake_cfg;
  link_cfg_t                        link_cfg;
  rx_events_t    [   NUM_CHIPS-1:0] rx_events;
  merge_events_t [   NUM_CHIPS-1:0] merge_events;
  chip_events_t  [   NUM_CHIPS-1:0] chip_events;
  link_events_t                     link_events;
  link_status_t                     link_status;
  logic                             trig_lost_event;
  logic          [TRIG_LEVEL_W-1:0] trig_level;

  // ---------------------------------------------------------------------------
  // Descriptor queues and chip buffer read ports
  // ---------------------------------------------------------------------------
  logic          [   NUM_CHIPS-1:0] desc_valid;
  descriptor_t   [   NUM_CHIPS-1:0] desc_head;
  logic          [   NUM_CHIPS-1:0] desc_pop;
  logic          [   NUM_CHIPS-1:0] chip_down;
  logic          [   NUM_CHIPS-1:0] chip_flush;
  logic          [     NUM_IDS-1:0] id_map;

  logic          [   NUM_CHIPS-1:0] read_request;
  logic          [   NUM_CHIPS-1:0] read_ready;
  logic          [   NUM_CHIPS-1:0] read_valid;
  word_t         [   NUM_CHIPS-1:0] read_data;
  logic          [   NUM_CHIPS-1:0] skip_request;
  buf_len_t      [   NUM_CHIPS-1:0] skip_length;

  // ---------------------------------------------------------------------------
  // Chip receivers and buffers
  // ---------------------------------------------------------------------------
  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_chip
    logic                     buf_write;
    buf_addr_t                buf_write_addr;
    word_t                    buf_write_data;
    logic      [BUF_ADDR_W:0] buf_limit;
    logic      [BUF_ADDR_W:0] buf_read_ptr;

    dmp_mc_rx u_rx (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_valid         (i_chip_valid[chip]),
        .i_data          (i_chip_data[chip]),
        .i_ctrl          (i_chip_ctrl[chip]),
        .i_error         (i_chip_error[chip]),
        .i_locked        (i_chip_locked[chip]),
        .i_enable        (intake_cfg.enable && intake_cfg.chip_en[chip]),
        .i_window        (intake_cfg.window),
        .i_idle_close    (intake_cfg.idle_close),
        .i_flush         (chip_flush[chip]),
        .i_id_map        (id_map),
        .o_buf_write     (buf_write),
        .o_buf_write_addr(buf_write_addr),
        .o_buf_write_data(buf_write_data),
        .o_buf_limit     (buf_limit),
        .i_buf_read_ptr  (buf_read_ptr),
        .o_desc_valid    (desc_valid[chip]),
        .o_desc          (desc_head[chip]),
        .i_desc_pop      (desc_pop[chip]),
        .o_down          (chip_down[chip]),
        .o_events        (rx_events[chip])
    );

    dmp_mc_chip_buffer u_buffer (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_flush      (chip_flush[chip]),
        .i_write      (buf_write),
        .i_write_addr (buf_write_addr),
        .i_write_data (buf_write_data),
        .i_limit      (buf_limit),
        .o_read_ptr   (buf_read_ptr),
        .i_read       (read_request[chip]),
        .o_read_ready (read_ready[chip]),
        .o_read_valid (read_valid[chip]),
        .o_read_data  (read_data[chip]),
        .i_skip       (skip_request[chip]),
        .i_skip_length(skip_length[chip])
    );

    assign chip_events[chip] = '{
            protocol: rx_events[chip].protocol,
            resync: rx_events[chip].resync,
            rate: rx_events[chip].rate,
            decode: rx_events[chip].decode,
            format: rx_events[chip].format,
            truncated: rx_events[chip].truncated,
            late: merge_events[chip].late,
            missing: merge_events[chip].missing,
            stale: merge_events[chip].stale,
            fragment: rx_events[chip].fragment
        };
  end

  // ---------------------------------------------------------------------------
  // Expected triggers
  // ---------------------------------------------------------------------------
  logic     head_valid;
  trig_id_t head_id;
  logic     head_trig_lost;
  logic     head_expired;
  logic     head_pop;

  dmp_mc_trigger u_trigger (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_trig           (i_trig),
      .i_trig_id        (i_trig_id),
      .i_enable         (intake_cfg.enable),
      .i_event_timeout  (intake_cfg.event_timeout),
      .o_head_valid     (head_valid),
      .o_head_id        (head_id),
      .o_head_trig_lost (head_trig_lost),
      .o_head_expired   (head_expired),
      .i_head_pop       (head_pop),
      .o_id_map         (id_map),
      .o_level          (trig_level),
      .o_trig_lost_event(trig_lost_event)
  );

  // ---------------------------------------------------------------------------
  // Event merge
  // ---------------------------------------------------------------------------
  logic  payload_valid;
  logic  payload_ready;
  word_t payload_data;

  dmp_mc_merge #(
      .NUM_CHIPS(NUM_CHIPS)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_chip_en       (intake_cfg.chip_en[NUM_CHIPS-1:0]),
      .i_chip_down     (chip_down),
      .i_head_valid    (head_valid),
      .i_head_id       (head_id),
      .i_head_trig_lost(head_trig_lost),
      .i_head_expired  (head_expired),
      .o_head_pop      (head_pop),
      .i_id_map        (id_map),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc_head),
      .o_desc_pop      (desc_pop),
      .o_flush         (chip_flush),
      .o_read          (read_request),
      .i_read_ready    (read_ready),
      .i_read_valid    (read_valid),
      .i_read_data     (read_data),
      .o_skip          (skip_request),
      .o_skip_length   (skip_length),
      .o_events        (merge_events),
      .o_valid         (payload_valid),
      .i_ready         (payload_ready),
      .o_data          (payload_data)
  );

  // ---------------------------------------------------------------------------
  // Framer and link
  // ---------------------------------------------------------------------------
  logic                     row_write;
  logic [REPLAY_ADDR_W-1:0] row_addr;
  row_t                     row_data;
  logic                     frame_commit;
  logic [  FRAME_LEN_W-1:0] frame_length;
  seq_t                     frame_seq;
  logic                     slot_free;
  logic                     slot_free_next;

  dmp_mc_framer u_framer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (link_cfg),
      .i_valid        (payload_valid),
      .o_ready        (payload_ready),
      .i_data         (payload_data),
      .i_seq          (frame_seq),
      .i_free         (slot_free),
      .i_free_next    (slot_free_next),
      .o_row_write    (row_write),
      .o_row_addr     (row_addr),
      .o_row_data     (row_data),
      .o_commit       (frame_commit),
      .o_commit_length(frame_length)
  );

  dmp_mc_link u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (link_cfg),
      .i_row_write    (row_write),
      .i_row_addr     (row_addr),
      .i_row_data     (row_data),
      .i_commit       (frame_commit),
      .i_commit_length(frame_length),
      .o_seq          (frame_seq),
      .o_free         (slot_free),
      .o_free_next    (slot_free_next),
      .o_valid        (o_valid),
      .i_ready        (i_ready),
      .o_data         (o_data),
      .o_first        (o_first),
      .o_last         (o_last),
      .i_ret_valid    (i_ret_valid),
      .i_ret_data     (i_ret_data),
      .i_ret_error    (i_ret_error),
      .o_events       (link_events),
      .o_status       (link_status)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dmp_mc_regfile #(
      .NUM_CHIPS(NUM_CHIPS)
  ) u_regfile (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_intake_cfg (intake_cfg),
      .o_link_cfg   (link_cfg),
      .i_chip_events(chip_events),
      .i_link_events(link_events),
      .i_trig_lost  (trig_lost_event),
      .i_link_status(link_status),
      .i_trig_level (trig_level),
      .i_chip_locked(i_chip_locked)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid && !o_pready && !o_pslverr);

  a_uplink_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ) && $stable(
      o_first
  ) && $stable(
      o_last
  ));

  a_controls_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown({o_valid, o_pready, o_pslverr}));
`endif

endmodule
