// =============================================================================
// dmp_lb_copy.sv : buffer record copy, free pointer and readout FIFO
// =============================================================================

module dmp_lb_copy
  import dmp_pkg::*;
#(
    parameter  build_e BUILD              = BUILD_LARGE,
    parameter  int     RING_DEPTH         = build_ring_depth(BUILD),
    parameter  int     JOB_DEPTH          = 4,
    parameter  int     READOUT_FIFO_DEPTH = READOUT_DEPTH,
    localparam int     RING_ADDR_W        = $clog2(RING_DEPTH),
    localparam int     PTR_W              = RING_ADDR_W + 1,
    localparam int     JOB_COUNT_W        = $clog2(JOB_DEPTH + 1)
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

  localparam int PENDING_W = JOB_COUNT_W + 1;
  localparam int RO_COUNT_W = $clog2(READOUT_FIFO_DEPTH + 1);

  // The ring pointers and the start list wrap by overflow.
  if ((RING_DEPTH < 2) || ((RING_DEPTH & (RING_DEPTH - 1)) != 0)) begin : g_bad_ring
    $error("dmp_lb_copy: ring depth %0d is not a power of two", RING_DEPTH);
  end

  if ((JOB_DEPTH < 2) || ((JOB_DEPTH & (JOB_DEPTH - 1)) != 0)) begin : g_bad_jobs
    $error("dmp_lb_copy: job depth %0d is not a power of two", JOB_DEPTH);
  end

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
                      (32'(ro_count) + 32'(copy_data_r) < READOUT_FIFO_DEPTH);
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

  // First address of every queued job, kept beside the job FIFO
  logic [$clog2(JOB_DEPTH)-1:0] start_wr_r;
  logic [$clog2(JOB_DEPTH)-1:0] start_rd_r;
  ptr_t [        JOB_DEPTH-1:0] start_r;
  logic [        JOB_DEPTH-1:0] start_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_wr_r    <= '0;
      start_rd_r    <= '0;
      start_valid_r <= '0;
    end else begin
      if (i_job_push) begin
        start_wr_r                <= start_wr_r + 1'b1;
        start_valid_r[start_wr_r] <= 1'b1;
      end
      if (job_pop) begin
        start_rd_r                <= start_rd_r + 1'b1;
        start_valid_r[start_rd_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_push) start_r[start_wr_r] <= i_job_start;
  end

  // Claimed records are freed up to the first record that a queued or active
  // copy still has to read, because a copy with keep set may read below the
  // claim. While a lookup is in flight its job start is not known yet, so the
  // pointer waits. A copy that frees its own records moves the pointer
  // behind it, since every older copy is done.
  localparam int SOURCES = JOB_DEPTH + 2;

  logic [JOB_COUNT_W:0]              lookups;
  ptr_t [  SOURCES-1:0]              limit_ptr;
  logic [  SOURCES-1:0]              limit_on;
  logic [  SOURCES-1:0]              limit_wrap;
  logic [  SOURCES-1:0][SOURCES-1:0] limit_le;
  logic [  SOURCES-1:0]              limit_min;
  ptr_t                              free_limit;

  assign lookups = (JOB_COUNT_W + 1)'(pending_r) - (JOB_COUNT_W + 1)'(o_job_count) -
                   (JOB_COUNT_W + 1)'(copy_active_r);

  always_comb begin
    limit_ptr[0] = i_claim_end;
    limit_on[0]  = 1'b1;
    limit_ptr[1] = copy_addr_r;
    limit_on[1]  = copy_active_r;
    for (int j = 0; j < JOB_DEPTH; j++) begin
      limit_ptr[j+2] = start_r[j];
      limit_on[j+2]  = start_valid_r[j];
    end
  end

  // The nearest record still needed is found by comparing every pair of
  // sources at once, because a subtract and a chain of compares missed the
  // clock. In ring order from the free pointer, pointers below it come after
  // those at or above it.
  always_comb begin
    for (int j = 0; j < SOURCES; j++) limit_wrap[j] = (limit_ptr[j] < free_ptr_r);
    for (int j = 0; j < SOURCES; j++) begin
      for (int k = 0; k < SOURCES; k++) begin
        limit_le[j][k] = (limit_wrap[j] == limit_wrap[k]) ? (limit_ptr[j] <= limit_ptr[k]) :
                                                            limit_wrap[k];
      end
    end
  end

  // Sources at an equal distance hold the same pointer, so several may be
  // picked at once.
  always_comb begin
    free_limit = '0;
    for (int j = 0; j < SOURCES; j++) begin
      limit_min[j] = limit_on[j];
      for (int k = 0; k < SOURCES; k++) begin
        if (limit_on[k] && !limit_le[j][k]) limit_min[j] = 1'b0;
      end
      if (limit_min[j]) free_limit = free_limit | limit_ptr[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_ptr_r <= '0;
    end else if (copy_issue && copy_free_r) begin
      free_ptr_r <= copy_addr_r + ptr_t'(1);
    end else if ((lookups == '0) && !i_job_push) begin
      free_ptr_r <= free_limit;
    end
  end

  assign o_free_ptr = free_ptr_r;

  // ---------------------------------------------------------------------------
  // Readout FIFO
  // ---------------------------------------------------------------------------
  dmp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(READOUT_FIFO_DEPTH)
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

  // nearest needed record by distance from the free pointer
  ptr_t free_limit_ref;

  always_comb begin
    ptr_t best;
    best = limit_ptr[0] - free_ptr_r;
    for (int j = 1; j < SOURCES; j++) begin
      if (limit_on[j] && ((limit_ptr[j] - free_ptr_r) < best)) best = limit_ptr[j] - free_ptr_r;
    end
    free_limit_ref = free_ptr_r + best;
  end

  a_free_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_limit == free_limit_ref);

  a_rd_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_pop |-> o_rd_valid);
`endif

endmodule
