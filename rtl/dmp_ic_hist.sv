// =============================================================================
// dmp_ic_hist.sv : histogram RAM, increments, clear and reads
// =============================================================================

module dmp_ic_hist
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD),
    localparam int DEPTH = build_hist_depth(BUILD),
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // clear, also run after reset
    input  logic i_clear,
    output logic o_clear_busy,
    output logic o_clear_last,

    // booked words of every sector
    input  logic     [NUM_SECTORS-1:0] i_head_valid,
    input  booking_t [NUM_SECTORS-1:0] i_head,
    output logic     [NUM_SECTORS-1:0] o_pop,
    output logic                       o_busy,

    // offset pass reads, whole words
    input  logic                   i_pass_valid,
    input  logic [     ADDR_W-1:0] i_pass_addr,
    output logic                   o_pass_ready,
    output logic                   o_pass_rd_valid,
    output logic [HIST_WORD_W-1:0] o_pass_rd_data,

    // register reads, one count
    input  logic                         i_apb_valid,
    input  hist_loc_t                    i_apb_loc,
    output logic                         o_apb_ready,
    output logic                         o_apb_rd_valid,
    output logic      [HIST_COUNT_W-1:0] o_apb_rd_data
);

  localparam int WORDS = build_hist_words(BUILD);
  localparam int LINE_IDX_W = $clog2(NUM_DATA_LINES);
  localparam int LANE_W = 2;
  localparam int SECTOR_WORDS = NUM_DATA_LINES * HIST_WORDS_PER_LINE;
  localparam logic [ADDR_W-1:0] LINE_STEP = ADDR_W'(HIST_WORDS_PER_LINE);
  localparam logic [HIST_COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_RMW  = 2'd1,
    SRC_PASS = 2'd2,
    SRC_APB  = 2'd3
  } source_e;

  function automatic logic [ADDR_W-1:0] sector_base(int sector);
    return ADDR_W'(sector * SECTOR_WORDS);
  endfunction

  function automatic logic [HIST_WORD_W-1:0] bump(logic [HIST_WORD_W-1:0] word,
                                                  logic [LANE_W-1:0] lane);
    logic [HIST_WORD_W-1:0] result;
    result = word;
    for (int index = 0; index < 4; index++) begin
      if (lane == LANE_W'(index) && word[index*HIST_COUNT_W+:HIST_COUNT_W] != COUNT_MAX) begin
        result[index*HIST_COUNT_W+:HIST_COUNT_W] =
            word[index*HIST_COUNT_W+:HIST_COUNT_W] + HIST_COUNT_W'(1);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------
  logic              clear_busy_r;
  logic [ADDR_W-1:0] clear_addr_r;

  assign o_clear_last = clear_busy_r && (clear_addr_r == ADDR_W'(WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (i_clear) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (clear_busy_r) begin
      clear_busy_r <= !o_clear_last;
      clear_addr_r <= clear_addr_r + 1'b1;
    end
  end

  assign o_clear_busy = clear_busy_r;

  // ---------------------------------------------------------------------------
  // Walker, one data line every second cycle
  // ---------------------------------------------------------------------------
  // The RAM port alternates: reads of increments in even cycles, their
  // writes three cycles later in odd ones, so a burst keeps the port full.
  logic                      phase_r;
  logic                      walk_valid_r;
  booking_t                  walk_r;
  logic     [LINE_IDX_W-1:0] walk_line_r;
  logic     [    ADDR_W-1:0] walk_base_r;
  logic     [  SECTOR_W-1:0] last_sector_r;
  logic                      walk_done;
  logic                      pick_valid;
  logic     [  SECTOR_W-1:0] pick_sector;

  assign walk_done = !walk_valid_r || (walk_line_r == LINE_IDX_W'(NUM_DATA_LINES - 1));

  // round robin, the first waiting sector above the last one served, else
  // the first waiting sector
  always_comb begin
    pick_valid  = |i_head_valid;
    pick_sector = '0;
    for (int sector = NUM_SECTORS - 1; sector >= 0; sector--) begin
      if (i_head_valid[sector]) pick_sector = SECTOR_W'(sector);
    end
    for (int sector = NUM_SECTORS - 1; sector >= 0; sector--) begin
      if (i_head_valid[sector] && (SECTOR_W'(sector) > last_sector_r)) begin
        pick_sector = SECTOR_W'(sector);
      end
    end
  end

  always_comb begin
    o_pop = '0;
    for (int sector = 0; sector < NUM_SECTORS; sector++) begin
      if (phase_r && walk_done && pick_valid && pick_sector == SECTOR_W'(sector)) begin
        o_pop[sector] = 1'b1;
      end
    end
  end

  // next increment, issued in the following even cycle
  logic                  rq_valid_r;
  logic [    ADDR_W-1:0] rq_addr_r;
  logic [    LANE_W-1:0] rq_lane_r;
  logic [HIST_BIN_W-1:0] walk_bin;

  // the word shifts down one line per step, so line 0 is the current one
  assign walk_bin = walk_r.bin[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= 1'b0;
      walk_valid_r  <= 1'b0;
      last_sector_r <= SECTOR_W'(NUM_SECTORS - 1);
      rq_valid_r    <= 1'b0;
    end else begin
      phase_r <= !phase_r;
      if (phase_r) begin
        rq_valid_r <= walk_valid_r && walk_r.hit[0];
        if (walk_done) begin
          walk_valid_r <= pick_valid;
          if (pick_valid) last_sector_r <= pick_sector;
        end
      end else begin
        rq_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (phase_r) begin
      rq_addr_r <= walk_base_r + ADDR_W'(walk_bin[HIST_BIN_W-1:LANE_W]);
      rq_lane_r <= walk_bin[LANE_W-1:0];
      if (walk_done) begin
        walk_line_r <= '0;
        for (int sector = 0; sector < NUM_SECTORS; sector++) begin
          if (pick_sector == SECTOR_W'(sector)) begin
            walk_r      <= i_head[sector];
            walk_base_r <= sector_base(sector);
          end
        end
      end else begin
        walk_r.hit  <= walk_r.hit >> 1;
        walk_r.bin  <= walk_r.bin >> HIST_BIN_W;
        walk_line_r <= walk_line_r + 1'b1;
        walk_base_r <= walk_base_r + LINE_STEP;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register read address
  // ---------------------------------------------------------------------------
  // line - 1 times 17 and the sector base are summed over two stages
  logic              apb_busy_r;
  logic [       1:0] apb_stage_r;
  logic [ADDR_W-1:0] apb_line_part_r;
  logic [ADDR_W-1:0] apb_low_part_r;
  logic [ADDR_W-1:0] apb_addr_r;
  logic [LANE_W-1:0] apb_lane_r;
  logic [LINE_W-1:0] apb_line_index;
  logic              apb_issue;
  logic              apb_zero;

  assign o_apb_ready    = !apb_busy_r;
  assign apb_line_index = i_apb_loc.line - 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_apb_valid && !apb_busy_r) begin
      apb_line_part_r <= ADDR_W'({apb_line_index, 4'b0000}) + ADDR_W'(apb_line_index);
      apb_low_part_r  <= ADDR_W'(i_apb_loc.bin[HIST_BIN_W-1:LANE_W]);
      for (int sector = 0; sector < NUM_SECTORS; sector++) begin
        if (i_apb_loc.sector == SECTOR_W'(sector)) begin
          apb_low_part_r <= sector_base(sector) + ADDR_W'(i_apb_loc.bin[HIST_BIN_W-1:LANE_W]);
        end
      end
      apb_lane_r <= i_apb_loc.bin[LANE_W-1:0];
    end
    if (apb_busy_r && apb_stage_r == 2'd0) apb_addr_r <= apb_line_part_r + apb_low_part_r;
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  logic                      wr_valid_r;
  logic    [     ADDR_W-1:0] wr_addr_r;
  logic    [HIST_WORD_W-1:0] wr_data_r;
  logic                      ram_ce;
  logic                      ram_we;
  logic    [     ADDR_W-1:0] ram_addr;
  logic    [HIST_WORD_W-1:0] ram_wdata;
  logic    [HIST_WORD_W-1:0] ram_rdata;
  source_e                   source;
  source_e                   source_r;
  logic                      port_free;

  always_comb begin
    ram_ce    = 1'b1;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    source    = SRC_NONE;
    port_free = 1'b0;
    if (clear_busy_r) begin
      ram_we   = 1'b1;
      ram_addr = clear_addr_r;
    end else if (wr_valid_r) begin
      ram_we    = 1'b1;
      ram_addr  = wr_addr_r;
      ram_wdata = wr_data_r;
    end else if (!phase_r && rq_valid_r) begin
      ram_addr = rq_addr_r;
      source   = SRC_RMW;
    end else if (i_pass_valid) begin
      ram_addr = i_pass_addr;
      source   = SRC_PASS;
    end else begin
      port_free = 1'b1;
      ram_addr  = apb_addr_r;
      ram_ce    = apb_issue;
      source    = apb_issue ? SRC_APB : SRC_NONE;
    end
  end

  assign o_pass_ready = i_pass_valid && !clear_busy_r && !wr_valid_r && !(!phase_r && rq_valid_r);
  assign apb_issue    = apb_busy_r && (apb_stage_r == 2'd1) && port_free;
  assign apb_zero     = apb_busy_r && (apb_stage_r == 2'd1) && clear_busy_r;

  dmp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(HIST_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r    <= SRC_NONE;
      apb_busy_r  <= 1'b0;
      apb_stage_r <= '0;
    end else begin
      source_r <= source;
      if (!apb_busy_r) begin
        apb_busy_r  <= i_apb_valid;
        apb_stage_r <= '0;
      end else if (apb_stage_r == 2'd0) begin
        apb_stage_r <= 2'd1;
      end else if (apb_issue || apb_zero) begin
        apb_stage_r <= 2'd2;
      end else if (apb_stage_r == 2'd2) begin
        apb_busy_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read-modify-write
  // ---------------------------------------------------------------------------
  // An increment reads its word two cycles before the previous one writes
  // it back. The word last written is kept and used instead of the RAM data
  // when the addresses match.
  logic                   read_valid_r;
  logic [     ADDR_W-1:0] read_addr_r;
  logic [     LANE_W-1:0] read_lane_r;
  logic                   data_valid_r;
  logic [     ADDR_W-1:0] data_addr_r;
  logic [     LANE_W-1:0] data_lane_r;
  logic [HIST_WORD_W-1:0] data_r;
  logic                   last_valid_r;
  logic [     ADDR_W-1:0] last_addr_r;
  logic [HIST_WORD_W-1:0] last_data_r;
  logic [HIST_WORD_W-1:0] current;

  assign current = (last_valid_r && last_addr_r == data_addr_r) ? last_data_r : data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
      wr_valid_r   <= 1'b0;
      last_valid_r <= 1'b0;
    end else begin
      read_valid_r <= (source == SRC_RMW);
      data_valid_r <= read_valid_r;
      wr_valid_r   <= data_valid_r;
      if (clear_busy_r) last_valid_r <= 1'b0;
      else if (wr_valid_r) last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (source == SRC_RMW) begin
      read_addr_r <= rq_addr_r;
      read_lane_r <= rq_lane_r;
    end
    if (read_valid_r) begin
      data_addr_r <= read_addr_r;
      data_lane_r <= read_lane_r;
      data_r      <= ram_rdata;
    end
    if (data_valid_r) begin
      wr_addr_r <= data_addr_r;
      wr_data_r <= bump(current, data_lane_r);
    end
    if (wr_valid_r && !clear_busy_r) begin
      last_addr_r <= wr_addr_r;
      last_data_r <= wr_data_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic                    apb_rd_valid_r;
  logic [HIST_COUNT_W-1:0] apb_rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apb_rd_valid_r <= 1'b0;
    else apb_rd_valid_r <= (source_r == SRC_APB) || apb_zero;
  end

  always_ff @(posedge i_clk) begin
    if (apb_zero) apb_rd_data_r <= '0;
    else if (source_r == SRC_APB) apb_rd_data_r <= ram_rdata[apb_lane_r*HIST_COUNT_W+:HIST_COUNT_W];
  end

  assign o_apb_rd_valid = apb_rd_valid_r;
  assign o_apb_rd_data = apb_rd_data_r;
  assign o_pass_rd_valid = (source_r == SRC_PASS);
  assign o_pass_rd_data = ram_rdata;

  assign o_busy = walk_valid_r || rq_valid_r || read_valid_r || data_valid_r || wr_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> phase_r);

  a_no_increment_in_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_busy_r |-> !o_busy);

  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pop));

  // A read can wait on booked words for as long as they arrive, so only its
  // answer after the port is checked here. The datasheet bound is checked at
  // the top, in access cycles without a calibration.
  a_apb_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_issue |-> ##2 (o_apb_rd_valid && !apb_busy_r));

  a_apb_zero_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_zero |=> o_apb_rd_valid);

  a_words_fit :
  assert property (@(posedge i_clk) WORDS <= DEPTH);

  a_walk_line_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> (walk_line_r < LINE_IDX_W'(NUM_DATA_LINES)));

  a_last_sector_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(last_sector_r) < NUM_SECTORS);

  a_pick_sector_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid |-> ((int'(pick_sector) < NUM_SECTORS) && |(i_head_valid >> pick_sector)));
`endif

endmodule
