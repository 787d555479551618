// =============================================================================
// dmp_fv_trigger_matcher_checks.sv : queue checks bound into the trigger matcher
// =============================================================================

module dmp_fv_trigger_matcher_checks
  import dmp_pkg::*;
#(
    localparam int QUEUE_PTR_W   = $clog2(TRIG_QUEUE_DEPTH),
    localparam int QUEUE_COUNT_W = $clog2(TRIG_QUEUE_DEPTH + 1)
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        o_trig_lost,
    input logic                        queue_full,
    input logic [     QUEUE_PTR_W-1:0] head_r,
    input logic [     QUEUE_PTR_W-1:0] tail_r,
    input logic [   QUEUE_COUNT_W-1:0] count_r,
    input logic [TRIG_QUEUE_DEPTH-1:0] queue_valid_r
);

  a_lost_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_trig_lost && $past(
      i_rst_n
  )) |-> $past(
      queue_full
  ));

  a_queue_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r == QUEUE_PTR_W'(
      head_r + QUEUE_PTR_W'(count_r)
  ));

  for (genvar i = 0; i < TRIG_QUEUE_DEPTH; i++) begin : g_entry
    a_queue_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[i] == (QUEUE_COUNT_W'(
        QUEUE_PTR_W'(QUEUE_PTR_W'(i) - head_r)
    ) < count_r));
  end

endmodule

bind dmp_trigger_matcher dmp_fv_trigger_matcher_checks u_fv_checks (.*);
