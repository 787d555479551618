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
      event_timeout: EVENT_TIMEOUT_W'(9600)
  };

  localparam link_cfg_t LINK_RESET = '{
      frame_max: FRAME_LEN_W'(FRAME_PAYLOAD_MAX),
      flush: 8'd16,
      link_window: WINDOW_W'(32),
      replay_timeout: 16'd2000,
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
  // Access pipeline
  // ---------------------------------------------------------------------------
  logic               decode_valid;
  logic  [ADDR_W-1:0] decode_addr;
  logic               select_valid;
  logic               select_write;
  word_t              select_wdata;
  logic               select_done;
  logic               refuse;
  word_t              read_data;
  logic               write_fire;
  word_t              write_data;

  dmp_apb_access #(
      .ADDR_W(ADDR_W),
      .DATA_W(WORD_W)
  ) u_access (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_decode_valid (decode_valid),
      .o_decode_addr  (decode_addr),
      .o_select_valid (select_valid),
      .o_select_write (select_write),
      .o_select_wdata (select_wdata),
      .i_select_hold  (1'b0),
      .i_select_refuse(refuse),
      .i_select_rdata (read_data),
      .o_select_done  (select_done),
      .o_write        (write_fire),
      .o_write_data   (write_data)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg_e                    decode_reg;
  logic [      CHIP_W-1:0] decode_chip;
  logic [CHIP_INDEX_W-1:0] decode_chip_index;
  logic [LINK_INDEX_W-1:0] decode_link_index;
  logic [      ADDR_W-1:0] link_offset;
  logic [      ADDR_W-1:0] chip_offset;

  assign link_offset       = decode_addr - ADDR_LINK_COUNT;
  assign chip_offset       = decode_addr - ADDR_CHIP_COUNT;
  assign decode_link_index = LINK_INDEX_W'(link_offset[ADDR_W-1:2]);
  assign decode_chip       = chip_offset[6+:CHIP_W];
  assign decode_chip_index = CHIP_INDEX_W'(chip_offset[5:2]);

  always_comb begin
    decode_reg = REG_NONE;
    if (decode_addr[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end else if (link_offset < LINK_COUNT_SPAN) begin
      decode_reg = REG_LINK_COUNT;
    end else if (chip_offset < CHIP_COUNT_SPAN) begin
      if (chip_offset[5:2] < 4'(CHIP_COUNTERS)) decode_reg = REG_CHIP_COUNT;
    end else begin
      unique case (decode_addr)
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
  reg_e                     stage_reg_r;
  logic  [      CHIP_W-1:0] stage_chip_r;
  logic  [CHIP_INDEX_W-1:0] stage_chip_index_r;
  logic  [LINK_INDEX_W-1:0] stage_link_index_r;
  word_t                    stage_data_r;

  always_ff @(posedge i_clk) begin
    if (decode_valid) begin
      stage_reg_r        <= decode_reg;
      stage_chip_r       <= decode_chip;
      stage_chip_index_r <= decode_chip_index;
      stage_link_index_r <= decode_link_index;
      unique case (decode_reg)
        REG_LINK_COUNT: stage_data_r <= link_data;
        REG_CHIP_COUNT: stage_data_r <= chip_data;
        default:        stage_data_r <= small_data;
      endcase
    end
  end

  // refused field values
  logic refuse_value;

  always_comb begin
    unique case (stage_reg_r)
      REG_WINDOW:
      refuse_value = (select_wdata[2:0] == 3'd0) || (select_wdata[2:0] > 3'(WINDOW_MAX));
      REG_IDLE_CLOSE: refuse_value = (select_wdata[7:0] == '0);
      REG_EVENT_TIMEOUT: refuse_value = (select_wdata[EVENT_TIMEOUT_W-1:0] == '0);
      REG_FRAME_MAX:
      refuse_value = (select_wdata[FRAME_LEN_W-1:0] == '0) ||
          (select_wdata[FRAME_LEN_W-1:0] > FRAME_LEN_W'(FRAME_PAYLOAD_MAX));
      REG_FLUSH: refuse_value = (select_wdata[7:0] == '0);
      REG_LINK_WINDOW: refuse_value = (select_wdata[WINDOW_W-1:0] == '0);
      REG_REPLAY_TIMEOUT: refuse_value = (select_wdata[15:0] == '0);
      REG_REPLAY_LIMIT: refuse_value = (select_wdata[7:0] == '0);
      REG_RESTART_QUIET: refuse_value = (select_wdata[15:0] == '0);
      default: refuse_value = 1'b0;
    endcase
  end

  assign refuse    = (stage_reg_r == REG_NONE) || (select_write && refuse_value);
  assign read_data = stage_data_r;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  reg_e                    resp_reg_r;
  logic [      CHIP_W-1:0] resp_chip_r;
  logic [CHIP_INDEX_W-1:0] resp_chip_index_r;
  logic [LINK_INDEX_W-1:0] resp_link_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_reg_r <= REG_NONE;
    end else begin
      resp_reg_r <= stage_reg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_done) begin
      resp_chip_r       <= stage_chip_r;
      resp_chip_index_r <= stage_chip_index_r;
      resp_link_index_r <= stage_link_index_r;
    end
  end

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
          intake_r.enable  <= write_data[CTRL_ENABLE_BIT];
          intake_r.chip_en <= write_data[CTRL_CHIP_EN_LSB+:NUM_CHIPS_MAX];
        end
        REG_WINDOW:         intake_r.window <= write_data[2:0];
        REG_IDLE_CLOSE:     intake_r.idle_close <= write_data[7:0];
        REG_EVENT_TIMEOUT:  intake_r.event_timeout <= write_data[EVENT_TIMEOUT_W-1:0];
        REG_FRAME_MAX:      link_r.frame_max <= write_data[FRAME_LEN_W-1:0];
        REG_FLUSH:          link_r.flush <= write_data[7:0];
        REG_LINK_WINDOW:    link_r.link_window <= write_data[WINDOW_W-1:0];
        REG_REPLAY_TIMEOUT: link_r.replay_timeout <= write_data[15:0];
        REG_REPLAY_LIMIT:   link_r.replay_limit <= write_data[7:0];
        REG_RESTART_QUIET:  link_r.restart_quiet <= write_data[15:0];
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
      write_data[STATUS_LINK_FAIL_BIT];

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
  assign unused_signals = ^{link_offset[1:0], chip_offset[1:0], select_valid, select_wdata, write_data};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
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
