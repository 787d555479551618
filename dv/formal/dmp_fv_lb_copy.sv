// =============================================================================
// dmp_fv_lb_copy.sv : proof harness of the copy and free pointer
// =============================================================================

module dmp_fv_lb_copy
  import dmp_pkg::*;
#(
    localparam build_e BUILD      = BUILD_SMALL,
    localparam int     RING_DEPTH = build_ring_depth(BUILD),
    localparam int     PTR_W      = $clog2(RING_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups
    input logic               i_issue,
    input logic               i_nonempty,
    input logic               i_keep,
    input logic [  PTR_W-1:0] i_start,
    input logic [COUNT_W-1:0] i_count,

    // closed records and evictions
    input logic [PTR_W-1:0] i_wr_end,
    input logic             i_evict,
    input logic [PTR_W-1:0] i_evict_end,

    // ring and readout
    input logic   i_ring_idle,
    input entry_t i_ring_rdata,
    input logic   i_rd_pop
);

  localparam int JOB_DEPTH = 4;
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int PENDING_W = 4;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
  endfunction

  ptr_t free_ptr;

  function automatic ptr_t span(ptr_t ptr);
    return ptr - free_ptr;
  endfunction

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  a_env_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ===========================================================================
  // Lookup pipeline of the buffer
  // ===========================================================================
  // A request issued in cycle t ends in t + 2 as a job or as an empty
  // lookup. Issue needs job space for everything in flight, as in the buffer.
  logic   [            1:0] issue_r;
  logic   [            1:0] keep_r;
  logic   [JOB_COUNT_W-1:0] job_count;
  logic                     job_push;
  logic                     request_empty;
  ptr_t                     claim_r;
  ptr_t                     wr_end_r;
  ptr_t                     job_end;
  logic                     ring_read;
  ptr_t                     ring_ptr;
  logic                     rd_valid;
  entry_t                   rd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
    end else begin
      issue_r <= {issue_r[0], i_issue};
    end
    keep_r <= {keep_r[0], i_keep};
  end

  assign job_push      = issue_r[1] && i_nonempty;
  assign request_empty = issue_r[1] && !i_nonempty;
  assign job_end       = i_start + ptr_t'(i_count);

  a_env_job_room :
  assume property (@(posedge i_clk) !i_rst_n || !i_issue ||
                   ((32'(job_count) + 32'(issue_r[0]) + 32'(issue_r[1])) < JOB_DEPTH));

  a_env_job_count :
  assume property (@(posedge i_clk) i_count != '0);

  // Records of a job are closed and not yet claimed when its lookup is
  // issued, because lookups below the live crossing are answered without a
  // job. Ring order is taken as the distance from the free pointer.
  a_env_job_records :
  assume property (@(posedge i_clk) !job_push || ((span(
      claim_r
  ) <= span(
      i_start
  )) && (span(
      i_start
  ) <= span(
      job_end
  )) && (span(
      job_end
  ) <= span(
      wr_end_r
  ))));

  // ===========================================================================
  // Claims and closed records
  // ===========================================================================
  // The claim moves to the end of every freeing job and of every eviction.
  // The closed records never run more than a ring ahead of the free pointer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r  <= '0;
      wr_end_r <= '0;
    end else begin
      wr_end_r <= i_wr_end;
      if (job_push && !keep_r[1]) claim_r <= job_end;
      else if (i_evict && !issue_r[1]) claim_r <= i_evict_end;
    end
  end

  a_env_wr_forward :
  assume property (@(posedge i_clk) !i_rst_n || ((span(
      wr_end_r
  ) <= span(
      i_wr_end
  )) && (span(
      i_wr_end
  ) <= ptr_t'(RING_DEPTH))));

  a_env_evict_closed :
  assume property (@(posedge i_clk) !i_evict || ((span(
      claim_r
  ) <= span(
      i_evict_end
  )) && (span(
      i_evict_end
  ) <= span(
      wr_end_r
  ))));

  a_env_rd_pop :
  assume property (@(posedge i_clk) !i_rd_pop || rd_valid);

  // ===========================================================================
  // Design
  // ===========================================================================
  dmp_lb_copy #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_request_issue(i_issue),
      .i_request_empty(request_empty),
      .i_job_push     (job_push),
      .i_job_start    (i_start),
      .i_job_count    (i_count),
      .i_job_free     (!keep_r[1]),
      .o_job_count    (job_count),
      .i_claim_end    (claim_r),
      .o_free_ptr     (free_ptr),
      .i_ring_idle    (i_ring_idle),
      .o_ring_read    (ring_read),
      .o_ring_ptr     (ring_ptr),
      .i_ring_rdata   (i_ring_rdata),
      .o_rd_valid     (rd_valid),
      .o_rd           (rd),
      .i_rd_pop       (i_rd_pop)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  ptr_t free_prev_r;
  logic run_r;

  always_ff @(posedge i_clk) begin
    free_prev_r <= free_ptr;
    run_r       <= i_rst_n;
  end

  // free pointer moves forward and never passes the claim
  a_formal_free_forward :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || ptr_le(free_prev_r, free_ptr));

  a_formal_free_claim :
  assert property (@(posedge i_clk) !i_rst_n || ptr_le(free_ptr, claim_r));

  // nor a record that a queued or active copy still reads
  a_formal_free_copy :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_active_r || ptr_le(
      free_ptr, u_dut.copy_addr_r
  ));

  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_job_start
    a_formal_free_job :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.start_valid_r[j] || ptr_le(
        free_ptr, u_dut.start_r[j]
    ));
  end

  // every ring read is of a closed record that is not freed
  a_formal_copy_closed :
  assert property (@(posedge i_clk) !i_rst_n || !ring_read || (ptr_le(
      free_ptr, ring_ptr
  ) && ptr_le(
      ring_ptr + ptr_t'(1), wr_end_r
  )));

  // readout FIFO and pending count
  a_formal_readout_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_data_r || !u_dut.ro_full);

  a_formal_pending_covers_copy :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.copy_active_r || !u_dut.job_empty) ||
                   (u_dut.pending_r != '0));

  a_formal_pending_no_wrap :
  assert property (@(posedge i_clk) !i_rst_n || !i_issue || (u_dut.pending_r != '1));

  a_formal_pending_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || ((PENDING_W'(request_empty) + PENDING_W'(
      u_dut.copy_last
  )) <= u_dut.pending_r));

  a_formal_job_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !job_push || !u_dut.job_full);

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  typedef logic [$clog2(JOB_DEPTH)-1:0] slot_t;

  // job FIFO word, as packed by the copy
  typedef struct packed {
    ptr_t               start;
    logic [COUNT_W-1:0] count;
    logic               free;
  } job_t;

  ptr_t copy_end;

  assign copy_end = u_dut.copy_addr_r + ptr_t'(u_dut.copy_left_r);

  a_formal_claim_closed :
  assert property (@(posedge i_clk) !i_rst_n || (span(claim_r) <= span(wr_end_r)));

  a_formal_pending_count :
  assert property (@(posedge i_clk) !i_rst_n || (32'(u_dut.pending_r) == 32'(issue_r[0]) +
                   32'(issue_r[1]) + 32'(job_count) + 32'(u_dut.copy_active_r)));

  a_formal_job_room :
  assert property (@(posedge i_clk) !i_rst_n || ((32'(job_count) + 32'(issue_r[0]) +
                   32'(issue_r[1])) <= JOB_DEPTH));

  a_formal_copy_records :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_active_r ||
                   ((u_dut.copy_left_r != '0) && (span(
      u_dut.copy_addr_r
  ) <= span(
      copy_end
  )) && (span(
      copy_end
  ) <= span(
      wr_end_r
  )) && (!u_dut.copy_free_r || (span(
      copy_end
  ) <= span(
      claim_r
  )))));

  a_formal_job_pointers :
  assert property (@(posedge i_clk) !i_rst_n || ((u_dut.start_wr_r == u_dut.u_job_fifo.wr_ptr_r) &&
                   (u_dut.start_rd_r == u_dut.u_job_fifo.rd_ptr_r) &&
                   (u_dut.start_wr_r == slot_t'(u_dut.start_rd_r + slot_t'(job_count))) &&
                   (job_count <= JOB_COUNT_W'(JOB_DEPTH))));

  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_job
    job_t  job;
    ptr_t  job_start;
    ptr_t  job_last;
    logic  job_free;
    slot_t job_age;

    assign job       = job_t'(u_dut.u_job_fifo.mem_r[j]);
    assign job_start = job.start;
    assign job_last  = job.start + ptr_t'(job.count);
    assign job_free  = job.free;
    assign job_age   = slot_t'(j) - u_dut.start_rd_r;

    a_formal_job_valid :
    assert property (@(posedge i_clk) !i_rst_n || (u_dut.start_valid_r[j] == (32'(job_age) <
                     32'(job_count))));

    a_formal_job_records :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.start_valid_r[j] ||
                     ((u_dut.start_r[j] == job_start) && (job.count != '0) &&
                      (span(
        job_start
    ) <= span(
        job_last
    )) && (span(
        job_last
    ) <= span(
        wr_end_r
    )) && (!job_free || (span(
        job_last
    ) <= span(
        claim_r
    )))));

    // a freeing copy ends before every younger job starts
    a_formal_copy_before_job :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.start_valid_r[j] ||
                     !u_dut.copy_active_r || !u_dut.copy_free_r ||
                     (span(
        copy_end
    ) <= span(
        job_start
    )));

    for (genvar k = 0; k < JOB_DEPTH; k++) begin : g_younger
      a_formal_job_before_job :
      assert property (@(posedge i_clk) !i_rst_n || !u_dut.start_valid_r[j] ||
                       !u_dut.start_valid_r[k] || !job_free ||
                       (32'(slot_t'(slot_t'(k) - u_dut.start_rd_r)) <= 32'(job_age)) ||
                       (span(
          job_last
      ) <= span(
          g_job[k].job_start
      )));
    end
  end

  // free limit is the needed record nearest to the free pointer
  ptr_t free_limit_ref;

  always_comb begin
    ptr_t best;
    best = span(claim_r);
    if (u_dut.copy_active_r && (span(u_dut.copy_addr_r) < best)) best = span(u_dut.copy_addr_r);
    for (int j = 0; j < JOB_DEPTH; j++) begin
      if (u_dut.start_valid_r[j] && (span(u_dut.start_r[j]) < best)) best = span(u_dut.start_r[j]);
    end
    free_limit_ref = free_ptr + best;
  end

  a_formal_free_limit :
  assert property (@(posedge i_clk) !i_rst_n || (u_dut.free_limit == free_limit_ref));

  logic unused_outputs;
  assign unused_outputs = ^{rd};

endmodule
