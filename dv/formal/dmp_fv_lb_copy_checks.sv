// =============================================================================
// dmp_fv_lb_copy_checks.sv : free pointer checks bound into the copy
// =============================================================================

module dmp_fv_lb_copy_checks #(
    parameter int RING_DEPTH = 2048,
    parameter int PTR_W      = 12,
    parameter int JOB_DEPTH  = 4
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic [    PTR_W-1:0]            free_ptr_r,
    input logic                            copy_active_r,
    input logic [    PTR_W-1:0]            copy_addr_r,
    input logic [JOB_DEPTH-1:0]            start_valid_r,
    input logic [JOB_DEPTH-1:0][PTR_W-1:0] start_r
);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic logic ptr_le(ptr_t a, ptr_t b);
    ptr_t diff;
    diff = b - a;
    return diff <= ptr_t'(RING_DEPTH);
  endfunction

  a_free_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> ptr_le(
      $past(free_ptr_r), free_ptr_r
  ));

  a_free_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) copy_active_r |-> ptr_le(
      free_ptr_r, copy_addr_r
  ));

  for (genvar j = 0; j < JOB_DEPTH; j++) begin : g_job
    a_free_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start_valid_r[j] |-> ptr_le(
        free_ptr_r, start_r[j]
    ));
  end

endmodule

bind dmp_lb_copy dmp_fv_lb_copy_checks #(
    .RING_DEPTH(RING_DEPTH),
    .PTR_W     (PTR_W),
    .JOB_DEPTH (JOB_DEPTH)
) u_fv_checks (.*);
