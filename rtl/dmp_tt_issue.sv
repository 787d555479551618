// =============================================================================
// dmp_tt_issue.sv : track trigger time base, issue and record FIFO
// =============================================================================

module dmp_tt_issue
  import dmp_tt_pkg::*;
#(
    parameter int NUM_PLANES = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // time
    input logic i_bc_rst,
    input logic i_bc_rst_write,
    input logic i_busy,

    // settings and requests in force
    input tt_cfg_t i_cfg,
    input logic    i_force,
    input logic    i_id_clear,

    // coincidence result
    input tt_result_t i_result,

    // time base and decisions to the other units
    output tt_time_t o_time,
    output tt_dec_t  o_dec,

    // trigger port
    output logic            o_trig,
    output logic [ID_W-1:0] o_trig_id,

    // record port
    output logic              o_valid,
    input  logic              i_ready,
    output logic [WORD_W-1:0] o_data,

    // counter events and status
    output logic [NUM_TRIG_COUNTS-1:0] o_count,
    output logic [FIFO_LEVEL_W-1:0]    o_fifo_level
);

  // Crossings after a bunch-crossing reset, up to 2 TRIG_DELAY + WINDOW
  localparam int SPAN_W = 8;

  localparam tt_cfg_t CFG_RESET = cfg_reset(NUM_PLANES);

  // The bundle of crossing 0 after reset holds the reset settings, so its
  // crossing is 0 - TRIG_DELAY.
  localparam tt_dec_t DEC_RESET = '{
      start: 1'b0,
      active: 1'b0,
      xing: bcid_t'(NUM_BCIDS - TRIG_DELAY_RESET),
      window_two: (CFG_RESET.window == WINDOW_W'(2)),
      plane_en: CFG_RESET.plane_en,
      road_x: CFG_RESET.road_x,
      road_y: CFG_RESET.road_y,
      min_planes: CFG_RESET.min_planes,
      trig_delay: CFG_RESET.trig_delay
  };

  typedef logic [SPAN_W-1:0] span_t;

  typedef struct packed {
    logic                   forced;
    logic                   lost;
    logic [ID_W-1:0]        trig_id;
    bcid_t                  xing;
    logic [NUM_PLANES-1:0]  mask;
    logic [BIN_COUNT_W-1:0] count;
    bin_t                   first_bin;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ===========================================================================
  // Crossing counter
  // ===========================================================================
  logic   bc_reset;
  logic   last_cycle;
  cycle_t cycle_r;
  bcid_t  bcid_r;

  assign bc_reset   = (i_bc_rst && i_rst_n) || i_bc_rst_write;
  assign last_cycle = (cycle_r == cycle_t'(LAST_CYCLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      bcid_r  <= '0;
    end else if (bc_reset) begin
      cycle_r <= '0;
      bcid_r  <= '0;
    end else if (last_cycle) begin
      cycle_r <= '0;
      bcid_r  <= bcid_r + bcid_t'(1);
    end else begin
      cycle_r <= cycle_r + cycle_t'(1);
    end
  end

  // ===========================================================================
  // Hold and decision restart
  // ===========================================================================
  // Both count the crossings still to run, loaded in the reset cycle with H
  // and R. Reset leaves no hold and lets decisions start from crossing 1.
  span_t hold_left_r;
  span_t wait_left_r;
  span_t hold_span;
  span_t restart_span;
  logic  hold_run;

  assign hold_span    = span_t'(i_cfg.trig_delay) + span_t'(i_cfg.window);
  assign restart_span = hold_span + span_t'(i_cfg.trig_delay);
  assign hold_run     = (hold_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_left_r <= '0;
      wait_left_r <= span_t'(1);
    end else if (bc_reset) begin
      hold_left_r <= hold_span;
      wait_left_r <= restart_span;
    end else if (last_cycle) begin
      if (hold_run) hold_left_r <= hold_left_r - span_t'(1);
      if (wait_left_r != '0) wait_left_r <= wait_left_r - span_t'(1);
    end
  end

  assign o_time = '{
          cycle: cycle_r,
          bcid: bcid_r,
          bc_reset: bc_reset,
          hold: hold_run || bc_reset
      };

  // ===========================================================================
  // Decision bundle
  // ===========================================================================
  // Captured for the next crossing in cycle 11, and again in the reset cycle
  // so that crossing 0 of the new count has a bundle of its own. A reset in
  // cycle 11 starts no decision.
  tt_dec_t dec_r;
  logic    decide;
  bcid_t   next_bcid;

  assign decide    = last_cycle && !bc_reset && (wait_left_r <= span_t'(1));
  assign next_bcid = bc_reset ? '0 : bcid_r + bcid_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r <= DEC_RESET;
    end else if (last_cycle || bc_reset) begin
      dec_r.start      <= decide;
      dec_r.active     <= decide;
      dec_r.xing       <= next_bcid - bcid_t'(i_cfg.trig_delay);
      dec_r.window_two <= (i_cfg.window == WINDOW_W'(2));
      dec_r.plane_en   <= i_cfg.plane_en;
      dec_r.road_x     <= i_cfg.road_x;
      dec_r.road_y     <= i_cfg.road_y;
      dec_r.min_planes <= i_cfg.min_planes;
      dec_r.trig_delay <= i_cfg.trig_delay;
    end else begin
      dec_r.start <= 1'b0;
    end
  end

  assign o_dec = dec_r;

  // ===========================================================================
  // Issue checks
  // ===========================================================================
  // Made in cycle 11 unless a bunch-crossing reset acts in it. The candidate
  // is the positive decision of the crossing or a pending force, and it meets
  // ENABLE, the busy veto and the dead time in that order.
  logic                  check;
  logic                  positive;
  logic                  candidate;
  logic                  vetoed;
  logic                  suppressed;
  logic                  issue;
  logic                  force_r;
  logic [DEADTIME_W-1:0] dead_r;

  assign check      = last_cycle && !bc_reset;
  assign positive   = check && dec_r.active && i_result.valid && i_result.positive;
  assign candidate  = positive || (check && force_r);
  assign vetoed     = candidate && i_cfg.enable && i_busy;
  assign suppressed = candidate && i_cfg.enable && !i_busy && (dead_r != '0);
  assign issue      = candidate && i_cfg.enable && !i_busy && (dead_r == '0);

  // pending force
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r <= 1'b0;
    end else begin
      force_r <= (force_r && !check) || i_force;
    end
  end

  // dead time, in crossings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || bc_reset) begin
      dead_r <= '0;
    end else if (issue) begin
      dead_r <= i_cfg.deadtime;
    end else if (last_cycle && (dead_r != '0)) begin
      dead_r <= dead_r - DEADTIME_W'(1);
    end
  end

  // ===========================================================================
  // Trigger ID and trigger port
  // ===========================================================================
  // A clear in the cycle of an issue wins, and the trigger keeps the old ID.
  logic   [ID_W-1:0] id_r;
  logic              trig_r;
  entry_t            record_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_id_clear) begin
      id_r <= '0;
    end else if (issue) begin
      id_r <= id_r + ID_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_r <= 1'b0;
    end else begin
      trig_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r <= '0;
    end else if (issue) begin
      record_r.forced  <= check && force_r;
      record_r.trig_id <= id_r;
      record_r.xing    <= dec_r.xing;
      if (positive) begin
        record_r.mask      <= i_result.mask[NUM_PLANES-1:0];
        record_r.count     <= i_result.count;
        record_r.first_bin <= i_result.first_bin;
      end else begin
        record_r.mask      <= '0;
        record_r.count     <= '0;
        record_r.first_bin <= '0;
      end
    end
  end

  assign o_trig    = trig_r && i_rst_n;
  assign o_trig_id = record_r.trig_id;

  // ===========================================================================
  // Record FIFO
  // ===========================================================================
  // A record enters in the cycle of its trigger. The level is taken before a
  // leaving word transfers, so a record meeting a full FIFO is dropped even
  // when one leaves in that cycle.
  localparam int COUNT_W = $clog2(RECORD_FIFO_RECORDS + 1);
  localparam int WORD_INDEX_W = $clog2(RECORD_WORDS);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = WORD_INDEX_W'(RECORD_WORDS - 1);

  logic                      lost_r;
  logic                      push;
  logic                      drop;
  logic                      pop;
  logic                      full;
  logic                      empty;
  logic                      transfer;
  logic   [WORD_INDEX_W-1:0] word_r;
  entry_t                    entry_in;
  entry_t                    entry_out;
  logic   [     COUNT_W-1:0] level;

  assign push     = trig_r && !full;
  assign drop     = trig_r && full;
  assign transfer = o_valid && i_ready;
  assign pop      = transfer && (word_r == LAST_WORD);

  always_comb begin
    entry_in      = record_r;
    entry_in.lost = lost_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
    end else if (drop) begin
      lost_r <= 1'b1;
    end else if (push) begin
      lost_r <= 1'b0;
    end
  end

  dmp_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(RECORD_FIFO_RECORDS)
  ) u_records (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (entry_in),
      .o_full (full),
      .i_pop  (pop),
      .o_data (entry_out),
      .o_empty(empty),
      .o_count(level)
  );

  // word of the head record on the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (pop) begin
      word_r <= '0;
    end else if (transfer) begin
      word_r <= word_r + WORD_INDEX_W'(1);
    end
  end

  // ===========================================================================
  // Record port
  // ===========================================================================
  record_head_t head;
  record_tail_t tail;

  always_comb begin
    head           = '0;
    head.first     = 1'b1;
    head.forced    = entry_out.forced;
    head.lost      = entry_out.lost;
    head.trig_id   = entry_out.trig_id;
    head.bcid      = entry_out.xing;

    tail           = '0;
    tail.mask      = NUM_PLANES_MAX'(entry_out.mask);
    tail.count     = entry_out.count;
    tail.first_bin = entry_out.first_bin;
  end

  assign o_valid      = !empty && i_rst_n;
  assign o_data       = (word_r == '0) ? WORD_W'(head) : WORD_W'(tail);
  assign o_fifo_level = FIFO_LEVEL_W'(level);

  // ===========================================================================
  // Counter events
  // ===========================================================================
  always_comb begin
    o_count                  = '0;
    o_count[TC_POSITIVE]     = positive;
    o_count[TC_ISSUED]       = issue;
    o_count[TC_FORCED]       = issue && force_r;
    o_count[TC_VETOED]       = vetoed;
    o_count[TC_SUPPRESSED]   = suppressed;
    o_count[TC_RECORDS_LOST] = drop;
  end

  logic unused_signals;
  assign unused_signals = ^{i_cfg.use_error, i_result.mask};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cycle_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cycle_r <= cycle_t'(LAST_CYCLE));

  // The bundle always names the crossing that TRIG_DELAY back from now.
  a_bundle_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bcid_t'(dec_r.xing + bcid_t'(dec_r.trig_delay)) == bcid_r);

  a_one_decision_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_r.start |-> (cycle_r == '0) && dec_r.active);

  a_no_decision_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_r.start |-> !hold_run);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({issue, vetoed, suppressed}));

  a_checks_in_last_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (positive || candidate) |-> last_cycle && !bc_reset);

  // trigger TRIG_DELAY + 1 crossings after its crossing, in cycle 0
  a_trig_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_trig |-> (cycle_r == '0) &&
      (bcid_r == bcid_t'(record_r.xing + bcid_t'($past(
      dec_r.trig_delay
  )) + bcid_t'(1))));

  a_trig_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig |=> !o_trig);

  // dead time
  a_issue_outside_dead_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (dead_r == '0));

  a_dead_time_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |=> dead_r == $past(
      i_cfg.deadtime
  ));

  a_dead_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !issue && !bc_reset && (dead_r != '0) |=> dead_r == $past(
      dead_r
  ) - DEADTIME_W'($past(
      last_cycle
  )));

  // record FIFO and port
  a_push_with_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && push |-> o_trig);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= COUNT_W'(RECORD_FIFO_RECORDS));

  a_record_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (o_data[WORD_W-1] == (word_r == '0)));

  a_tail_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (word_r != '0) |-> !empty);
`endif

endmodule
