// =============================================================================
// dmp_slot_store.sv : per-crossing table indexed by crossing slot
// =============================================================================

module dmp_slot_store
  import dmp_pkg::*;
#(
    parameter build_e BUILD       = BUILD_LARGE,
    parameter int     INDEX_DEPTH = build_index_depth(BUILD),
    parameter int     DATA_W      = 12
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_wr_valid,
    input slot_t              i_wr_slot,
    input logic  [DATA_W-1:0] i_wr_data,

    input  logic               i_rd_valid,
    input  slot_t              i_rd_slot,
    output logic               o_rd_ready,
    output logic               o_rd_valid,
    output logic  [DATA_W-1:0] o_rd_data
);

  // A read accepted in cycle t returns in t + READ_LATENCY and sees every
  // write of an earlier cycle.
  localparam int READ_LATENCY = 2;

  logic              rd_accept;
  logic              rd_valid_r;
  logic              out_valid_r;
  logic [DATA_W-1:0] out_data_r;

  if (BUILD == BUILD_LARGE) begin : g_packed

    // -------------------------------------------------------------------------
    // Five entries per word of a 64-bit RAM
    // -------------------------------------------------------------------------
    localparam int WORDS = INDEX_DEPTH / SLOTS_PER_WORD;
    localparam int WORD_BITS = 64;
    localparam int WORD_ADDR_W = SLOT_W - SLOT_SUB_W;
    localparam int RAM_ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
    localparam int LAST_SUB = SLOTS_PER_WORD - 1;
    localparam int READ_SUBS = 2 ** SLOT_SUB_W;

    typedef logic [SLOTS_PER_WORD-1:0][DATA_W-1:0] row_t;

    // Rows are read through a copy padded with zeros to every sub value, so
    // that no sub can index past the end. The padding is constant.
    typedef logic [READ_SUBS-1:0][DATA_W-1:0] read_row_t;

    if ((WORDS * SLOTS_PER_WORD != INDEX_DEPTH) || (WORDS > 2 ** WORD_ADDR_W)) begin : g_bad_depth
      $error("dmp_slot_store: %0d slots do not fill whole words", INDEX_DEPTH);
    end

    if (SLOTS_PER_WORD * DATA_W > WORD_BITS) begin : g_too_wide
      $error("dmp_slot_store: %0d-bit entries do not pack five to a word", DATA_W);
    end

    logic [WORD_ADDR_W-1:0] wr_word;
    logic [ SLOT_SUB_W-1:0] wr_sub;
    logic [WORD_ADDR_W-1:0] rd_word;
    logic [ SLOT_SUB_W-1:0] rd_sub;
    logic                   flush;

    row_t                   hold_r;
    logic [WORD_ADDR_W-1:0] hold_word_r;
    row_t                   flush_row;

    logic                   ram_ce;
    logic [ RAM_ADDR_W-1:0] ram_addr;
    logic [  WORD_BITS-1:0] ram_wdata;
    logic [  WORD_BITS-1:0] ram_rdata;
    read_row_t              ram_row;
    read_row_t              hold_row;

    logic [ SLOT_SUB_W-1:0] rd_sub_r;
    logic                   rd_hit_r;
    logic [     DATA_W-1:0] rd_hold_r;

    assign wr_word = i_wr_slot[SLOT_W-1:SLOT_SUB_W];
    assign wr_sub  = i_wr_slot[SLOT_SUB_W-1:0];
    assign rd_word = i_rd_slot[SLOT_W-1:SLOT_SUB_W];
    assign rd_sub  = i_rd_slot[SLOT_SUB_W-1:0];

    // the last entry of a word sends the whole row to the RAM
    assign flush   = i_wr_valid && (wr_sub == SLOT_SUB_W'(LAST_SUB));

    always_comb begin
      flush_row           = hold_r;
      flush_row[LAST_SUB] = i_wr_data;
    end

    // holding register
    always_ff @(posedge i_clk) begin
      if (i_wr_valid) hold_r[wr_sub] <= i_wr_data;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_word_r <= '0;
      end else if (i_wr_valid) begin
        hold_word_r <= wr_word;
      end
    end

    // RAM port, writes first
    assign o_rd_ready = !flush;
    assign rd_accept  = i_rd_valid && !flush;
    assign ram_ce     = flush || rd_accept;
    assign ram_addr   = flush ? wr_word[RAM_ADDR_W-1:0] : rd_word[RAM_ADDR_W-1:0];
    assign ram_wdata  = WORD_BITS'(flush_row);

    dmp_ram_sp #(
        .DEPTH(WORDS),
        .WIDTH(WORD_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce),
        .i_we   (flush),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata)
    );

    assign ram_row  = read_row_t'(ram_rdata[$bits(row_t)-1:0]);
    assign hold_row = read_row_t'(hold_r);

    // read stage 1, entries of the word being filled come from the register
    always_ff @(posedge i_clk) begin
      rd_sub_r  <= rd_sub;
      rd_hit_r  <= (rd_word == hold_word_r);
      rd_hold_r <= hold_row[rd_sub];
    end

    // read stage 2
    always_ff @(posedge i_clk) begin
      out_data_r <= rd_hit_r ? rd_hold_r : ram_row[rd_sub_r];
    end

    if ($bits(row_t) < WORD_BITS) begin : g_spare
      logic unused_rdata;
      assign unused_rdata = ^ram_rdata[WORD_BITS-1:$bits(row_t)];
    end

  end else begin : g_flat

    // -------------------------------------------------------------------------
    // One entry per slot
    // -------------------------------------------------------------------------
    localparam int SLOTS = INDEX_DEPTH;
    localparam int ADDR_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

    logic              ram_ce;
    logic [ADDR_W-1:0] ram_addr;
    logic [DATA_W-1:0] ram_rdata;

    assign o_rd_ready = !i_wr_valid;
    assign rd_accept  = i_rd_valid && !i_wr_valid;
    assign ram_ce     = i_wr_valid || rd_accept;
    assign ram_addr   = i_wr_valid ? i_wr_slot[ADDR_W-1:0] : i_rd_slot[ADDR_W-1:0];

    dmp_ram_sp #(
        .DEPTH(SLOTS),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_ce),
        .i_we   (i_wr_valid),
        .i_addr (ram_addr),
        .i_wdata(i_wr_data),
        .o_rdata(ram_rdata)
    );

    // output stage, matches the packed build
    always_ff @(posedge i_clk) begin
      out_data_r <= ram_rdata;
    end

    logic unused_slot;
    assign unused_slot = ^{i_wr_slot[SLOT_W-1:ADDR_W], i_rd_slot[SLOT_W-1:ADDR_W]};

  end

  // ---------------------------------------------------------------------------
  // Read valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= rd_accept;
      out_valid_r <= rd_valid_r;
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_data  = out_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  slot_t last_slot_r;
  logic  written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r   <= 1'b0;
      last_slot_r <= '0;
    end else if (i_wr_valid) begin
      written_r   <= 1'b1;
      last_slot_r <= i_wr_slot;
    end
  end

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_wr_valid && written_r) |-> (i_wr_slot == slot_next(
      BUILD, INDEX_DEPTH, last_slot_r
  )));

  a_write_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> slot_valid(BUILD, INDEX_DEPTH, i_wr_slot));

  a_read_slot_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> slot_valid(BUILD, INDEX_DEPTH, i_rd_slot));

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rd_valid && o_rd_ready) |-> ##READ_LATENCY o_rd_valid);
`endif

endmodule
