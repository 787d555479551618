// =============================================================================
// dmp_mc_framer.sv : uplink frame cut, CRC and replay rows
// =============================================================================

module dmp_mc_framer
  import dmp_mc_pkg::*;
#(
  parameter  int REPLAY_ROWS = REPLAY_DEPTH,
  localparam int ROW_ADDR_W  = $clog2(REPLAY_ROWS),
  localparam int SLOT_BITS   = ROW_ADDR_W - $clog2(ROWS_PER_SLOT)
) (
  input logic      i_clk,
  input logic      i_rst_n,
  input link_cfg_t i_cfg,

  // payload from the merge
  input  logic  i_valid,
  output logic  o_ready,
  input  word_t i_data,

  // slot state from the link
  input seq_t i_seq,
  input logic i_free,
  input logic i_free_next,

  // rows and headers to the replay buffer
  output logic                   o_row_write,
  output logic [ ROW_ADDR_W-1:0] o_row_addr,
  output row_t                   o_row_data,
  output logic                   o_commit,
  output logic [FRAME_LEN_W-1:0] o_commit_length
);

  localparam int POS_W = $clog2(ROW_WORDS);
  localparam int ROW_INDEX_W = $clog2(ROWS_PER_SLOT);
  localparam int LENGTHS = 2 ** FRAME_LEN_W;

  typedef enum logic [1:0] {
    F_IDLE,
    F_OPEN,
    F_TRAILER,
    F_COMMIT
  } phase_e;

  // ---------------------------------------------------------------------------
  // CRC terms
  // ---------------------------------------------------------------------------
  // The CRC runs from the first payload word with the header's LENGTH field
  // at 0, because the length is known only at the close. The CRC is linear,
  // so the field's share, carried through LENGTH payload words, is added at
  // the close from a table of constants.
  function automatic word_t header_word(seq_t seq);
    frame_header_t header;
    header        = '0;
    header.marker = FRAME_MARKER;
    header.seq    = seq;
    return header;
  endfunction

  function automatic word_t header_crc(seq_t seq);
    return crc32_word(CRC32_INIT, header_word(seq));
  endfunction

  function automatic word_t length_term(int length);
    frame_header_t field;
    word_t         crc;
    field        = '0;
    field.length = FRAME_LEN_W'(length);
    crc          = crc32_word('0, field);
    for (int word = 0; word < length; word++) crc = crc32_word(crc, '0);
    return crc;
  endfunction

  word_t length_terms[LENGTHS];

  for (genvar length = 0; length < LENGTHS; length++) begin : g_length_term
    localparam word_t TERM = length_term(length);
    assign length_terms[length] = TERM;
  end

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  phase_e                   phase_r;
  logic   [FRAME_LEN_W-1:0] count_r;
  logic   [            7:0] idle_r;
  word_t                    crc_r;
  logic                     accept;
  logic                     trailer;
  logic   [FRAME_LEN_W-1:0] count_new;
  logic                     full;
  logic                     flush;

  always_comb begin
    unique case (phase_r)
      F_IDLE:    o_ready = i_free;
      F_OPEN:    o_ready = 1'b1;
      F_TRAILER: o_ready = 1'b0;
      F_COMMIT:  o_ready = i_free_next;
      default:   o_ready = 1'b0;
    endcase
  end

  assign accept = i_valid && o_ready;
  assign trailer = (phase_r == F_TRAILER);
  assign count_new = (phase_r == F_OPEN) ? count_r + FRAME_LEN_W'(1) : FRAME_LEN_W'(1);
  assign full = (count_new >= i_cfg.frame_max) || (count_new == FRAME_LEN_W'(FRAME_PAYLOAD_MAX));
  assign flush = (phase_r == F_OPEN) && !i_valid && (idle_r + 8'd1 >= i_cfg.flush);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= F_IDLE;
      count_r <= '0;
      idle_r  <= '0;
    end else begin
      unique case (phase_r)
        F_IDLE, F_COMMIT: begin
          if (accept) begin
            phase_r <= full ? F_TRAILER : F_OPEN;
            count_r <= count_new;
          end else begin
            phase_r <= F_IDLE;
            count_r <= '0;
          end
          idle_r <= '0;
        end
        F_OPEN: begin
          if (accept) begin
            if (full) phase_r <= F_TRAILER;
            count_r <= count_new;
            idle_r  <= '0;
          end else if (flush) begin
            phase_r <= F_TRAILER;
          end else begin
            idle_r <= idle_r + 8'd1;
          end
        end
        F_TRAILER: phase_r <= F_COMMIT;
        default:   phase_r <= F_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CRC
  // ---------------------------------------------------------------------------
  // While no frame is open the register holds the header's share for the
  // next SEQ, loaded in the trailer cycle for the frame after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= header_crc(SEQ_W'(1));
    end else if (accept) begin
      crc_r <= crc32_word(crc_r, i_data);
    end else if (trailer) begin
      crc_r <= header_crc(i_seq + SEQ_W'(1));
    end else if (phase_r == F_IDLE) begin
      crc_r <= header_crc(i_seq);
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------
  // A row is written in the cycle after its last word arrives, while the next
  // word already goes to its first position. The CRC word follows the last
  // payload word, in the trailer cycle.
  row_t                    row_r;
  logic                    write_r;
  logic  [ROW_INDEX_W-1:0] write_row_r;
  logic  [FRAME_LEN_W-1:0] place;
  word_t                   in_word;
  logic                    store;

  assign place   = (phase_r == F_OPEN || trailer) ? count_r : '0;
  assign in_word = trailer ? (crc_r ^ length_terms[count_r]) : i_data;
  assign store   = accept || trailer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r     <= 1'b0;
      write_row_r <= '0;
    end else begin
      write_r     <= store && (trailer || (place[POS_W-1:0] == POS_W'(ROW_WORDS - 1)));
      write_row_r <= place[POS_W+:ROW_INDEX_W];
    end
  end

  // Reset so that the words past the CRC word of the first frames are known
  // in the replay buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else if (store) begin
      row_r[place[POS_W-1:0]*WORD_W+:WORD_W] <= in_word;
    end
  end

  // link settings belong to the link
  logic unused_cfg;
  assign unused_cfg = ^{i_cfg.link_window, i_cfg.replay_timeout, i_cfg.replay_limit,
                        i_cfg.restart_quiet};

  assign o_row_write = write_r;
  assign o_row_addr = {i_seq[SLOT_BITS-1:0], write_row_r};
  assign o_row_data = row_r;
  assign o_commit = (phase_r == F_COMMIT);
  assign o_commit_length = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));

  a_open_on_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (phase_r == F_IDLE) |-> i_free);

  a_header_with_last_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> o_row_write);

  a_length_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (phase_r != F_IDLE) |-> (count_r != '0) && (count_r <= FRAME_LEN_W'(FRAME_PAYLOAD_MAX)));

  a_seq_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_commit |=> $stable(i_seq));

  a_state_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown({phase_r, write_r, o_ready}));
`endif

endmodule
