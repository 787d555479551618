// =============================================================================
// dmp_cf_regfile.sv : cluster finder registers and APB slave
// =============================================================================

module dmp_cf_regfile
  import dmp_cf_pkg::*;
(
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

  // CTRL in force
  output cf_cfg_t o_cfg,

  // counter events and status
  input logic [  NUM_COUNTS-1:0] i_count,
  input logic                    i_load_open,
  input logic [BANK_COUNT_W-1:0] i_banks_busy,
  input logic                    i_encode_busy,
  input logic [ HDR_LEVEL_W-1:0] i_hdr_level
);

  localparam int COUNT_INDEX_W = $clog2(NUM_COUNTS);
  localparam logic [APB_ADDR_W-1:0] COUNT_SPAN = APB_ADDR_W'(4 * NUM_COUNTS);

  typedef enum logic [2:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_COUNT
  } reg_e;

  // ---------------------------------------------------------------------------
  // Access pipeline
  // ---------------------------------------------------------------------------
  logic                  decode_valid;
  logic [APB_ADDR_W-1:0] decode_addr;
  logic                  select_valid;
  logic                  select_write;
  logic [APB_DATA_W-1:0] select_wdata;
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
  logic [COUNT_INDEX_W-1:0] decode_index;
  logic [   APB_ADDR_W-1:0] count_offset;

  assign count_offset = decode_addr - ADDR_COUNT;

  always_comb begin
    decode_reg   = REG_NONE;
    decode_index = COUNT_INDEX_W'(count_offset[APB_ADDR_W-1:2]);

    if (decode_addr[1:0] != 2'b00) begin
      decode_reg = REG_NONE;
    end else if (count_offset < COUNT_SPAN) begin
      decode_reg = REG_COUNT;
    end else begin
      unique case (decode_addr)
        ADDR_ID:     decode_reg = REG_ID;
        ADDR_CTRL:   decode_reg = REG_CTRL;
        ADDR_STATUS: decode_reg = REG_STATUS;
        default:     decode_reg = REG_NONE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  cf_cfg_t                               cfg_r;
  logic    [NUM_COUNTS-1:0][COUNT_W-1:0] count;

  // ---------------------------------------------------------------------------
  // First read stage
  // ---------------------------------------------------------------------------
  logic    [APB_DATA_W-1:0]              small_data;
  logic    [APB_DATA_W-1:0]              count_data;

  always_comb begin
    small_data = '0;
    unique case (decode_reg)
      REG_ID:  small_data = CF_ID_VALUE;
      REG_CTRL: begin
        small_data[CTRL_ENABLE_BIT]           = cfg_r.enable;
        small_data[CTRL_TIME_WIN_LSB+:FINE_W] = cfg_r.time_win;
      end
      REG_STATUS: begin
        small_data[STATUS_LOAD_OPEN_BIT]              = i_load_open;
        small_data[STATUS_BANKS_LSB+:BANK_COUNT_W]    = i_banks_busy;
        small_data[STATUS_ENCODE_BUSY_BIT]            = i_encode_busy;
        small_data[STATUS_HDR_LEVEL_LSB+:HDR_LEVEL_W] = i_hdr_level;
      end
      default: small_data = '0;
    endcase
  end

  always_comb begin
    count_data = '0;
    for (int f = 0; f < NUM_COUNTS; f++) begin
      if (decode_index == COUNT_INDEX_W'(f)) count_data = count[f];
    end
  end

  // ---------------------------------------------------------------------------
  // Second stage, select and refusals
  // ---------------------------------------------------------------------------
  reg_e                     stage_reg_r;
  logic [COUNT_INDEX_W-1:0] stage_index_r;
  logic [   APB_DATA_W-1:0] stage_small_r;
  logic [   APB_DATA_W-1:0] stage_count_r;

  always_ff @(posedge i_clk) begin
    if (decode_valid) begin
      stage_reg_r   <= decode_reg;
      stage_index_r <= decode_index;
      stage_small_r <= small_data;
      stage_count_r <= count_data;
    end
  end

  fine_t wr_time_win;

  assign wr_time_win = select_wdata[CTRL_TIME_WIN_LSB+:FINE_W];
  assign read_data   = (stage_reg_r == REG_COUNT) ? stage_count_r : stage_small_r;

  always_comb begin
    refuse = 1'b0;
    unique case (stage_reg_r)
      REG_NONE: refuse = 1'b1;
      REG_CTRL: refuse = select_write && (wr_time_win > fine_t'(TIME_WIN_MAX));
      default:  refuse = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  reg_e                     resp_reg_r;
  logic [COUNT_INDEX_W-1:0] resp_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_reg_r <= REG_NONE;
    end else begin
      resp_reg_r <= stage_reg_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_done) resp_index_r <= stage_index_r;
  end

  // ---------------------------------------------------------------------------
  // CTRL
  // ---------------------------------------------------------------------------
  // Written at the end of the answering cycle, so a record that transfers in
  // that cycle still sees the old value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else if (write_fire && (resp_reg_r == REG_CTRL)) begin
      cfg_r.enable   <= write_data[CTRL_ENABLE_BIT];
      cfg_r.time_win <= write_data[CTRL_TIME_WIN_LSB+:FINE_W];
    end
  end

  assign o_cfg = cfg_r;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  // A write clears the counter and the step of the same cycle still counts.
  logic count_clear;

  assign count_clear = write_fire && (resp_reg_r == REG_COUNT);

  for (genvar f = 0; f < NUM_COUNTS; f++) begin : g_counters
    logic [COUNT_W-1:0] count_r;
    logic               clear;
    logic               step;

    assign clear = count_clear && (resp_index_r == COUNT_INDEX_W'(f));
    assign step  = i_count[f];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r <= '0;
      end else if (clear) begin
        count_r <= COUNT_W'(step);
      end else if (step && (count_r != '1)) begin
        count_r <= count_r + COUNT_W'(1);
      end
    end

    assign count[f] = count_r;
  end

  logic unused_signals;
  assign unused_signals = ^{count_offset[1:0], select_valid, select_wdata, write_data};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_cfg_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.time_win <= fine_t'(TIME_WIN_MAX));

  a_cfg_changes_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($past(
      i_rst_n
  ) && !$stable(
      cfg_r
  )) |-> $past(
      write_fire && (resp_reg_r == REG_CTRL)
  ));

  for (genvar f = 0; f < NUM_COUNTS; f++) begin : g_count_checks
    a_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count[f] == '1) |=> ((count[f] == '1) || $past(
        count_clear
    )));
  end
`endif

endmodule
