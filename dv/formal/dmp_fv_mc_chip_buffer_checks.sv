// =============================================================================
// dmp_fv_mc_chip_buffer_checks.sv : chip buffer overwrite and read checks
// =============================================================================

// The proof reads each check as an immediate assertion, so that every state
// of an induction is checked, and simulation as a clocked one.
`ifndef MC_CHECK
`ifdef FORMAL
`define MC_CHECK(label, expr) always_comb label : assert (expr);
`else
`define MC_CHECK(label, expr) label : assert property (@(posedge i_clk) expr);
`endif
`endif

// Bound into every dmp_mc_chip_buffer for simulation and read by the proof.
// A handed-over word becomes readable in the first cycle without a receiver
// write, because the receiver writes the last words of a fragment in the
// cycles right after it moves the limit. A readable word stays so until the
// merge reads it or a skip passes it.
module dmp_fv_mc_chip_buffer_checks
  import dmp_mc_pkg::*;
#(
    parameter  int DEPTH  = BUF_DEPTH,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_flush,
    input logic              i_write,
    input logic [ADDR_W-1:0] i_write_addr,
    input logic [  ADDR_W:0] i_limit,
    input logic [  ADDR_W:0] o_read_ptr,
    input logic              read_take,
    input logic              skip_apply,
    input buf_len_t          skip_total
);

  typedef logic [ADDR_W:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ---------------------------------------------------------------------------
  // Readable words
  // ---------------------------------------------------------------------------
  ptr_t readable_end_r;
  ptr_t readable_end;
  ptr_t readable;
  ptr_t handed;
  addr_t write_distance;
  ptr_t write_offset;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) readable_end_r <= '0;
    else readable_end_r <= readable_end;
  end

  assign readable_end = i_write ? readable_end_r : i_limit;
  assign readable     = readable_end - o_read_ptr;
  assign handed       = i_limit - o_read_ptr;
  assign write_distance = i_write_addr - o_read_ptr[ADDR_W-1:0];
  assign write_offset   = ptr_t'(write_distance);

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  `MC_CHECK(a_pointer_order, !i_rst_n || ((handed <= ptr_t'(DEPTH)) && (readable <= handed)))
  `MC_CHECK(a_write_not_readable, !i_rst_n || i_flush || !i_write || (write_offset >= readable))
  `MC_CHECK(a_read_readable, !i_rst_n || !read_take || (readable != '0))
  `MC_CHECK(a_skip_readable, !i_rst_n || !skip_apply || (skip_total <= buf_len_t'(readable)))

endmodule
