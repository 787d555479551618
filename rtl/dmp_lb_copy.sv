// =============================================================================
// dmp_lb_copy.sv : buffer record copy, free pointer and readout FIFO
// =============================================================================

module dmp_lb_copy
  import dmp_pkg::*;
#(
    parameter  build_e BUILD       = BUILD_LARGE,
    localparam int     RING_DEPTH  = build_ring_depth(BUILD),
    localparam int     RING_ADDR_W = $clog2(RING_DEPTH),
    localparam int     PTR_W       = RING_ADDR_W + 1,
    localparam int     JOB_DEPTH   = 4,
    localparam int     JOB_COUNT_W = $clog2(JOB_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups
    input  logic                   i_request_issue,
    input  logic                   i_request_empty,
    input  logic                   i_job_push,
    input  logic [      PTR_W-1:0] i_job_start,
    input  logic [    COUNT_W-1:0] i_job_count,
    input  logic                   i_job_free,
    output logic [JOB_COUNT_W-1:0] o_job_count,

    // claims and free pointer
    input  logic [PTR_W-1:0] i_claim_end,
    output logic [PTR_W-1:0] o_free_ptr,

    // ring read port
    input  logic               i_ring_idle,
    output logic               o_ring_read,
    output logic   [PTR_W-1:0] o_ring_ptr,
    input  entry_t             i_ring_rdata,

    // readout FIFO
    output logic   o_rd_valid,
    output entry_t o_rd,
    input  logic   i_rd_pop
);

  localparam int PENDING_W = 4;
  localparam int RO_COUNT_W = $clog2(READOUT_DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PENDING_W-1:0] pending_t;

  typedef struct packed {
    ptr_t   start;
    count_t count;
    logic   free;
  } job_t;

  // ---------------------------------------------------------------------------
  // Job FIFO
  // ---------------------------------------------------------------------------
  job_t                      job_in;
  job_t                      job_head;
  logic                      job_full;
  logic                      job_empty;
  logic                      job_pop;

  logic                      copy_active_r;
  ptr_t                      copy_addr_r;
  count_t                    copy_left_r;
  logic                      copy_free_r;
  logic                      copy_data_r;
  pending_t                  pending_r;
  ptr_t                      free_ptr_r;

  logic                      copy_issue;
  logic                      copy_last;
  logic                      ro_full;
  logic                      ro_empty;
  logic     [RO_COUNT_W-1:0] ro_count;

  assign job_in.start = i_job_start;
  assign job_in.count = i_job_count;
  assign job_in.free  = i_job_free;

  dmp_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_job_push),
      .i_data (job_in),
      .o_full (job_full),
      .i_pop  (job_pop),
      .o_data (job_head),
      .o_empty(job_empty),
      .o_count(o_job_count)
  );

  // ---------------------------------------------------------------------------
  // Copy
  // ---------------------------------------------------------------------------
  // reads take the cycles that the write queue leaves
  assign copy_issue = copy_active_r && i_ring_idle &&
                      (32'(ro_count) + 32'(copy_data_r) < READOUT_DEPTH);
  assign copy_last = copy_issue && (copy_left_r == count_t'(1));
  assign job_pop = !job_empty && (!copy_active_r || copy_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_active_r <= 1'b0;
      copy_data_r   <= 1'b0;
    end else begin
      copy_data_r <= copy_issue;
      if (job_pop) copy_active_r <= 1'b1;
      else if (copy_last) copy_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      copy_addr_r <= job_head.start;
      copy_left_r <= job_head.count;
      copy_free_r <= job_head.free;
    end else if (copy_issue) begin
      copy_addr_r <= copy_addr_r + ptr_t'(1);
      copy_left_r <= copy_left_r - count_t'(1);
    end
  end

  assign o_ring_read = copy_issue;
  assign o_ring_ptr  = copy_addr_r;

  // ---------------------------------------------------------------------------
  // Pending copies and free pointer
  // ---------------------------------------------------------------------------
  // Requests issued and not yet copied, counted from the lookup issue so that
  // a copy is pending before its job exists.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r
                 + pending_t'(i_request_issue)
                 - pending_t'(i_request_empty)
                 - pending_t'(copy_last);
    end
  end

  // Claimed records are freed only once no copy is pending, because a copy
  // with keep set may still read below the claim. A copy that frees its own
  // records moves the pointer behind it, since every older copy is done.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r <= '0;
    end else if (copy_issue && copy_free_r) begin
      free_ptr_r <= copy_addr_r + ptr_t'(1);
    end else if (pending_r == '0) begin
      free_ptr_r <= i_claim_end;
    end
  end

  assign o_free_ptr = free_ptr_r;

  // ---------------------------------------------------------------------------
  // Readout FIFO
  // ---------------------------------------------------------------------------
  dmp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(READOUT_DEPTH)
  ) u_readout_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (copy_data_r),
      .i_data (i_ring_rdata),
      .o_full (ro_full),
      .i_pop  (i_rd_pop),
      .o_data (o_rd),
      .o_empty(ro_empty),
      .o_count(ro_count)
  );

  assign o_rd_valid = !ro_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_job_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> !job_full);

  a_job_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> (i_job_count != '0));

  a_readout_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_data_r |-> !ro_full);

  a_pending_covers_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (copy_active_r || !job_empty) |-> (pending_r != '0));

  a_pending_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_issue |-> (pending_r != '1));

  a_pending_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pending_t'(i_request_empty) + pending_t'(copy_last)) <= pending_r);

  a_rd_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_pop |-> o_rd_valid);
`endif

endmodule
