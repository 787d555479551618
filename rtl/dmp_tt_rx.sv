// =============================================================================
// dmp_tt_rx.sv : track trigger plane receiver and open map
// =============================================================================

module dmp_tt_rx
  import dmp_tt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // plane link
    input logic              i_valid,
    input logic [WORD_W-1:0] i_data,
    input logic              i_ctrl,
    input logic              i_error,
    input logic              i_locked,

    // settings in force
    input logic          i_enable,
    input logic          i_use_error,
    input tt_plane_cfg_t i_cfg,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // open map and snapshot to the map unit
    input  logic     i_snap_done,
    output tt_maps_t o_maps,

    // counter events
    output logic [NUM_PLANE_COUNTS-1:0] o_count
);

  typedef enum logic [1:0] {
    MODE_RESYNC,
    MODE_TAKE,
    MODE_LATE,
    MODE_PROTOCOL
  } mode_e;

  localparam int PATTERN_W = 8;
  localparam int COLUMNS_PER_RECORD = 2;
  localparam int ROWS_PER_RECORD = 4;
  localparam int RATE_GAP = 4;
  localparam int RATE_WAIT_W = 2;
  localparam int RETIRE_BEHIND = TRIG_DELAY_MAX + 1;

  typedef logic signed [SHIFTED_COLUMN_W-1:0] column_sum_t;
  typedef logic signed [SHIFTED_ROW_W-1:0] row_sum_t;

  // ===========================================================================
  // Port registers (cycle t + 1)
  // ===========================================================================
  logic              port_valid_r;
  logic              port_locked_r;
  logic [WORD_W-1:0] port_data_r;
  logic              port_ctrl_r;
  logic              port_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r  <= 1'b0;
      port_locked_r <= 1'b0;
    end else begin
      port_valid_r  <= i_valid;
      port_locked_r <= i_locked;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      port_data_r  <= i_data;
      port_ctrl_r  <= i_ctrl;
      port_error_r <= i_error;
    end
  end

  // ===========================================================================
  // Offsets (cycle t + 1)
  // ===========================================================================
  plane_record_t                          port_record;
  plane_header_t                          port_header;
  logic          [          COLUMN_W-1:0] column_base;
  logic          [             ROW_W-1:0] row_base;
  column_sum_t   [COLUMNS_PER_RECORD-1:0] column_sum;
  row_sum_t      [   ROWS_PER_RECORD-1:0] row_sum;
  logic          [         PATTERN_W-1:0] pattern_used;
  bcid_t                                  header_xing;

  assign port_record = plane_record_t'(port_data_r);
  assign port_header = plane_header_t'(port_data_r);
  assign column_base = {port_record.sector, port_record.dcol, 1'b0};
  assign row_base    = {port_record.grow, 2'b00};

  for (genvar column = 0; column < COLUMNS_PER_RECORD; column++) begin : g_column_sum
    assign column_sum[column] = column_sum_t'({2'b00, column_base | COLUMN_W'(column)})
        + column_sum_t'(i_cfg.ofs_col);
  end

  for (genvar row = 0; row < ROWS_PER_RECORD; row++) begin : g_row_sum
    assign row_sum[row] = row_sum_t'({2'b00, row_base | ROW_W'(row)}) + row_sum_t'(i_cfg.ofs_row);
  end

  assign pattern_used = (port_record.error && !i_use_error) ? '0 : port_record.pattern;
  assign header_xing  = port_header.bcid + bcid_t'(i_cfg.ofs_bc);

  logic                                  shift_valid_r;
  logic                                  shift_locked_r;
  logic                                  shift_ctrl_r;
  logic                                  shift_error_r;
  header_type_e                          shift_kind_r;
  logic                                  shift_flagged_r;
  bcid_t                                 shift_xing_r;
  column_sum_t  [COLUMNS_PER_RECORD-1:0] shift_column_r;
  row_sum_t     [   ROWS_PER_RECORD-1:0] shift_row_r;
  logic         [         PATTERN_W-1:0] shift_pattern_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_valid_r  <= 1'b0;
      shift_locked_r <= 1'b0;
    end else begin
      shift_valid_r  <= port_valid_r;
      shift_locked_r <= port_locked_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_valid_r) begin
      shift_ctrl_r    <= port_ctrl_r;
      shift_error_r   <= port_error_r;
      shift_kind_r    <= port_header.kind;
      shift_flagged_r <= port_header.overflow || port_header.drop;
      shift_xing_r    <= header_xing;
      shift_column_r  <= column_sum;
      shift_row_r     <= row_sum;
      shift_pattern_r <= pattern_used;
    end
  end

  // ===========================================================================
  // Bin selects (cycle t + 2)
  // ===========================================================================
  // A bin is set when its bin row is selected for a column half of the record
  // and its bin column is that half's bin column. The row select folds the
  // pattern in, so that the action cycle only needs one AND-OR per bin.
  logic [COLUMNS_PER_RECORD-1:0]                  column_inside;
  logic [   ROWS_PER_RECORD-1:0]                  row_inside;
  logic [COLUMNS_PER_RECORD-1:0][BIN_COLUMNS-1:0] column_select;
  logic [COLUMNS_PER_RECORD-1:0][   BIN_ROWS-1:0] row_select;
  logic [         PATTERN_W-1:0]                  pixel_used;

  for (genvar column = 0; column < COLUMNS_PER_RECORD; column++) begin : g_column_select
    assign column_inside[column] = (shift_column_r[column][SHIFTED_COLUMN_W-1:COLUMN_W] == '0);

    for (genvar bin_column = 0; bin_column < BIN_COLUMNS; bin_column++) begin : g_bin
      assign column_select[column][bin_column] = column_inside[column] &&
          (shift_column_r[column][COLUMN_W-1:BIN_PIXELS_LOG2] == BIN_COLUMN_W'(bin_column));
    end
  end

  for (genvar row = 0; row < ROWS_PER_RECORD; row++) begin : g_row_inside
    assign row_inside[row] = (shift_row_r[row][SHIFTED_ROW_W-1:ROW_W] == '0);
  end

  for (genvar column = 0; column < COLUMNS_PER_RECORD; column++) begin : g_row_select
    for (genvar bin_row = 0; bin_row < BIN_ROWS; bin_row++) begin : g_bin
      logic [ROWS_PER_RECORD-1:0] hit;
      for (genvar row = 0; row < ROWS_PER_RECORD; row++) begin : g_row
        assign hit[row] = shift_pattern_r[column*ROWS_PER_RECORD+row] && row_inside[row] &&
            (shift_row_r[row][ROW_W-1:BIN_PIXELS_LOG2] == BIN_ROW_W'(bin_row));
      end
      assign row_select[column][bin_row] = |hit;
    end
  end

  for (genvar pixel = 0; pixel < PATTERN_W; pixel++) begin : g_pixel
    assign pixel_used[pixel] = shift_pattern_r[pixel] &&
        column_inside[pixel/ROWS_PER_RECORD] && row_inside[pixel%ROWS_PER_RECORD];
  end

  logic                                                   act_valid_r;
  logic                                                   act_locked_r;
  logic                                                   act_ctrl_r;
  logic                                                   act_error_r;
  header_type_e                                           act_kind_r;
  logic                                                   act_flagged_r;
  bcid_t                                                  act_xing_r;
  logic         [COLUMNS_PER_RECORD-1:0][BIN_COLUMNS-1:0] act_column_r;
  logic         [COLUMNS_PER_RECORD-1:0][   BIN_ROWS-1:0] act_row_r;
  logic                                                   act_any_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_valid_r  <= 1'b0;
      act_locked_r <= 1'b0;
    end else begin
      act_valid_r  <= shift_valid_r;
      act_locked_r <= shift_locked_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift_valid_r) begin
      act_ctrl_r    <= shift_ctrl_r;
      act_error_r   <= shift_error_r;
      act_kind_r    <= shift_kind_r;
      act_flagged_r <= shift_flagged_r;
      act_xing_r    <= shift_xing_r;
      act_column_r  <= column_select;
      act_row_r     <= row_select;
      act_any_r     <= |pixel_used;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  mode_e                   mode_r;
  logic  [RATE_WAIT_W-1:0] rate_wait_r;
  logic                    open_valid_r;
  bcid_t                   open_xing_r;
  map_t                    open_map_r;
  logic                    open_any_r;
  logic                    snap_valid_r;
  bcid_t                   snap_xing_r;
  map_t                    snap_map_r;

  // ===========================================================================
  // Word checks (action cycle t + 3)
  // ===========================================================================
  logic                    reset_cycle;
  logic                    disabled;
  logic                    checked;
  logic                    rate_error;
  logic                    passed;
  logic                    decode_error;
  logic                    good;
  logic                    is_idle;
  logic                    discarded;
  logic                    live;
  logic                    is_crossing;
  logic                    is_protocol;
  logic                    is_record;

  assign reset_cycle  = i_time.bc_reset;
  assign disabled     = !i_enable;
  assign checked      = act_valid_r && act_locked_r && i_enable;
  assign rate_error   = checked && (rate_wait_r != '0);
  assign passed       = checked && (rate_wait_r == '0);
  assign decode_error = passed && act_error_r;
  assign good         = passed && !act_error_r;
  assign is_idle      = act_ctrl_r && (act_kind_r == HDR_IDLE);
  assign discarded    = good && (reset_cycle || i_time.hold);
  assign live         = good && !reset_cycle && !i_time.hold && !is_idle;
  assign is_crossing  = live && act_ctrl_r && (act_kind_r == HDR_STREAM);
  assign is_protocol  = live && act_ctrl_r && (act_kind_r inside {HDR_TRIGGER, HDR_TIMEOUT});
  assign is_record    = live && !act_ctrl_r;

  // ===========================================================================
  // Retirement
  // ===========================================================================
  logic  cycle_zero;
  bcid_t time_xing;
  logic  retire_open;
  logic  retire_snap;
  logic  open_kept;
  mode_e word_mode;

  assign cycle_zero = (i_time.cycle == '0) && !reset_cycle;
  assign time_xing = i_time.bcid - bcid_t'(RETIRE_BEHIND);
  assign retire_open = cycle_zero && open_valid_r &&
      ((open_xing_r == time_xing) || (i_dec.start && (open_xing_r == i_dec.xing)));
  assign retire_snap = cycle_zero && snap_valid_r &&
      ((snap_xing_r == time_xing) || (i_dec.start && (snap_xing_r == i_dec.xing)));
  assign open_kept = open_valid_r && !retire_open;

  // A record acting in the cycle of its map's retirement is already late.
  assign word_mode = (mode_r == MODE_TAKE && retire_open) ? MODE_LATE : mode_r;

  // ===========================================================================
  // Crossing header checks
  // ===========================================================================
  bcid_t                    ahead;
  bcid_t                    behind;
  logic  [TRIG_DELAY_W-1:0] late_limit;
  logic                     out_of_span;
  logic                     late;
  logic                     accepted;
  logic                     close_to_snap;

  assign ahead         = act_xing_r - i_time.bcid;
  assign behind        = i_time.bcid - act_xing_r;
  assign late_limit    = i_dec.trig_delay - TRIG_DELAY_W'(i_dec.window_two);

  // Both differences run from 0 to 4,095, and b - N of 2,048 is out of span.
  assign out_of_span   = (ahead > bcid_t'(SPAN_AHEAD)) && (ahead <= bcid_t'(NUM_BCIDS / 2));
  assign late          = !behind[BCID_W-1] && (behind >= bcid_t'(late_limit));
  assign accepted      = is_crossing && !out_of_span && !late;
  assign close_to_snap = is_crossing && open_kept && open_any_r;

  // ===========================================================================
  // Mode and rate history
  // ===========================================================================
  mode_e mode_nxt;

  always_comb begin
    mode_nxt = word_mode;
    if (reset_cycle || disabled || !act_locked_r) begin
      mode_nxt = MODE_RESYNC;
    end else if (is_crossing) begin
      mode_nxt = accepted ? MODE_TAKE : MODE_LATE;
    end else if (is_protocol) begin
      mode_nxt = MODE_PROTOCOL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r      <= MODE_RESYNC;
      rate_wait_r <= '0;
    end else begin
      mode_r <= mode_nxt;
      if (passed) begin
        rate_wait_r <= RATE_WAIT_W'(RATE_GAP - 1);
      end else if (rate_wait_r != '0) begin
        rate_wait_r <= rate_wait_r - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Open map
  // ===========================================================================
  logic take_record;
  map_t record_bins;

  assign take_record = is_record && (word_mode == MODE_TAKE);

  for (genvar bin_row = 0; bin_row < BIN_ROWS; bin_row++) begin : g_bin_row
    for (genvar bin_column = 0; bin_column < BIN_COLUMNS; bin_column++) begin : g_bin_column
      assign record_bins[bin_index(
          bin_row, bin_column
      )] = (act_row_r[0][bin_row] && act_column_r[0][bin_column]) ||
          (act_row_r[1][bin_row] && act_column_r[1][bin_column]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
      open_any_r   <= 1'b0;
      open_map_r   <= '0;
    end else if (reset_cycle || disabled) begin
      open_valid_r <= 1'b0;
      open_any_r   <= 1'b0;
      open_map_r   <= '0;
    end else if (is_crossing) begin
      open_valid_r <= accepted;
      open_any_r   <= 1'b0;
      open_map_r   <= '0;
    end else begin
      if (retire_open) begin
        open_valid_r <= 1'b0;
      end
      if (take_record) begin
        open_any_r <= open_any_r || act_any_r;
        open_map_r <= open_map_r | record_bins;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_crossing) begin
      open_xing_r <= act_xing_r;
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r <= 1'b0;
    end else if (reset_cycle || disabled) begin
      snap_valid_r <= 1'b0;
    end else if (close_to_snap) begin
      snap_valid_r <= 1'b1;
    end else if (retire_snap || i_snap_done) begin
      snap_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (close_to_snap) begin
      snap_xing_r <= open_xing_r;
      snap_map_r  <= open_map_r;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{port_record.flag, port_record.fine, port_header.trig_id,
                           port_header.win_idx, port_header.reserved, port_header.trig_lost,
                           i_dec.active, i_dec.plane_en, i_dec.road_x, i_dec.road_y,
                           i_dec.min_planes};

  assign o_maps.open_valid = open_valid_r;
  assign o_maps.open_xing = open_xing_r;
  assign o_maps.open_map = open_map_r;
  assign o_maps.snap_valid = snap_valid_r;
  assign o_maps.snap_xing = snap_xing_r;
  assign o_maps.snap_map = snap_map_r;

  // ===========================================================================
  // Counter events
  // ===========================================================================
  always_comb begin
    o_count                  = '0;
    o_count[PC_HEADERS]      = accepted;
    o_count[PC_RECORDS]      = take_record;
    o_count[PC_LATE_RECORDS] = is_record && (word_mode == MODE_LATE);
    o_count[PC_LATE_MAPS]    = is_crossing && !out_of_span && late;
    o_count[PC_SPAN_MAPS]    = is_crossing && out_of_span;
    o_count[PC_PROTOCOL]     = is_protocol || (is_record && (word_mode == MODE_PROTOCOL));
    o_count[PC_DECODE]       = decode_error;
    o_count[PC_RATE]         = rate_error;
    o_count[PC_RESYNC]       = (discarded && !is_idle) || (is_record && (word_mode == MODE_RESYNC));
    o_count[PC_FLAGGED]      = accepted && act_flagged_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [CYCLE_W-1:0] snap_age_r;

  logic [RX_LATENCY-1:0] valid_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_delay_r <= '0;
    end else begin
      valid_delay_r <= {valid_delay_r[RX_LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !snap_valid_r) begin
      snap_age_r <= '0;
    end else if (snap_age_r != '1) begin
      snap_age_r <= snap_age_r + 1'b1;
    end
  end

  a_one_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_to_snap && !reset_cycle && !disabled |-> !snap_valid_r || i_snap_done || retire_snap);

  a_snapshot_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snap_valid_r |-> snap_age_r < CYCLE_W'(SNAPSHOT_WRITE_MAX));

  a_take_has_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r == MODE_TAKE |-> open_valid_r);

  a_late_has_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mode_r == MODE_LATE |-> !open_valid_r);

  a_snapshot_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_valid_r |-> snap_map_r != '0);

  a_record_bins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_record |-> $countones(
      record_bins
  ) <= 4 && ((record_bins != '0) == act_any_r));

  a_one_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      o_count & ~(NUM_PLANE_COUNTS'(1) << PC_FLAGGED)
  ) <= 1);

  a_action_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_valid_r == valid_delay_r[RX_LATENCY-1]);

  a_maps_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {open_valid_r, snap_valid_r, mode_r, o_count}
  ));
`endif

endmodule
