// =============================================================================
// dmp_tt_map.sv : track trigger map ring, valid bits and window maps
// =============================================================================

module dmp_tt_map
  import dmp_tt_pkg::*;
#(
    parameter int PLANE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // time base and decisions
    input tt_time_t i_time,
    input tt_dec_t  i_dec,

    // open map and snapshot of the receiver
    input  tt_maps_t i_maps,
    output logic     o_snap_done,

    // window map to the coincidence
    output map_t o_window
);

  localparam int READ_X_ROW_1 = 2;

  // ===========================================================================
  // Decision reads
  // ===========================================================================
  logic  [RING_SLOTS-1:0] valid_r;
  slot_t                  slot_x;
  slot_t                  slot_next;
  logic                   deciding;
  logic                   read_cycle;
  logic                   read_next;
  slot_t                  read_slot;
  logic                   read_row;
  logic                   read_en;

  assign slot_x = xing_slot(i_dec.xing);
  assign slot_next = slot_x + 1'b1;
  assign deciding = i_dec.active && i_dec.plane_en[PLANE] && !i_time.bc_reset;
  assign read_cycle = (i_time.cycle <= cycle_t'(READ_LAST_CYCLE));
  assign read_next = i_time.cycle[0];
  assign read_row = i_time.cycle[1];
  assign read_slot = read_next ? slot_next : slot_x;

  // A slot is read only while its valid bit is set, and the X + 1 reads only
  // with WINDOW 2.
  assign read_en = deciding && read_cycle && valid_r[read_slot] && (!read_next || i_dec.window_two);

  // ===========================================================================
  // Snapshot writes
  // ===========================================================================
  logic  write_cycle;
  logic  row_0_done_r;
  logic  write_row_0;
  logic  write_row_1;
  slot_t snap_slot;

  assign write_cycle = (i_time.cycle >= cycle_t'(WRITE_FIRST_CYCLE)) && !i_time.bc_reset;
  assign write_row_0 = write_cycle && i_maps.snap_valid && !row_0_done_r;
  assign write_row_1 = write_cycle && i_maps.snap_valid && row_0_done_r;
  assign snap_slot   = xing_slot(i_maps.snap_xing);

  // A snapshot that the receiver drops after its first row leaves the second
  // unwritten, so the flag follows the receiver's valid bit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_0_done_r <= 1'b0;
    end else if (!i_maps.snap_valid || write_row_1 || i_time.bc_reset) begin
      row_0_done_r <= 1'b0;
    end else if (write_row_0) begin
      row_0_done_r <= 1'b1;
    end
  end

  assign o_snap_done = write_row_1;

  // ===========================================================================
  // Ring macro
  // ===========================================================================
  logic                        ring_ce;
  logic                        ring_we;
  logic      [RING_ADDR_W-1:0] ring_addr;
  ring_row_t                   ring_wdata;
  ring_row_t                   ring_rdata;

  assign ring_we = write_row_0 || write_row_1;
  assign ring_ce = read_en || ring_we;
  assign ring_addr = ring_we ? {snap_slot, write_row_1} : {read_slot, read_row};
  assign ring_wdata = write_row_1 ? i_maps.snap_map[RING_ROW_W+:RING_ROW_W] :
      i_maps.snap_map[0+:RING_ROW_W];

  dmp_ram_sp #(
      .DEPTH(RING_DEPTH),
      .WIDTH(RING_ROW_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_ce   (ring_ce),
      .i_we   (ring_we),
      .i_addr (ring_addr),
      .i_wdata(ring_wdata),
      .o_rdata(ring_rdata)
  );

  // ===========================================================================
  // Valid bits
  // ===========================================================================
  slot_t time_slot;
  logic  time_clear;
  logic  decision_clear;

  assign time_slot      = xing_slot(i_time.bcid + bcid_t'(SPAN_AHEAD));
  assign time_clear     = (i_time.cycle == '0);
  assign decision_clear = i_dec.active && (i_time.cycle == cycle_t'(READ_X_ROW_1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_time.bc_reset) begin
      valid_r <= '0;
    end else begin
      for (int slot = 0; slot < RING_SLOTS; slot++) begin
        if ((time_clear && time_slot == slot_t'(slot)) ||
            (decision_clear && slot_x == slot_t'(slot))) begin
          valid_r[slot] <= 1'b0;
        end else if (write_row_1 && snap_slot == slot_t'(slot)) begin
          valid_r[slot] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Window map
  // ===========================================================================
  // The open map and snapshot are taken as they stand at the start of cycle 0,
  // and the ring rows are ORed in as they return in cycles 1 to 4.
  bcid_t xing_next;
  logic  open_used;
  logic  snap_used;
  logic  start;
  logic  read_back_r;
  logic  read_back_row_r;
  map_t  window_r;

  assign xing_next = i_dec.xing + 1'b1;
  assign start = (i_time.cycle == '0) && i_dec.start && deciding;
  assign open_used = i_maps.open_valid &&
      ((i_maps.open_xing == i_dec.xing) || (i_dec.window_two && i_maps.open_xing == xing_next));
  assign snap_used = i_maps.snap_valid &&
      ((i_maps.snap_xing == i_dec.xing) || (i_dec.window_two && i_maps.snap_xing == xing_next));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_back_r <= 1'b0;
    end else begin
      read_back_r <= read_en;
    end
  end

  always_ff @(posedge i_clk) begin
    read_back_row_r <= read_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r <= '0;
    end else if (i_time.cycle == '0) begin
      window_r <= '0;
      if (start) begin
        window_r <= (open_used ? i_maps.open_map : '0) | (snap_used ? i_maps.snap_map : '0);
      end
    end else if (read_back_r) begin
      if (read_back_row_r) begin
        window_r[RING_ROW_W+:RING_ROW_W] <= window_r[RING_ROW_W+:RING_ROW_W] | ring_rdata;
      end else begin
        window_r[0+:RING_ROW_W] <= window_r[0+:RING_ROW_W] | ring_rdata;
      end
    end
  end

  assign o_window = window_r;

  logic unused_settings;
  assign unused_settings = ^{i_time.hold, i_dec.road_x, i_dec.road_y, i_dec.min_planes,
                             i_dec.trig_delay};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [CYCLE_W-1:0] snap_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_maps.snap_valid || o_snap_done) begin
      snap_wait_r <= '0;
    end else if (snap_wait_r != '1) begin
      snap_wait_r <= snap_wait_r + 1'b1;
    end
  end

  a_reads_in_read_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_ce && !ring_we |-> i_time.cycle <= cycle_t'(READ_LAST_CYCLE));

  a_writes_in_write_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_we |-> i_time.cycle >= cycle_t'(WRITE_FIRST_CYCLE));

  a_read_valid_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_ce && !ring_we |-> valid_r[read_slot]);

  a_write_not_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_we && i_dec.active |-> i_maps.snap_xing != i_dec.xing);

  a_snapshot_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maps.snap_valid |-> snap_wait_r < CYCLE_W'(SNAPSHOT_WRITE_MAX));

  bcid_t write_age;
  assign write_age = i_time.bcid + bcid_t'(SPAN_AHEAD) - i_maps.snap_xing;

  a_write_in_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_we |-> write_age < bcid_t'(RING_SLOTS));

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_back_r |-> !$isunknown(ring_rdata));

  a_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_ce |-> !$isunknown(ring_addr));
`endif

endmodule
