// =============================================================================
// dmp_fv_lb_copy.sv : proof harness of the copy and free pointer
// =============================================================================

module dmp_fv_lb_copy
  import dmp_pkg::*;
#(
    localparam build_e BUILD              = BUILD_SMALL,
    localparam int     RING_DEPTH         = 8,
    localparam int     JOB_DEPTH          = 4,
    localparam int     READOUT_FIFO_DEPTH = 4,
    localparam int     PTR_W              = $clog2(RING_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // lookups
    input logic               i_issue,
    input logic               i_nonempty,
    input logic               i_keep,
    input logic [  PTR_W-1:0] i_start,
    input logic [COUNT_W-1:0] i_count,

    // closed records and claims
    input logic [PTR_W-1:0] i_wr_end,
    input logic             i_evict,
    input logic [PTR_W-1:0] i_evict_end,

    // ring and readout
    input logic   i_ring_idle,
    input entry_t i_ring_rdata,
    input logic   i_rd_pop
);

  localparam int RING_ADDR_W = $clog2(RING_DEPTH);
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int PENDING_W = JOB_COUNT_W + 1;
  localparam int QUEUE_DEPTH = 2 ** $clog2(JOB_DEPTH + 1);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [$clog2(JOB_DEPTH)-1:0] slot_t;
  typedef logic [QUEUE_W-1:0] queue_ptr_t;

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

  // Records of a job are closed and not yet claimed when its lookup ends,
  // because lookups below the live crossing are answered without a job.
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
  // A freeing job claims up to its end. Any other lookup result, an eviction
  // or an empty request, may move the claim forward within the closed
  // records. The closed records never run more than a ring ahead of the free
  // pointer, because the buffer drops records that find the ring full.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r  <= '0;
      wr_end_r <= '0;
    end else begin
      wr_end_r <= i_wr_end;
      if (job_push && !keep_r[1]) claim_r <= job_end;
      else if (i_evict && !job_push) claim_r <= i_evict_end;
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
      .BUILD             (BUILD),
      .RING_DEPTH        (RING_DEPTH),
      .JOB_DEPTH         (JOB_DEPTH),
      .READOUT_FIFO_DEPTH(READOUT_FIFO_DEPTH)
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
  // every ring read is of a closed record that is not freed
  a_formal_copy_closed :
  assert property (@(posedge i_clk) !i_rst_n || !ring_read || (ptr_le(
      free_ptr, ring_ptr
  ) && ptr_le(
      ring_ptr + ptr_t'(1), wr_end_r
  )));

  // readout FIFO, job FIFO and pending count, as the unit asserts them
  a_formal_readout_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_data_r || !u_dut.ro_full);

  a_formal_job_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !job_push || !u_dut.job_full);

  a_formal_pending_covers_copy :
  assert property (@(posedge i_clk) !i_rst_n || !(u_dut.copy_active_r || !u_dut.job_empty) ||
                   (u_dut.pending_r != '0));

  a_formal_pending_no_wrap :
  assert property (@(posedge i_clk) !i_rst_n || !i_issue || (u_dut.pending_r != '1));

  a_formal_pending_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || ((PENDING_W'(request_empty) + PENDING_W'(
      u_dut.copy_last
  )) <= u_dut.pending_r));

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  // job FIFO word, as packed by the copy
  typedef struct packed {
    ptr_t   start;
    count_t count;
    logic   free;
  } job_t;

  ptr_t       copy_end;
  logic       read_first;
  queue_ptr_t queue_head;

  assign copy_end   = u_dut.copy_addr_r + ptr_t'(u_dut.copy_left_r);
  assign read_first = u_dut.u_fv_checks.read_first;
  assign queue_head = u_dut.u_fv_checks.queue_head_r;

  a_formal_claim_closed :
  assert property (@(posedge i_clk) !i_rst_n || (span(claim_r) <= span(wr_end_r)));

  a_formal_closed_ring :
  assert property (@(posedge i_clk) !i_rst_n || (span(wr_end_r) <= ptr_t'(RING_DEPTH)));

  a_formal_pending_count :
  assert property (@(posedge i_clk) !i_rst_n || (32'(u_dut.pending_r) == 32'(issue_r[0]) +
                   32'(issue_r[1]) + 32'(job_count) + 32'(u_dut.copy_active_r)));

  a_formal_job_room :
  assert property (@(posedge i_clk) !i_rst_n || ((32'(job_count) + 32'(issue_r[0]) +
                   32'(issue_r[1])) <= JOB_DEPTH));

  a_formal_readout_room :
  assert property (@(posedge i_clk) !i_rst_n || ((32'(u_dut.ro_count) + 32'(u_dut.copy_data_r)) <=
                   READOUT_FIFO_DEPTH));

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

  a_formal_copy_queue :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.copy_active_r || (read_first ?
                   ((u_dut.u_fv_checks.queue_start_r[queue_head] == u_dut.copy_addr_r) &&
                    (u_dut.u_fv_checks.queue_count_r[queue_head] == u_dut.copy_left_r)) :
                   (u_dut.u_fv_checks.read_left_r == u_dut.copy_left_r)));

  a_formal_copy_idle :
  assert property (@(posedge i_clk) !i_rst_n || u_dut.copy_active_r || (read_first &&
                   (u_dut.u_fv_checks.queue_used_r == (QUEUE_W + 1)'(job_count))));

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

    // the reference queue holds the same job at the same age
    queue_ptr_t queue_slot;

    assign queue_slot = queue_head + queue_ptr_t'(u_dut.copy_active_r && read_first) +
        queue_ptr_t'(job_age);

    a_formal_job_queue :
    assert property (@(posedge i_clk) !i_rst_n || !u_dut.start_valid_r[j] ||
                     ((u_dut.u_fv_checks.queue_start_r[queue_slot] == job_start) &&
                      (u_dut.u_fv_checks.queue_count_r[queue_slot] == job.count)));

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

  // ===========================================================================
  // Cover
  // ===========================================================================
  // The free pointer has wrapped when its top bit turns over.
  logic       run_r;
  logic       free_top_r;
  logic [1:0] free_wraps_r;
  logic       free_wrap;
  logic       ring_full;
  logic       copy_freed_r;

  assign free_wrap = run_r && (free_ptr[RING_ADDR_W] != free_top_r);
  assign ring_full = (span(wr_end_r) == ptr_t'(RING_DEPTH));

  always_ff @(posedge i_clk) begin
    run_r        <= i_rst_n;
    free_top_r   <= free_ptr[RING_ADDR_W];
    copy_freed_r <= u_dut.copy_issue && u_dut.copy_free_r;
    if (!i_rst_n) free_wraps_r <= '0;
    else if (free_wrap && (free_wraps_r != '1)) free_wraps_r <= free_wraps_r + 2'd1;
  end

  c_ring_full :
  cover property (@(posedge i_clk) i_rst_n && ring_full);

  c_two_wraps :
  cover property (@(posedge i_clk) i_rst_n && (free_wraps_r >= 2'd2));

  c_full_after_wraps :
  cover property (@(posedge i_clk) i_rst_n && ring_full && (free_wraps_r >= 2'd2));

  c_copy_done :
  cover property (@(posedge i_clk) i_rst_n && u_dut.copy_last);

  c_copy_across_wrap :
  cover property (@(posedge i_clk) i_rst_n && ring_read && (ring_ptr[RING_ADDR_W-1:0] == '1) &&
                  (u_dut.copy_left_r > count_t'(1)));

  c_free_past_wrap :
  cover property (@(posedge i_clk) i_rst_n && free_wrap && (free_ptr[RING_ADDR_W-1:0] != '0));

  c_copy_frees_across_wrap :
  cover property (@(posedge i_clk) i_rst_n && free_wrap && copy_freed_r);

  c_job_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.job_full);

  c_job_full_wrapped :
  cover property (@(posedge i_clk) i_rst_n && u_dut.job_full && ring_full &&
                  (free_wraps_r >= 2'd2));

  // the free pointer waits below the claim for each kind of pending copy
  c_free_held_by_copy :
  cover property (@(posedge i_clk) i_rst_n && u_dut.copy_active_r &&
                  (u_dut.copy_addr_r == free_ptr) && (claim_r != free_ptr));

  c_free_held_by_job :
  cover property (@(posedge i_clk) i_rst_n && (u_dut.start_valid_r != '0) &&
                  !u_dut.copy_active_r && (u_dut.free_limit != claim_r));

  c_free_held_by_lookup :
  cover property (@(posedge i_clk) i_rst_n && (u_dut.lookups != '0) &&
                  (u_dut.free_limit != free_ptr));

  c_readout_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.ro_full);

  logic unused_outputs;
  assign unused_outputs = ^{rd};

endmodule
