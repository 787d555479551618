// =============================================================================
// dmp_tt_regfile.sv : track trigger registers, counters and APB port
// =============================================================================

module dmp_tt_regfile
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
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

    // settings in force and write requests
    output tt_cfg_t                        o_cfg,
    output tt_plane_cfg_t [NUM_PLANES-1:0] o_plane_cfg,
    output logic                           o_force,
    output logic                           o_bc_rst,
    output logic                           o_id_clear,

    // counter events and status
    input logic [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] i_plane_count,
    input logic [NUM_TRIG_COUNTS-1:0]                       i_trig_count,
    input logic [     NUM_PLANES-1:0]                       i_plane_locked,
    input logic                                             i_hold,
    input logic [   FIFO_LEVEL_W-1:0]                       i_fifo_level
);

  localparam int PLANE_W = $clog2(NUM_PLANES_MAX);
  localparam int TRIG_INDEX_W = $clog2(NUM_TRIG_COUNTS);
  localparam int PLANE_INDEX_W = $clog2(NUM_PLANE_COUNTS);

  localparam logic [APB_ADDR_W-1:0] TRIG_COUNT_SPAN = APB_ADDR_W'(4 * NUM_TRIG_COUNTS);
  localparam logic [APB_ADDR_W-1:0] PLANE_SPAN = APB_ADDR_W'(PLANE_STRIDE * NUM_PLANES);
  localparam int PLANE_COUNT_LAST = PLANE_COUNT + 4 * (NUM_PLANE_COUNTS - 1);

  localparam tt_cfg_t CFG_RESET = cfg_reset(NUM_PLANES);
  localparam logic [NUM_PLANES_MAX-1:0] PLANE_MASK = CFG_RESET.plane_en;

  // field positions
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_USE_ERROR_BIT = 1;
  localparam int CTRL_ID_CLEAR_BIT = 2;
  localparam int CTRL_PLANE_EN_LSB = 8;
  localparam int COINC_MIN_PLANES_LSB = 0;
  localparam int COINC_ROAD_X_LSB = 8;
  localparam int COINC_ROAD_Y_LSB = 12;
  localparam int COINC_WINDOW_LSB = 16;
  localparam int STATUS_LOCKED_LSB = 0;
  localparam int STATUS_HOLD_BIT = 8;
  localparam int STATUS_FIFO_LEVEL_LSB = 16;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [COUNTER_W-1:0] counter_t;

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_COINC,
    REG_TRIG_DELAY,
    REG_DEADTIME,
    REG_TRIG_FORCE,
    REG_BC_RST,
    REG_STATUS,
    REG_TRIG_COUNT,
    REG_OFS_COL,
    REG_OFS_ROW,
    REG_OFS_BC,
    REG_PLANE_COUNT
  } reg_e;

  // ---------------------------------------------------------------------------
  // Access pipeline
  // ---------------------------------------------------------------------------
  logic                   decode_valid;
  logic  [APB_ADDR_W-1:0] decode_addr;
  logic                   select_valid;
  logic                   select_write;
  word_t                  select_wdata;
  logic                   select_done;
  logic                   refuse;
  word_t                  read_data;
  logic                   write_fire;
  word_t                  write_data;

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
  reg_e                     decode_reg;
  logic [      PLANE_W-1:0] decode_plane;
  logic [ TRIG_INDEX_W-1:0] decode_trig_index;
  logic [PLANE_INDEX_W-1:0] decode_plane_index;
  logic [   APB_ADDR_W-1:0] trig_offset;
  logic [   APB_ADDR_W-1:0] plane_offset;
  logic [              5:0] plane_register;

  assign trig_offset        = decode_addr - ADDR_TRIG_COUNT;
  assign plane_offset       = decode_addr - ADDR_PLANE;
  assign plane_register     = plane_offset[5:0];
  assign decode_plane       = plane_offset[6+:PLANE_W];
  assign decode_trig_index  = trig_offset[2+:TRIG_INDEX_W];
  assign decode_plane_index = PLANE_INDEX_W'(plane_register[5:2] - 4'(PLANE_COUNT >> 2));

  always_comb begin
    decode_reg = REG_NONE;
    if (decode_addr[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end else if (trig_offset < TRIG_COUNT_SPAN) begin
      decode_reg = REG_TRIG_COUNT;
    end else if (plane_offset < PLANE_SPAN) begin
      if (plane_register == 6'(PLANE_OFS_COL)) begin
        decode_reg = REG_OFS_COL;
      end else if (plane_register == 6'(PLANE_OFS_ROW)) begin
        decode_reg = REG_OFS_ROW;
      end else if (plane_register == 6'(PLANE_OFS_BC)) begin
        decode_reg = REG_OFS_BC;
      end else if ((plane_register >= 6'(PLANE_COUNT)) &&
                   (plane_register <= 6'(PLANE_COUNT_LAST))) begin
        decode_reg = REG_PLANE_COUNT;
      end
    end else begin
      unique case (decode_addr)
        ADDR_ID:         decode_reg = REG_ID;
        ADDR_CTRL:       decode_reg = REG_CTRL;
        ADDR_COINC:      decode_reg = REG_COINC;
        ADDR_TRIG_DELAY: decode_reg = REG_TRIG_DELAY;
        ADDR_DEADTIME:   decode_reg = REG_DEADTIME;
        ADDR_TRIG_FORCE: decode_reg = REG_TRIG_FORCE;
        ADDR_BC_RST:     decode_reg = REG_BC_RST;
        ADDR_STATUS:     decode_reg = REG_STATUS;
        default:         decode_reg = REG_NONE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  tt_cfg_t                                                   cfg_r;
  tt_plane_cfg_t [     NUM_PLANES-1:0]                       plane_cfg_r;
  logic          [     NUM_PLANES-1:0]                       locked_r;
  logic                                                      hold_r;
  logic          [   FIFO_LEVEL_W-1:0]                       level_r;
  counter_t      [NUM_TRIG_COUNTS-1:0]                       trig_count;
  counter_t      [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] plane_count;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  word_t                                                     small_data;
  word_t                                                     offset_data;
  tt_plane_cfg_t                                             decode_plane_cfg;

  always_comb begin
    decode_plane_cfg = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if (decode_plane == PLANE_W'(plane)) decode_plane_cfg = plane_cfg_r[plane];
    end
  end

  always_comb begin
    unique case (decode_reg)
      REG_OFS_COL: offset_data = word_t'(signed'(decode_plane_cfg.ofs_col));
      REG_OFS_ROW: offset_data = word_t'(signed'(decode_plane_cfg.ofs_row));
      default:     offset_data = word_t'(signed'(decode_plane_cfg.ofs_bc));
    endcase
  end

  always_comb begin
    small_data = '0;
    unique case (decode_reg)
      REG_ID:                               small_data = TT_ID_VALUE;
      REG_CTRL: begin
        small_data[CTRL_ENABLE_BIT]                   = cfg_r.enable;
        small_data[CTRL_USE_ERROR_BIT]                = cfg_r.use_error;
        small_data[CTRL_PLANE_EN_LSB+:NUM_PLANES_MAX] = cfg_r.plane_en;
      end
      REG_COINC: begin
        small_data[COINC_MIN_PLANES_LSB+:PLANE_COUNT_W] = cfg_r.min_planes;
        small_data[COINC_ROAD_X_LSB+:ROAD_W]            = cfg_r.road_x;
        small_data[COINC_ROAD_Y_LSB+:ROAD_W]            = cfg_r.road_y;
        small_data[COINC_WINDOW_LSB+:WINDOW_W]          = cfg_r.window;
      end
      REG_TRIG_DELAY:                       small_data = word_t'(cfg_r.trig_delay);
      REG_DEADTIME:                         small_data = word_t'(cfg_r.deadtime);
      REG_STATUS: begin
        small_data[STATUS_LOCKED_LSB+:NUM_PLANES]       = locked_r;
        small_data[STATUS_HOLD_BIT]                     = hold_r;
        small_data[STATUS_FIFO_LEVEL_LSB+:FIFO_LEVEL_W] = level_r;
      end
      REG_OFS_COL, REG_OFS_ROW, REG_OFS_BC: small_data = offset_data;
      default:                              small_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Select stage and refusals
  // ---------------------------------------------------------------------------
  reg_e                      stage_reg_r;
  logic  [      PLANE_W-1:0] stage_plane_r;
  logic  [ TRIG_INDEX_W-1:0] stage_trig_index_r;
  logic  [PLANE_INDEX_W-1:0] stage_plane_index_r;
  word_t                     stage_data_r;

  always_ff @(posedge i_clk) begin
    if (decode_valid) begin
      stage_reg_r         <= decode_reg;
      stage_plane_r       <= decode_plane;
      stage_trig_index_r  <= decode_trig_index;
      stage_plane_index_r <= decode_plane_index;
      stage_data_r        <= small_data;
    end
  end

  // Counters are read here, in the third cycle of the access phase, because
  // their events reach them one cycle late.
  word_t trig_data;
  word_t plane_data;

  always_comb begin
    trig_data = '0;
    for (int f = 0; f < NUM_TRIG_COUNTS; f++) begin
      if (stage_trig_index_r == TRIG_INDEX_W'(f)) trig_data = trig_count[f];
    end
  end

  always_comb begin
    plane_data = '0;
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      for (int f = 0; f < NUM_PLANE_COUNTS; f++) begin
        if ((stage_plane_r == PLANE_W'(plane)) && (stage_plane_index_r == PLANE_INDEX_W'(f))) begin
          plane_data = plane_count[plane][f];
        end
      end
    end
  end


  logic [PLANE_COUNT_W-1:0] write_min_planes;
  logic [       ROAD_W-1:0] write_road_x;
  logic [       ROAD_W-1:0] write_road_y;
  logic [     WINDOW_W-1:0] write_window;
  logic [ TRIG_DELAY_W-1:0] write_trig_delay;
  logic                     refuse_value;

  assign write_min_planes = select_wdata[COINC_MIN_PLANES_LSB+:PLANE_COUNT_W];
  assign write_road_x     = select_wdata[COINC_ROAD_X_LSB+:ROAD_W];
  assign write_road_y     = select_wdata[COINC_ROAD_Y_LSB+:ROAD_W];
  assign write_window     = select_wdata[COINC_WINDOW_LSB+:WINDOW_W];
  assign write_trig_delay = select_wdata[TRIG_DELAY_W-1:0];

  always_comb begin
    unique case (stage_reg_r)
      REG_COINC:
      refuse_value = (write_min_planes == '0) ||
          (write_min_planes > PLANE_COUNT_W'(NUM_PLANES)) ||
          (write_road_x > ROAD_W'(ROAD_MAX)) || (write_road_y > ROAD_W'(ROAD_MAX)) ||
          (write_window == '0) || (write_window > WINDOW_W'(WINDOW_MAX));
      REG_TRIG_DELAY:
      refuse_value = (write_trig_delay < TRIG_DELAY_W'(TRIG_DELAY_MIN)) ||
          (write_trig_delay > TRIG_DELAY_W'(TRIG_DELAY_MAX));
      default: refuse_value = 1'b0;
    endcase
  end

  assign refuse = (stage_reg_r == REG_NONE) || (select_write && refuse_value);
  always_comb begin
    unique case (stage_reg_r)
      REG_TRIG_COUNT:  read_data = trig_data;
      REG_PLANE_COUNT: read_data = plane_data;
      default:         read_data = stage_data_r;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  // The indices stay until the next access reaches the select stage, which is
  // after the completion cycle of this one.
  reg_e                     resp_reg_r;
  logic [      PLANE_W-1:0] resp_plane_r;
  logic [ TRIG_INDEX_W-1:0] resp_trig_index_r;
  logic [PLANE_INDEX_W-1:0] resp_plane_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_reg_r <= REG_NONE;
    end else if (select_done) begin
      resp_reg_r <= stage_reg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_done) begin
      resp_plane_r       <= stage_plane_r;
      resp_trig_index_r  <= stage_trig_index_r;
      resp_plane_index_r <= stage_plane_index_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Written at the end of the answering cycle, so they are in force from the
  // completion cycle on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else if (write_fire) begin
      unique case (resp_reg_r)
        REG_CTRL: begin
          cfg_r.enable    <= write_data[CTRL_ENABLE_BIT];
          cfg_r.use_error <= write_data[CTRL_USE_ERROR_BIT];
          cfg_r.plane_en  <= write_data[CTRL_PLANE_EN_LSB+:NUM_PLANES_MAX] & PLANE_MASK;
        end
        REG_COINC: begin
          cfg_r.min_planes <= write_data[COINC_MIN_PLANES_LSB+:PLANE_COUNT_W];
          cfg_r.road_x     <= write_data[COINC_ROAD_X_LSB+:ROAD_W];
          cfg_r.road_y     <= write_data[COINC_ROAD_Y_LSB+:ROAD_W];
          cfg_r.window     <= write_data[COINC_WINDOW_LSB+:WINDOW_W];
        end
        REG_TRIG_DELAY: cfg_r.trig_delay <= write_data[TRIG_DELAY_W-1:0];
        REG_DEADTIME:   cfg_r.deadtime <= write_data[DEADTIME_W-1:0];
        default:        ;
      endcase
    end
  end

  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane_cfg
    logic selected;

    assign selected = write_fire && (resp_plane_r == PLANE_W'(plane));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        plane_cfg_r[plane] <= '0;
      end else if (selected) begin
        unique case (resp_reg_r)
          REG_OFS_COL: plane_cfg_r[plane].ofs_col <= write_data[OFS_COL_W-1:0];
          REG_OFS_ROW: plane_cfg_r[plane].ofs_row <= write_data[OFS_ROW_W-1:0];
          REG_OFS_BC:  plane_cfg_r[plane].ofs_bc <= write_data[OFS_BC_W-1:0];
          default:     ;
        endcase
      end
    end
  end

  assign o_cfg       = cfg_r;
  assign o_plane_cfg = plane_cfg_r;

  // ---------------------------------------------------------------------------
  // Requests and clears
  // ---------------------------------------------------------------------------
  // Pulses in the completion cycle, registered from the select stage so that
  // the bunch-crossing reset leaves a flop.
  logic write_next;
  logic force_r;
  logic bc_rst_r;
  logic id_clear_r;
  logic trig_clear_r;
  logic plane_clear_r;

  assign write_next = select_done && select_write && !refuse;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r       <= 1'b0;
      bc_rst_r      <= 1'b0;
      id_clear_r    <= 1'b0;
      trig_clear_r  <= 1'b0;
      plane_clear_r <= 1'b0;
    end else begin
      force_r       <= write_next && (stage_reg_r == REG_TRIG_FORCE);
      bc_rst_r      <= write_next && (stage_reg_r == REG_BC_RST);
      id_clear_r    <= write_next && (stage_reg_r == REG_CTRL) && select_wdata[CTRL_ID_CLEAR_BIT];
      trig_clear_r  <= write_next && (stage_reg_r == REG_TRIG_COUNT);
      plane_clear_r <= write_next && (stage_reg_r == REG_PLANE_COUNT);
    end
  end

  assign o_force    = force_r;
  assign o_bc_rst   = bc_rst_r;
  assign o_id_clear = id_clear_r;

  // ---------------------------------------------------------------------------
  // STATUS
  // ---------------------------------------------------------------------------
  // Taken in the first cycle of the access phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= '0;
      hold_r   <= 1'b0;
      level_r  <= '0;
    end else begin
      locked_r <= i_plane_locked;
      hold_r   <= i_hold;
      level_r  <= i_fifo_level;
    end
  end

  // ---------------------------------------------------------------------------
  // Counter events
  // ---------------------------------------------------------------------------
  // The events and the clears are taken one cycle late, so that no unit's
  // event logic sits in front of a 32-bit increment. A clear then still wins
  // over the events of its completion cycle.
  logic [NUM_TRIG_COUNTS-1:0]                       trig_event_r;
  logic [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] plane_event_r;
  logic                                             trig_clear_late_r;
  logic                                             plane_clear_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_event_r       <= '0;
      plane_event_r      <= '0;
      trig_clear_late_r  <= 1'b0;
      plane_clear_late_r <= 1'b0;
    end else begin
      trig_event_r       <= i_trig_count;
      plane_event_r      <= i_plane_count;
      trig_clear_late_r  <= trig_clear_r;
      plane_clear_late_r <= plane_clear_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger counters
  // ---------------------------------------------------------------------------
  for (genvar f = 0; f < NUM_TRIG_COUNTS; f++) begin : g_trig_counters
    counter_t count_r;
    logic     clear;

    assign clear = trig_clear_late_r && (resp_trig_index_r == TRIG_INDEX_W'(f));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear) begin
        count_r <= '0;
      end else if (trig_event_r[f] && (count_r != '1)) begin
        count_r <= count_r + COUNTER_W'(1);
      end
    end

    assign trig_count[f] = count_r;
  end

  // ---------------------------------------------------------------------------
  // Plane counters
  // ---------------------------------------------------------------------------
  for (genvar plane = 0; plane < NUM_PLANES; plane++) begin : g_plane
    for (genvar f = 0; f < NUM_PLANE_COUNTS; f++) begin : g_counters
      counter_t count_r;
      logic     clear;

      assign clear = plane_clear_late_r && (resp_plane_r == PLANE_W'(plane)) &&
          (resp_plane_index_r == PLANE_INDEX_W'(f));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || clear) begin
          count_r <= '0;
        end else if (plane_event_r[plane][f] && (count_r != '1)) begin
          count_r <= count_r + COUNTER_W'(1);
        end
      end

      assign plane_count[plane][f] = count_r;
    end
  end

  logic unused_signals;
  assign unused_signals = ^{select_valid, select_wdata, trig_offset, plane_offset[APB_ADDR_W-1:6+PLANE_W], plane_register[1:0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_settings_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cfg_r.min_planes != '0) && (cfg_r.min_planes <= PLANE_COUNT_W'(NUM_PLANES)) &&
      (cfg_r.road_x <= ROAD_W'(ROAD_MAX)) && (cfg_r.road_y <= ROAD_W'(ROAD_MAX)) &&
      (cfg_r.window != '0) && (cfg_r.window <= WINDOW_W'(WINDOW_MAX)) &&
      (cfg_r.trig_delay >= TRIG_DELAY_W'(TRIG_DELAY_MIN)) &&
      (cfg_r.trig_delay <= TRIG_DELAY_W'(TRIG_DELAY_MAX)) &&
      ((cfg_r.plane_en & ~PLANE_MASK) == '0));

  a_settings_change_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && (!$stable(
      cfg_r
  ) || !$stable(
      plane_cfg_r
  ))) |-> $past(
      write_fire
  ));

  a_pulses_with_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (force_r || bc_rst_r || id_clear_r || trig_clear_r || plane_clear_r) |-> write_fire);

  a_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {force_r, bc_rst_r, trig_clear_r, plane_clear_r}
  ));

  for (genvar f = 0; f < NUM_TRIG_COUNTS; f++) begin : g_trig_checks
    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (trig_count[f] == '1) |=> ((trig_count[f] == '1) || $past(
        trig_clear_late_r
    )));
  end
`endif

endmodule
