// =============================================================================
// dmp_fv_cf_top.sv : proof harness of the whole cluster finder
// =============================================================================

module dmp_fv_cf_top
  import dmp_cf_pkg::*;
#(
    localparam int LOAD_ENTRIES       = 4,
    localparam int ENCODE_QUEUE_DEPTH = 4,
    localparam int HDR_QUEUE_DEPTH    = 2,

    // the encoder takes every entry the walk offers
    parameter bit ENCODE_READY = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  i_valid,
    input word_t i_data,
    input logic  i_ctrl,
    input logic  i_ready
);

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Design
  // ===========================================================================
  // APB is idle, so every load takes the reset CTRL value.
  logic                  ready;
  logic                  out_valid;
  word_t                 out_data;
  logic [           1:0] out_kind;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  dmp_cluster_finder #(
      .LOAD_ENTRIES      (LOAD_ENTRIES),
      .ENCODE_QUEUE_DEPTH(ENCODE_QUEUE_DEPTH),
      .HDR_QUEUE_DEPTH   (HDR_QUEUE_DEPTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .o_ready  (ready),
      .i_data   (i_data),
      .i_ctrl   (i_ctrl),
      .o_valid  (out_valid),
      .i_ready  (i_ready),
      .o_data   (out_data),
      .o_kind   (out_kind),
      .i_psel   (1'b0),
      .i_penable(1'b0),
      .i_pwrite (1'b0),
      .i_paddr  ('0),
      .i_pwdata ('0),
      .o_prdata (prdata),
      .o_pready (pready),
      .o_pslverr(pslverr)
  );

  if (ENCODE_READY) begin : g_encode_ready
    always_comb a_env_encode_ready : assume (!i_rst_n || u_dut.walk_ready);
  end

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb begin
    if (i_rst_n) begin
      c_bank_full : cover (u_dut.u_table.fill_next_r[LOAD_ENTRIES-1] && u_dut.u_table.write);
      c_banks_busy : cover (&u_dut.u_table.busy_r);
      c_header_queue_full : cover (u_dut.u_output.hdr_full && u_dut.hdr_valid);
      c_fallback : cover (u_dut.u_encode.gen_active && u_dut.u_encode.gen_fallback &&
                          !u_dut.u_encode.raw_r[u_dut.u_encode.gen_sel_r] &&
                          u_dut.u_encode.gen_any);
    end
  end

endmodule
