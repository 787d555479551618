// =============================================================================
// dmp_gl_mc_monitor.sv : concentrator unknown-value checks at gate level
// =============================================================================

module dmp_gl_mc_monitor #(
    parameter int WORD_W      = 32,
    parameter int MAX_REPORTS = 10
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              o_valid,
    input logic              i_ready,
    input logic [WORD_W-1:0] o_data,
    input logic              o_first,
    input logic              o_last,
    input logic              i_psel,
    input logic              i_penable,
    input logic              i_pwrite,
    input logic [WORD_W-1:0] o_prdata,
    input logic              o_pready,
    input logic              o_pslverr
);

  localparam int NUM_CONTROLS = 5;

  typedef enum int {
    VALID   = 0,
    FIRST   = 1,
    LAST    = 2,
    PREADY  = 3,
    PSLVERR = 4
  } control_e;

  // Values just before each rising edge, as a register would take them.
  clocking cb @(posedge i_clk);
    input i_rst_n, o_valid, i_ready, o_data, o_first, o_last;
    input i_psel, i_penable, i_pwrite, o_prdata, o_pready, o_pslverr;
  endclocking

  string control_names[NUM_CONTROLS] = '{"o_valid", "o_first", "o_last", "o_pready", "o_pslverr"};
  longint edge_count;
  bit unknown_at_start;
  bit reset_seen;
  longint edges_before_reset;
  longint edges_in_reset;
  longint edges_after_reset;
  longint unknown_after[NUM_CONTROLS];
  longint unknown_in[NUM_CONTROLS];
  longint wrong_in_reset[NUM_CONTROLS];
  longint data_unknown;
  longint prdata_unknown;
  longint frames;
  longint words;
  int reports;

  function automatic void error(string text);
    if (reports < MAX_REPORTS) $error("gl: edge %0d: %s", edge_count, text);
    reports++;
  endfunction

  function automatic void check_reset_value(control_e control, logic value);
    if (value !== 1'b0) begin
      wrong_in_reset[control]++;
      error($sformatf("%s is %b in reset", control_names[control], value));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks on every edge
  // ---------------------------------------------------------------------------
  // An edge closes a reset cycle when it samples i_rst_n low. The uplink and
  // APB handshakes are low from the first such cycle, and every control
  // output is known from the first cycle after each reset.
  always @(cb) begin
    logic [NUM_CONTROLS-1:0] controls;
    controls = {cb.o_pslverr, cb.o_pready, cb.o_last, cb.o_first, cb.o_valid};

    if (edge_count == 0) unknown_at_start = $isunknown({controls, cb.o_data, cb.o_prdata});

    if (cb.i_rst_n !== 1'b1) begin
      reset_seen = 1'b1;
      edges_in_reset++;
      for (int i = 0; i < NUM_CONTROLS; i++) if ($isunknown(controls[i])) unknown_in[i]++;
      check_reset_value(VALID, cb.o_valid);
      check_reset_value(PREADY, cb.o_pready);
      check_reset_value(PSLVERR, cb.o_pslverr);

    end else if (!reset_seen) begin
      edges_before_reset++;

    end else begin
      edges_after_reset++;
      for (int i = 0; i < NUM_CONTROLS; i++) begin
        if ($isunknown(controls[i])) begin
          unknown_after[i]++;
          error($sformatf("%s is %b after reset", control_names[i], controls[i]));
        end
      end
      if (cb.o_valid === 1'b1 && $isunknown(cb.o_data)) begin
        data_unknown++;
        error($sformatf("o_data is %h with o_valid high", cb.o_data));
      end
      if (cb.i_psel && cb.i_penable && !cb.i_pwrite && cb.o_pready === 1'b1 && $isunknown(
              cb.o_prdata
          )) begin
        prdata_unknown++;
        error($sformatf("o_prdata is %h in a read response", cb.o_prdata));
      end

      // words and frames taken by the DAQ end
      if (cb.o_valid === 1'b1 && cb.i_ready === 1'b1) begin
        words++;
        if (cb.o_first === 1'b1) frames++;
      end
    end

    edge_count++;
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  final begin
    $display("gl: first edge %s an unknown output, %0d edges before reset",
             unknown_at_start ? "with" : "without", edges_before_reset);
    $display("gl: %0d edges checked in reset, %0d after reset", edges_in_reset, edges_after_reset);
    for (int i = 0; i < NUM_CONTROLS; i++)
    $display(
        "gl: %s unknown after reset %0d, unknown in reset %0d, wrong reset value %0d",
        control_names[i],
        unknown_after[i],
        unknown_in[i],
        wrong_in_reset[i]
    );
    $display("gl: o_data unknown with o_valid %0d, o_prdata unknown in a read %0d", data_unknown,
             prdata_unknown);
    $display("gl: uplink frames %0d, words %0d", frames, words);
    if (reports > 0) $display("ERROR gl: %0d unknown or wrong output values", reports);
  end

endmodule
