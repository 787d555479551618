// =============================================================================
// dmp_cf_cover.sv : cover points inside the cluster finder
// =============================================================================

// Bound into the RTL top level only. A netlist has none of these nets, so the
// gate-level file list leaves this file out.
module dmp_cf_cover
  import dmp_cf_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    rec_valid,
  input logic                    rec_ready,
  input logic                    rec_last,
  input logic [BANK_COUNT_W-1:0] banks_busy,
  input logic [ HDR_LEVEL_W-1:0] hdr_level
);

  longint bank_full;
  longint banks_all_busy;
  longint header_queue_full;

  initial begin
    bank_full         = 0;
    banks_all_busy    = 0;
    header_queue_full = 0;
  end

  // counts out of reset, in cycles except for the bank writes
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (rec_valid && rec_ready && rec_last) bank_full++;
      if (banks_busy == BANK_COUNT_W'(NUM_BANKS)) banks_all_busy++;
      if (hdr_level == HDR_LEVEL_W'(HDR_DEPTH)) header_queue_full++;
    end
  end

  // cover lines are name and count pairs, as the coverage summary reads them
  final begin
    $display("cover: cf_bank_full %0d cf_banks_all_busy %0d cf_header_queue_full %0d", bank_full,
             banks_all_busy, header_queue_full);
  end

endmodule

bind dmp_cluster_finder dmp_cf_cover u_cover (
  .i_clk     (i_clk),
  .i_rst_n   (i_rst_n),
  .rec_valid (rec_valid),
  .rec_ready (rec_ready),
  .rec_last  (rec_last),
  .banks_busy(banks_busy),
  .hdr_level (hdr_level)
);
