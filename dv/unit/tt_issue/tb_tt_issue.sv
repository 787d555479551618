// =============================================================================
// tb_tt_issue.sv : unit testbench of the track trigger issue unit
// =============================================================================

module tb_tt_issue;
  import dmp_tt_pkg::*;

  localparam int NUM_PLANES = 6;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_CYCLES = 3;

  typedef struct {
    bit forced;
    bit lost;
    int trig_id;
    int xing;
    int mask;
    int count;
    int first_bin;
  } record_s;

  typedef struct {
    bit start;
    bit active;
    int xing;
    bit window_two;
    int plane_en;
    int road_x;
    int road_y;
    int min_planes;
    int trig_delay;
  } bundle_s;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  logic                             bc_rst;
  logic                             bc_rst_write;
  logic                             busy;
  tt_cfg_t                          cfg;
  logic                             force_trig;
  logic                             id_clear;
  tt_result_t                       result;
  tt_time_t                         time_base;
  tt_dec_t                          dec;
  logic                             trig;
  logic       [           ID_W-1:0] trig_id;
  logic                             valid;
  logic                             ready;
  logic       [         WORD_W-1:0] data;
  logic       [NUM_TRIG_COUNTS-1:0] count;
  logic       [   FIFO_LEVEL_W-1:0] fifo_level;

  dmp_tt_issue #(
      .NUM_PLANES(NUM_PLANES)
  ) u_issue (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bc_rst      (bc_rst),
      .i_bc_rst_write(bc_rst_write),
      .i_busy        (busy),
      .i_cfg         (cfg),
      .i_force       (force_trig),
      .i_id_clear    (id_clear),
      .i_result      (result),
      .o_time        (time_base),
      .o_dec         (dec),
      .o_trig        (trig),
      .o_trig_id     (trig_id),
      .o_valid       (valid),
      .i_ready       (ready),
      .o_data        (data),
      .o_count       (count),
      .o_fifo_level  (fifo_level)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  int errors = 0;
  bit finished = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Written from the datasheet's rules: crossings since the last reset, the
  // hold H and restart R, the dead time as a distance in issue crossings, and
  // a FIFO of whole records.
  int      m_cycle;
  int      m_bcid;
  int      m_since;
  int      m_hold_span;
  int      m_restart;
  bundle_s m_bundle;
  bit      m_force;
  longint  m_xing_index;
  bit      m_issued_before;
  longint  m_last_issue;
  int      m_last_deadtime;
  int      m_id;
  bit      m_trig;
  int      m_trig_id;
  record_s m_pending;
  bit      m_lost;
  bit      m_tail;
  record_s m_fifo          [              $];

  int      n_event         [NUM_TRIG_COUNTS];
  int      n_starts;
  int      n_bc_resets;
  int      n_full;

  function automatic bundle_s capture(int next_bcid, bit start);
    bundle_s bundle;
    bundle.start      = start;
    bundle.active     = start;
    bundle.xing       = (next_bcid - int'(cfg.trig_delay)) & (NUM_BCIDS - 1);
    bundle.window_two = (cfg.window == 2);
    bundle.plane_en   = cfg.plane_en;
    bundle.road_x     = cfg.road_x;
    bundle.road_y     = cfg.road_y;
    bundle.min_planes = cfg.min_planes;
    bundle.trig_delay = cfg.trig_delay;
    return bundle;
  endfunction

  task automatic model_reset();
    tt_cfg_t reset_cfg;
    reset_cfg = cfg_reset(NUM_PLANES);
    m_cycle = 0;
    m_bcid = 0;
    m_since = 0;
    m_hold_span = 0;
    m_restart = 1;
    m_bundle = '{
        start: 0,
        active: 0,
        xing: NUM_BCIDS - TRIG_DELAY_RESET,
        window_two: reset_cfg.window == 2,
        plane_en: reset_cfg.plane_en,
        road_x: reset_cfg.road_x,
        road_y: reset_cfg.road_y,
        min_planes: reset_cfg.min_planes,
        trig_delay: reset_cfg.trig_delay
    };
    m_force = 0;
    m_issued_before = 0;
    m_id = 0;
    m_trig = 0;
    m_lost = 0;
    m_tail = 0;
    m_fifo.delete();
  endtask

  function automatic logic [WORD_W-1:0] record_word(record_s record, bit tail);
    record_head_t head;
    record_tail_t rest;
    head           = '0;
    head.first     = 1'b1;
    head.forced    = record.forced;
    head.lost      = record.lost;
    head.trig_id   = 8'(record.trig_id);
    head.bcid      = bcid_t'(record.xing);
    rest           = '0;
    rest.mask      = 8'(record.mask);
    rest.count     = 8'(record.count);
    rest.first_bin = bin_t'(record.first_bin);
    return tail ? WORD_W'(rest) : WORD_W'(head);
  endfunction

  // outputs of the current cycle against the model
  task automatic compare();
    bit                       reset_now;
    bit [NUM_TRIG_COUNTS-1:0] expected_count;
    reset_now = bc_rst || bc_rst_write;

    if ((time_base.cycle != cycle_t'(m_cycle)) || (time_base.bcid != bcid_t'(m_bcid)))
      fail($sformatf(
           "time %0d.%0d, expected %0d.%0d", time_base.bcid, time_base.cycle, m_bcid, m_cycle));
    if (time_base.bc_reset != reset_now) fail("bc_reset flag");
    if (time_base.hold != (reset_now || (m_since < m_hold_span)))
      fail($sformatf("hold %0b, crossing %0d of %0d", time_base.hold, m_since, m_hold_span));

    if ((dec.start != (m_bundle.start && (m_cycle == 0))) || (dec.active != m_bundle.active))
      fail($sformatf(
           "decision start %0b active %0b, expected %0b %0b",
           dec.start,
           dec.active,
           m_bundle.start && (m_cycle == 0),
           m_bundle.active
           ));
    if ((dec.xing != bcid_t'(m_bundle.xing)) || (dec.trig_delay != 7'(m_bundle.trig_delay)) ||
        (dec.window_two != m_bundle.window_two) || (dec.plane_en != 8'(m_bundle.plane_en)) ||
        (dec.road_x != 2'(m_bundle.road_x)) || (dec.road_y != 2'(m_bundle.road_y)) ||
        (dec.min_planes != 4'(m_bundle.min_planes)))
      fail($sformatf(
           "bundle crossing %0d delay %0d, expected %0d %0d",
           dec.xing,
           dec.trig_delay,
           m_bundle.xing,
           m_bundle.trig_delay
           ));

    if (trig !== m_trig) fail($sformatf("o_trig %0b, expected %0b", trig, m_trig));
    if (m_trig && (trig_id !== 8'(m_trig_id)))
      fail($sformatf("trigger ID %0d, expected %0d", trig_id, m_trig_id));

    if (valid !== (m_fifo.size() != 0))
      fail($sformatf("o_valid %0b with %0d records", valid, m_fifo.size()));
    if (valid && (m_fifo.size() != 0) && (data !== record_word(m_fifo[0], m_tail)))
      fail($sformatf("record word %08h, expected %08h", data, record_word(m_fifo[0], m_tail)));
    if (fifo_level != FIFO_LEVEL_W'(m_fifo.size()))
      fail($sformatf("FIFO level %0d, expected %0d", fifo_level, m_fifo.size()));

    expected_count = '0;
    if (m_trig && (m_fifo.size() == RECORD_FIFO_RECORDS)) expected_count[TC_RECORDS_LOST] = 1'b1;
    if (!reset_now && (m_cycle == LAST_CYCLE)) begin
      bit positive;
      bit candidate;
      positive = m_bundle.active && result.valid && result.positive;
      candidate = positive || m_force;
      expected_count[TC_POSITIVE] = positive;
      if (candidate && cfg.enable) begin
        if (busy) expected_count[TC_VETOED] = 1'b1;
        else if (m_issued_before && (m_xing_index - m_last_issue >= 1) &&
                 (m_xing_index - m_last_issue <= m_last_deadtime))
          expected_count[TC_SUPPRESSED] = 1'b1;
        else begin
          expected_count[TC_ISSUED] = 1'b1;
          expected_count[TC_FORCED] = m_force;
        end
      end
    end
    if (count !== expected_count)
      fail($sformatf("counter events %06b, expected %06b", count, expected_count));
  endtask

  // state of the next cycle
  task automatic advance();
    bit reset_now;
    bit check;
    bit issue;
    reset_now = bc_rst || bc_rst_write;
    check     = !reset_now && (m_cycle == LAST_CYCLE);
    issue     = 1'b0;

    for (int f = 0; f < NUM_TRIG_COUNTS; f++) n_event[f] += int'(count[f]);

    // record port, the level taken before a leaving word
    if (m_trig) begin
      if (m_fifo.size() == RECORD_FIFO_RECORDS) begin
        m_lost = 1'b1;
        n_full++;
      end else begin
        m_pending.lost = m_lost;
        m_lost         = 1'b0;
        m_fifo.push_back(m_pending);
      end
    end
    if (valid && ready) begin
      if (m_tail) void'(m_fifo.pop_front());
      m_tail = !m_tail;
    end

    // issue checks
    if (check) begin
      bit positive;
      bit candidate;
      positive  = m_bundle.active && result.valid && result.positive;
      candidate = positive || m_force;
      if (candidate && cfg.enable && !busy &&
          !(m_issued_before && (m_xing_index - m_last_issue >= 1) &&
            (m_xing_index - m_last_issue <= m_last_deadtime))) begin
        issue               = 1'b1;
        m_pending.forced    = m_force;
        m_pending.trig_id   = m_id;
        m_pending.xing      = m_bundle.xing;
        m_pending.mask      = positive ? int'(result.mask) : 0;
        m_pending.count     = positive ? int'(result.count) : 0;
        m_pending.first_bin = positive ? int'(result.first_bin) : 0;
        m_trig_id           = m_id;
        m_id                = (m_id + 1) % 256;
        m_issued_before     = 1'b1;
        m_last_issue        = m_xing_index;
        m_last_deadtime     = cfg.deadtime;
      end
      m_force = 1'b0;
    end
    m_trig = issue;
    if (force_trig) m_force = 1'b1;
    if (id_clear) m_id = 0;

    // crossing counter, hold and bundle
    if (reset_now) begin
      n_bc_resets++;
      m_cycle         = 0;
      m_bcid          = 0;
      m_since         = 0;
      m_hold_span     = cfg.trig_delay + cfg.window;
      m_restart       = 2 * cfg.trig_delay + cfg.window;
      m_bundle        = capture(0, 1'b0);
      m_issued_before = 1'b0;
      m_xing_index++;
    end else if (m_cycle == LAST_CYCLE) begin
      m_bundle = capture((m_bcid + 1) % NUM_BCIDS, m_since + 1 >= m_restart);
      n_starts += int'(m_bundle.start);
      m_cycle = 0;
      m_bcid  = (m_bcid + 1) % NUM_BCIDS;
      m_since++;
      m_xing_index++;
    end else begin
      m_cycle++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int busy_percent;
  int ready_percent;
  int positive_percent;
  int force_permille;
  int bc_reset_permille;
  int cfg_permille;

  function automatic tt_cfg_t random_cfg();
    tt_cfg_t value;
    value            = cfg_reset(NUM_PLANES);
    value.enable     = ($urandom_range(9) != 0);
    value.plane_en   = 8'($urandom_range(255)) & 8'((1 << NUM_PLANES) - 1);
    value.use_error  = 1'($urandom_range(1));
    value.min_planes = 4'($urandom_range(NUM_PLANES, 1));
    value.road_x     = 2'($urandom_range(2));
    value.road_y     = 2'($urandom_range(2));
    value.window     = 2'($urandom_range(2, 1));
    value.trig_delay = 7'($urandom_range(8, 2));
    value.deadtime   = 8'($urandom_range(3));
    if ($urandom_range(19) == 0) value.trig_delay = 7'($urandom_range(96, 2));
    if ($urandom_range(19) == 0) value.deadtime = 8'($urandom_range(255));
    return value;
  endfunction

  // inputs of the next cycle, set after the clock edge
  task automatic drive(bit in_reset);
    busy         <= ($urandom_range(99) < busy_percent);
    ready        <= ($urandom_range(99) < ready_percent);
    force_trig   <= ($urandom_range(999) < force_permille);
    id_clear     <= ($urandom_range(499) == 0);
    bc_rst       <= !in_reset && ($urandom_range(999) < bc_reset_permille);
    bc_rst_write <= !in_reset && ($urandom_range(1999) < bc_reset_permille);
    if ($urandom_range(999) < cfg_permille) cfg <= random_cfg();
    // the coincidence presents a result in cycle 11 of an active decision
    result.valid     <= (m_cycle == LAST_CYCLE) && m_bundle.active;
    result.positive  <= ($urandom_range(99) < positive_percent);
    result.count     <= 8'($urandom_range(255));
    result.first_bin <= bin_t'($urandom_range(NUM_BINS - 1));
    result.mask      <= 8'($urandom_range(255)) & 8'((1 << NUM_PLANES) - 1);
  endtask

  task automatic run(int cycles, bit with_resets);
    repeat (cycles) begin
      @(posedge clk);
      if (rst_n) begin
        compare();
        advance();
      end else begin
        model_reset();
      end
      if (with_resets && rst_n && ($urandom_range(19999) == 0)) begin
        rst_n <= 1'b0;
        drive(1'b1);
      end else begin
        rst_n <= 1'b1;
        drive(1'b0);
      end
    end
  endtask

  task automatic start();
    cfg            = cfg_reset(NUM_PLANES);
    cfg.enable     = 1'b1;
    cfg.deadtime   = 8'd1;
    cfg.trig_delay = 7'd4;
    rst_n          = 1'b0;
    bc_rst         = 1'b0;
    bc_rst_write   = 1'b0;
    busy           = 1'b0;
    ready          = 1'b1;
    force_trig     = 1'b0;
    id_clear       = 1'b0;
    result         = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  string test;
  int    seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    busy_percent      = 15;
    ready_percent     = 60;
    positive_percent  = 50;
    force_permille    = 5;
    bc_reset_permille = 1;
    cfg_permille      = 2;

    case (test)
      "random": begin
        start();
        run(400_000, 1'b1);
      end
      "full": begin
        // slow record port and many triggers, so the FIFO fills and drops
        ready_percent    = 3;
        busy_percent     = 0;
        positive_percent = 90;
        start();
        run(200_000, 1'b0);
      end
      "resets": begin
        bc_reset_permille = 20;
        force_permille    = 30;
        start();
        run(200_000, 1'b1);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    if (n_event[TC_ISSUED] == 0) fail("no trigger issued");
    if ((test == "full") && (n_full == 0)) fail("the record FIFO never filled");
    if (n_bc_resets == 0) fail("no bunch-crossing reset");

    finished = 1'b1;
    $display("decisions %0d, bunch-crossing resets %0d, drops at a full FIFO %0d", n_starts,
             n_bc_resets, n_full);
    $display("positive %0d, issued %0d, forced %0d, vetoed %0d, suppressed %0d, lost %0d",
             n_event[TC_POSITIVE], n_event[TC_ISSUED], n_event[TC_FORCED], n_event[TC_VETOED],
             n_event[TC_SUPPRESSED], n_event[TC_RECORDS_LOST]);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
