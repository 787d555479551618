// =============================================================================
// dmp_mc_chain_link.sv : chip link model, serializer to deserializer
// =============================================================================

module dmp_mc_chain_link #(
  parameter int SPACING = 12,
  parameter int DELAY   = 64,
  parameter int PHASE   = 0
) (
  input  logic        i_clk,
  input  logic        i_rst_n,

  // EOC output
  input  logic        i_valid,
  input  logic [31:0] i_data,
  input  logic        i_ctrl,
  output logic        o_ready,

  // concentrator chip port
  output logic        o_valid,
  output logic [31:0] o_data,
  output logic        o_ctrl,
  output logic        o_error,
  output logic        o_locked
);

  localparam int SLOT_W = $clog2(SPACING);

  logic [SLOT_W-1:0]         slot_r;
  logic [DELAY-1:0]          valid_r;
  logic [DELAY-1:0][32:0]    word_r;

  // ---------------------------------------------------------------------------
  // Serializer slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_r <= SLOT_W'(PHASE);
    else if (slot_r == SLOT_W'(SPACING - 1)) slot_r <= '0;
    else slot_r <= slot_r + 1'b1;
  end

  assign o_ready = i_rst_n && slot_r == '0;

  // ---------------------------------------------------------------------------
  // Line and deserializer delay
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[DELAY-2:0], i_valid && o_ready};
  end

  always_ff @(posedge i_clk) word_r <= {word_r[DELAY-2:0], {i_ctrl, i_data}};

  assign o_valid  = valid_r[DELAY-1];
  assign o_ctrl   = word_r[DELAY-1][32];
  assign o_data   = word_r[DELAY-1][31:0];
  assign o_error  = 1'b0;
  assign o_locked = 1'b1;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_spacing : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> !o_valid [* SPACING - 1]);
  a_known : assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_ctrl, o_data}));

endmodule
