// =============================================================================
// dmp_ic_offset.sv : histogram median and offset of every line
// =============================================================================

module dmp_ic_offset
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD),
    localparam int ADDR_W = $clog2(build_hist_depth(BUILD))
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_start,
    input  logic i_clear,
    output logic o_done,

    // reference line offsets, CAL_OFS[s][0]
    input logic [NUM_SECTORS-1:0][OFFSET_W-1:0] i_ref_offsets,

    // histogram reads
    output logic                   o_rq_valid,
    output logic [     ADDR_W-1:0] o_rq_addr,
    input  logic                   i_rq_ready,
    input  logic                   i_rd_valid,
    input  logic [HIST_WORD_W-1:0] i_rd_data,

    // results per data line
    output logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0][OFFSET_W-1:0] o_offsets,
    output logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               o_range,
    output logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               o_empty
);

  localparam int WORDS = HIST_WORDS_PER_LINE;
  localparam int WORD_IDX_W = $clog2(WORDS + 1);
  localparam int LANES = HIST_WORD_W / HIST_COUNT_W;
  localparam int TOTAL_W = $clog2(HIST_BINS * 255 + 1);
  localparam int WORD_SUM_W = HIST_COUNT_W + 2;
  localparam int LINE_IDX_W = $clog2(NUM_DATA_LINES);
  localparam int RESULT_W = OFFSET_W + 2;
  localparam logic [OFFSET_W-1:0] OFFSET_MAX = '1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_TOTAL,
    ST_SCAN,
    ST_STORE
  } state_e;

  state_e                                   state_r;
  logic   [    ADDR_W-1:0]                  addr_r;
  logic   [WORD_IDX_W-1:0]                  issued_r;
  logic   [WORD_IDX_W-1:0]                  received_r;
  logic   [  SECTOR_W-1:0]                  sector_r;
  logic   [LINE_IDX_W-1:0]                  line_r;
  logic   [     WORDS-1:0][HIST_WORD_W-1:0] words_r;
  logic                                     word_sum_valid_r;
  logic   [WORD_SUM_W-1:0]                  word_sum_r;
  logic   [   TOTAL_W-1:0]                  total_r;
  logic   [   TOTAL_W-1:0]                  running_r;
  logic   [HIST_BIN_W-1:0]                  index_r;
  logic   [HIST_BIN_W-1:0]                  median_r;
  logic                                     empty_line_r;
  logic                                     last_line;

  assign last_line = (sector_r == SECTOR_W'(NUM_SECTORS - 1)) &&
      (line_r == LINE_IDX_W'(NUM_DATA_LINES - 1));

  // ---------------------------------------------------------------------------
  // Word reads and line total
  // ---------------------------------------------------------------------------
  assign o_rq_valid = (state_r == ST_READ) && (issued_r != WORD_IDX_W'(WORDS));
  assign o_rq_addr = addr_r;

  logic [WORD_SUM_W-1:0] word_sum;

  always_comb begin
    word_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      word_sum = word_sum + WORD_SUM_W'(i_rd_data[lane*HIST_COUNT_W+:HIST_COUNT_W]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      words_r[received_r] <= i_rd_data;
      word_sum_r          <= word_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Median scan, early bin first, then 0 to 63, then late
  // ---------------------------------------------------------------------------
  logic [HIST_COUNT_W-1:0] count;
  logic [     TOTAL_W-1:0] running_nxt;
  logic                    reached;
  logic [  HIST_BIN_W-1:0] index_nxt;

  always_comb begin
    count = '0;
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (index_r == HIST_BIN_W'(word * LANES + lane)) begin
          count = words_r[word][lane*HIST_COUNT_W+:HIST_COUNT_W];
        end
      end
    end
  end

  assign running_nxt = running_r + TOTAL_W'(count);
  assign reached     = {running_nxt, 1'b0} >= {1'b0, total_r};

  always_comb begin
    if (index_r == HIST_BIN_W'(HIST_EARLY)) index_nxt = '0;
    else if (index_r == HIST_BIN_W'(HIST_EARLY - 1)) index_nxt = HIST_BIN_W'(HIST_LATE);
    else index_nxt = index_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Result of the line
  // ---------------------------------------------------------------------------
  logic [OFFSET_W-1:0] ref_offset;
  logic [RESULT_W-1:0] centred;
  logic [OFFSET_W-1:0] result;
  logic                out_of_range;

  always_comb begin
    ref_offset = '0;
    for (int sector = 0; sector < NUM_SECTORS; sector++) begin
      if (sector_r == SECTOR_W'(sector)) ref_offset = i_ref_offsets[sector];
    end
  end

  // ref + 31 - median, from -32 to 94
  assign centred = RESULT_W'(ref_offset) + RESULT_W'(HIST_CENTER) - RESULT_W'(median_r[OFFSET_W-1:0]);

  always_comb begin
    out_of_range = 1'b1;
    if (median_r == HIST_BIN_W'(HIST_EARLY)) result = OFFSET_MAX;
    else if (median_r == HIST_BIN_W'(HIST_LATE)) result = '0;
    else if (centred[RESULT_W-1]) result = '0;
    else if (centred[RESULT_W-2]) result = OFFSET_MAX;
    else begin
      result       = centred[OFFSET_W-1:0];
      out_of_range = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0][OFFSET_W-1:0] offsets_r;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               range_r;
  logic [NUM_SECTORS-1:0][NUM_DATA_LINES-1:0]               empty_r;
  logic                                                     done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= ST_IDLE;
      done_r           <= 1'b0;
      word_sum_valid_r <= 1'b0;
      range_r          <= '0;
      empty_r          <= '0;
    end else begin
      done_r           <= 1'b0;
      word_sum_valid_r <= i_rd_valid;
      if (i_clear) begin
        range_r <= '0;
        empty_r <= '0;
      end

      unique case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r    <= ST_READ;
            addr_r     <= '0;
            sector_r   <= '0;
            line_r     <= '0;
            issued_r   <= '0;
            received_r <= '0;
            total_r    <= '0;
          end
        end

        ST_READ: begin
          if (o_rq_valid && i_rq_ready) begin
            issued_r <= issued_r + 1'b1;
            addr_r   <= addr_r + 1'b1;
          end
          if (i_rd_valid) received_r <= received_r + 1'b1;
          if (word_sum_valid_r) total_r <= total_r + TOTAL_W'(word_sum_r);
          if (received_r == WORD_IDX_W'(WORDS) && !word_sum_valid_r) state_r <= ST_TOTAL;
        end

        ST_TOTAL: begin
          running_r    <= '0;
          index_r      <= HIST_BIN_W'(HIST_EARLY);
          empty_line_r <= (total_r == '0);
          median_r     <= HIST_BIN_W'(HIST_LATE);
          state_r      <= (total_r == '0) ? ST_STORE : ST_SCAN;
        end

        ST_SCAN: begin
          running_r <= running_nxt;
          index_r   <= index_nxt;
          if (reached) begin
            median_r <= index_r;
            state_r  <= ST_STORE;
          end
        end

        ST_STORE: begin
          for (int sector = 0; sector < NUM_SECTORS; sector++) begin
            for (int line = 0; line < NUM_DATA_LINES; line++) begin
              if (sector_r == SECTOR_W'(sector) && line_r == LINE_IDX_W'(line)) begin
                empty_r[sector][line] <= empty_line_r;
                range_r[sector][line] <= !empty_line_r && out_of_range;
              end
            end
          end
          issued_r   <= '0;
          received_r <= '0;
          total_r    <= '0;
          if (last_line) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end else begin
            state_r <= ST_READ;
            if (line_r == LINE_IDX_W'(NUM_DATA_LINES - 1)) begin
              line_r   <= '0;
              sector_r <= sector_r + 1'b1;
            end else begin
              line_r <= line_r + 1'b1;
            end
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_STORE && !empty_line_r) begin
      for (int sector = 0; sector < NUM_SECTORS; sector++) begin
        for (int line = 0; line < NUM_DATA_LINES; line++) begin
          if (sector_r == SECTOR_W'(sector) && line_r == LINE_IDX_W'(line)) begin
            offsets_r[sector][line] <= result;
          end
        end
      end
    end
  end

  assign o_done    = done_r;
  assign o_offsets = offsets_r;
  assign o_range   = range_r;
  assign o_empty   = empty_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the running sum reaches half the total by the late bin at the latest
  a_median_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_SCAN && index_r == HIST_BIN_W'(HIST_LATE)) |-> reached);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_reads_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> (state_r == ST_READ && received_r < WORD_IDX_W'(WORDS)));
`endif

endmodule
