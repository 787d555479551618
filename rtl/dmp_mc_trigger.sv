// =============================================================================
// dmp_mc_trigger.sv : queue of expected triggers and their deadlines
// =============================================================================

module dmp_mc_trigger
  import dmp_mc_pkg::*;
#(
  parameter int QUEUE_DEPTH = TRIG_DEPTH
) (
  input logic i_clk,
  input logic i_rst_n,

  input logic     i_trig,
  input trig_id_t i_trig_id,

  input logic                       i_enable,
  input logic [EVENT_TIMEOUT_W-1:0] i_event_timeout,

  // head of the queue to the merge
  output logic     o_head_valid,
  output trig_id_t o_head_id,
  output logic     o_head_trig_lost,
  output logic     o_head_expired,
  input  logic     i_head_pop,

  output logic [     NUM_IDS-1:0] o_id_map,
  output logic [TRIG_LEVEL_W-1:0] o_level,
  output logic                    o_trig_lost_event
);

  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // ===========================================================================
  // Accept or lose
  // ===========================================================================
  // A trigger is checked against the level and the map before the pop of the
  // same cycle takes effect, so it is lost on the leaving event's ID.
  logic   [TRIG_LEVEL_W-1:0] level_r;
  logic   [     NUM_IDS-1:0] map_r;
  logic                      pending_lost_r;
  stamp_t                    now_r;

  logic                      full;
  logic                      queued;
  logic                      accept;
  logic                      lose;
  logic                      pop;
  stamp_t                    deadline_in;

  assign full        = (level_r == TRIG_LEVEL_W'(QUEUE_DEPTH));
  assign queued      = map_r[i_trig_id];
  assign accept      = i_trig && i_enable && !full && !queued;
  assign lose        = i_trig && i_enable && (full || queued);
  assign pop         = i_head_pop && o_head_valid;
  assign deadline_in = now_r + STAMP_W'(i_event_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_lost_r <= 1'b0;
    end else if (lose) begin
      pending_lost_r <= 1'b1;
    end else if (accept) begin
      pending_lost_r <= 1'b0;
    end
  end

  assign o_trig_lost_event = lose;

  // ===========================================================================
  // Entries
  // ===========================================================================
  trig_id_t                   id_r        [QUEUE_DEPTH];
  stamp_t                     deadline_r  [QUEUE_DEPTH];
  logic                       lost_r      [QUEUE_DEPTH];
  logic     [QUEUE_DEPTH-1:0] old_r;
  ptr_t                       write_ptr_r;
  ptr_t                       read_ptr_r;
  ptr_t                       sweep_r;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      id_r[write_ptr_r]       <= i_trig_id;
      deadline_r[write_ptr_r] <= deadline_in;
      lost_r[write_ptr_r]     <= pending_lost_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      level_r     <= '0;
      now_r       <= '0;
    end else begin
      if (accept) write_ptr_r <= write_ptr_r + 1'b1;
      if (pop) read_ptr_r <= read_ptr_r + 1'b1;
      level_r <= level_r + TRIG_LEVEL_W'(accept) - TRIG_LEVEL_W'(pop);
      now_r   <= now_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Map of queued IDs
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        if (accept && (i_trig_id == ID_W'(id))) map_r[id] <= 1'b1;
        else if (pop && (o_head_id == ID_W'(id))) map_r[id] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Deadline sweep
  // ===========================================================================
  // The 16-bit deadline compares correctly with the cycle count up to 32,767
  // cycles after it passes. The sweep visits every queued entry once in
  // QUEUE_DEPTH cycles and marks it old once its deadline has passed, and the
  // mark then holds the deadline however long the entry waits.
  ptr_t   sweep_offset;
  logic   sweep_queued;
  stamp_t sweep_late;

  assign sweep_offset = sweep_r - read_ptr_r;
  assign sweep_queued = (TRIG_LEVEL_W'(sweep_offset) < level_r);
  assign sweep_late   = now_r - deadline_r[sweep_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= '0;
      old_r   <= '0;
    end else begin
      sweep_r <= sweep_r + 1'b1;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (accept && (write_ptr_r == PTR_W'(entry))) old_r[entry] <= 1'b0;
        else if (sweep_queued && !sweep_late[STAMP_W-1] && (sweep_r == PTR_W'(entry)))
          old_r[entry] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Head registers
  // ===========================================================================
  // The head of the next cycle comes from the entry at the next read pointer,
  // or from the trigger itself when it enters a queue that is empty after
  // the pop.
  logic                        head_valid_r;
  trig_id_t                    head_id_r;
  logic                        head_lost_r;
  logic                        head_expired_r;

  ptr_t                        read_next;
  logic     [TRIG_LEVEL_W-1:0] kept;
  logic                        head_bypass;
  trig_id_t                    head_id_next;
  logic                        head_lost_next;
  stamp_t                      head_deadline_next;
  logic                        head_old_next;
  stamp_t                      head_late_next;

  assign read_next   = read_ptr_r + PTR_W'(pop);
  assign kept        = level_r - TRIG_LEVEL_W'(pop);
  assign head_bypass = (kept == '0);

  always_comb begin
    if (head_bypass) begin
      head_id_next       = i_trig_id;
      head_lost_next     = pending_lost_r;
      head_deadline_next = deadline_in;
      head_old_next      = 1'b0;
    end else begin
      head_id_next       = id_r[read_next];
      head_lost_next     = lost_r[read_next];
      head_deadline_next = deadline_r[read_next];
      head_old_next      = old_r[read_next];
    end
  end

  assign head_late_next = now_r + 1'b1 - head_deadline_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= 1'b0;
      head_id_r      <= '0;
      head_lost_r    <= 1'b0;
      head_expired_r <= 1'b0;
    end else begin
      head_valid_r   <= !head_bypass || accept;
      head_id_r      <= head_id_next;
      head_lost_r    <= head_lost_next;
      head_expired_r <= head_old_next || !head_late_next[STAMP_W-1];
    end
  end

  assign o_head_valid     = head_valid_r;
  assign o_head_id        = head_id_r;
  assign o_head_trig_lost = head_lost_r;
  assign o_head_expired   = head_valid_r && head_expired_r;
  assign o_id_map         = map_r;
  assign o_level          = level_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_IDS-1:0] check_map;

  always_comb begin
    check_map = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (TRIG_LEVEL_W'(entry) < level_r) check_map[id_r[read_ptr_r+PTR_W'(entry)]] = 1'b1;
    end
  end

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= TRIG_LEVEL_W'(QUEUE_DEPTH));

  a_pointers_match_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(write_ptr_r - read_ptr_r) == PTR_W'(level_r));

  a_map_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_r == check_map);

  a_map_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(map_r) == int'(level_r));

  a_head_valid_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_valid == (level_r != '0));

  a_head_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_valid |-> (o_head_id == id_r[read_ptr_r]) && (o_head_trig_lost == lost_r[read_ptr_r]));

  a_pop_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_head_pop |-> o_head_valid);

  a_accept_or_lose :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && lose));

  a_no_trigger_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable |-> !accept && !o_trig_lost_event);
`endif

endmodule
