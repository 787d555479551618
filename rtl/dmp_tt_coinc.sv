// =============================================================================
// dmp_tt_coinc.sv : track trigger dilation, plane count and first bin
// =============================================================================

module dmp_tt_coinc
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // window maps of the planes
    input map_t [NUM_PLANES-1:0] i_windows,

    // result in cycle 11
    output tt_result_t o_result
);

  // ===========================================================================
  // Slices and stages
  // ===========================================================================
  // Four slices of four bin rows enter in cycles 5 to 8. Each passes three
  // stages: dilation, plane count with the first bin and count of each bin
  // row, and the slice merged into the result, which the last slice reaches
  // in cycle 10.
  localparam int SLICE_ROWS = 4;
  localparam int NUM_SLICES = BIN_ROWS / SLICE_ROWS;
  localparam int SLICE_W = $clog2(NUM_SLICES);
  localparam int SLICE_ROW_W = $clog2(SLICE_ROWS);
  localparam int HALO_ROWS = ROAD_MAX;
  localparam int SPAN_ROWS = SLICE_ROWS + 2 * HALO_ROWS;
  localparam int ENTER_FIRST_CYCLE = MAP_READY_CYCLE;
  localparam int ENTER_LAST_CYCLE = MAP_READY_CYCLE + NUM_SLICES - 1;
  localparam int NUM_STAGES = 3;

  localparam int GROUP_BINS = 4;
  localparam int GROUPS_PER_ROW = BIN_COLUMNS / GROUP_BINS;
  localparam int GROUP_INDEX_W = $clog2(GROUP_BINS);
  localparam int GROUP_COUNT_W = $clog2(GROUP_BINS + 1);
  localparam int ROW_COUNT_W = $clog2(BIN_COLUMNS + 1);
  localparam int SLICE_COUNT_W = $clog2(SLICE_ROWS * BIN_COLUMNS + 1);
  localparam int SUM_COUNT_W = SLICE_COUNT_W + 1;

  typedef logic [NUM_PLANES-1:0] planes_t;
  typedef logic [SLICE_W-1:0] slice_index_t;
  typedef logic [BIN_COUNT_W-1:0] bin_count_t;

  // Nodes of the priority tree without a coincident bin are all zero.
  typedef struct packed {
    logic                     any;
    logic [GROUP_INDEX_W-1:0] index;
    planes_t                  mask;
    logic [GROUP_COUNT_W-1:0] count;
  } group_t;

  typedef struct packed {
    logic                    any;
    logic [BIN_COLUMN_W-1:0] column;
    planes_t                 mask;
    logic [ROW_COUNT_W-1:0]  count;
  } row_t;

  typedef struct packed {
    logic                     any;
    logic [SLICE_ROW_W-1:0]   row;
    logic [BIN_COLUMN_W-1:0]  column;
    planes_t                  mask;
    logic [SLICE_COUNT_W-1:0] count;
  } slice_t;

  typedef struct packed {
    logic       any;
    bin_t       first_bin;
    planes_t    mask;
    bin_count_t count;
  } total_t;

  function automatic logic [PLANE_COUNT_W-1:0] plane_count(planes_t planes);
    logic [PLANE_COUNT_W-1:0] count;
    count = '0;
    for (int p = 0; p < NUM_PLANES; p++) count += PLANE_COUNT_W'(planes[p]);
    return count;
  endfunction

  // ===========================================================================
  // Stage control
  // ===========================================================================
  // A stage is live while it holds a slice of an active decision. A
  // bunch-crossing reset abandons every slice in flight.
  logic                          enter;
  slice_index_t                  enter_slice;
  logic                          enter_live;

  logic         [NUM_STAGES-2:0] live_r;
  slice_index_t [NUM_STAGES-2:0] slice_r;

  assign enter       = (i_time.cycle >= cycle_t'(ENTER_FIRST_CYCLE)) &&
                       (i_time.cycle <= cycle_t'(ENTER_LAST_CYCLE));
  assign enter_slice = slice_index_t'(i_time.cycle - cycle_t'(ENTER_FIRST_CYCLE));
  assign enter_live = enter && i_dec.active && !i_time.bc_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= i_time.bc_reset ? '0 : {live_r[NUM_STAGES-3:0], enter_live};
    end
  end

  always_ff @(posedge i_clk) begin
    slice_r <= {slice_r[NUM_STAGES-3:0], enter_slice};
  end

  // ===========================================================================
  // Stage 1: rows of the slice and dilation
  // ===========================================================================
  // Span row j of slice s is bin row s SLICE_ROWS + j - HALO_ROWS. Rows off
  // the matrix read as empty, so nothing wraps at the top or bottom edge.
  bin_row_t span       [NUM_PLANES][ SPAN_ROWS];
  bin_row_t dilated_nxt[NUM_PLANES][SLICE_ROWS];
  bin_row_t dilated_r  [NUM_PLANES][SLICE_ROWS];

  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int j = 0; j < SPAN_ROWS; j++) begin
        bin_row_t row;
        row = '0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (enter_slice == slice_index_t'(s) && s * SLICE_ROWS + j >= HALO_ROWS &&
              s * SLICE_ROWS + j < BIN_ROWS + HALO_ROWS) begin
            row = i_windows[p][(s*SLICE_ROWS+j-HALO_ROWS)*BIN_COLUMNS+:BIN_COLUMNS];
          end
        end
        span[p][j] = row;
      end
    end
  end

  // Shifts fill with zeros, so nothing wraps at the left or right edge.
  always_comb begin
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int r = 0; r < SLICE_ROWS; r++) begin
        bin_row_t column_road;
        bin_row_t road;
        column_road = span[p][r+HALO_ROWS];
        for (int d = 1; d <= ROAD_MAX; d++) begin
          if (i_dec.road_y >= ROAD_W'(d)) begin
            column_road |= span[p][r+HALO_ROWS-d] | span[p][r+HALO_ROWS+d];
          end
        end
        road = column_road;
        for (int d = 1; d <= ROAD_MAX; d++) begin
          if (i_dec.road_x >= ROAD_W'(d)) road |= (column_road << d) | (column_road >> d);
        end
        dilated_nxt[p][r] = i_dec.plane_en[p] ? road : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    dilated_r <= dilated_nxt;
  end

  // ===========================================================================
  // Stage 2: plane count, groups of four bins and bin rows
  // ===========================================================================
  row_t row_nxt[SLICE_ROWS];
  row_t row_r  [SLICE_ROWS];

  always_comb begin
    for (int r = 0; r < SLICE_ROWS; r++) begin
      group_t group[GROUPS_PER_ROW];
      row_t   node;

      // groups of four bins
      for (int g = 0; g < GROUPS_PER_ROW; g++) begin
        group[g] = '0;
        for (int i = GROUP_BINS - 1; i >= 0; i--) begin
          planes_t planes;
          logic    coincident;
          for (int p = 0; p < NUM_PLANES; p++) planes[p] = dilated_r[p][r][g*GROUP_BINS+i];
          coincident = plane_count(planes) >= i_dec.min_planes;
          if (coincident) begin
            group[g].any   = 1'b1;
            group[g].index = GROUP_INDEX_W'(i);
            group[g].mask  = planes;
          end
          group[g].count += GROUP_COUNT_W'(coincident);
        end
      end

      // bin row
      node = '0;
      for (int g = GROUPS_PER_ROW - 1; g >= 0; g--) begin
        if (group[g].any) begin
          node.any    = 1'b1;
          node.column = BIN_COLUMN_W'(g * GROUP_BINS) | BIN_COLUMN_W'(group[g].index);
          node.mask   = group[g].mask;
        end
        node.count += ROW_COUNT_W'(group[g].count);
      end
      row_nxt[r] = node;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r <= row_nxt;
  end

  // ===========================================================================
  // Stage 3: slice and merge into the result
  // ===========================================================================
  slice_t slice_data;

  always_comb begin
    slice_data = '0;
    for (int r = SLICE_ROWS - 1; r >= 0; r--) begin
      if (row_r[r].any) begin
        slice_data.any    = 1'b1;
        slice_data.row    = SLICE_ROW_W'(r);
        slice_data.column = row_r[r].column;
        slice_data.mask   = row_r[r].mask;
      end
      slice_data.count += SLICE_COUNT_W'(row_r[r].count);
    end
  end

  // An earlier slice keeps its first bin. The count saturates at each merge,
  // which gives the same result as saturating the total.
  localparam int LAST = NUM_STAGES - 2;

  total_t                   prior;
  total_t                   merged;
  total_t                   total_r;
  logic   [SUM_COUNT_W-1:0] count_sum;
  logic                     first_slice;
  logic                     last_slice;
  logic                     result_load;
  logic                     valid_nxt;
  logic                     valid_r;
  total_t                   result_r;

  assign first_slice = slice_r[LAST] == slice_index_t'(0);
  assign last_slice  = slice_r[LAST] == slice_index_t'(NUM_SLICES - 1);
  assign prior       = first_slice ? '0 : total_r;
  assign count_sum   = SUM_COUNT_W'(prior.count) + SUM_COUNT_W'(slice_data.count);

  always_comb begin
    merged.any = prior.any || slice_data.any;
    if (prior.any) begin
      merged.first_bin = prior.first_bin;
      merged.mask      = prior.mask;
    end else if (slice_data.any) begin
      merged.first_bin = {slice_r[LAST], slice_data.row, slice_data.column};
      merged.mask      = slice_data.mask;
    end else begin
      merged.first_bin = '0;
      merged.mask      = '0;
    end
    if (count_sum > SUM_COUNT_W'(BIN_COUNT_MAX)) merged.count = bin_count_t'(BIN_COUNT_MAX);
    else merged.count = bin_count_t'(count_sum);
  end

  always_ff @(posedge i_clk) begin
    if (live_r[LAST] && !last_slice) total_r <= merged;
  end

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  assign result_load = live_r[LAST] && last_slice;
  assign valid_nxt   = result_load && i_dec.active && !i_time.bc_reset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (result_load) result_r <= merged;
  end

  assign o_result.valid     = valid_r;
  assign o_result.positive  = result_r.any;
  assign o_result.count     = result_r.count;
  assign o_result.first_bin = result_r.first_bin;
  assign o_result.mask      = NUM_PLANES_MAX'(result_r.mask);

  // The decision's crossing, window, delay and the rest of the time base
  // belong to the other units.
  logic unused_signals;
  assign unused_signals = ^{i_time.bcid, i_time.hold, i_dec.xing, i_dec.window_two,
                            i_dec.trig_delay, i_dec.plane_en,
                            i_dec.start};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Planes whose dilated window map has one bin set, straight from the maps.
  // The maps and settings are arguments, so that the assertions pass their
  // sampled values and not those of the next bundle.
  function automatic planes_t planes_at(bin_t bin, map_t [NUM_PLANES-1:0] windows,
                                        logic [ROAD_W-1:0] road_x, logic [ROAD_W-1:0] road_y,
                                        logic [NUM_PLANES_MAX-1:0] plane_en);
    planes_t planes;
    int      row;
    int      column;
    row    = int'(bin[BIN_W-1:BIN_COLUMN_W]);
    column = int'(bin[BIN_COLUMN_W-1:0]);
    planes = '0;
    for (int p = 0; p < NUM_PLANES; p++) begin
      for (int dr = -int'(road_y); dr <= int'(road_y); dr++) begin
        for (int dc = -int'(road_x); dc <= int'(road_x); dc++) begin
          if (row + dr >= 0 && row + dr < BIN_ROWS && column + dc >= 0 &&
              column + dc < BIN_COLUMNS && plane_en[p] &&
              windows[p][(row+dr)*BIN_COLUMNS+column+dc]) begin
            planes[p] = 1'b1;
          end
        end
      end
    end
    return planes;
  endfunction

  logic [SUM_COUNT_W:0] check_total_r;

  always_ff @(posedge i_clk) begin
    if (live_r[LAST]) begin
      check_total_r <= (first_slice ? '0 : check_total_r) + (SUM_COUNT_W + 1)'(slice_data.count);
    end
  end

  a_stages_fit :
  assert property (@(posedge i_clk) ENTER_LAST_CYCLE + NUM_STAGES == RESULT_CYCLE);

  a_start_in_cycle_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec.start |-> i_time.cycle == '0);

  // The slices of one decision enter in four cycles, so its bundle must
  // hold through the crossing, up to a bunch-crossing reset.
  a_bundle_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_time.cycle != cycle_t'(LAST_CYCLE) && !i_time.bc_reset |=>
      i_time.bc_reset || $stable(
      {i_dec.active, i_dec.road_x, i_dec.road_y, i_dec.min_planes, i_dec.plane_en}
  ));

  a_one_decision_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid |=> !o_result.valid [* LAST_CYCLE]);

  a_result_in_cycle_11 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid |-> i_time.cycle == cycle_t'(RESULT_CYCLE));

  a_count_saturates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid |-> o_result.count == ((check_total_r > (SUM_COUNT_W + 1)'(BIN_COUNT_MAX)) ?
      bin_count_t'(BIN_COUNT_MAX) : bin_count_t'(check_total_r)));

  a_negative_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid && !o_result.positive |->
      o_result.count == '0 && o_result.first_bin == '0 && o_result.mask == '0);

  a_first_bin_coincident :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid && o_result.positive && !i_time.bc_reset |->
      o_result.count != '0 &&
      plane_count(
      planes_at(o_result.first_bin, i_windows, i_dec.road_x, i_dec.road_y, i_dec.plane_en)
  ) >= i_dec.min_planes);

  a_mask_at_first_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid && o_result.positive && !i_time.bc_reset |->
      o_result.mask == NUM_PLANES_MAX'(planes_at(
      o_result.first_bin, i_windows, i_dec.road_x, i_dec.road_y, i_dec.plane_en
  )));

  a_mask_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.valid |-> (o_result.mask & ~i_dec.plane_en) == '0);
`endif

endmodule
