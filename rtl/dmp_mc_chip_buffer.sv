// =============================================================================
// dmp_mc_chip_buffer.sv : chip fragment buffer, 256 x 32 single port
// =============================================================================

module dmp_mc_chip_buffer
  import dmp_mc_pkg::*;
#(
  parameter  int DEPTH  = BUF_DEPTH,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_flush,

  // receiver writes and the end of the fragments handed to the merge
  input  logic               i_write,
  input  logic  [ADDR_W-1:0] i_write_addr,
  input  word_t              i_write_data,
  input  logic  [  ADDR_W:0] i_limit,
  output logic  [  ADDR_W:0] o_read_ptr,

  // merge reads, data in the cycle after the read is taken
  input  logic     i_read,
  output logic     o_read_ready,
  output logic     o_read_valid,
  output word_t    o_read_data,
  input  logic     i_skip,
  input  buf_len_t i_skip_length
);

  typedef logic [ADDR_W:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // ===========================================================================
  // Read pointer and skips
  // ===========================================================================
  // A skip moves the read pointer only in a cycle without a receiver write.
  // Every write of a fragment is queued by the time its descriptor is seen,
  // so a skipped fragment is complete and no late write lands behind the
  // pointer.
  ptr_t     read_ptr_r;
  buf_len_t skip_left_r;
  logic     read_valid_r;

  logic     read_take;
  buf_len_t skip_total;
  logic     skip_apply;

  assign o_read_ready = !i_write && (skip_left_r == '0) && (read_ptr_r != i_limit) && !i_flush;
  assign read_take    = i_read && o_read_ready;
  assign skip_total   = skip_left_r + (i_skip ? i_skip_length : '0);
  assign skip_apply   = (skip_total != '0) && !i_write && !read_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_ptr_r   <= '0;
      skip_left_r  <= '0;
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= read_take;
      if (read_take) read_ptr_r <= read_ptr_r + ptr_t'(1);
      else if (skip_apply) read_ptr_r <= read_ptr_r + ptr_t'(skip_total);
      skip_left_r <= skip_apply ? '0 : skip_total;
    end
  end

  assign o_read_ptr   = read_ptr_r;
  assign o_read_valid = read_valid_r;

  // ===========================================================================
  // RAM
  // ===========================================================================
  // The read is made in every cycle the port is free and a word is ready,
  // so that the merge's request does not reach the macro pins.
  logic  ram_enable;
  addr_t ram_addr;

  assign ram_enable = i_write || o_read_ready;
  assign ram_addr   = i_write ? i_write_addr : read_ptr_r[ADDR_W-1:0];

  dmp_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_enable),
      .i_we   (i_write),
      .i_addr (ram_addr),
      .i_wdata(i_write_data),
      .o_rdata(o_read_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // end of the fragments whose writes have all been made
  ptr_t  settled_r;
  addr_t write_offset;

  assign write_offset = i_write_addr - read_ptr_r[ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) settled_r <= '0;
    else if (!i_write) settled_r <= i_limit;
  end

  a_limit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_t'(i_limit - read_ptr_r) <= ptr_t'(
      DEPTH));

  a_read_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_take |-> read_ptr_r != i_limit);

  a_skip_below_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip_apply |-> ptr_t'(skip_total) <= ptr_t'(i_limit - read_ptr_r));

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && read_take));

  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write |-> ptr_t'(write_offset) >=
      (settled_r - read_ptr_r));

  a_settled_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (settled_r - read_ptr_r) <= ptr_t'(i_limit - read_ptr_r));

  a_read_skip_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_skip && read_take));

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_read_valid |-> !$isunknown(
      o_read_data
  ));
`endif

endmodule
