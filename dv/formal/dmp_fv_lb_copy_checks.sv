// =============================================================================
// dmp_fv_lb_copy_checks.sv : copy order and free pointer checks
// =============================================================================

// Bound into every dmp_lb_copy for simulation and read by the proof, so each
// assertion is a clocked property of one expression.
module dmp_fv_lb_copy_checks
  import dmp_pkg::*;
#(
    parameter  int RING_DEPTH  = 2048,
    parameter  int PTR_W       = 12,
    parameter  int JOB_DEPTH   = 4,
    localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1),
    localparam int QUEUE_DEPTH = 2 ** $clog2(JOB_DEPTH + 1),
    localparam int QUEUE_W     = $clog2(QUEUE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_job_push,
    input logic [      PTR_W-1:0] i_job_start,
    input logic [    COUNT_W-1:0] i_job_count,
    input logic [JOB_COUNT_W-1:0] o_job_count,
    input logic [      PTR_W-1:0] i_claim_end,
    input logic [      PTR_W-1:0] o_free_ptr,
    input logic                   o_ring_read,
    input logic [      PTR_W-1:0] o_ring_ptr,

    input logic                            copy_active_r,
    input logic [    PTR_W-1:0]            copy_addr_r,
    input logic [JOB_DEPTH-1:0]            start_valid_r,
    input logic [JOB_DEPTH-1:0][PTR_W-1:0] start_r
);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [QUEUE_W-1:0] queue_ptr_t;

  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference copy queue
  // ---------------------------------------------------------------------------
  // Jobs wait here until their first ring read. The copy in progress is then
  // tracked by its next record and the records it has left.
  ptr_t       [QUEUE_DEPTH-1:0] queue_start_r;
  count_t     [QUEUE_DEPTH-1:0] queue_count_r;
  queue_ptr_t                   queue_head_r;
  queue_ptr_t                   queue_tail_r;
  logic       [      QUEUE_W:0] queue_used_r;
  ptr_t                         read_next_r;
  count_t                       read_left_r;

  logic                         read_first;
  ptr_t                         read_expect;
  logic                         read_known;

  assign read_first  = (read_left_r == '0);
  assign read_expect = read_first ? queue_start_r[queue_head_r] : read_next_r;
  assign read_known  = !read_first || (queue_used_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r <= '0;
      queue_tail_r <= '0;
      queue_used_r <= '0;
      read_left_r  <= '0;
    end else begin
      if (i_job_push) queue_tail_r <= queue_tail_r + queue_ptr_t'(1);
      if (o_ring_read && read_first) queue_head_r <= queue_head_r + queue_ptr_t'(1);
      queue_used_r <= queue_used_r + (QUEUE_W + 1)'(i_job_push) -
                      (QUEUE_W + 1)'(o_ring_read && read_first);
      if (o_ring_read) begin
        read_left_r <= (read_first ? queue_count_r[queue_head_r] : read_left_r) - count_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_push) begin
      queue_start_r[queue_tail_r] <= i_job_start;
      queue_count_r[queue_tail_r] <= i_job_count;
    end
    if (o_ring_read) read_next_r <= o_ring_ptr + ptr_t'(1);
  end

  ptr_t free_prev_r;
  logic run_r;

  always_ff @(posedge i_clk) begin
    free_prev_r <= o_free_ptr;
    run_r       <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Copy order
  // ---------------------------------------------------------------------------
  // every read is the next record of the oldest job, so each record of a job
  // is read once and in ring order
  a_copy_order :
  assert property (@(posedge i_clk) !i_rst_n || !o_ring_read ||
                   (read_known && (o_ring_ptr == read_expect)));

  a_queue_room :
  assert property (@(posedge i_clk) !i_rst_n || !i_job_push || (32'(queue_used_r) < QUEUE_DEPTH));

  // ---------------------------------------------------------------------------
  // Free pointer
  // ---------------------------------------------------------------------------
  a_free_forward :
  assert property (@(posedge i_clk) !i_rst_n || !run_r || ptr_le(free_prev_r, o_free_ptr));

  a_free_claim :
  assert property (@(posedge i_clk) !i_rst_n || ptr_le(o_free_ptr, i_claim_end));

  a_free_push :
  assert property (@(posedge i_clk) !i_rst_n || !i_job_push || ptr_le(o_free_ptr, i_job_start));

  a_free_copy :
  assert property (@(posedge i_clk) !i_rst_n || read_first || ptr_le(o_free_ptr, read_next_r));

  for (genvar q = 0; q < QUEUE_DEPTH; q++) begin : g_queue
    logic waiting;

    assign waiting = (32'(queue_ptr_t'(queue_ptr_t'(q) - queue_head_r)) < 32'(queue_used_r));

    a_free_job :
    assert property (@(posedge i_clk) !i_rst_n || !waiting || ptr_le(o_free_ptr, queue_start_r[q]));
  end

  // ---------------------------------------------------------------------------
  // Unit state
  // ---------------------------------------------------------------------------
  a_free_copy_addr :
  assert property (@(posedge i_clk) !i_rst_n || !copy_active_r || ptr_le(o_free_ptr, copy_addr_r));

  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_start
    a_free_start :
    assert property (@(posedge i_clk) !i_rst_n || !start_valid_r[j] || ptr_le(
        o_free_ptr, start_r[j]
    ));
  end

  // the copy in progress and the jobs behind it are those of the queue
  a_queue_used :
  assert property (@(posedge i_clk) !i_rst_n || (32'(queue_used_r) == 32'(o_job_count) +
                   32'(copy_active_r && read_first)));

  a_queue_pointers :
  assert property (@(posedge i_clk) !i_rst_n || ((queue_tail_r == queue_head_r +
                   queue_ptr_t'(queue_used_r)) && (32'(queue_used_r) <= JOB_DEPTH + 1)));

  a_copy_tracked :
  assert property (@(posedge i_clk) !i_rst_n || read_first || (copy_active_r &&
                   (copy_addr_r == read_next_r)));

endmodule

bind dmp_lb_copy dmp_fv_lb_copy_checks #(
    .RING_DEPTH(RING_DEPTH),
    .PTR_W     (PTR_W),
    .JOB_DEPTH (JOB_DEPTH)
) u_fv_checks (.*);
