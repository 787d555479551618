// =============================================================================
// dmp_regfile.sv : APB slave, configuration, offsets and counters
// =============================================================================

module dmp_regfile
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // configuration
    output cfg_t                          o_cfg,
    output offsets_t    [NUM_SECTORS-1:0] o_offsets,
    output logic                          o_bc_rst,
    output logic                          o_mode_wr_valid,
    output mode_e                         o_mode_wr,
    input  mode_bcast_t                   i_mode,

    // status and counters
    input err_inc_t [NUM_SECTORS-1:0]                i_err_inc,
    input logic     [      INC_W-1:0]                i_late_inc,
    input logic     [NUM_SECTORS-1:0][NUM_LINES-1:0] i_stuck,

    // injection and calibration engine
    output inj_cfg_t                                         o_inj_cfg,
    output logic                                             o_inj_ctrl_valid,
    output inj_ctrl_t                                        o_inj_ctrl,
    output logic                                             o_cal_ctrl_valid,
    output cal_ctrl_t                                        o_cal_ctrl,
    input  inj_stat_t                                        i_inj_stat,
    input  cal_stat_t                                        i_cal_stat,
    input  logic      [ NUM_SECTORS-1:0][NUM_DATA_LINES-1:0] i_cal_range,
    input  logic      [ NUM_SECTORS-1:0][NUM_DATA_LINES-1:0] i_cal_empty,
    input  logic                                             i_load_valid,
    input  logic      [ NUM_SECTORS-1:0][     NUM_LINES-1:0] i_load_mask,
    input  offsets_t  [ NUM_SECTORS-1:0]                     i_load_offsets,
    output logic                                             o_hist_valid,
    output hist_loc_t                                        o_hist_loc,
    input  logic                                             i_hist_ready,
    input  logic                                             i_hist_rd_valid,
    input  logic      [HIST_COUNT_W-1:0]                     i_hist_rd_data
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 20'h00000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 20'h00004;
  localparam logic [APB_ADDR_W-1:0] ADDR_MODE = 20'h00008;
  localparam logic [APB_ADDR_W-1:0] ADDR_BC_RST = 20'h0000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRG_CFG = 20'h00010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ASM_CFG = 20'h00014;
  localparam logic [APB_ADDR_W-1:0] ADDR_EXT_CFG = 20'h00018;
  localparam logic [APB_ADDR_W-1:0] ADDR_INJ_CFG = 20'h0001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INJ_CTRL = 20'h00020;
  localparam logic [APB_ADDR_W-1:0] ADDR_INJ_STAT = 20'h00024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_CTRL = 20'h00028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_STAT = 20'h0002C;

  // sector-indexed blocks, {base bits, sector, index, 2'b00}
  localparam logic [APB_ADDR_W-1:0] BASE_CAL_RANGE = 20'h00030;
  localparam logic [APB_ADDR_W-1:0] BASE_STUCK = 20'h00040;
  localparam logic [APB_ADDR_W-1:0] BASE_CAL_EMPTY = 20'h00050;
  localparam logic [APB_ADDR_W-1:0] BASE_ERR_CNT = 20'h00100;
  localparam logic [APB_ADDR_W-1:0] BASE_CAL_OFS = 20'h00400;
  localparam logic [APB_ADDR_W-1:0] BASE_CAL_HIST = 20'h10000;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h44454F43;

  localparam int ERR_FIELDS = 6;
  localparam int FIELD_W = 3;
  localparam int LINE_IDX_W = 5;
  localparam int MAX_LATENCY = build_max_latency(BUILD);
  localparam int MAX_WINDOW = 4;
  localparam logic [OFFSET_W-1:0] OFFSET_RESET = OFFSET_W'(32);

  typedef enum logic [2:0] {
    ERR_MERGED   = 3'd0,
    ERR_PARITY   = 3'd1,
    ERR_OVERFLOW = 3'd2,
    ERR_STUCK    = 3'd3,
    ERR_LATE     = 3'd4,
    ERR_LOST     = 3'd5
  } err_field_e;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_BUILD,
    REG_MODE,
    REG_BC_RST,
    REG_TRG_CFG,
    REG_ASM_CFG,
    REG_EXT_CFG,
    REG_STUCK,
    REG_ERR_CNT,
    REG_CAL_OFS,
    REG_INJ_CFG,
    REG_INJ_CTRL,
    REG_INJ_STAT,
    REG_CAL_CTRL,
    REG_CAL_STAT,
    REG_CAL_RANGE,
    REG_CAL_EMPTY,
    REG_CAL_HIST
  } reg_e;

  // field positions
  localparam int MODE_PENDING_BIT = 8;
  localparam int TRG_WINDOW_LSB = 16;
  localparam int ASM_SPREAD_LSB = 4;
  localparam int ASM_MERGE_LSB = 8;
  localparam int EXT_STUCK_LSB = 16;
  localparam int INJ_PERIOD_LSB = 16;
  localparam int INJ_START_BIT = 0;
  localparam int INJ_STOP_BIT = 1;
  localparam int INJ_COUNT_LSB = 16;
  localparam int STAT_BUSY_BIT = 0;
  localparam int STAT_DONE_BIT = 1;
  localparam int CAL_REFUSED_BIT = 2;
  localparam int CAL_RANGE_BIT = 3;
  localparam int CAL_EMPTY_BIT = 4;
  localparam int STAT_COUNT_LSB = 16;
  localparam int CAL_START_BIT = 0;
  localparam int CAL_MANUAL_BIT = 1;
  localparam int CAL_PULSES_LSB = 8;

  localparam logic [APB_DATA_W-1:0] BUILD_VALUE = {
    16'(build_ring_depth(BUILD)),
    8'(build_out_width(BUILD)),
    4'(NUM_SECTORS),
    3'b000,
    (BUILD == BUILD_SMALL)
  };

  // ---------------------------------------------------------------------------
  // Access pipeline
  // ---------------------------------------------------------------------------
  logic                  decode_valid;
  logic [APB_ADDR_W-1:0] decode_addr;
  logic                  select_valid;
  logic                  select_write;
  logic [APB_DATA_W-1:0] select_wdata;
  logic                  select_hold;
  logic                  select_done;
  logic                  refuse;
  logic [APB_DATA_W-1:0] read_data;
  logic                  write_fire;
  logic [APB_DATA_W-1:0] write_data;

  dmp_apb_access #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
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
      .i_select_hold  (select_hold),
      .i_select_refuse(refuse),
      .i_select_rdata (read_data),
      .o_select_done  (select_done),
      .o_write        (write_fire),
      .o_write_data   (write_data)
  );

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg_e                       decode_reg;
  hist_loc_t                  decode_loc;
  logic      [  SECTOR_W-1:0] decode_sector;
  logic      [LINE_IDX_W-1:0] decode_index;
  logic                       sector_in_build;
  logic      [           2:0] addr_sector_wide;

  always_comb begin
    decode_reg = REG_NONE;
    decode_sector = '0;
    decode_index = '0;
    addr_sector_wide = '0;
    decode_loc = '{sector: decode_addr[15:14], line: decode_addr[13:9], bin: decode_addr[8:2]};

    if (decode_addr[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end else if (decode_addr >= BASE_CAL_HIST) begin
      // CAL_HIST: 4 sectors of 0x4000 bytes, up to 0x1FFFF
      addr_sector_wide = {1'b0, decode_addr[15:14]};
      if ((decode_addr[APB_ADDR_W-1:16] == 4'h1) && (decode_loc.line != '0) &&
          (decode_loc.line <= LINE_W'(NUM_DATA_LINES)) &&
          (decode_loc.bin < HIST_BIN_W'(HIST_BINS))) begin
        decode_reg = REG_CAL_HIST;
      end
    end else if ((decode_addr & ~20'h001FF) == BASE_CAL_OFS) begin
      addr_sector_wide = {1'b0, decode_addr[8:7]};
      decode_index     = decode_addr[6:2];
      if (decode_addr[6:2] < LINE_IDX_W'(NUM_LINES)) decode_reg = REG_CAL_OFS;
    end else if ((decode_addr & ~20'h000FF) == BASE_ERR_CNT) begin
      addr_sector_wide = decode_addr[7:5];
      decode_index     = LINE_IDX_W'(decode_addr[4:2]);
      if (decode_addr[4:2] < FIELD_W'(ERR_FIELDS)) decode_reg = REG_ERR_CNT;
    end else if ((decode_addr & ~20'h0000F) == BASE_CAL_RANGE) begin
      addr_sector_wide = {1'b0, decode_addr[3:2]};
      decode_reg       = REG_CAL_RANGE;
    end else if ((decode_addr & ~20'h0000F) == BASE_STUCK) begin
      addr_sector_wide = {1'b0, decode_addr[3:2]};
      decode_reg       = REG_STUCK;
    end else if ((decode_addr & ~20'h0000F) == BASE_CAL_EMPTY) begin
      addr_sector_wide = {1'b0, decode_addr[3:2]};
      decode_reg       = REG_CAL_EMPTY;
    end else begin
      unique case (decode_addr)
        ADDR_ID:       decode_reg = REG_ID;
        ADDR_BUILD:    decode_reg = REG_BUILD;
        ADDR_MODE:     decode_reg = REG_MODE;
        ADDR_BC_RST:   decode_reg = REG_BC_RST;
        ADDR_TRG_CFG:  decode_reg = REG_TRG_CFG;
        ADDR_ASM_CFG:  decode_reg = REG_ASM_CFG;
        ADDR_EXT_CFG:  decode_reg = REG_EXT_CFG;
        ADDR_INJ_CFG:  decode_reg = REG_INJ_CFG;
        ADDR_INJ_CTRL: decode_reg = REG_INJ_CTRL;
        ADDR_INJ_STAT: decode_reg = REG_INJ_STAT;
        ADDR_CAL_CTRL: decode_reg = REG_CAL_CTRL;
        ADDR_CAL_STAT: decode_reg = REG_CAL_STAT;
        default:       decode_reg = REG_NONE;
      endcase
    end

    // sector blocks beyond the build are unmapped
    sector_in_build = (addr_sector_wide < 3'(NUM_SECTORS));
    decode_sector   = SECTOR_W'(addr_sector_wide);
    if (!sector_in_build) decode_reg = REG_NONE;
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic     [    LATENCY_W-1:0]                                latency_r;
  logic     [     WINDOW_W-1:0]                                window_r;
  logic     [ ASM_WINDOW_W-1:0]                                asm_window_r;
  logic     [ ASM_WINDOW_W-1:0]                                spread_r;
  logic     [ MERGE_DIST_W-1:0]                                merge_dist_r;
  logic     [  MIN_WIDTH_W-1:0]                                min_width_r;
  logic     [STUCK_LIMIT_W-1:0]                                stuck_limit_r;
  logic     [   INJ_TIME_W-1:0]                                inj_width_r;
  logic     [   INJ_TIME_W-1:0]                                inj_period_r;
  logic     [  INJ_COUNT_W-1:0]                                inj_count_r;
  logic                                                        cal_manual_r;
  logic     [ CAL_PULSES_W-1:0]                                cal_pulses_r;
  offsets_t [  NUM_SECTORS-1:0]                                offsets_r;
  logic     [  NUM_SECTORS-1:0][ERR_FIELDS-1:0][COUNTER_W-1:0] count;

  // ---------------------------------------------------------------------------
  // First read stage, one mux per register group
  // ---------------------------------------------------------------------------
  logic     [   APB_DATA_W-1:0]                                small_data;
  logic     [   APB_DATA_W-1:0]                                err_data;
  logic     [     OFFSET_W-1:0]                                offset_data;
  mode_e                                                       mode_shown;

  assign mode_shown = i_mode.pending ? i_mode.nxt : i_mode.cur;

  always_comb begin
    small_data = '0;
    unique case (decode_reg)
      REG_ID:       small_data = ID_VALUE;
      REG_BUILD:    small_data = BUILD_VALUE;
      REG_MODE: begin
        small_data[1:0]              = mode_shown;
        small_data[MODE_PENDING_BIT] = i_mode.pending;
      end
      REG_TRG_CFG: begin
        small_data[LATENCY_W-1:0]            = latency_r;
        small_data[TRG_WINDOW_LSB+:WINDOW_W] = window_r;
      end
      REG_ASM_CFG: begin
        small_data[ASM_WINDOW_W-1:0]             = asm_window_r;
        small_data[ASM_SPREAD_LSB+:ASM_WINDOW_W] = spread_r;
        small_data[ASM_MERGE_LSB+:MERGE_DIST_W]  = merge_dist_r;
      end
      REG_EXT_CFG: begin
        small_data[MIN_WIDTH_W-1:0]              = min_width_r;
        small_data[EXT_STUCK_LSB+:STUCK_LIMIT_W] = stuck_limit_r;
      end
      REG_STUCK: begin
        for (int s = 0; s < NUM_SECTORS; s++) begin
          if (decode_sector == SECTOR_W'(s)) small_data[NUM_LINES-1:0] = i_stuck[s];
        end
      end
      REG_INJ_CFG: begin
        small_data[INJ_TIME_W-1:0]             = inj_width_r;
        small_data[INJ_PERIOD_LSB+:INJ_TIME_W] = inj_period_r;
      end
      REG_INJ_CTRL: small_data[INJ_COUNT_LSB+:INJ_COUNT_W] = inj_count_r;
      REG_INJ_STAT: begin
        small_data[STAT_BUSY_BIT]               = i_inj_stat.busy;
        small_data[STAT_DONE_BIT]               = i_inj_stat.done;
        small_data[STAT_COUNT_LSB+:INJ_COUNT_W] = i_inj_stat.sent;
      end
      REG_CAL_CTRL: begin
        small_data[CAL_MANUAL_BIT]               = cal_manual_r;
        small_data[CAL_PULSES_LSB+:CAL_PULSES_W] = cal_pulses_r;
      end
      REG_CAL_STAT: begin
        small_data[STAT_BUSY_BIT]           = i_cal_stat.busy;
        small_data[STAT_DONE_BIT]           = i_cal_stat.done;
        small_data[CAL_REFUSED_BIT]         = i_cal_stat.refused;
        small_data[CAL_RANGE_BIT]           = i_cal_stat.range;
        small_data[CAL_EMPTY_BIT]           = i_cal_stat.empty;
        small_data[STAT_COUNT_LSB+:SKIPS_W] = i_cal_stat.skips;
      end
      REG_CAL_RANGE: begin
        for (int s = 0; s < NUM_SECTORS; s++) begin
          if (decode_sector == SECTOR_W'(s)) small_data[NUM_LINES-1:1] = i_cal_range[s];
        end
      end
      REG_CAL_EMPTY: begin
        for (int s = 0; s < NUM_SECTORS; s++) begin
          if (decode_sector == SECTOR_W'(s)) small_data[NUM_LINES-1:1] = i_cal_empty[s];
        end
      end
      default:      small_data = '0;
    endcase
  end

  always_comb begin
    err_data    = '0;
    offset_data = '0;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      for (int field = 0; field < ERR_FIELDS; field++) begin
        if ((decode_sector == SECTOR_W'(s)) && (decode_index == LINE_IDX_W'(field))) begin
          err_data = count[s][field];
        end
      end
      for (int line = 0; line < NUM_LINES; line++) begin
        if ((decode_sector == SECTOR_W'(s)) && (decode_index == LINE_IDX_W'(line))) begin
          offset_data = offsets_r[s][line];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage, group select and refusals
  // ---------------------------------------------------------------------------
  reg_e                       stage_reg_r;
  hist_loc_t                  stage_loc_r;
  logic      [  SECTOR_W-1:0] stage_sector_r;
  logic      [LINE_IDX_W-1:0] stage_index_r;
  logic      [APB_DATA_W-1:0] stage_small_r;
  logic      [APB_DATA_W-1:0] stage_err_r;
  logic      [  OFFSET_W-1:0] stage_offset_r;

  // A CAL_HIST read holds this stage until the engine returns the count.
  logic                       hist_read;
  logic                       hist_sent_r;

  assign hist_read    = select_valid && !select_write && (stage_reg_r == REG_CAL_HIST);
  assign select_hold  = hist_read && !i_hist_rd_valid;
  assign o_hist_valid = hist_read && !hist_sent_r;
  assign o_hist_loc   = stage_loc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_sent_r <= 1'b0;
    end else begin
      if (select_done) hist_sent_r <= 1'b0;
      else if (o_hist_valid && i_hist_ready) hist_sent_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_valid) begin
      stage_reg_r    <= decode_reg;
      stage_loc_r    <= decode_loc;
      stage_sector_r <= decode_sector;
      stage_index_r  <= decode_index;
      stage_small_r  <= small_data;
      stage_err_r    <= err_data;
      stage_offset_r <= offset_data;
    end
  end

  logic [ LATENCY_W-1:0] wr_latency;
  logic [  WINDOW_W-1:0] wr_window;
  logic [           1:0] wr_mode;
  logic [INJ_TIME_W-1:0] wr_inj_width;
  logic [INJ_TIME_W-1:0] wr_inj_period;

  assign wr_latency = select_wdata[LATENCY_W-1:0];
  assign wr_window  = select_wdata[TRG_WINDOW_LSB+:WINDOW_W];
  assign wr_mode    = select_wdata[1:0];
  assign wr_inj_width  = select_wdata[INJ_TIME_W-1:0];
  assign wr_inj_period = select_wdata[INJ_PERIOD_LSB+:INJ_TIME_W];

  always_comb begin
    unique case (stage_reg_r)
      REG_ERR_CNT:  read_data = stage_err_r;
      REG_CAL_OFS:  read_data = APB_DATA_W'(stage_offset_r);
      REG_CAL_HIST: read_data = APB_DATA_W'(i_hist_rd_data);
      default:      read_data = stage_small_r;
    endcase
  end

  // Only this unit sets a pending mode change and one access runs at a time,
  // so pending seen here cannot rise before the response.
  always_comb begin
    refuse = 1'b0;
    unique case (stage_reg_r)
      REG_NONE: refuse = 1'b1;
      REG_MODE: begin
        if (select_write) begin
          if (i_mode.pending) refuse = 1'b1;
          if (wr_mode == 2'd3) refuse = 1'b1;
        end
      end
      REG_TRG_CFG: begin
        if (select_write) begin
          if ((wr_latency == '0) || (wr_latency > LATENCY_W'(MAX_LATENCY))) refuse = 1'b1;
          if ((wr_window == '0) || (wr_window > WINDOW_W'(MAX_WINDOW))) refuse = 1'b1;
        end
      end
      REG_INJ_CFG: begin
        if (select_write && ((wr_inj_width == '0) || (wr_inj_width >= wr_inj_period))) begin
          refuse = 1'b1;
        end
      end
      default:  refuse = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  reg_e                  resp_reg_r;
  logic [  SECTOR_W-1:0] resp_sector_r;
  logic [LINE_IDX_W-1:0] resp_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_reg_r <= REG_NONE;
    end else begin
      resp_reg_r <= stage_reg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_done) begin
      resp_sector_r <= stage_sector_r;
      resp_index_r  <= stage_index_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Write effects, in the response cycle
  // ---------------------------------------------------------------------------
  assign o_bc_rst          = write_fire && (resp_reg_r == REG_BC_RST);
  assign o_mode_wr_valid   = write_fire && (resp_reg_r == REG_MODE);
  assign o_mode_wr         = mode_e'(write_data[1:0]);

  assign o_inj_ctrl_valid  = write_fire && (resp_reg_r == REG_INJ_CTRL);
  assign o_inj_ctrl.start  = write_data[INJ_START_BIT];
  assign o_inj_ctrl.stop   = write_data[INJ_STOP_BIT];
  assign o_inj_ctrl.count  = write_data[INJ_COUNT_LSB+:INJ_COUNT_W];
  assign o_cal_ctrl_valid  = write_fire && (resp_reg_r == REG_CAL_CTRL);
  assign o_cal_ctrl.start  = write_data[CAL_START_BIT];
  assign o_cal_ctrl.manual = write_data[CAL_MANUAL_BIT];
  assign o_cal_ctrl.pulses = write_data[CAL_PULSES_LSB+:CAL_PULSES_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r     <= LATENCY_W'(100);
      window_r      <= WINDOW_W'(1);
      asm_window_r  <= ASM_WINDOW_W'(12);
      spread_r      <= ASM_WINDOW_W'(4);
      merge_dist_r  <= MERGE_DIST_W'(32);
      min_width_r   <= MIN_WIDTH_W'(4);
      stuck_limit_r <= STUCK_LIMIT_W'(960);
      inj_width_r   <= INJ_TIME_W'(8);
      inj_period_r  <= INJ_TIME_W'(480);
      inj_count_r   <= '0;
      cal_manual_r  <= 1'b0;
      cal_pulses_r  <= '0;
    end else if (write_fire) begin
      unique case (resp_reg_r)
        REG_TRG_CFG: begin
          latency_r <= write_data[LATENCY_W-1:0];
          window_r  <= write_data[TRG_WINDOW_LSB+:WINDOW_W];
        end
        REG_ASM_CFG: begin
          asm_window_r <= write_data[ASM_WINDOW_W-1:0];
          spread_r     <= write_data[ASM_SPREAD_LSB+:ASM_WINDOW_W];
          merge_dist_r <= write_data[ASM_MERGE_LSB+:MERGE_DIST_W];
        end
        REG_EXT_CFG: begin
          min_width_r   <= write_data[MIN_WIDTH_W-1:0];
          stuck_limit_r <= write_data[EXT_STUCK_LSB+:STUCK_LIMIT_W];
        end
        REG_INJ_CFG: begin
          inj_width_r  <= write_data[INJ_TIME_W-1:0];
          inj_period_r <= write_data[INJ_PERIOD_LSB+:INJ_TIME_W];
        end
        REG_INJ_CTRL: inj_count_r <= o_inj_ctrl.count;
        REG_CAL_CTRL: begin
          cal_manual_r <= o_cal_ctrl.manual;
          cal_pulses_r <= o_cal_ctrl.pulses;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    o_cfg.min_width   = min_width_r;
    o_cfg.stuck_limit = stuck_limit_r;
    o_cfg.asm_window  = asm_window_r;
    o_cfg.spread      = spread_r;
    o_cfg.merge_dist  = merge_dist_r;
    o_cfg.latency     = latency_r;
    o_cfg.window      = window_r;
  end

  assign o_inj_cfg.width  = inj_width_r;
  assign o_inj_cfg.period = inj_period_r;

  // deskew offsets, an APB write wins over a calibration load
  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_offsets
    for (genvar line = 0; line < NUM_LINES; line++) begin : g_line
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          offsets_r[s][line] <= OFFSET_RESET;
        end else if (write_fire && (resp_reg_r == REG_CAL_OFS) &&
                     (resp_sector_r == SECTOR_W'(s)) && (resp_index_r == LINE_IDX_W'(line))) begin
          offsets_r[s][line] <= write_data[OFFSET_W-1:0];
        end else if (i_load_valid && i_load_mask[s][line]) begin
          offsets_r[s][line] <= i_load_offsets[s][line];
        end
      end
    end
  end

  assign o_offsets = offsets_r;

  // ---------------------------------------------------------------------------
  // Error counters
  // ---------------------------------------------------------------------------
  // A write clears the counter and the step of the same cycle still counts.
  function automatic logic [COUNTER_W-1:0] count_step(logic [COUNTER_W-1:0] value,
                                                      logic [INC_W-1:0] step, logic clear);
    logic [COUNTER_W:0] sum;
    sum = {1'b0, (clear ? '0 : value)} + (COUNTER_W + 1)'(step);
    return sum[COUNTER_W] ? '1 : sum[COUNTER_W-1:0];
  endfunction

  function automatic logic [INC_W-1:0] field_step(err_inc_t inc, int field);
    case (field)
      int'(ERR_MERGED):   return inc.merged;
      int'(ERR_PARITY):   return inc.parity;
      int'(ERR_OVERFLOW): return inc.overflow;
      int'(ERR_STUCK):    return inc.stuck;
      int'(ERR_LOST):     return inc.lost;
      default:            return '0;
    endcase
  endfunction

  logic                 err_clear;
  logic [COUNTER_W-1:0] late_count_r;

  assign err_clear = write_fire && (resp_reg_r == REG_ERR_CNT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_count_r <= '0;
    end else begin
      late_count_r <= count_step(late_count_r, i_late_inc,
                                 err_clear && (resp_index_r == LINE_IDX_W'(ERR_LATE)));
    end
  end

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_counters
    for (genvar field = 0; field < ERR_FIELDS; field++) begin : g_field
      if (field == int'(ERR_LATE)) begin : g_late
        assign count[s][field] = late_count_r;
      end else begin : g_own
        logic [COUNTER_W-1:0] count_r;
        logic                 clear;

        assign clear = err_clear && (resp_sector_r == SECTOR_W'(s)) &&
            (resp_index_r == LINE_IDX_W'(field));

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            count_r <= '0;
          end else begin
            count_r <= count_step(count_r, field_step(i_err_inc[s], field), clear);
          end
        end

        assign count[s][field] = count_r;
      end
    end
  end

  logic unused_signals;
  assign unused_signals = ^{i_mode.c0, write_data};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_strobes_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bc_rst || o_mode_wr_valid || o_inj_ctrl_valid || o_cal_ctrl_valid) |->
      (o_pready && !o_pslverr && i_pwrite));

  a_inj_cfg_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (inj_width_r != '0) && (inj_width_r < inj_period_r));

  a_hist_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hist_valid && i_hist_ready) |=> !o_hist_valid);

  a_no_write_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mode_wr_valid |-> (!i_mode.pending && (o_mode_wr != 2'd3)));

  a_cfg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (latency_r >= LATENCY_W'(1)) && (latency_r <= LATENCY_W'(MAX_LATENCY)) &&
    (window_r >= WINDOW_W'(1)) && (window_r <= WINDOW_W'(MAX_WINDOW)));

  a_late_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (late_count_r == '1) |=> ((late_count_r == '1) || $past(
      err_clear
  )));

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_count_checks
    for (genvar field = 0; field < ERR_FIELDS; field++) begin : g_field_checks
      a_no_wrap :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (count[s][field] == '1) |=> ((count[s][field] == '1) || $past(
          err_clear
      )));
    end
  end
`endif

endmodule
