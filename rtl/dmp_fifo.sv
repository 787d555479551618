// =============================================================================
// dmp_fifo.sv : synchronous first-word-fall-through FIFO in flops
// =============================================================================

module dmp_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               i_clk,
  input  logic               i_rst_n,

  input  logic               i_push,
  input  logic [WIDTH-1:0]   i_data,
  output logic               o_full,

  input  logic               i_pop,
  output logic [WIDTH-1:0]   o_data,
  output logic               o_empty,

  output logic [COUNT_W-1:0] o_count
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [COUNT_W-1:0]          count_r;
  logic                        push;
  logic                        pop;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  // payload, not reset
  always_ff @(posedge i_clk) begin
    if (push) mem_r[wr_ptr_r] <= i_data;
  end

  // pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (pop) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == COUNT_W'(DEPTH));
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
`endif

endmodule
