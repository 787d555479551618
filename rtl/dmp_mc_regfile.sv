// =============================================================================
// dmp_mc_regfile.sv : concentrator registers, counters and APB slave
// =============================================================================

module dmp_mc_regfile
  import dmp_mc_pkg::*;
#(
  parameter int NUM_CHIPS = NUM_CHIPS_MAX
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB
  input  logic         i_psel,
  input  logic         i_penable,
  input  logic         i_pwrite,
  input  logic  [19:0] i_paddr,
  input  word_t        i_pwdata,
  output word_t        o_prdata,
  output logic         o_pready,
  output logic         o_pslverr,

  // settings in force
  output intake_cfg_t o_intake_cfg,
  output link_cfg_t   o_link_cfg,

  // counter events and status
  input chip_events_t [   NUM_CHIPS-1:0] i_chip_events,
  input link_events_t                    i_link_events,
  input logic                            i_trig_lost,
  input link_status_t                    i_link_status,
  input logic         [TRIG_LEVEL_W-1:0] i_trig_level,
  input logic         [   NUM_CHIPS-1:0] i_chip_locked
);

  localparam int ADDR_W = 20;
  localparam int CHIP_INDEX_W = $clog2(CHIP_COUNTERS);
  localparam int LINK_INDEX_W = $clog2(LINK_COUNTERS);

  // register map
  localparam logic [ADDR_W-1:0] ADDR_ID = 20'h00000;
  localparam logic [ADDR_W-1:0] ADDR_CTRL = 20'h00004;
  localparam logic [ADDR_W-1:0] ADDR_WINDOW = 20'h00008;
  localparam logic [ADDR_W-1:0] ADDR_IDLE_CLOSE = 20'h0000C;
  localparam logic [ADDR_W-1:0] ADDR_EVENT_TIMEOUT = 20'h00010;
  localparam logic [ADDR_W-1:0] ADDR_FRAME_MAX = 20'h00014;
  localparam logic [ADDR_W-1:0] ADDR_FLUSH = 20'h00018;
  localparam logic [ADDR_W-1:0] ADDR_LINK_WINDOW = 20'h0001C;
  localparam logic [ADDR_W-1:0] ADDR_REPLAY_TIMEOUT = 20'h00020;
  localparam logic [ADDR_W-1:0] ADDR_REPLAY_LIMIT = 20'h00024;
  localparam logic [ADDR_W-1:0] ADDR_RESTART_QUIET = 20'h00028;
  localparam logic [ADDR_W-1:0] ADDR_STATUS = 20'h0002C;
  localparam logic [ADDR_W-1:0] ADDR_LINK_COUNT = 20'h00080;
  localparam logic [ADDR_W-1:0] ADDR_CHIP_COUNT = 20'h00100;
  localparam logic [ADDR_W-1:0] LINK_COUNT_SPAN = ADDR_W'(4 * LINK_COUNTERS);
  localparam logic [ADDR_W-1:0] CHIP_COUNT_SPAN = ADDR_W'(64 * NUM_CHIPS);

  localparam word_t ID_VALUE = 32'h444D_4443;

  // field positions
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_CHIP_EN_LSB = 8;
  localparam int STATUS_LINK_FAIL_BIT = 0;
  localparam int STATUS_LINK_UP_BIT = 1;
  localparam int STATUS_TRIG_LEVEL_LSB = 8;
  localparam int STATUS_UNACKED_LSB = 16;
  localparam int STATUS_LOCKED_LSB = 24;

  localparam intake_cfg_t INTAKE_RESET = '{
      enable: 1'b0,
      chip_en: '1,
      window: 3'd3,
      idle_close: 8'd16,
      event_timeout: EVENT_TIMEOUT_W'(3840)
  };

  localparam link_cfg_t LINK_RESET = '{
      frame_max: FRAME_LEN_W'(FRAME_PAYLOAD_MAX),
      flush: 8'd16,
      link_window: WINDOW_W'(32),
      replay_timeout: 16'd4096,
      replay_limit: 8'd8,
      restart_quiet: 16'd2048
  };

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_WINDOW,
    REG_IDLE_CLOSE,
    REG_EVENT_TIMEOUT,
    REG_FRAME_MAX,
    REG_FLUSH,
    REG_LINK_WINDOW,
    REG_REPLAY_TIMEOUT,
    REG_REPLAY_LIMIT,
    REG_RESTART_QUIET,
    REG_STATUS,
    REG_LINK_COUNT,
    REG_CHIP_COUNT
  } reg_e;

  // ---------------------------------------------------------------------------
  // Access capture
  // ---------------------------------------------------------------------------
  // The access phase is taken once and answered three cycles later. A setup
  // phase that began in reset is answered like any other.
  logic               busy_r;
  logic               req_valid_r;
  logic               req_write_r;
  logic  [ADDR_W-1:0] req_addr_r;
  word_t              req_wdata_r;
  logic               capture;
  logic               respond;

  assign capture = i_psel && i_penable && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      req_valid_r <= 1'b0;
    end else begin
      busy_r      <= (busy_r && !respond) || capture;
      req_valid_r <= capture;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      req_write_r <= i_pwrite;
      req_addr_r  <= i_paddr;
      req_wdata_r <= i_pwdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg_e                    decode_reg;
  logic [      CHIP_W-1:0] decode_chip;
  logic [CHIP_INDEX_W-1:0] decode_chip_index;
  logic [LINK_INDEX_W-1:0] decode_link_index;
  logic [      ADDR_W-1:0] link_offset;
  logic [      ADDR_W-1:0] chip_offset;

  assign link_offset       = req_addr_r - ADDR_LINK_COUNT;
  assign chip_offset       = req_addr_r - ADDR_CHIP_COUNT;
  assign decode_link_index = LINK_INDEX_W'(link_offset[ADDR_W-1:2]);
  assign decode_chip       = chip_offset[6+:CHIP_W];
  assign decode_chip_index = CHIP_INDEX_W'(chip_offset[5:2]);

  always_comb begin
    decode_reg = REG_NONE;
    if (req_addr_r[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end else if (link_offset < LINK_COUNT_SPAN) begin
      decode_reg = REG_LINK_COUNT;
    end else if (chip_offset < CHIP_COUNT_SPAN) begin
      if (chip_offset[5:2] < 4'(CHIP_COUNTERS)) decode_reg = REG_CHIP_COUNT;
    end else begin
      unique case (req_addr_r)
        ADDR_ID:             decode_reg = REG_ID;
        ADDR_CTRL:           decode_reg = REG_CTRL;
        ADDR_WINDOW:         decode_reg = REG_WINDOW;
        ADDR_IDLE_CLOSE:     decode_reg = REG_IDLE_CLOSE;
        ADDR_EVENT_TIMEOUT:  decode_reg = REG_EVENT_TIMEOUT;
        ADDR_FRAME_MAX:      decode_reg = REG_FRAME_MAX;
        ADDR_FLUSH:          decode_reg = REG_FLUSH;
        ADDR_LINK_WINDOW:    decode_reg = REG_LINK_WINDOW;
        ADDR_REPLAY_TIMEOUT: decode_reg = REG_REPLAY_TIMEOUT;
        ADDR_REPLAY_LIMIT:   decode_reg = REG_REPLAY_LIMIT;
        ADDR_RESTART_QUIET:  decode_reg = REG_RESTART_QUIET;
        ADDR_STATUS:         decode_reg = REG_STATUS;
        default:             decode_reg = REG_NONE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  intake_cfg_t                                                             intake_r;
  link_cfg_t                                                               link_r;
  logic                                                                    link_fail_r;
  logic        [LINK_COUNTERS-1:0][LINK_COUNTER_W-1:0]                     link_count;
  logic        [    NUM_CHIPS-1:0][ CHIP_COUNTERS-1:0][CHIP_COUNTER_W-1:0] chip_count;

  // ---------------------------------------------------------------------------
  // First read stage
  // ---------------------------------------------------------------------------
  word_t                                                                   small_data;
  word_t                                                                   link_data;
  word_t                                                                   chip_data;

  always_comb begin
    small_data = '0;
    unique case (decode_reg)
      REG_ID:             small_data = ID_VALUE;
      REG_CTRL: begin
        small_data[CTRL_ENABLE_BIT]                 = intake_r.enable;
        small_data[CTRL_CHIP_EN_LSB+:NUM_CHIPS_MAX] = intake_r.chip_en;
      end
      REG_WINDOW:         small_data = WORD_W'(intake_r.window);
      REG_IDLE_CLOSE:     small_data = WORD_W'(intake_r.idle_close);
      REG_EVENT_TIMEOUT:  small_data = WORD_W'(intake_r.event_timeout);
      REG_FRAME_MAX:      small_data = WORD_W'(link_r.frame_max);
      REG_FLUSH:          small_data = WORD_W'(link_r.flush);
      REG_LINK_WINDOW:    small_data = WORD_W'(link_r.link_window);
      REG_REPLAY_TIMEOUT: small_data = WORD_W'(link_r.replay_timeout);
      REG_REPLAY_LIMIT:   small_data = WORD_W'(link_r.replay_limit);
      REG_RESTART_QUIET:  small_data = WORD_W'(link_r.restart_quiet);
      REG_STATUS: begin
        small_data[STATUS_LINK_FAIL_BIT]                = link_fail_r;
        small_data[STATUS_LINK_UP_BIT]                  = i_link_status.link_up;
        small_data[STATUS_TRIG_LEVEL_LSB+:TRIG_LEVEL_W] = i_trig_level;
        small_data[STATUS_UNACKED_LSB+:WINDOW_W]        = i_link_status.unacked;
        small_data[STATUS_LOCKED_LSB+:NUM_CHIPS]        = i_chip_locked;
      end
      default:            small_data = '0;
    endcase
  end

  always_comb begin
    link_data = '0;
    for (int f = 0; f < LINK_COUNTERS; f++) begin
      if (decode_link_index == LINK_INDEX_W'(f)) link_data = link_count[f];
    end
  end

  always_comb begin
    chip_data = '0;
    for (int chip = 0; chip < NUM_CHIPS; chip++) begin
      for (int f = 0; f < CHIP_COUNTERS; f++) begin
        if ((decode_chip == CHIP_W'(chip)) && (decode_chip_index == CHIP_INDEX_W'(f))) begin
          chip_data = WORD_W'(chip_count[chip][f]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage, select and refusals
  // ---------------------------------------------------------------------------
  logic                     stage_valid_r;
  logic                     stage_write_r;
  reg_e                     stage_reg_r;
  logic  [      CHIP_W-1:0] stage_chip_r;
  logic  [CHIP_INDEX_W-1:0] stage_chip_index_r;
  logic  [LINK_INDEX_W-1:0] stage_link_index_r;
  word_t                    stage_wdata_r;
  word_t                    stage_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= req_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_valid_r) begin
      stage_write_r      <= req_write_r;
      stage_reg_r        <= decode_reg;
      stage_chip_r       <= decode_chip;
      stage_chip_index_r <= decode_chip_index;
      stage_link_index_r <= decode_link_index;
      stage_wdata_r      <= req_wdata_r;
      unique case (decode_reg)
        REG_LINK_COUNT: stage_data_r <= link_data;
        REG_CHIP_COUNT: stage_data_r <= chip_data;
        default:        stage_data_r <= small_data;
      endcase
    end
  end

  // refused field values
  logic refuse;
  logic refuse_value;

  always_comb begin
    unique case (stage_reg_r)
      REG_WINDOW:
      refuse_value = (stage_wdata_r[2:0] == 3'd0) || (stage_wdata_r[2:0] > 3'(WINDOW_MAX));
      REG_IDLE_CLOSE: refuse_value = (stage_wdata_r[7:0] == '0);
      REG_EVENT_TIMEOUT: refuse_value = (stage_wdata_r[EVENT_TIMEOUT_W-1:0] == '0);
      REG_FRAME_MAX:
      refuse_value = (stage_wdata_r[FRAME_LEN_W-1:0] == '0) ||
          (stage_wdata_r[FRAME_LEN_W-1:0] > FRAME_LEN_W'(FRAME_PAYLOAD_MAX));
      REG_FLUSH: refuse_value = (stage_wdata_r[7:0] == '0);
      REG_LINK_WINDOW: refuse_value = (stage_wdata_r[WINDOW_W-1:0] == '0);
      REG_REPLAY_TIMEOUT: refuse_value = (stage_wdata_r[15:0] == '0);
      REG_REPLAY_LIMIT: refuse_value = (stage_wdata_r[7:0] == '0);
      REG_RESTART_QUIET: refuse_value = (stage_wdata_r[15:0] == '0);
      default: refuse_value = 1'b0;
    endcase
  end

  assign refuse = (stage_reg_r == REG_NONE) || (stage_write_r && refuse_value);

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic                     ready_r;
  logic                     error_r;
  word_t                    rdata_r;
  logic                     resp_write_r;
  reg_e                     resp_reg_r;
  logic  [      CHIP_W-1:0] resp_chip_r;
  logic  [CHIP_INDEX_W-1:0] resp_chip_index_r;
  logic  [LINK_INDEX_W-1:0] resp_link_index_r;
  word_t                    resp_wdata_r;
  logic                     write_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      error_r      <= 1'b0;
      resp_write_r <= 1'b0;
      resp_reg_r   <= REG_NONE;
    end else begin
      ready_r      <= stage_valid_r;
      error_r      <= stage_valid_r && refuse;
      resp_write_r <= stage_valid_r && stage_write_r;
      resp_reg_r   <= stage_reg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid_r) begin
      rdata_r           <= (stage_write_r || refuse) ? '0 : stage_data_r;
      resp_chip_r       <= stage_chip_r;
      resp_chip_index_r <= stage_chip_index_r;
      resp_link_index_r <= stage_link_index_r;
      resp_wdata_r      <= stage_wdata_r;
    end
  end

  assign respond    = ready_r;
  assign write_fire = ready_r && resp_write_r && !error_r;

  // gated so that the first cycle of a reset already shows no response
  assign o_pready   = ready_r && i_rst_n;
  assign o_pslverr  = error_r && i_rst_n;
  assign o_prdata   = rdata_r;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Written at the end of the answering cycle, so a unit that samples a
  // setting in that cycle still sees the old value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_r <= INTAKE_RESET;
      link_r   <= LINK_RESET;
    end else if (write_fire) begin
      unique case (resp_reg_r)
        REG_CTRL: begin
          intake_r.enable  <= resp_wdata_r[CTRL_ENABLE_BIT];
          intake_r.chip_en <= resp_wdata_r[CTRL_CHIP_EN_LSB+:NUM_CHIPS_MAX];
        end
        REG_WINDOW:         intake_r.window <= resp_wdata_r[2:0];
        REG_IDLE_CLOSE:     intake_r.idle_close <= resp_wdata_r[7:0];
        REG_EVENT_TIMEOUT:  intake_r.event_timeout <= resp_wdata_r[EVENT_TIMEOUT_W-1:0];
        REG_FRAME_MAX:      link_r.frame_max <= resp_wdata_r[FRAME_LEN_W-1:0];
        REG_FLUSH:          link_r.flush <= resp_wdata_r[7:0];
        REG_LINK_WINDOW:    link_r.link_window <= resp_wdata_r[WINDOW_W-1:0];
        REG_REPLAY_TIMEOUT: link_r.replay_timeout <= resp_wdata_r[15:0];
        REG_REPLAY_LIMIT:   link_r.replay_limit <= resp_wdata_r[7:0];
        REG_RESTART_QUIET:  link_r.restart_quiet <= resp_wdata_r[15:0];
        default:            ;
      endcase
    end
  end

  assign o_intake_cfg = intake_r;
  assign o_link_cfg   = link_r;

  // ---------------------------------------------------------------------------
  // STATUS.LINK_FAIL
  // ---------------------------------------------------------------------------
  // A set in the cycle of a clearing write wins.
  logic link_fail_clear;

  assign link_fail_clear = write_fire && (resp_reg_r == REG_STATUS) &&
      resp_wdata_r[STATUS_LINK_FAIL_BIT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_fail_r <= 1'b0;
    end else if (i_link_status.link_fail_set) begin
      link_fail_r <= 1'b1;
    end else if (link_fail_clear) begin
      link_fail_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Link counters
  // ---------------------------------------------------------------------------
  // A write clears the counter and the step of the same cycle still counts.
  logic [LINK_COUNTERS-1:0] link_step;
  logic                     link_clear_any;

  assign link_step      = {i_trig_lost, i_link_events};
  assign link_clear_any = write_fire && (resp_reg_r == REG_LINK_COUNT);

  for (genvar f = 0; f < LINK_COUNTERS; f++) begin : g_link_counters
    logic [LINK_COUNTER_W-1:0] count_r;
    logic                      clear;

    assign clear = link_clear_any && (resp_link_index_r == LINK_INDEX_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else if (clear) begin
        count_r <= LINK_COUNTER_W'(link_step[f]);
      end else if (link_step[f] && (count_r != '1)) begin
        count_r <= count_r + 1'b1;
      end
    end

    assign link_count[f] = count_r;
  end

  // ---------------------------------------------------------------------------
  // Chip counters
  // ---------------------------------------------------------------------------
  logic chip_clear_any;

  assign chip_clear_any = write_fire && (resp_reg_r == REG_CHIP_COUNT);

  for (genvar chip = 0; chip < NUM_CHIPS; chip++) begin : g_chip
    logic [CHIP_COUNTERS-1:0] step;

    assign step = i_chip_events[chip];

    for (genvar f = 0; f < CHIP_COUNTERS; f++) begin : g_counters
      logic [CHIP_COUNTER_W-1:0] count_r;
      logic                      clear;

      assign clear = chip_clear_any && (resp_chip_r == CHIP_W'(chip)) &&
          (resp_chip_index_r == CHIP_INDEX_W'(f));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r <= '0;
        end else if (clear) begin
          count_r <= CHIP_COUNTER_W'(step[f]);
        end else if (step[f] && (count_r != '1)) begin
          count_r <= count_r + 1'b1;
        end
      end

      assign chip_count[chip][f] = count_r;
    end
  end

  logic unused_signals;
  assign unused_signals = ^{link_offset[1:0], chip_offset[1:0], resp_wdata_r};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> (i_psel && i_penable));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_answer_in_fourth_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> ##3 o_pready);

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_pready && !o_pslverr));

  a_settings_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (intake_r.window != '0) && (intake_r.window <= 3'(WINDOW_MAX)) &&
      (intake_r.idle_close != '0) && (intake_r.event_timeout != '0) &&
      (link_r.frame_max != '0) && (link_r.frame_max <= FRAME_LEN_W'(FRAME_PAYLOAD_MAX)) &&
      (link_r.flush != '0) && (link_r.link_window != '0) && (link_r.replay_timeout != '0) &&
      (link_r.replay_limit != '0) && (link_r.restart_quiet != '0));

  a_settings_change_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && (!$stable(
      intake_r
  ) || !$stable(
      link_r
  ))) |-> $past(
      write_fire
  ));

  for (genvar f = 0; f < LINK_COUNTERS; f++) begin : g_link_checks
    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (link_count[f] == '1) |=> ((link_count[f] == '1) || $past(
        link_clear_any
    )));
  end
`endif

endmodule
