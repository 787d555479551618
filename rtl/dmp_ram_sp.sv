// =============================================================================
// dmp_ram_sp.sv : single-port RAM wrapper, flops or ASAP7 macros
// =============================================================================

module dmp_ram_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 8,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Mapping limits
  // ---------------------------------------------------------------------------
  localparam int FLOP_BITS_MAX = 4096;
  localparam int BIG_DEPTH = 2048;
  localparam int BIG_WIDTH = 39;
  localparam int WIDE_DEPTH = 128;
  localparam int WIDE_WIDTH = 64;
  localparam int ROW_DEPTH = 256;
  localparam int NARROW_WIDTH = 32;
  localparam int ROW_WIDTH = 256;
  localparam int BYTE_DEPTH = 512;
  localparam int BYTE_WIDTH = 8;
  localparam int BYTE_LANES = (WIDTH + BYTE_WIDTH - 1) / BYTE_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    localparam int READ_DEPTH = 2 ** ADDR_W;

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic [WIDTH-1:0] read_table[READ_DEPTH];

    // The read mux covers every address value, and those past DEPTH read
    // zero, so that no read indexes outside the array.
    for (genvar entry = 0; entry < READ_DEPTH; entry++) begin : g_read
      if (entry < DEPTH) begin : g_word
        assign read_table[entry] = mem_r[entry];
      end else begin : g_spare
        assign read_table[entry] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else rdata_r <= read_table[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else if (DEPTH == BIG_DEPTH && WIDTH <= BIG_WIDTH) begin : g_2048x39

    // -------------------------------------------------------------------------
    // fakeram7_2048x39
    // -------------------------------------------------------------------------
    logic [BIG_WIDTH-1:0] wdata;
    logic [BIG_WIDTH-1:0] rdata;

    assign wdata = BIG_WIDTH'(i_wdata);

    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

    if (WIDTH < BIG_WIDTH) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^rdata[BIG_WIDTH-1:WIDTH];
    end

  end else if (DEPTH == WIDE_DEPTH && WIDTH <= WIDE_WIDTH) begin : g_128x64

    // -------------------------------------------------------------------------
    // fakeram7_128x64
    // -------------------------------------------------------------------------
    logic [WIDE_WIDTH-1:0] wdata;
    logic [WIDE_WIDTH-1:0] rdata;

    assign wdata = WIDE_WIDTH'(i_wdata);

    fakeram7_128x64 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

    if (WIDTH < WIDE_WIDTH) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^rdata[WIDE_WIDTH-1:WIDTH];
    end

  end else if (DEPTH == ROW_DEPTH && WIDTH <= NARROW_WIDTH) begin : g_256x32

    // -------------------------------------------------------------------------
    // fakeram7_256x32
    // -------------------------------------------------------------------------
    logic [NARROW_WIDTH-1:0] wdata;
    logic [NARROW_WIDTH-1:0] rdata;

    assign wdata = NARROW_WIDTH'(i_wdata);

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

    if (WIDTH < NARROW_WIDTH) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^rdata[NARROW_WIDTH-1:WIDTH];
    end

  end else if (DEPTH == ROW_DEPTH && WIDTH <= ROW_WIDTH) begin : g_256x256

    // -------------------------------------------------------------------------
    // fakeram7_256x256
    // -------------------------------------------------------------------------
    logic [ROW_WIDTH-1:0] wdata;
    logic [ROW_WIDTH-1:0] rdata;

    assign wdata = ROW_WIDTH'(i_wdata);

    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_ce),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

    assign o_rdata = rdata[WIDTH-1:0];

    if (WIDTH < ROW_WIDTH) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^rdata[ROW_WIDTH-1:WIDTH];
    end

  end else if (DEPTH == BYTE_DEPTH) begin : g_512x8

    // -------------------------------------------------------------------------
    // fakeram_512x8 lanes side by side
    // -------------------------------------------------------------------------
    localparam int LANE_BITS = BYTE_LANES * BYTE_WIDTH;

    logic [LANE_BITS-1:0] wdata;
    logic [LANE_BITS-1:0] rdata;

    assign wdata = LANE_BITS'(i_wdata);

    for (genvar lane = 0; lane < BYTE_LANES; lane++) begin : g_lane
      fakeram_512x8 u_macro (
          .clk    (i_clk),
          .ce_in  (i_ce),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (wdata[lane*BYTE_WIDTH+:BYTE_WIDTH]),
          .rd_out (rdata[lane*BYTE_WIDTH+:BYTE_WIDTH])
      );
    end

    assign o_rdata = rdata[WIDTH-1:0];

    if (WIDTH < LANE_BITS) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^rdata[LANE_BITS-1:WIDTH];
    end

  end else begin : g_unsupported

    // An array over the flop limit maps to a macro or fails elaboration.
    $fatal(1, "dmp_ram_sp: no macro for %0d x %0d", DEPTH, WIDTH);

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The wrapper has no reset, so the enable is checked from the first cycle
  // in which the parent drives it known.
  a_ce_known :
  assert property (@(posedge i_clk) !$isunknown($past(i_ce)) |-> !$isunknown(i_ce));

  a_control_known :
  assert property (@(posedge i_clk) (i_ce === 1'b1) |-> !$isunknown({i_we, i_addr}));

  a_wdata_known :
  assert property (@(posedge i_clk) (i_ce === 1'b1 && i_we === 1'b1) |-> !$isunknown(i_wdata));

  // Addresses past DEPTH read zero. The wrapper cannot tell reset cycles, in
  // which parents may drive any address, so the range is asserted by each
  // parent out of reset (dmp_slot_store checks every slot it is given).
`endif

endmodule
