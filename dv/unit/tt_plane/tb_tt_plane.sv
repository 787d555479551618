// =============================================================================
// tb_tt_plane.sv : unit testbench of one track trigger plane
// =============================================================================

module tb_tt_plane;
  import dmp_tt_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int ERROR_LIMIT = 20;
  localparam int RATE_GAP = 4;
  localparam int WRITE_CYCLE = 4;
  localparam int READY_CYCLE = 5;
  localparam int PIPE_DEPTH = 4;
  localparam int RETIRE_BEHIND = 97;

  typedef enum int {
    MODE_RESYNC,
    MODE_TAKE,
    MODE_LATE,
    MODE_PROTOCOL
  } mode_e;

  typedef bit [NUM_BINS-1:0] bins_t;
  typedef bit [NUM_PLANE_COUNTS-1:0] events_t;

  typedef struct {
    bit        valid;
    bit [31:0] data;
    bit        ctrl;
    bit        error;
    bit        locked;
    int        ofs_col;
    int        ofs_row;
    int        ofs_bc;
    bit        use_error;
  } port_word_t;

  typedef struct {
    bit [31:0] data;
    bit        ctrl;
    bit        error;
  } link_word_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int wrap_bcid(int value);
    return ((value % NUM_BCIDS) + NUM_BCIDS) % NUM_BCIDS;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of one plane
  // ---------------------------------------------------------------------------
  // Intake, ring and window maps, cycle by cycle. A word acts three cycles
  // after the port, with the offsets of the cycle after the port.
  class plane_model;
    port_word_t pipe             [      PIPE_DEPTH];
    mode_e      mode;
    longint     now;
    longint     last_pass;
    bit         passed_once;
    bit         open_valid;
    int         open_xing;
    bins_t      open_map;
    bit         snap_valid;
    int         snap_xing;
    bins_t      snap_map;
    int         snap_writes;
    bit         ring_valid       [      RING_SLOTS];
    bins_t      ring             [      RING_SLOTS];
    bins_t      window;
    bit         window_armed;
    longint     totals           [NUM_PLANE_COUNTS];
    longint     snaps;
    longint     ring_writes;
    longint     retired_decision;
    longint     retired_time;
    longint     retired_snap;
    longint     model_errors;
    int         closes;
    int         closes_max;
    bit         trace;

    function new();
      reset();
      foreach (totals[index]) totals[index] = 0;
      snaps = 0;
      ring_writes = 0;
      retired_decision = 0;
      retired_time = 0;
      retired_snap = 0;
      model_errors = 0;
      closes_max = 0;
      trace = 1'b0;
    endfunction

    function void reset();
      foreach (pipe[index]) begin
        pipe[index] = '{default: 0};
        pipe[index].locked = 1'b1;
      end
      mode = MODE_RESYNC;
      now = 0;
      passed_once = 1'b0;
      last_pass = 0;
      open_valid = 1'b0;
      open_map = '0;
      snap_valid = 1'b0;
      foreach (ring_valid[slot]) ring_valid[slot] = 1'b0;
      window = '0;
      window_armed = 1'b0;
    endfunction

    // Bins of a record, pixel by pixel
    function bins_t record_bins(port_word_t word);
      bins_t set_bins = '0;
      int    double_column = 64 * int'(word.data[31:30]) + int'(word.data[29:24]);
      int    group_row = int'(word.data[23:18]);
      if (word.data[0] && !word.use_error) return set_bins;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        int column;
        int row;
        if (!word.data[10+bit_index]) continue;
        column = 2 * double_column + bit_index / 4 + word.ofs_col;
        row    = 4 * group_row + bit_index % 4 + word.ofs_row;
        if (column < 0 || column >= NUM_COLUMNS || row < 0 || row >= NUM_ROWS) continue;
        set_bins[32*(row/16)+column/16] = 1'b1;
      end
      return set_bins;
    endfunction

    function bins_t crossing_map(int xing);
      bins_t map = '0;
      if (open_valid && open_xing == xing) map |= open_map;
      if (snap_valid && snap_xing == xing) map |= snap_map;
      if (ring_valid[xing%RING_SLOTS]) map |= ring[xing%RING_SLOTS];
      return map;
    endfunction

    function void take_word(port_word_t word, tt_time_t time_now, tt_dec_t dec,
                            ref events_t events);
      int kind = word.data[31:30];
      if (trace) begin
        $display(
            "model %0d: N %0d.%0d mode %s ctrl %0d kind %0d bcid+ofs %0d bins %0d open %0d/%0d snap %0d/%0d",
            now, time_now.bcid, time_now.cycle, mode.name(), word.ctrl, kind, wrap_bcid(
            int'(word.data[29:18]) + word.ofs_bc), $countones(record_bins(word)), open_valid,
            open_xing, snap_valid, snap_xing);
      end
      if (!word.ctrl) begin
        case (mode)
          MODE_TAKE: begin
            events[PC_RECORDS] = 1'b1;
            open_map |= record_bins(word);
          end
          MODE_LATE:     events[PC_LATE_RECORDS] = 1'b1;
          MODE_RESYNC:   events[PC_RESYNC] = 1'b1;
          MODE_PROTOCOL: events[PC_PROTOCOL] = 1'b1;
          default:       ;
        endcase
      end else if (kind == 1) begin
        closes++;
        if (closes > closes_max) closes_max = closes;
      end
      if (word.ctrl && kind == 1) begin
        int xing = wrap_bcid(int'(word.data[29:18]) + word.ofs_bc);
        int ahead = wrap_bcid(xing - int'(time_now.bcid));
        int behind = wrap_bcid(int'(time_now.bcid) - xing);
        int window_crossings = dec.window_two ? 2 : 1;
        if (open_valid && open_map != '0) begin
          if (snap_valid) begin
            $error("model: snapshot made while one waits");
            model_errors++;
          end
          snap_valid  = 1'b1;
          snap_xing   = open_xing;
          snap_map    = open_map;
          snap_writes = 0;
          snaps++;
        end
        open_valid = 1'b0;
        if (ahead >= SPAN_AHEAD + 1 && ahead <= NUM_BCIDS / 2) begin
          events[PC_SPAN_MAPS] = 1'b1;
          mode = MODE_LATE;
        end else if (behind >= int'(dec.trig_delay) - window_crossings + 1 &&
                     behind <= NUM_BCIDS / 2 - 1) begin
          events[PC_LATE_MAPS] = 1'b1;
          mode = MODE_LATE;
        end else begin
          events[PC_HEADERS] = 1'b1;
          if (word.data[0] || word.data[2]) events[PC_FLAGGED] = 1'b1;
          open_valid = 1'b1;
          open_xing  = xing;
          open_map   = '0;
          mode       = MODE_TAKE;
        end
      end else if (word.ctrl) begin
        events[PC_PROTOCOL] = 1'b1;
        mode = MODE_PROTOCOL;
      end
    endfunction

    // One cycle: the port word and settings of this cycle, and the time base
    // and decision bundle of this cycle. Returns the counter events.
    function events_t step(port_word_t port, bit enable, tt_time_t time_now, tt_dec_t dec);
      events_t    events = '0;
      port_word_t word;
      int         time_xing;

      for (int age = PIPE_DEPTH - 1; age > 0; age--) pipe[age] = pipe[age-1];
      pipe[0]           = port;
      pipe[1].ofs_col   = port.ofs_col;
      pipe[1].ofs_row   = port.ofs_row;
      pipe[1].ofs_bc    = port.ofs_bc;
      pipe[1].use_error = port.use_error;
      word              = pipe[PIPE_DEPTH-1];
      now++;

      if (time_now.cycle == 0) closes = 0;

      // Window maps as they stand at the start of cycle 0
      if (time_now.cycle == 0 && !time_now.bc_reset) begin
        window_armed = dec.start;
        window = '0;
        if (dec.start && dec.plane_en[0]) begin
          window = crossing_map(dec.xing);
          if (dec.window_two) window |= crossing_map(wrap_bcid(dec.xing + 1));
        end
      end

      // Snapshot rows in the write cycles after the close
      if (snap_valid && time_now.cycle >= WRITE_CYCLE && !time_now.bc_reset) begin
        // Row 0 is in the slot from its own write on, also while the valid
        // bit still stands for an earlier map of the crossing.
        snap_writes++;
        if (snap_writes == 1) begin
          ring[snap_xing%RING_SLOTS][RING_ROW_W-1:0] = snap_map[RING_ROW_W-1:0];
        end else begin
          ring[snap_xing%RING_SLOTS][NUM_BINS-1:RING_ROW_W] = snap_map[NUM_BINS-1:RING_ROW_W];
          ring_valid[snap_xing%RING_SLOTS]                  = 1'b1;
          snap_valid                                        = 1'b0;
          if (trace) $display("model %0d: ring write of %0d", now, snap_xing);
          ring_writes++;
        end
      end

      // Bunch-crossing reset, retirement and slot clearing
      if (time_now.bc_reset) begin
        foreach (ring_valid[slot]) ring_valid[slot] = 1'b0;
        open_valid   = 1'b0;
        open_map     = '0;
        snap_valid   = 1'b0;
        mode         = MODE_RESYNC;
        window_armed = 1'b0;
      end else begin
        if (time_now.cycle == 0) begin
          ring_valid[wrap_bcid(time_now.bcid+SPAN_AHEAD)%RING_SLOTS] = 1'b0;
          time_xing = wrap_bcid(time_now.bcid - RETIRE_BEHIND);
          if (open_valid && (open_xing == time_xing || (dec.start && open_xing == dec.xing))) begin
            if (open_xing == time_xing) retired_time++;
            else retired_decision++;
            open_valid = 1'b0;
            if (mode == MODE_TAKE) mode = MODE_LATE;
          end
          if (snap_valid && (snap_xing == time_xing || (dec.start && snap_xing == dec.xing))) begin
            if (snap_xing == time_xing) retired_snap++;
            snap_valid = 1'b0;
          end
        end
        if (time_now.cycle == 2 && dec.active) ring_valid[dec.xing%RING_SLOTS] = 1'b0;
      end

      // Plane disabled or lock lost in the word's port cycle
      if (!enable) begin
        open_valid = 1'b0;
        open_map   = '0;
        snap_valid = 1'b0;
        mode       = MODE_RESYNC;
      end
      if (!word.locked) mode = MODE_RESYNC;

      // Word checks in their order
      if (word.valid && word.locked && enable) begin
        if (passed_once && now - last_pass < RATE_GAP) begin
          events[PC_RATE] = 1'b1;
        end else begin
          bit idle = word.ctrl && word.data[31:30] == 0;
          passed_once = 1'b1;
          last_pass   = now;
          if (word.error) begin
            events[PC_DECODE] = 1'b1;
          end else if (time_now.hold || time_now.bc_reset) begin
            if (!idle) events[PC_RESYNC] = 1'b1;
          end else if (!idle) begin
            take_word(word, time_now, dec, events);
          end
        end
      end

      for (int index = 0; index < NUM_PLANE_COUNTS; index++) totals[index] += events[index];
      return events;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                 clk;
  logic                                 rst_n;
  logic                                 plane_valid;
  logic          [          WORD_W-1:0] plane_data;
  logic                                 plane_ctrl;
  logic                                 plane_error;
  logic                                 plane_locked;
  logic                                 enable;
  logic                                 use_error;
  tt_plane_cfg_t                        plane_cfg;
  tt_time_t                             time_base;
  tt_dec_t                              dec;
  map_t                                 window;
  logic          [NUM_PLANE_COUNTS-1:0] count;

  dmp_tt_plane u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (plane_valid),
      .i_data     (plane_data),
      .i_ctrl     (plane_ctrl),
      .i_error    (plane_error),
      .i_locked   (plane_locked),
      .i_enable   (enable),
      .i_use_error(use_error),
      .i_cfg      (plane_cfg),
      .i_time     (time_base),
      .i_dec      (dec),
      .o_window   (window),
      .o_count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------
  plane_model model;
  longint     cycle_index;
  int         errors;
  string      test;

  // time base and decisions, as the issue unit keeps them
  int         tb_cycle;
  int         tb_bcid;
  int         xing_index;
  int         first_decision;
  int         hold_xings;
  bit         hold_running;
  bit         bc_reset_now;
  tt_dec_t    dec_now;

  // settings
  int         set_trig_delay;
  int         set_window;
  bit         set_enable;
  bit         set_use_error;
  int         set_ofs_col;
  int         set_ofs_row;
  int         set_ofs_bc;
  bit         set_locked;

  // link schedule
  link_word_t schedule        [longint];
  longint     link_at;
  longint     bc_reset_at;

  // figures
  longint     windows_checked;
  longint     windows_set;
  longint     count_cycles;
  longint     decisions;

  initial begin
    wait (cycle_index >= longint'(WATCHDOG_CYCLES));
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  function automatic tt_dec_t capture(int bcid, bit decide);
    tt_dec_t bundle;
    bundle            = '0;
    bundle.start      = decide;
    bundle.active     = decide;
    bundle.xing       = bcid_t'(wrap_bcid(bcid - set_trig_delay));
    bundle.window_two = (set_window == 2);
    bundle.plane_en   = NUM_PLANES_MAX'(set_enable);
    bundle.road_x     = ROAD_W'(ROAD_RESET);
    bundle.road_y     = ROAD_W'(ROAD_RESET);
    bundle.min_planes = PLANE_COUNT_W'(1);
    bundle.trig_delay = TRIG_DELAY_W'(set_trig_delay);
    return bundle;
  endfunction

  // The first cycle after reset or a bunch-crossing reset is cycle 0 of
  // crossing 0, whose bundle carries no decision.
  function automatic void restart_time(bit after_bc_reset);
    tb_cycle       = 0;
    tb_bcid        = 0;
    xing_index     = 0;
    first_decision = after_bc_reset ? 2 * set_trig_delay + set_window : 1;
    hold_xings     = set_trig_delay + set_window;
    hold_running   = after_bc_reset;
    dec_now        = capture(0, 1'b0);
  endfunction

  function automatic void advance_time();
    if (bc_reset_now) begin
      restart_time(1'b1);
    end else if (tb_cycle == LAST_CYCLE) begin
      tb_cycle = 0;
      tb_bcid  = wrap_bcid(tb_bcid + 1);
      xing_index++;
      if (hold_running && xing_index >= hold_xings) hold_running = 1'b0;
      dec_now = capture(tb_bcid, xing_index >= first_decision);
    end else begin
      tb_cycle++;
      dec_now.start = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Words
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] header_word(int kind, int bcid, bit overflow = 0, bit drop = 0);
    bit [31:0] data;
    data        = $urandom;
    data[31:30] = 2'(kind);
    data[29:18] = 12'(wrap_bcid(bcid));
    data[2]     = drop;
    data[0]     = overflow;
    return data;
  endfunction

  function automatic bit [31:0] record_word(int sector, int dcol, int grow, int pattern,
                                            bit error = 0);
    bit [31:0] data;
    data        = $urandom;
    data[31:30] = 2'(sector);
    data[29:24] = 6'(dcol);
    data[23:18] = 6'(grow);
    data[17:10] = 8'(pattern);
    data[0]     = error;
    return data;
  endfunction

  // Queue a word on the link, gap cycles before the next one.
  function automatic void send(bit [31:0] data, bit ctrl, bit error = 0, int gap = RATE_GAP);
    if (link_at <= cycle_index) link_at = cycle_index + 1;
    schedule[link_at] = '{data: data, ctrl: ctrl, error: error};
    link_at += gap;
  endfunction

  // Header of crossing xing as the block counts it, so the offset is undone.
  function automatic void send_header(int xing, int kind = 1, bit overflow = 0, bit drop = 0,
                                      int gap = RATE_GAP);
    send(header_word(kind, xing - set_ofs_bc, overflow, drop), 1'b1, 1'b0, gap);
  endfunction

  function automatic void send_record(int sector, int dcol, int grow, int pattern, bit error = 0,
                                      int gap = RATE_GAP);
    send(record_word(sector, dcol, grow, pattern, error), 1'b0, 1'b0, gap);
  endfunction

  // A header in the next cycle to be driven, ahead of the link queue
  function automatic void send_first(int xing);
    schedule[cycle_index] = '{data: header_word(1, xing - set_ofs_bc), ctrl: 1'b1, error: 1'b0};
    if (link_at < cycle_index + RATE_GAP) link_at = cycle_index + RATE_GAP;
  endfunction

  function automatic void send_random_record(int gap = RATE_GAP);
    send_record($urandom_range(3), $urandom_range(63), $urandom_range(63), $urandom_range(255, 1),
                ($urandom_range(19) == 0), gap);
  endfunction

  function automatic void send_idle(int gap = RATE_GAP);
    send(header_word(0, $urandom), 1'b1, 1'b0, gap);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task automatic run_cycle();
    port_word_t port;
    events_t    expected;
    link_word_t word;
    bit         has_word;

    @(negedge clk);
    rst_n    = 1'b1;
    has_word = schedule.exists(cycle_index);
    if (has_word) begin
      word = schedule[cycle_index];
      schedule.delete(cycle_index);
    end
    bc_reset_now       = (bc_reset_at == cycle_index);

    plane_valid        = has_word;
    plane_data         = has_word ? word.data : $urandom;
    plane_ctrl         = has_word ? word.ctrl : 1'($urandom);
    plane_error        = has_word ? word.error : 1'($urandom);
    plane_locked       = set_locked;
    enable             = set_enable;
    use_error          = set_use_error;
    plane_cfg.ofs_col  = ofs_col_t'(set_ofs_col);
    plane_cfg.ofs_row  = ofs_row_t'(set_ofs_row);
    plane_cfg.ofs_bc   = ofs_bc_t'(set_ofs_bc);
    time_base.cycle    = cycle_t'(tb_cycle);
    time_base.bcid     = bcid_t'(tb_bcid);
    time_base.bc_reset = bc_reset_now;
    time_base.hold     = hold_running || bc_reset_now;
    dec                = dec_now;

    @(posedge clk);
    port.valid     = has_word;
    port.data      = word.data;
    port.ctrl      = word.ctrl;
    port.error     = word.error;
    port.locked    = set_locked;
    port.ofs_col   = set_ofs_col;
    port.ofs_row   = set_ofs_row;
    port.ofs_bc    = set_ofs_bc;
    port.use_error = set_use_error;
    expected       = model.step(port, set_enable, time_base, dec);

    count_cycles++;
    if (count !== NUM_PLANE_COUNTS'(expected)) begin
      error_at($sformatf("counter events %b, expected %b", count, expected));
    end
    if (tb_cycle == 0 && dec.start) decisions++;
    if (model.window_armed && dec.active && !bc_reset_now && tb_cycle >= READY_CYCLE) begin
      windows_checked++;
      if (tb_cycle == READY_CYCLE && model.window != '0) windows_set++;
      if (window !== map_t'(model.window)) begin
        error_at($sformatf(
                 "window of crossing %0d differs in %0d bins, first bin %0d seen %0d",
                 dec.xing,
                 $countones(
                     window ^ map_t'(model.window)
                 ),
                 first_difference(
                     window, model.window
                 ),
                 window[first_difference(
                     window, model.window
                 )]
                 ));
      end
    end

    advance_time();
    cycle_index++;
  endtask

  function automatic int first_difference(map_t seen, bins_t expected);
    for (int index = 0; index < NUM_BINS; index++) begin
      if (seen[index] !== expected[index]) return index;
    end
    return -1;
  endfunction

  function automatic void error_at(string message);
    errors++;
    if (errors <= ERROR_LIMIT) begin
      $error("cycle %0d crossing %0d.%0d: %s", cycle_index, tb_bcid, tb_cycle, message);
    end
  endfunction

  task automatic run(int cycles);
    repeat (cycles) run_cycle();
  endtask

  task automatic run_crossings(int crossings);
    repeat (crossings * CYCLES_PER_XING) run_cycle();
  endtask

  // Run up to the given cycle of the crossing.
  task automatic run_to_cycle(int target);
    while (tb_cycle != target) run_cycle();
  endtask

  task automatic drain_link();
    while (link_at > cycle_index) run_cycle();
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    schedule.delete();
    link_at     = 0;
    bc_reset_at = -1;
    model.reset();
    restart_time(1'b0);
  endtask

  function automatic void default_settings();
    set_trig_delay = TRIG_DELAY_RESET;
    set_window     = WINDOW_RESET;
    set_enable     = 1'b1;
    set_use_error  = 1'b0;
    set_ofs_col    = 0;
    set_ofs_row    = 0;
    set_ofs_bc     = 0;
    set_locked     = 1'b1;
  endfunction

  // A crossing's header and records, sent from the current cycle on.
  function automatic void send_crossing(int xing, int records, bit flagged = 0);
    send_header(xing, 1, flagged, 1'b0);
    repeat (records) send_random_record();
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every word check and mode, one case after the other.
  task automatic test_words();
    int header_offsets[] = '{
        16,
        17,
        18 + $urandom_range(100),
        NUM_BCIDS / 2 - 1,
        NUM_BCIDS / 2,
        NUM_BCIDS / 2 + 1,
        NUM_BCIDS / 2 + 2,
        -NUM_BCIDS / 2 + 1,
        -set_trig_delay,
        -set_trig_delay + set_window,
        -set_trig_delay + set_window - 1,
        0
    };
    run_crossings(3);
    send_record(0, 1, 2, 8'hff);
    send_header(tb_bcid + 1);
    send_record(0, 1, 2, 8'h0f);
    send_record(1, 5, 10, 8'h81, 1'b1);
    send_idle();
    send_header(tb_bcid + 2, 1, 1'b1, 1'b0);
    send_record(2, 7, 33, 8'h40);
    send_header(tb_bcid + 2, 1, 1'b0, 1'b1);
    send_record(3, 63, 63, 8'h80, 1'b0, 1);
    send_record(3, 62, 63, 8'h01, 1'b0, 2);
    send_record(3, 61, 63, 8'h02, 1'b0, 3);
    send(record_word(0, 0, 0, 8'hff), 1'b0, 1'b1);
    send(header_word(0, 0), 1'b1, 1'b1);
    send_record(0, 3, 3, 8'h10);
    drain_link();
    run_crossings(2);

    // type-2 and type-3 headers and records behind them
    send_header(tb_bcid, 2);
    send_random_record();
    send_header(tb_bcid, 3);
    send_random_record();
    send_header(tb_bcid + 1);
    send_random_record();
    drain_link();
    run_crossings(2);

    // Headers at the edges of the span and of the late check, each acting
    // in cycle 4 of the crossing it was sent in, then a record behind it
    foreach (header_offsets[index]) begin
      drain_link();
      run_to_cycle(0);
      send_header(tb_bcid + header_offsets[index]);
      send_random_record();
    end
    drain_link();
    run_crossings(2);

    // lock lost with a word and without
    send_header(tb_bcid + 1);
    send_random_record();
    drain_link();
    set_locked = 1'b0;
    send_random_record();
    run(6);
    set_locked = 1'b1;
    send_random_record();
    send_header(tb_bcid + 1);
    send_random_record();
    drain_link();

    // disabled plane with its words
    set_enable = 1'b0;
    send_header(tb_bcid + 1);
    send_random_record();
    drain_link();
    run(5);
    set_enable = 1'b1;
    send_random_record();
    send_header(tb_bcid + 1);
    send_random_record();
    drain_link();
    run_crossings(set_trig_delay + 4);

    // USE_ERROR set for a while
    set_use_error = 1'b1;
    send_header(tb_bcid);
    send_record(1, 1, 1, 8'h33, 1'b1);
    send_record(1, 9, 9, 8'hcc, 1'b0);
    drain_link();
    set_use_error = 1'b0;
    run_crossings(set_trig_delay + 4);
  endtask

  // Records of one crossing at the matrix edges, with offsets that push
  // pixels off the matrix.
  task automatic test_offsets();
    int cols[] = '{0, 1, 15, 16, -1, -2, -16, 511, 510, -511, -512, 255, 3};
    int rows[] = '{0, 1, 3, 15, -1, -3, -4, -16, 255, 254, -256, 252, 13};
    for (int round = 0; round < 60; round++) begin
      set_ofs_col = cols[$urandom_range(cols.size()-1)];
      set_ofs_row = rows[$urandom_range(rows.size()-1)];
      set_ofs_bc  = $urandom_range(6) - 3;
      if ($urandom_range(3) == 0) set_ofs_col = $urandom_range(1023) - 512;
      if ($urandom_range(3) == 0) set_ofs_row = $urandom_range(511) - 256;
      set_use_error = $urandom_range(1);
      send_header(tb_bcid + 1);
      repeat (4) begin
        int sector = $urandom_range(1) ? 0 : 3;
        int dcol = $urandom_range(1) ? 0 : 63;
        int grow = $urandom_range(1) ? 0 : 63;
        if ($urandom_range(2) == 0) begin
          sector = $urandom_range(3);
          dcol   = $urandom_range(63);
          grow   = $urandom_range(63);
        end
        send_record(sector, dcol, grow, $urandom_range(255, 1), ($urandom_range(3) == 0));
      end
      // an offset change while a record is in the pipeline
      run($urandom_range(20, 8));
      if ($urandom_range(1)) set_ofs_col = $urandom_range(1023) - 512;
      drain_link();
      run_crossings($urandom_range(3));
    end
    set_ofs_col = 0;
    set_ofs_row = 0;
    set_ofs_bc  = 0;
    run_crossings(set_trig_delay + 4);
  endtask

  // Closes at the link's full rate, so that three crossings close in one
  // crossing's time beside the decision reads.
  task automatic test_port();
    for (int round = 0; round < 200; round++) begin
      int xing = tb_bcid + $urandom_range(3);
      run($urandom_range(11));
      case ($urandom_range(
          2
      ))
        0: begin
          // header-only crossings
          repeat (4) send_header(xing++);
        end
        1: begin
          // a record behind every header
          repeat (4) begin
            send_header(xing++);
            send_random_record();
          end
        end
        default: begin
          repeat (6) begin
            send_header(xing++);
            if ($urandom_range(1)) send_random_record();
          end
        end
      endcase
      send_header(xing);
      drain_link();
      if ($urandom_range(3) == 0) set_window = $urandom_range(1, 2);
    end
    run_crossings(set_trig_delay + 4);
  endtask

  // A map of crossing N + 16, the span's far edge, opened, filled and closed
  // inside crossing N, so that its ring write follows that crossing's slot
  // clear of N + 16.
  task automatic test_span_edge();
    for (int round = 0; round < 24; round++) begin
      longint set_before;
      int     xing;
      set_window = (round % 2) + 1;
      run_crossings(2);
      run_to_cycle(LAST_CYCLE - RX_LATENCY);
      xing = tb_bcid + 1 + SPAN_AHEAD;
      send_header(xing);
      send_record($urandom_range(3), $urandom_range(63), $urandom_range(63), $urandom_range(255, 1
                  ));
      send_header(xing + 1, 1, 1'b0, 1'b0, RATE_GAP + (round / 2) % 4);
      drain_link();
      set_before = windows_set;
      run_crossings(SPAN_AHEAD + set_trig_delay + 2);
      if (windows_set != set_before + set_window) begin
        error_at($sformatf(
                 "%0d windows set by the map of crossing %0d, expected %0d",
                 windows_set - set_before,
                 wrap_bcid(
                     xing
                 ),
                 set_window
                 ));
      end
    end
  endtask

  // One track, then more than 4,096 quiet crossings, and a late header after
  // a gap of just under 4,096 crossings.
  task automatic test_retire();
    longint set_before;
    int     first;

    set_trig_delay = 40;
    set_window     = 2;
    run_crossings(5);
    first = tb_bcid + 1;
    send_header(first);
    send_record(1, 20, 30, 8'hff);
    send_record(2, 40, 10, 8'h11);
    drain_link();
    run_crossings(set_trig_delay + 4);
    if (model.retired_decision == 0) error_at("open map not retired at its decision");
    set_before = windows_set;
    run_crossings(NUM_BCIDS + 100);
    if (windows_set != set_before) begin
      error_at($sformatf("%0d windows set after the only track", windows_set - set_before));
    end

    // second track, a gap of 4,096 minus a few crossings, then headers
    first = tb_bcid + 1;
    send_header(first);
    send_record(0, 5, 5, 8'h0f);
    drain_link();
    run_crossings(NUM_BCIDS - 6 - (tb_bcid - first));
    set_before = windows_set;
    send_header(tb_bcid + 1);
    send_header(tb_bcid - set_trig_delay - 1);
    send_random_record();
    send_header(tb_bcid + 2);
    drain_link();
    run_crossings(set_trig_delay + 20);
    if (windows_set != set_before) begin
      error_at($sformatf("%0d windows set by a map from before the gap", windows_set - set_before));
    end

    // maps of crossings that TRIG_DELAY skips, retired by time 97 crossings
    // later: left open, waiting for its ring write, and closed 110 and 120
    // crossings after its crossing, then no map of theirs 4,096 crossings later
    for (int round = 0; round < 4; round++) begin
      set_trig_delay = 96;
      run_crossings(100);
      first = wrap_bcid(tb_bcid - 60);
      send_header(first);
      send_record(3, 10, 50, 8'h3c);
      drain_link();
      set_trig_delay = 40;
      run_crossings(30);
      set_before = windows_set;
      if (round == 1) begin
        while (!(tb_bcid == wrap_bcid(first + RETIRE_BEHIND - 1) && tb_cycle == 6)) run_cycle();
        send_header(tb_bcid + 1);
      end
      if (round >= 2) begin
        while (tb_bcid != wrap_bcid(first + ((round == 2) ? 110 : 120))) run_cycle();
        send_header(tb_bcid + 1);
      end
      run_crossings(NUM_BCIDS);
      if (windows_set != set_before) begin
        error_at($sformatf(
                 "%0d windows set by a map of a crossing never decided", windows_set - set_before));
      end
    end
    if (model.retired_time == 0 || model.retired_snap == 0) begin
      error_at("no open map and snapshot retired by time");
    end
  endtask

  // Crossings never decided after TRIG_DELAY is lowered, and a plane disabled
  // and enabled again, followed by the crossings that share their slots.
  task automatic test_time_clear();
    longint set_before;

    set_trig_delay = 96;
    set_window = 1;
    run_crossings(100);
    repeat (150) begin
      send_header(tb_bcid + 1);
      send_random_record();
      drain_link();
      run_to_cycle(0);
    end
    set_trig_delay = 40;
    run_crossings(45);
    set_before = windows_set;
    run_crossings(150);
    if (windows_set != set_before) begin
      error_at($sformatf(
               "%0d windows set by slots of crossings never decided", windows_set - set_before));
    end

    set_window = 2;
    repeat (60) begin
      send_header(tb_bcid + $urandom_range(3));
      send_random_record();
      send_random_record();
      drain_link();
      run_to_cycle(0);
    end
    set_enable = 1'b0;
    run_crossings(3);
    set_enable = 1'b1;
    run_crossings(50);
    set_before = windows_set;
    run_crossings(150);
    if (windows_set != set_before) begin
      error_at($sformatf(
               "%0d windows set after the plane was enabled again", windows_set - set_before));
    end
  endtask

  // Bunch-crossing resets under traffic, in every cycle of a crossing.
  task automatic test_bc_reset();
    for (int round = 0; round < 24; round++) begin
      set_trig_delay = $urandom_range(2, 12);
      set_window = $urandom_range(1, 2);
      repeat ($urandom_range(
          30, 10
      )) begin
        random_crossing(60);
        run_to_cycle(0);
        run_cycle();
        run_to_cycle(0);
      end
      bc_reset_at = cycle_index + 1 + (round % CYCLES_PER_XING);
      repeat (3 * set_trig_delay + 8) begin
        random_crossing(70);
        run_cycle();
        run_to_cycle(0);
      end
    end
  endtask

  // Traffic across the BCID wrap, with crossing offsets either way.
  task automatic test_wrap();
    set_trig_delay = 20;
    run_crossings(NUM_BCIDS - 60);
    for (int xing = 0; xing < 140; xing++) begin
      if (xing % 20 == 0) set_ofs_bc = $urandom_range(8) - 4;
      random_crossing(90);
      run_cycle();
      run_to_cycle(0);
    end
    run_crossings(set_trig_delay + 4);
  endtask

  // Random traffic of one crossing, queued in cycle 0 when the link has room.
  function automatic void random_crossing(int occupancy);
    int pick;
    int xing;
    int limit = set_trig_delay - set_window;
    if (link_at > cycle_index + CYCLES_PER_XING) return;
    if ($urandom_range(99) >= occupancy) return;
    pick = $urandom_range(99);
    if (pick < 78) xing = tb_bcid - $urandom_range((limit > 1) ? limit - 1 : 0);
    else if (pick < 86) xing = tb_bcid - limit - $urandom_range(1, 6);
    else if (pick < 92) xing = tb_bcid + $urandom_range(1, 16);
    else if (pick < 97) xing = tb_bcid + 17 + $urandom_range(40);
    else xing = $urandom;
    send_header(xing, 1, ($urandom_range(9) == 0), ($urandom_range(9) == 0), ($urandom_range(40
                ) == 0) ? $urandom_range(1, 3) : RATE_GAP + $urandom_range(1));
    repeat ($urandom_range(
        4
    )) begin
      case ($urandom_range(
          39
      ))
        0: send(header_word(2 + $urandom_range(1), $urandom), 1'b1);
        1, 2: send_idle();
        3: send(record_word(0, 0, 0, 1), 1'b0, 1'b1);
        4: send_random_record($urandom_range(1, 3));
        default: send_random_record();
      endcase
    end
  endfunction

  // Random traffic with every error kind and settings changed under traffic.
  task automatic test_random(int crossings);
    for (int xing = 0; xing < crossings; xing++) begin
      random_crossing(75);
      case ($urandom_range(
          399
      ))
        0: set_trig_delay = $urandom_range(2, 96);
        1: set_trig_delay = $urandom_range(2, 12);
        2: set_window = $urandom_range(1, 2);
        3: set_enable = !set_enable;
        4: set_use_error = !set_use_error;
        5: set_ofs_col = $urandom_range(1023) - 512;
        6: set_ofs_row = $urandom_range(511) - 256;
        7: set_ofs_bc = $urandom_range(8) - 4;
        8: bc_reset_at = cycle_index + $urandom_range(1, 24);
        9, 10: begin
          set_locked = 1'b0;
          run($urandom_range(1, 30));
          set_locked = 1'b1;
        end
        11: begin
          set_ofs_col = 0;
          set_ofs_row = 0;
        end
        default: ;
      endcase
      if (!set_enable && $urandom_range(5) == 0) set_enable = 1'b1;
      run_cycle();
      run_to_cycle($urandom_range(1) ? 0 : $urandom_range(11));
      run_to_cycle(0);
    end
    set_enable = 1'b1;
    run_crossings(set_trig_delay + 4);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int crossings;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 4000;
    void'($urandom(seed));
    $display("test %s seed %0d", test, seed);

    rst_n = 1'b0;
    model = new();
    if ($test$plusargs("trace")) model.trace = 1'b1;
    cycle_index = 0;
    errors = 0;
    windows_checked = 0;
    windows_set = 0;
    count_cycles = 0;
    decisions = 0;
    plane_valid = 1'b0;
    plane_data = '0;
    plane_ctrl = 1'b0;
    plane_error = 1'b0;
    default_settings();
    plane_locked = 1'b1;
    enable = 1'b1;
    use_error = 1'b0;
    plane_cfg = '0;
    time_base = '0;
    dec = '0;
    do_reset();

    case (test)
      "words": test_words();
      "offsets": test_offsets();
      "port": test_port();
      "span_edge": test_span_edge();
      "retire": test_retire();
      "time_clear": test_time_clear();
      "bc_reset": test_bc_reset();
      "wrap": test_wrap();
      "random": test_random(crossings);
      "reset": begin
        // a word, then a word and a bunch-crossing reset, in the first
        // cycle after a reset in mid-traffic
        test_random(crossings / 2);
        do_reset();
        send_first(tb_bcid + 1);
        test_random(crossings / 4);
        do_reset();
        bc_reset_at = cycle_index;
        send_first(tb_bcid + 1);
        test_random(crossings / 4);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    run_crossings(2);

    $display("cycles %0d, decisions %0d, windows checked %0d cycles, %0d with bins set",
             count_cycles, decisions, windows_checked, windows_set);
    $display("snapshots %0d, ring writes %0d, retired at decision %0d, by time %0d and %0d",
             model.snaps, model.ring_writes, model.retired_decision, model.retired_time,
             model.retired_snap);
    $display("events: headers %0d records %0d late_records %0d late_maps %0d span_maps %0d",
             model.totals[PC_HEADERS], model.totals[PC_RECORDS], model.totals[PC_LATE_RECORDS],
             model.totals[PC_LATE_MAPS], model.totals[PC_SPAN_MAPS]);
    $display("events: protocol %0d decode %0d rate %0d resync %0d flagged %0d",
             model.totals[PC_PROTOCOL], model.totals[PC_DECODE], model.totals[PC_RATE],
             model.totals[PC_RESYNC], model.totals[PC_FLAGGED]);
    $display("type-1 headers in one crossing: at most %0d", model.closes_max);
    if (test == "port" && model.closes_max < 3) error_at("never three closes in one crossing");
    if (test inside {"words", "random"}) begin
      foreach (model.totals[index]) begin
        if (model.totals[index] == 0) error_at($sformatf("counter event %0d never seen", index));
      end
    end
    if (windows_set == 0 && test != "retire" && test != "time_clear") begin
      error_at("no window with bins set");
    end
    errors += int'(model.model_errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
