// =============================================================================
// dmp_apb_access.sv : APB slave access pipeline
// =============================================================================

module dmp_apb_access #(
  parameter int ADDR_W = 20,
  parameter int DATA_W = 32
) (
  input logic i_clk,
  input logic i_rst_n,

  // APB
  input  logic              i_psel,
  input  logic              i_penable,
  input  logic              i_pwrite,
  input  logic [ADDR_W-1:0] i_paddr,
  input  logic [DATA_W-1:0] i_pwdata,
  output logic [DATA_W-1:0] o_prdata,
  output logic              o_pready,
  output logic              o_pslverr,

  // decode stage, the caller registers its decode on o_decode_valid
  output logic              o_decode_valid,
  output logic [ADDR_W-1:0] o_decode_addr,

  // select stage, held by i_select_hold
  output logic              o_select_valid,
  output logic              o_select_write,
  output logic [DATA_W-1:0] o_select_wdata,
  input  logic              i_select_hold,
  input  logic              i_select_refuse,
  input  logic [DATA_W-1:0] i_select_rdata,
  output logic              o_select_done,

  // write, in the answering cycle unless refused
  output logic              o_write,
  output logic [DATA_W-1:0] o_write_data
);

  // ---------------------------------------------------------------------------
  // Access capture
  // ---------------------------------------------------------------------------
  // The access phase is taken once and answered three cycles later, or later
  // while the select stage is held. A setup phase that began in reset is
  // answered like any other.
  logic              busy_r;
  logic              decode_valid_r;
  logic              decode_write_r;
  logic [ADDR_W-1:0] decode_addr_r;
  logic [DATA_W-1:0] decode_wdata_r;
  logic              capture;
  logic              ready_r;

  assign capture = i_psel && i_penable && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= 1'b0;
      decode_valid_r <= 1'b0;
    end else begin
      busy_r         <= (busy_r && !ready_r) || capture;
      decode_valid_r <= capture;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      decode_write_r <= i_pwrite;
      decode_addr_r  <= i_paddr;
      decode_wdata_r <= i_pwdata;
    end
  end

  assign o_decode_valid = decode_valid_r;
  assign o_decode_addr  = decode_addr_r;

  // ---------------------------------------------------------------------------
  // Select stage
  // ---------------------------------------------------------------------------
  logic              select_valid_r;
  logic              select_write_r;
  logic [DATA_W-1:0] select_wdata_r;
  logic              select_done;

  assign select_done = select_valid_r && !i_select_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= decode_valid_r || (select_valid_r && !select_done);
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_valid_r) begin
      select_write_r <= decode_write_r;
      select_wdata_r <= decode_wdata_r;
    end
  end

  assign o_select_valid = select_valid_r;
  assign o_select_write = select_write_r;
  assign o_select_wdata = select_wdata_r;
  assign o_select_done  = select_done;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic              error_r;
  logic              write_r;
  logic [DATA_W-1:0] rdata_r;
  logic [DATA_W-1:0] write_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      error_r <= 1'b0;
      write_r <= 1'b0;
    end else begin
      ready_r <= select_done;
      error_r <= select_done && i_select_refuse;
      write_r <= select_done && select_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_done) begin
      rdata_r      <= (select_write_r || i_select_refuse) ? '0 : i_select_rdata;
      write_data_r <= select_wdata_r;
    end
  end

  // gated so that the first cycle of a reset already shows no response
  assign o_pready     = ready_r && i_rst_n;
  assign o_pslverr    = error_r && i_rst_n;
  assign o_prdata     = rdata_r;

  assign o_write      = ready_r && write_r && !error_r;
  assign o_write_data = write_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> (i_psel && i_penable));

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> !o_pready);

  a_answer_in_fourth_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture ##2 !i_select_hold |=> o_pready);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {decode_valid_r, select_valid_r, ready_r}
  ));

  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  a_pready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (!o_pready && !o_pslverr));
`endif

endmodule
