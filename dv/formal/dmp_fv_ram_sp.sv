// =============================================================================
// dmp_fv_ram_sp.sv : RAM wrapper stand-in for proofs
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

  localparam int FLOP_BITS_MAX = 4096;

  if (DEPTH * WIDTH <= FLOP_BITS_MAX) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    // The proofs use power-of-two depths, where the shipped read table, which
    // returns zero past DEPTH, reduces to this plain read.
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        if (i_we) mem_r[i_addr] <= i_wdata;
        else rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_free

    // -------------------------------------------------------------------------
    // Macro replaced by free read data
    // -------------------------------------------------------------------------
    // Any value may be read, so a proof made here holds for every content.
    (* anyseq *) logic [WIDTH-1:0] rdata_free;

    assign o_rdata = rdata_free;

    logic unused_inputs;
    assign unused_inputs = ^{i_ce, i_we, i_addr, i_wdata};

  end

endmodule
