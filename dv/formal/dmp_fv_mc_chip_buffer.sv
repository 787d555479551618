// =============================================================================
// dmp_fv_mc_chip_buffer.sv : proof harness of the concentrator chip buffer
// =============================================================================

module dmp_fv_mc_chip_buffer
  import dmp_mc_pkg::*;
#(
    // the cover task runs at 4 words, where the buffer fills and wraps in
    // fewer chip words
    parameter int DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // receiver step and word
    input logic  [2:0] i_step,
    input word_t       i_data,

    // merge reads and skips
    input logic     i_read,
    input logic     i_skip,
    input buf_len_t i_skip_length
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int OP_DEPTH = 3;

  // Receiver steps, one per chip word at most every fourth cycle as the rate
  // check allows
  localparam logic [2:0] STEP_NONE = 3'd0;
  localparam logic [2:0] STEP_OPEN = 3'd1;
  localparam logic [2:0] STEP_RECORD = 3'd2;
  localparam logic [2:0] STEP_CROSSING = 3'd3;
  localparam logic [2:0] STEP_CLOSE = 3'd4;
  localparam logic [2:0] STEP_SINGLE = 3'd5;
  localparam int STEP_GAP = 4;

  typedef logic [ADDR_W:0] ptr_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // distance from one buffer place to another, in buffer order
  function automatic ptr_t distance(addr_t from, addr_t to);
    addr_t words;
    words = to - from;
    return ptr_t'(words);
  endfunction

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Receiver contract
  // ===========================================================================
  // The receiver's write side as the chip receiver runs it: a fragment gets
  // its reserved word and first crossing header slot when it opens, records
  // and later crossing headers as they come while the buffer has room by the
  // read pointer of that cycle, and a close writes the crossing header and
  // the reserved word after the limit moves. A fragment without room is
  // dropped whole, and its queued writes still land past the limit. A type-3
  // fragment is one word, handed over a cycle after its write is queued.
  // Writes wait in a queue of three and leave one a cycle.
  ptr_t                   read_ptr;
  ptr_t                   write_ptr_r;
  ptr_t                   limit_r;
  logic                   open_r;
  addr_t                  start_r;
  addr_t                  crossing_r;
  logic                   single_r;
  logic  [1:0]            gap_r;
  addr_t [OP_DEPTH-1:0]   op_addr_r;
  word_t [OP_DEPTH-1:0]   op_data_r;
  logic  [1:0]            op_count_r;

  ptr_t                   used;
  logic                   room_one;
  logic                   room_two;
  logic                   stepped;
  addr_t [1:0]            new_addr;
  logic  [1:0]            new_count;

  ptr_t                   write_ptr_nxt;
  ptr_t                   limit_nxt;
  logic                   open_nxt;
  addr_t                  start_nxt;
  addr_t                  crossing_nxt;
  logic                   single_nxt;
  addr_t [OP_DEPTH-1:0]   op_addr_nxt;
  word_t [OP_DEPTH-1:0]   op_data_nxt;
  logic  [1:0]            op_count_nxt;

  assign used     = write_ptr_r - read_ptr;
  assign room_one = (used != ptr_t'(DEPTH));
  assign room_two = (used < ptr_t'(DEPTH - 1));
  assign stepped  = (i_step != STEP_NONE);

  always_comb a_env_step_gap : assume (!stepped || (gap_r == '0));

  always_comb a_env_step_code : assume (i_step <= STEP_SINGLE);

  always_comb begin
    write_ptr_nxt = write_ptr_r;
    limit_nxt     = single_r ? write_ptr_r : limit_r;
    open_nxt      = open_r;
    start_nxt     = start_r;
    crossing_nxt  = crossing_r;
    single_nxt    = 1'b0;
    new_addr      = '0;
    new_count     = '0;

    unique case (i_step)
      STEP_OPEN: begin
        if (!open_r && room_two) begin
          open_nxt      = 1'b1;
          start_nxt     = write_ptr_r[ADDR_W-1:0];
          crossing_nxt  = write_ptr_r[ADDR_W-1:0] + addr_t'(1);
          write_ptr_nxt = write_ptr_r + ptr_t'(2);
        end
      end
      STEP_RECORD, STEP_CROSSING: begin
        if (open_r && room_one) begin
          new_addr[0]   = (i_step == STEP_RECORD) ? write_ptr_r[ADDR_W-1:0] : crossing_r;
          new_count     = 2'd1;
          write_ptr_nxt = write_ptr_r + ptr_t'(1);
          if (i_step == STEP_CROSSING) crossing_nxt = write_ptr_r[ADDR_W-1:0];
        end else if (open_r) begin
          open_nxt      = 1'b0;
          write_ptr_nxt = limit_r;
        end
      end
      STEP_CLOSE: begin
        if (open_r) begin
          open_nxt    = 1'b0;
          limit_nxt   = write_ptr_r;
          new_addr[0] = crossing_r;
          new_addr[1] = start_r;
          new_count   = 2'd2;
        end
      end
      STEP_SINGLE: begin
        if (!open_r && room_one) begin
          new_addr[0]   = write_ptr_r[ADDR_W-1:0];
          new_count     = 2'd1;
          write_ptr_nxt = write_ptr_r + ptr_t'(1);
          single_nxt    = 1'b1;
        end
      end
      default: ;
    endcase
  end

  always_comb begin
    op_addr_nxt  = op_addr_r;
    op_data_nxt  = op_data_r;
    op_count_nxt = op_count_r;
    if (op_count_r != '0) begin
      for (int slot = 0; slot < OP_DEPTH - 1; slot++) begin
        op_addr_nxt[slot] = op_addr_r[slot+1];
        op_data_nxt[slot] = op_data_r[slot+1];
      end
      op_count_nxt = op_count_r - 2'd1;
    end
    for (int index = 0; index < 2; index++) begin
      if (2'(index) < new_count) begin
        op_addr_nxt[op_count_nxt] = new_addr[index];
        op_data_nxt[op_count_nxt] = i_data;
        op_count_nxt              = op_count_nxt + 2'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_ptr_r <= '0;
      limit_r     <= '0;
      open_r      <= 1'b0;
      single_r    <= 1'b0;
      op_count_r  <= '0;
      gap_r       <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      limit_r     <= limit_nxt;
      open_r      <= open_nxt;
      single_r    <= single_nxt;
      op_count_r  <= op_count_nxt;
      gap_r       <= stepped ? 2'(STEP_GAP - 1) : ((gap_r != '0) ? gap_r - 2'd1 : '0);
    end
    start_r    <= start_nxt;
    crossing_r <= crossing_nxt;
    op_addr_r  <= op_addr_nxt;
    op_data_r  <= op_data_nxt;
  end

  // ===========================================================================
  // Merge contract
  // ===========================================================================
  // A skip passes whole fragments that the limit has handed over and no read
  // or skip has claimed, and never comes with a read.
  ptr_t unclaimed;

  assign unclaimed = limit_r - read_ptr - ptr_t'(u_dut.skip_left_r);

  always_comb a_env_skip_apart : assume (!(i_skip && i_read));

  always_comb
    a_env_skip_handed :
    assume (!i_skip || ((i_skip_length != '0) && (i_skip_length <= buf_len_t'(unclaimed))));

  // ===========================================================================
  // Buffer and checks
  // ===========================================================================
  logic  read_ready;
  logic  read_valid;
  word_t read_data;

  dmp_mc_chip_buffer #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_write      (op_count_r != '0),
      .i_write_addr (op_addr_r[0]),
      .i_write_data (op_data_r[0]),
      .i_limit      (limit_r),
      .o_read_ptr   (read_ptr),
      .i_read       (i_read),
      .o_read_ready (read_ready),
      .o_read_valid (read_valid),
      .o_read_data  (read_data),
      .i_skip       (i_skip),
      .i_skip_length(i_skip_length)
  );

  dmp_fv_mc_chip_buffer_checks #(
      .DEPTH(DEPTH)
  ) u_checks (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_write     (op_count_r != '0),
      .i_write_addr(op_addr_r[0]),
      .i_limit     (limit_r),
      .o_read_ptr  (read_ptr),
      .read_take   (u_dut.read_take),
      .skip_apply  (u_dut.skip_apply),
      .skip_total  (u_dut.skip_total)
  );

  logic unused_read;
  assign unused_read = ^{read_ready, read_valid, read_data};

  // ===========================================================================
  // Words written before they are read
  // ===========================================================================
  // Every word of the buffer is marked at its write and cleared when the
  // receiver takes its place again, so a read of a word not yet written
  // fails.
  logic [DEPTH-1:0] written_r;
  logic [DEPTH-1:0] taken_place;

  always_comb begin
    taken_place = '0;
    if (write_ptr_nxt != write_ptr_r) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (distance(write_ptr_r[ADDR_W-1:0], addr_t'(entry)) < ptr_t'(write_ptr_nxt - write_ptr_r))
          taken_place[entry] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      written_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if ((op_count_r != '0) && (op_addr_r[0] == addr_t'(entry))) written_r[entry] <= 1'b1;
        else if (taken_place[entry] && (write_ptr_nxt - write_ptr_r <= ptr_t'(DEPTH)))
          written_r[entry] <= 1'b0;
      end
    end
  end

  always_comb
    a_formal_read_written :
    assert (!i_rst_n || !u_dut.read_take || written_r[read_ptr[ADDR_W-1:0]]);

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // Pointers keep their order, writes wait only for the last step, an open
  // fragment starts at the limit, and every word up to the write pointer is
  // written unless a queued write or a reserved place of the open fragment
  // is still to fill it. Queued writes lie past the readable words.
  ptr_t             handed;
  ptr_t             allocated;
  ptr_t             readable;
  logic [DEPTH-1:0] pending;
  logic [DEPTH-1:0] filled;
  logic             ops_past;

  assign handed    = limit_r - read_ptr;
  assign allocated = write_ptr_r - read_ptr;
  assign readable  = u_checks.readable_end_r - read_ptr;

  always_comb begin
    pending  = '0;
    ops_past = 1'b1;
    for (int slot = 0; slot < OP_DEPTH; slot++) begin
      if (2'(slot) < op_count_r) begin
        pending[op_addr_r[slot]] = 1'b1;
        if (distance(read_ptr[ADDR_W-1:0], op_addr_r[slot]) < readable) ops_past = 1'b0;
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      filled[entry] = written_r[entry] || pending[entry] ||
          (distance(read_ptr[ADDR_W-1:0], addr_t'(entry)) >= allocated) ||
          (open_r && ((addr_t'(entry) == start_r) || (addr_t'(entry) == crossing_r)));
    end
  end

  always_comb
    a_formal_pointers :
    assert (!i_rst_n || ((allocated <= ptr_t'(DEPTH)) && (handed <= allocated) &&
                         (readable <= handed) && (ptr_t'(u_dut.skip_left_r) <= handed) &&
                         (u_dut.skip_left_r <= buf_len_t'(DEPTH))));

  always_comb
    a_formal_fragment :
    assert (!i_rst_n ||
            (open_r ? (!single_r && (start_r == limit_r[ADDR_W-1:0]) &&
                       ((write_ptr_r - limit_r) >= ptr_t'(2)) &&
                       (distance(start_r, crossing_r) >= ptr_t'(1)) &&
                       (distance(start_r, crossing_r) < (write_ptr_r - limit_r))) :
             (write_ptr_r == limit_r + ptr_t'(single_r))));

  always_comb
    a_formal_ops :
    assert (!i_rst_n || ((op_count_r <= ((gap_r == '0) ? 2'd0 : gap_r - 2'd1)) && ops_past &&
                         (!single_r || (gap_r == 2'd3))));

  always_comb a_formal_filled : assert (!i_rst_n || (filled == '1));

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb c_full : cover (i_rst_n && (used == ptr_t'(DEPTH)) && (limit_r == write_ptr_r));
  always_comb c_late_write_waits : cover (i_rst_n && (op_count_r != '0) && i_read && (limit_r != read_ptr));
  always_comb c_read_wrapped : cover (i_rst_n && u_dut.read_take && read_ptr[ADDR_W]);
  always_comb c_skip_wrapped : cover (i_rst_n && u_dut.skip_apply && (u_dut.skip_total > buf_len_t'(1)) && read_ptr[ADDR_W]);
  always_comb c_dropped : cover (i_rst_n && open_r && !open_nxt && (i_step == STEP_RECORD) && !i_flush);

endmodule
