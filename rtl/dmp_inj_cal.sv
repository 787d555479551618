// =============================================================================
// dmp_inj_cal.sv : injection pulse train and line calibration
// =============================================================================

module dmp_inj_cal
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // raw extractor events and the time base
    input edges_t [NUM_SECTORS-1:0] i_edges,
    input logic                     i_xing_first,

    // register file
    input  inj_cfg_t                                        i_inj_cfg,
    input  logic                                            i_inj_ctrl_valid,
    input  inj_ctrl_t                                       i_inj_ctrl,
    input  logic                                            i_cal_ctrl_valid,
    input  cal_ctrl_t                                       i_cal_ctrl,
    output inj_stat_t                                       o_inj_stat,
    output cal_stat_t                                       o_cal_stat,
    output logic      [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0] o_cal_range,
    output logic      [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0] o_cal_empty,

    // offsets, CAL_OFS[s][0] in and the calibration load out
    input  offsets_t [NUM_SECTORS-1:0]                i_offsets,
    output logic                                      o_load_valid,
    output logic     [NUM_SECTORS-1:0][NUM_LINES-1:0] o_load_mask,
    output offsets_t [NUM_SECTORS-1:0]                o_load_offsets,

    // CAL_HIST reads
    input  logic                         i_hist_valid,
    input  hist_loc_t                    i_hist_loc,
    output logic                         o_hist_ready,
    output logic                         o_hist_rd_valid,
    output logic      [HIST_COUNT_W-1:0] o_hist_rd_data,

    output logic o_inj
);

  localparam int HIST_ADDR_W = $clog2(build_hist_depth(BUILD));
  localparam int TAIL_CYCLES = 16;
  localparam int SKIP_SUM_W = $clog2(2 * NUM_SECTORS + 1);

  typedef enum logic [2:0] {
    CAL_IDLE,
    CAL_CLEAR,
    CAL_PULSES,
    CAL_DRAIN,
    CAL_PASS,
    CAL_LOAD
  } cal_state_e;

  cal_state_e cal_state_r;
  logic       cal_idle;
  logic       cal_accept;
  logic       cal_refuse;
  logic       clear_last;
  logic       clear_busy;

  assign cal_idle = (cal_state_r == CAL_IDLE);

  // train settings taken at an accepted START
  logic [CAL_PULSES_W-1:0] cal_pulses_r;
  logic [  INJ_TIME_W-1:0] cal_width_r;
  logic [  INJ_TIME_W-1:0] cal_period_r;

  // ---------------------------------------------------------------------------
  // Pulse generator
  // ---------------------------------------------------------------------------
  // phase_r is the cycle within the period of the cycle being driven.
  logic                    gen_busy_r;
  logic                    gen_done_r;
  logic                    gen_out_r;
  logic                    gen_stop_r;
  logic [  INJ_TIME_W-1:0] gen_phase_r;
  logic [  INJ_TIME_W-1:0] gen_width_last_r;
  logic [  INJ_TIME_W-1:0] gen_period_last_r;
  logic [ INJ_COUNT_W-1:0] gen_left_r;
  logic [ INJ_COUNT_W-1:0] gen_sent_r;
  logic                    inj_start;
  logic                    inj_empty;
  logic                    inj_stop;
  logic                    gen_launch;
  logic [ INJ_COUNT_W-1:0] gen_launch_count;
  logic                    gen_wrap;
  logic                    gen_stopping;
  logic                    gen_next_pulse;
  logic                    gen_pulse_end;
  logic                    gen_out_nxt;

  assign inj_start = i_inj_ctrl_valid && i_inj_ctrl.start && !gen_busy_r && cal_idle &&
      (i_inj_ctrl.count != '0);
  assign inj_empty = i_inj_ctrl_valid && i_inj_ctrl.start && !gen_busy_r && cal_idle &&
      (i_inj_ctrl.count == '0);
  assign inj_stop = i_inj_ctrl_valid && i_inj_ctrl.stop && gen_busy_r && cal_idle;

  // the calibration train starts in the last cycle of the clear
  assign gen_launch = inj_start || ((cal_state_r == CAL_CLEAR) && clear_last);
  assign gen_launch_count = inj_start ? i_inj_ctrl.count : INJ_COUNT_W'(cal_pulses_r);

  assign gen_wrap = (gen_phase_r == gen_period_last_r);
  assign gen_stopping = gen_stop_r || inj_stop;
  assign gen_next_pulse = gen_busy_r && gen_wrap && (gen_left_r != '0) && !gen_stopping;
  assign gen_pulse_end = gen_out_r && (gen_phase_r == gen_width_last_r);
  assign gen_out_nxt = gen_next_pulse || (gen_out_r && !gen_pulse_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_busy_r <= 1'b0;
      gen_done_r <= 1'b0;
      gen_out_r  <= 1'b0;
      gen_stop_r <= 1'b0;
      gen_left_r <= '0;
      gen_sent_r <= '0;
    end else if (gen_launch) begin
      gen_busy_r <= 1'b1;
      gen_done_r <= 1'b0;
      gen_out_r  <= 1'b1;
      gen_stop_r <= 1'b0;
      gen_left_r <= gen_launch_count - 1'b1;
      gen_sent_r <= INJ_COUNT_W'(1);
    end else if (inj_empty) begin
      gen_done_r <= 1'b1;
      gen_sent_r <= '0;
    end else if (gen_busy_r) begin
      gen_out_r <= gen_out_nxt;
      if (inj_stop) gen_stop_r <= 1'b1;
      if (gen_next_pulse) begin
        gen_left_r <= gen_left_r - 1'b1;
        gen_sent_r <= gen_sent_r + 1'b1;
      end
      if (!gen_out_nxt && (gen_left_r == '0 || gen_stopping)) begin
        gen_busy_r <= 1'b0;
        gen_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_launch) begin
      gen_phase_r       <= '0;
      gen_width_last_r  <= (inj_start ? i_inj_cfg.width : cal_width_r) - 1'b1;
      gen_period_last_r <= (inj_start ? i_inj_cfg.period : cal_period_r) - 1'b1;
    end else if (gen_busy_r) begin
      gen_phase_r <= gen_wrap ? '0 : gen_phase_r + 1'b1;
    end
  end

  // gated so that the first cycle of a reset already drives it low
  assign o_inj = gen_out_r && i_rst_n;

  assign o_inj_stat.busy = gen_busy_r;
  assign o_inj_stat.done = gen_done_r;
  assign o_inj_stat.sent = gen_sent_r;

  // ---------------------------------------------------------------------------
  // Calibration control
  // ---------------------------------------------------------------------------
  logic                       cal_start;
  logic                       cal_manual_r;
  logic                       cal_done_r;
  logic                       cal_refused_r;
  logic                       gate_r;
  logic                       tail_r;
  logic [     INJ_TIME_W-1:0] tail_left_r;
  logic                       last_launch;
  logic                       pass_done;
  logic                       drained;
  logic                       book_busy;
  logic                       hist_busy;
  logic [EXTRACT_LATENCY-1:0] gate_delay_r;

  assign cal_start = i_cal_ctrl_valid && i_cal_ctrl.start && cal_idle && !gen_busy_r;
  assign cal_refuse = cal_start && ((i_cal_ctrl.pulses == '0) ||
                                    (i_inj_cfg.period < INJ_TIME_W'(CAL_MIN_PERIOD)));
  assign cal_accept = cal_start && !cal_refuse;

  // a pulse of the calibration train that leaves no pulse to follow
  assign last_launch = (cal_state_r == CAL_PULSES) && gen_next_pulse && (gen_left_r == INJ_COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (cal_accept) begin
      cal_manual_r <= i_cal_ctrl.manual;
      cal_pulses_r <= i_cal_ctrl.pulses;
      cal_width_r  <= i_inj_cfg.width;
      cal_period_r <= i_inj_cfg.period;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_state_r   <= CAL_IDLE;
      cal_done_r    <= 1'b0;
      cal_refused_r <= 1'b0;
      gate_r        <= 1'b0;
      tail_r        <= 1'b0;
      tail_left_r   <= '0;
    end else begin
      unique case (cal_state_r)
        CAL_IDLE: begin
          if (cal_refuse) begin
            cal_refused_r <= 1'b1;
            cal_done_r    <= 1'b0;
          end else if (cal_accept) begin
            cal_refused_r <= 1'b0;
            cal_done_r    <= 1'b0;
            cal_state_r   <= CAL_CLEAR;
          end
        end

        CAL_CLEAR: begin
          if (clear_last) begin
            cal_state_r <= CAL_PULSES;
            gate_r      <= 1'b1;
            tail_r      <= (cal_pulses_r == CAL_PULSES_W'(1));
            tail_left_r <= cal_period_r - INJ_TIME_W'(TAIL_CYCLES);
          end
        end

        // The span ends PERIOD - 16 cycles after the last pulse began.
        CAL_PULSES: begin
          if (last_launch) begin
            tail_r      <= 1'b1;
            tail_left_r <= cal_period_r - INJ_TIME_W'(TAIL_CYCLES);
          end else if (tail_r) begin
            if (tail_left_r == '0) begin
              gate_r      <= 1'b0;
              tail_r      <= 1'b0;
              cal_state_r <= CAL_DRAIN;
            end else begin
              tail_left_r <= tail_left_r - 1'b1;
            end
          end
        end

        CAL_DRAIN: begin
          if (drained) cal_state_r <= CAL_PASS;
        end

        CAL_PASS: begin
          if (pass_done) begin
            if (cal_manual_r) begin
              cal_state_r <= CAL_IDLE;
              cal_done_r  <= 1'b1;
            end else begin
              cal_state_r <= CAL_LOAD;
            end
          end
        end

        CAL_LOAD: begin
          if (i_xing_first) begin
            cal_state_r <= CAL_IDLE;
            cal_done_r  <= 1'b1;
          end
        end

        default: cal_state_r <= CAL_IDLE;
      endcase
    end
  end

  // span of raw cycles, aligned with the extractor output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_delay_r <= '0;
    else gate_delay_r <= {gate_delay_r[EXTRACT_LATENCY-2:0], gate_r};
  end

  // ---------------------------------------------------------------------------
  // Booking, one unit per sector
  // ---------------------------------------------------------------------------
  logic     [NUM_SECTORS-1:0]      head_valid;
  booking_t [NUM_SECTORS-1:0]      head;
  logic     [NUM_SECTORS-1:0]      pop;
  logic     [NUM_SECTORS-1:0][1:0] skips;
  logic     [NUM_SECTORS-1:0]      sector_busy;

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_book
    dmp_ic_book u_book (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_edges     (i_edges[s]),
        .i_gate      (gate_delay_r[EXTRACT_LATENCY-1]),
        .o_head_valid(head_valid[s]),
        .o_head      (head[s]),
        .i_pop       (pop[s]),
        .o_skips     (skips[s]),
        .o_busy      (sector_busy[s])
    );
  end

  assign book_busy = |sector_busy;
  assign drained = (cal_state_r == CAL_DRAIN) && !gen_busy_r && (gate_delay_r == '0) &&
      !book_busy && !hist_busy;

  // skip count, summed then added
  logic [SKIP_SUM_W-1:0] skip_sum;
  logic [SKIP_SUM_W-1:0] skip_sum_r;
  logic [   SKIPS_W-1:0] skips_r;
  logic [     SKIPS_W:0] skips_nxt;

  always_comb begin
    skip_sum = '0;
    for (int s = 0; s < NUM_SECTORS; s++) skip_sum = skip_sum + SKIP_SUM_W'(skips[s]);
  end

  assign skips_nxt = {1'b0, skips_r} + (SKIPS_W + 1)'(skip_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_sum_r <= '0;
      skips_r    <= '0;
    end else begin
      skip_sum_r <= skip_sum;
      if (cal_accept) skips_r <= '0;
      else skips_r <= skips_nxt[SKIPS_W] ? '1 : skips_nxt[SKIPS_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Histograms and offset pass
  // ---------------------------------------------------------------------------
  logic                   pass_valid;
  logic [HIST_ADDR_W-1:0] pass_addr;
  logic                   pass_ready;
  logic                   pass_rd_valid;
  logic [HIST_WORD_W-1:0] pass_rd_data;

  dmp_ic_hist #(
      .BUILD(BUILD)
  ) u_hist (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (cal_accept),
      .o_clear_busy   (clear_busy),
      .o_clear_last   (clear_last),
      .i_head_valid   (head_valid),
      .i_head         (head),
      .o_pop          (pop),
      .o_busy         (hist_busy),
      .i_pass_valid   (pass_valid),
      .i_pass_addr    (pass_addr),
      .o_pass_ready   (pass_ready),
      .o_pass_rd_valid(pass_rd_valid),
      .o_pass_rd_data (pass_rd_data),
      .i_apb_valid    (i_hist_valid),
      .i_apb_loc      (i_hist_loc),
      .o_apb_ready    (o_hist_ready),
      .o_apb_rd_valid (o_hist_rd_valid),
      .o_apb_rd_data  (o_hist_rd_data)
  );

  logic [NUM_SECTORS-1:0][      OFFSET_W-1:0]               ref_offsets;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0][OFFSET_W-1:0] results;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               range_lines;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               empty_lines;

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_ref
    assign ref_offsets[s] = i_offsets[s][LINE_REF];
  end

  dmp_ic_offset #(
      .BUILD(BUILD)
  ) u_offset (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (drained),
      .i_clear      (cal_accept),
      .o_done       (pass_done),
      .i_ref_offsets(ref_offsets),
      .o_rq_valid   (pass_valid),
      .o_rq_addr    (pass_addr),
      .i_rq_ready   (pass_ready),
      .i_rd_valid   (pass_rd_valid),
      .i_rd_data    (pass_rd_data),
      .o_offsets    (results),
      .o_range      (range_lines),
      .o_empty      (empty_lines)
  );

  // ---------------------------------------------------------------------------
  // Load and status
  // ---------------------------------------------------------------------------
  assign o_load_valid = (cal_state_r == CAL_LOAD) && i_xing_first;

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_load
    assign o_load_mask[s]              = {~empty_lines[s], 1'b0};
    assign o_load_offsets[s][LINE_REF] = '0;
    for (genvar line = 1; line < NUM_LINES; line++) begin : g_line
      assign o_load_offsets[s][line] = results[s][line-1];
    end
  end

  assign o_cal_range        = range_lines;
  assign o_cal_empty        = empty_lines;
  assign o_cal_stat.busy    = !cal_idle;
  assign o_cal_stat.done    = cal_done_r;
  assign o_cal_stat.refused = cal_refused_r;
  assign o_cal_stat.range   = |range_lines;
  assign o_cal_stat.empty   = |empty_lines;
  assign o_cal_stat.skips   = skips_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_inj_low_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj |-> gen_busy_r);

  a_width_below_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gen_busy_r |-> (gen_width_last_r < gen_period_last_r));

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_inj_ctrl_valid && i_cal_ctrl_valid));

  a_load_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_valid |=> !o_load_valid);

  a_span_in_calibration :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_r |-> (cal_state_r == CAL_PULSES));

  a_clear_before_train :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (cal_state_r == CAL_PULSES) |-> !clear_busy);
`endif

endmodule
