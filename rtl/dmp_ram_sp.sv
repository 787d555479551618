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
  localparam int BYTE_DEPTH = 512;
  localparam int BYTE_WIDTH = 8;
  localparam int BYTE_LANES = (WIDTH + BYTE_WIDTH - 1) / BYTE_WIDTH;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else rdata_r <= mem_r[i_addr];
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

    $error("dmp_ram_sp: no mapping for %0d x %0d", DEPTH, WIDTH);

  end

endmodule
