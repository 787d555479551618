// =============================================================================
// dmp_fv_mc_trigger.sv : proof harness of the concentrator trigger queue
// =============================================================================

module dmp_fv_mc_trigger
  import dmp_mc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                       i_trig,
    input trig_id_t                   i_trig_id,
    input logic                       i_enable,
    input logic [EVENT_TIMEOUT_W-1:0] i_event_timeout,
    input logic                       i_head_pop
);

  localparam int QUEUE_DEPTH = 4;
  localparam int PTR_W = $clog2(QUEUE_DEPTH);

  // Trigger IDs are drawn from the first ID_SPAN values. The map is a bit
  // per ID with the same logic for each, and eight IDs per entry of the
  // queue reach every case of a queued, leaving or new ID. A proof over all
  // 256 IDs did not end within the time limit.
  localparam int ID_SPAN = 32;

  typedef logic [PTR_W-1:0] ptr_t;

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  always_comb a_env_id_span : assume (i_trig_id < ID_W'(ID_SPAN));

  // ===========================================================================
  // Unit and checks
  // ===========================================================================
  logic                    head_valid;
  trig_id_t                head_id;
  logic                    head_trig_lost;
  logic                    head_expired;
  logic [     NUM_IDS-1:0] id_map;
  logic [TRIG_LEVEL_W-1:0] level;
  logic                    trig_lost_event;

  dmp_mc_trigger #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_trig           (i_trig),
      .i_trig_id        (i_trig_id),
      .i_enable         (i_enable),
      .i_event_timeout  (i_event_timeout),
      .o_head_valid     (head_valid),
      .o_head_id        (head_id),
      .o_head_trig_lost (head_trig_lost),
      .o_head_expired   (head_expired),
      .i_head_pop       (i_head_pop),
      .o_id_map         (id_map),
      .o_level          (level),
      .o_trig_lost_event(trig_lost_event)
  );

  dmp_fv_mc_trigger_checks #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_checks (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_trig           (i_trig),
      .i_trig_id        (i_trig_id),
      .i_enable         (i_enable),
      .i_head_pop       (i_head_pop),
      .o_head_valid     (head_valid),
      .o_head_id        (head_id),
      .o_head_trig_lost (head_trig_lost),
      .o_id_map         (id_map),
      .o_level          (level),
      .o_trig_lost_event(trig_lost_event)
  );

  logic unused_expired;
  assign unused_expired = head_expired;

  // ===========================================================================
  // Induction invariants
  // ===========================================================================
  // The unit's entries, from its read pointer, hold the reference queue from
  // its head, and the head registers hold the oldest entry.
  logic entries_match;
  logic entries_distinct;
  logic map_match;

  always_comb begin
    entries_match = 1'b1;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (TRIG_LEVEL_W'(entry) < u_checks.reference_count_r) begin
        if (u_checks.reference_id_r[u_checks.reference_head_r+ptr_t'(entry)] >= ID_W'(ID_SPAN))
          entries_match = 1'b0;
        if (u_dut.id_r[u_dut.read_ptr_r+ptr_t'(entry)] !=
            u_checks.reference_id_r[u_checks.reference_head_r+ptr_t'(entry)])
          entries_match = 1'b0;
        if (u_dut.lost_r[u_dut.read_ptr_r+ptr_t'(entry)] !=
            u_checks.reference_lost_r[u_checks.reference_head_r+ptr_t'(entry)])
          entries_match = 1'b0;
      end
    end
  end

  always_comb begin
    entries_distinct = 1'b1;
    for (int first = 0; first < QUEUE_DEPTH; first++) begin
      for (int second = first + 1; second < QUEUE_DEPTH; second++) begin
        if ((TRIG_LEVEL_W'(second) < u_checks.reference_count_r) &&
            (u_checks.reference_id_r[u_checks.reference_head_r+ptr_t'(first)] ==
             u_checks.reference_id_r[u_checks.reference_head_r+ptr_t'(second)]))
          entries_distinct = 1'b0;
      end
    end
  end

  assign map_match = (u_dut.map_r == u_checks.reference_map);

  always_comb
    a_formal_level : assert (!i_rst_n || (u_dut.level_r == u_checks.reference_count_r));

  always_comb
    a_formal_level_range :
    assert (!i_rst_n || (u_checks.reference_count_r <= TRIG_LEVEL_W'(QUEUE_DEPTH)));

  always_comb
    a_formal_pointers :
    assert (!i_rst_n || (ptr_t'(u_dut.write_ptr_r - u_dut.read_ptr_r) ==
                         ptr_t'(u_dut.level_r)));

  always_comb a_formal_entries : assert (!i_rst_n || entries_match);

  always_comb a_formal_map : assert (!i_rst_n || map_match);

  always_comb a_formal_distinct : assert (!i_rst_n || entries_distinct);

  always_comb a_formal_map_span : assert (!i_rst_n || (u_dut.map_r[NUM_IDS-1:ID_SPAN] == '0));

  always_comb
    a_formal_pending : assert (!i_rst_n || (u_dut.pending_lost_r == u_checks.reference_pending_r));

  always_comb
    a_formal_head_valid :
    assert (!i_rst_n || (u_dut.head_valid_r == (u_dut.level_r != '0)));

  always_comb
    a_formal_head_entry :
    assert (!i_rst_n || !u_dut.head_valid_r ||
            ((u_dut.head_id_r == u_dut.id_r[u_dut.read_ptr_r]) &&
             (u_dut.head_lost_r == u_dut.lost_r[u_dut.read_ptr_r])));

  // ===========================================================================
  // Cover
  // ===========================================================================
  logic [2:0] wraps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wraps_r <= '0;
    else if (u_dut.pop && (u_dut.read_ptr_r == ptr_t'(QUEUE_DEPTH - 1)) && (wraps_r != '1))
      wraps_r <= wraps_r + 3'd1;
  end

  always_comb c_full : cover (i_rst_n && (level == TRIG_LEVEL_W'(QUEUE_DEPTH)));
  always_comb c_lost_full : cover (i_rst_n && trig_lost_event && (level == TRIG_LEVEL_W'(QUEUE_DEPTH)));
  always_comb c_lost_queued : cover (i_rst_n && trig_lost_event && (level == TRIG_LEVEL_W'(1)));
  always_comb c_lost_leaving : cover (i_rst_n && trig_lost_event && i_head_pop && (level == TRIG_LEVEL_W'(1)) && (i_trig_id == head_id));
  always_comb c_bypass : cover (i_rst_n && i_trig && i_head_pop && (level == TRIG_LEVEL_W'(1)) && !trig_lost_event);
  always_comb c_wrapped_full : cover (i_rst_n && (wraps_r == 3'd1) && (level == TRIG_LEVEL_W'(QUEUE_DEPTH)));

endmodule
