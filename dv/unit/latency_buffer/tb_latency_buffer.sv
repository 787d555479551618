// =============================================================================
// tb_latency_buffer.sv : unit testbench of the latency buffer
// =============================================================================

module tb_latency_buffer;
  import dmp_pkg::*;

`ifdef DMP_SMALL_BUILD
  parameter bit SMALL = 1'b1;
`else
  parameter bit SMALL = 1'b0;
`endif

  localparam build_e BUILD = SMALL ? BUILD_SMALL : BUILD_LARGE;
  localparam int INDEX_DEPTH = build_index_depth(BUILD);
  localparam int RING_DEPTH = build_ring_depth(BUILD);
  localparam int EVICT_DIST = INDEX_DEPTH - 8;
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int MAX_ERRORS = 20;
  localparam int QUEUE_DEPTH = 16;
  localparam int HOLD_HISTORY = 4;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Records of one crossing are sent back to back, so each crossing is a
  // range of the list of sent records. A crossing read back must give an
  // in-order subset of its range, all of it unless its overflow bit is set.
  class lb_model;
    entry_t sent               [$];
    int     first[int];
    int     count[int];
    mode_e  mode[int];
    xing_t  xing[int];
    longint stream_sent;
    longint stream_popped;
    longint trig_popped;
    longint off_sent;
    int     evicted_answers;
    int     descriptors;
    int     trig_overflow_seen;

    function new();
      stream_sent        = 0;
      stream_popped      = 0;
      trig_popped        = 0;
      off_sent           = 0;
      evicted_answers    = 0;
      descriptors        = 0;
      trig_overflow_seen = 0;
    endfunction

    function void open(int seq, xing_t x, mode_e m);
      first[seq] = sent.size();
      count[seq] = 0;
      mode[seq]  = m;
      xing[seq]  = x;
    endfunction

    function void add(int seq, entry_t e);
      if (mode[seq] == MODE_OFF) begin
        off_sent++;
        return;
      end
      sent.push_back(e);
      count[seq]++;
      if (mode[seq] == MODE_STREAM) stream_sent++;
    endfunction

    // Returns an error text, empty when the descriptor is right. A crossing
    // may be gone before its eviction when it was streamed or skipped by a
    // stream request.
    function string check_desc(int seq, read_desc_t desc, int wm, int skipped_to);
      descriptors++;
      if (desc.xing != xing[seq])
        return $sformatf("descriptor for seq %0h, expected %0d", desc.xing.seq, seq);
      if (desc.evicted) begin
        evicted_answers++;
        if (desc.count != 0) return $sformatf("evicted seq %0d with count %0d", seq, desc.count);
        if (wm - seq < EVICT_DIST && seq >= skipped_to && mode[seq] != MODE_STREAM)
          return $sformatf("seq %0d evicted at watermark %0d", seq, wm);
        return "";
      end
      if (int'(desc.count) > count[seq])
        return $sformatf("seq %0d count %0d, only %0d sent", seq, desc.count, count[seq]);
      if (!desc.overflow && int'(desc.count) != count[seq])
        return $sformatf(
            "seq %0d count %0d, %0d sent and no overflow", seq, desc.count, count[seq]
        );
      if (desc.overflow && mode[seq] == MODE_TRIGGERED) trig_overflow_seen++;
      return "";
    endfunction

    // position is where the search of this read goes on
    function string check_record(int seq, entry_t e, inout int position);
      int last;
      last = first[seq] + count[seq];
      while (position < last && sent[position] != e) position++;
      if (position >= last) return $sformatf("record %h not expected in seq %0d", e, seq);
      position++;
      if (mode[seq] == MODE_STREAM) stream_popped++;
      else trig_popped++;
      return "";
    endfunction
  endclass

  // trigger of the testbench matcher
  typedef struct {
    int seq;
    int first;
    int last;
  } trigger_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                    clk;
  logic                    rst_n;
  mode_bcast_t             mode;
  cfg_t                    cfg;
  logic                    rec_valid;
  entry_t                  rec;
  logic                    close_valid;
  logic                    close_first;
  xing_t                   close_xing;
  logic                    hold_valid;
  seq_t                    hold_seq;
  seq_t                    wm;
  seq_t                    live;
  logic                    rq_valid;
  read_req_t               rq;
  logic                    rq_ready;
  logic                    desc_valid;
  read_desc_t              desc;
  logic                    desc_pop;
  logic                    rd_valid;
  entry_t                  rd;
  logic                    rd_pop;
  logic        [INC_W-1:0] overflow_inc;
  logic                    evict_drop;

  dmp_latency_buffer #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_mode        (mode),
      .i_cfg         (cfg),
      .i_rec_valid   (rec_valid),
      .i_rec         (rec),
      .i_close_valid (close_valid),
      .i_close_first (close_first),
      .i_close_xing  (close_xing),
      .i_hold_valid  (hold_valid),
      .i_hold_seq    (hold_seq),
      .o_wm          (wm),
      .o_live        (live),
      .i_rq_valid    (rq_valid),
      .i_rq          (rq),
      .o_rq_ready    (rq_ready),
      .o_desc_valid  (desc_valid),
      .o_desc        (desc),
      .i_desc_pop    (desc_pop),
      .o_rd_valid    (rd_valid),
      .o_rd          (rd),
      .i_rd_pop      (rd_pop),
      .o_overflow_inc(overflow_inc),
      .o_evict_drop  (evict_drop)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  lb_model  model;
  int       errors;
  longint   cycle;

  // traffic knobs, per mille
  int       rec_rate;
  int       short_rate;
  int       desc_rate;
  int       pop_rate;
  int       trig_rate;
  int       last_cycle_rate;
  bit       stall;
  bit       records_on;
  bit       writes_on;
  bit       walk_on;
  bit       hold_tight;

  // write side
  int       cur_seq;
  xing_t    cur_xing;
  int       xing_len;
  int       xing_cycle;
  int       serial;

  // triggers
  trigger_t queue                                                          [           $];
  bit       active;
  trigger_t active_trig;
  int       active_next;
  int       triggers_made;
  int       triggers_lost;
  int       triggers_served;
  int       timeouts;
  int       discarded;
  bit       hold_valid_h                                                   [HOLD_HISTORY];
  int       hold_seq_h                                                     [HOLD_HISTORY];
  int       lag_now;
  int       lag_old;
  int       lag_changed_at;
  int       live_at_change;  // windows below it may be gone after a change

  // walk and requests
  int       walk_seq;
  int       skipped_to;
  int       req_seq                                                        [           $];
  bit       req_keep                                                       [           $];
  bit       rq_fire;
  bit       rq_from_trigger;

  // readout
  int       out_seq                                                        [           $];
  int       out_left                                                       [           $];
  int       out_position                                                   [           $];
  int       out_index                                                      [           $];
  bit       out_repeat                                                     [           $];
  entry_t   first_read                                                     [int]          [$];
  int       first_count                                                    [int];
  int       repeat_reads;
  int       overlap_cycles;
  longint   overflow_total;
  longint   trig_drops;
  int       evict_pulses;
  int       max_live_lag;
  int       live_seen;
  longint   pop_cycles                                                     [           $];

  function automatic int wm_int();
    return (wm == 16'hFFFF) ? -1 : int'(wm);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) finish_test();
  endtask

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
  endtask

  function automatic int draw(int per_mille);
    return int'(($urandom % 1000) < per_mille);
  endfunction

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------
  // A trigger in crossing s reads s - latency to s - latency + window - 1.
  task automatic make_trigger(int seq);
    trigger_t trig;
    if (model.mode[seq] != MODE_TRIGGERED) return;
    if (int'(cfg.latency) > seq) return;
    triggers_made++;
    if (queue.size() >= QUEUE_DEPTH) begin
      triggers_lost++;
      return;
    end
    trig.seq   = seq;
    trig.first = seq - int'(cfg.latency);
    trig.last  = trig.first + int'(cfg.window) - 1;
    queue.push_back(trig);
  endtask

  // The tight hold releases every crossing already requested, which is
  // earlier than a matcher would.
  task automatic drive_hold();
    int low;
    int needed;
    bit any;
    any = 1'b0;
    low = 0;
    foreach (queue[i]) begin
      if (!any || queue[i].first < low) low = queue[i].first;
      any = 1'b1;
    end
    if (active) begin
      needed = hold_tight ? active_next : active_trig.first;
      if (!any || needed < low) low = needed;
      any = 1'b1;
    end
    hold_valid = any;
    hold_seq   = seq_t'(low);
    for (int i = HOLD_HISTORY - 1; i > 0; i--) begin
      hold_valid_h[i] = hold_valid_h[i-1];
      hold_seq_h[i]   = hold_seq_h[i-1];
    end
    hold_valid_h[0] = any;
    hold_seq_h[0]   = low;
  endtask

  // ---------------------------------------------------------------------------
  // Records and closes
  // ---------------------------------------------------------------------------
  task automatic open_next();
    cur_seq++;
    cur_xing = xing_next(BUILD, INDEX_DEPTH, cur_xing);
    model.open(cur_seq, cur_xing, mode_of(mode, seq_t'(cur_seq)));
    xing_cycle = 0;
    xing_len   = draw(short_rate) ? 1 + ($urandom % 11) : CYCLES_PER_XING;
  endtask

  task automatic drive_write();
    bit     do_close;
    bit     do_rec;
    bit     first;
    entry_t e;

    if (!writes_on) begin
      close_valid = 1'b0;
      rec_valid   = 1'b0;
      return;
    end

    xing_cycle++;
    do_close = (xing_cycle >= xing_len);
    do_rec   = records_on && draw(rec_rate);
    first    = do_close && do_rec && ($urandom % 2);

    // triggers anywhere in the crossing, and in its last cycle
    if (draw(trig_rate) || (do_close && draw(last_cycle_rate))) make_trigger(cur_seq);

    close_valid = do_close;
    close_first = first;
    close_xing  = xing_next(BUILD, INDEX_DEPTH, cur_xing);
    rec_valid   = do_rec;

    if (do_close && (first || !do_rec)) open_next();

    if (do_rec) begin
      e.group      = serial[11:0];
      e.pattern    = serial[19:12];
      e.fine       = serial[27:20];
      e.flag       = $urandom % 2;
      e.parity_err = $urandom % 2;
      e.merged     = $urandom % 2;
      e.stuck      = $urandom % 2;
      e.tag        = xing_tag(cur_xing);
      serial++;
      rec = e;
      model.add(cur_seq, e);
    end else begin
      rec = entry_t'($urandom);
    end

    if (do_close && !first && do_rec) open_next();
  endtask

  // ---------------------------------------------------------------------------
  // Mode changes
  // ---------------------------------------------------------------------------
  task automatic change_mode(mode_e next);
    while (mode.pending) step();
    mode.nxt     = next;
    mode.c0      = seq_t'(cur_seq + 2);
    mode.pending = 1'b1;
  endtask

  // commit once the walk and the writer are past the boundary, as the time base
  task automatic commit_mode();
    if (mode.pending && (walk_seq >= int'(mode.c0)) && (cur_seq > int'(mode.c0))) begin
      mode.cur     = mode.nxt;
      mode.pending = 1'b0;
    end
  endtask

  task automatic set_window(int latency, int window);
    lag_old        = lag_now;
    lag_now        = latency + window - 1;
    lag_changed_at = int'(cycle);
    cfg.latency    = LATENCY_W'(latency);
    cfg.window     = WINDOW_W'(window);
    live_at_change = 1 << 30;
    repeat (8) step();
    live_at_change = int'(live);
  endtask

  // ---------------------------------------------------------------------------
  // Requests: an active trigger first, then the stream walk, then the next
  // trigger whose window is closed and behind the walk
  // ---------------------------------------------------------------------------
  task automatic drive_request();
    trigger_t trig;

    // the request seen ready at the last falling edge was taken
    if (rq_fire) begin
      req_seq.push_back(int'(rq.xing.seq));
      req_keep.push_back(rq.keep);
      if (rq_from_trigger) begin
        active_next++;
        if (active_next > active_trig.last) active = 1'b0;
      end else begin
        walk_seq++;
        if (walk_seq > skipped_to) skipped_to = walk_seq;
      end
      rq_valid = 1'b0;
    end

    if (!rq_valid) begin
      // the walk may jump to the oldest live crossing after an eviction
      if (walk_seq < int'(live) && draw(500)) walk_seq = int'(live);
      while (walk_seq <= wm_int() && model.mode[walk_seq] != MODE_STREAM) walk_seq++;

      if (!active && walk_on && walk_seq <= wm_int()) begin
        // triggers of crossings before the request are discarded
        while (queue.size() != 0 && queue[0].seq < walk_seq) begin
          void'(queue.pop_front());
          discarded++;
        end
        rq_valid        = 1'b1;
        rq_from_trigger = 1'b0;
        rq.xing         = model.xing[walk_seq];
        rq.keep         = 1'b0;
      end else if (!active && queue.size() != 0 && queue[0].last <= wm_int() &&
                   queue[0].last < walk_seq) begin
        trig = queue.pop_front();
        triggers_served++;
        if (trig.first < int'(live)) begin
          timeouts++;
          if (wm_int() - trig.first < EVICT_DIST && trig.first >= skipped_to &&
              trig.first >= live_at_change && model.mode[trig.first] != MODE_STREAM)
            fail($sformatf("trigger of seq %0d timed out, live %0d, wm %0d", trig.seq, live, wm));
        end else begin
          active      = 1'b1;
          active_trig = trig;
          active_next = trig.first;
        end
      end

      if (active) begin
        rq_valid        = 1'b1;
        rq_from_trigger = 1'b1;
        rq.xing         = model.xing[active_next];
        rq.keep         = 1'b1;
      end
    end

    rq_fire = rq_valid && rq_ready;
  endtask

  // ---------------------------------------------------------------------------
  // Descriptors and records
  // ---------------------------------------------------------------------------
  task automatic drive_readout();
    string text;
    int    position;
    int    seq;

    desc_pop = 1'b0;
    rd_pop   = 1'b0;
    if (stall) return;

    if (desc_valid && draw(desc_rate)) begin
      desc_pop = 1'b1;
      pop_cycles.push_back(cycle);
      if (req_seq.size() == 0) begin
        fail("descriptor without request");
      end else begin
        seq  = req_seq[0];
        text = model.check_desc(seq, desc, wm_int(), skipped_to);
        if (text != "") fail(text);
        if (req_keep[0] && !desc.evicted) begin
          if (first_count.exists(seq)) begin
            repeat_reads++;
            if (int'(desc.count) != first_count[seq])
              fail($sformatf(
                   "seq %0d read again with %0d records, first read %0d",
                   seq,
                   desc.count,
                   first_count[seq]
                   ));
          end
        end
        if (!desc.evicted && desc.count != 0) begin
          out_seq.push_back(seq);
          out_left.push_back(int'(desc.count));
          out_position.push_back(model.first[seq]);
          out_index.push_back(0);
          out_repeat.push_back(req_keep[0] && first_count.exists(seq));
        end
        if (req_keep[0] && !desc.evicted && !first_count.exists(seq))
          first_count[seq] = int'(desc.count);
        void'(req_seq.pop_front());
        void'(req_keep.pop_front());
      end
    end

    if (rd_valid && out_seq.size() != 0 && draw(pop_rate)) begin
      rd_pop = 1'b1;
      seq = out_seq[0];
      position = out_position[0];
      text = model.check_record(seq, rd, position);
      out_position[0] = position;
      if (text != "") fail(text);
      if (model.mode[seq] != MODE_STREAM) begin
        if (!out_repeat[0]) first_read[seq].push_back(rd);
        else if (first_read[seq][out_index[0]] != rd)
          fail($sformatf("seq %0d record %0d differs from its first read", seq, out_index[0]));
      end
      out_index[0]++;
      out_left[0]--;
      if (out_left[0] == 0) begin
        void'(out_seq.pop_front());
        void'(out_left.pop_front());
        void'(out_position.pop_front());
        void'(out_index.pop_front());
        void'(out_repeat.pop_front());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counters and live crossing
  // ---------------------------------------------------------------------------
  // Every crossing that live passes must be evicted, skipped or requested by
  // a stream read, or be a triggered or off crossing past its latency rule
  // and outside the hold. The buffer decides on the hold of one or two
  // cycles before live moves.
  function automatic bit freed_in_rule(int seq);
    bit held;
    bit late;
    held = 1'b1;
    for (int i = 1; i <= 2; i++) begin
      if (!hold_valid_h[i] || seq < hold_seq_h[i]) held = 1'b0;
    end
    late = (wm_int() >= seq + lag_now) ||
           ((int'(cycle) - lag_changed_at < 8) && (wm_int() >= seq + lag_old));
    return late && !held;
  endfunction

  task automatic account();
    overflow_total += longint'(overflow_inc);
    if (evict_drop) begin
      evict_pulses++;
      if (overflow_inc == '0) fail("eviction pulse without a count");
    end
    if (wm_int() - int'(live) > max_live_lag) max_live_lag = wm_int() - int'(live);
    if (wm_int() - int'(live) >= EVICT_DIST + 4)
      fail($sformatf("live %0d lags watermark %0d", live, wm));
    if (int'(live) > wm_int() + 1) fail($sformatf("live %0d passes watermark %0d", live, wm));

    while (live_seen < int'(live)) begin
      if (!(wm_int() - live_seen >= EVICT_DIST || live_seen < skipped_to ||
            (model.mode[live_seen] != MODE_STREAM && freed_in_rule(
              live_seen
          ))))
        fail($sformatf(
             "seq %0d (mode %0d) freed early, wm %0d, hold %0d/%0d",
             live_seen,
             model.mode[live_seen],
             wm,
             hold_valid_h[2],
             hold_seq_h[2]
             ));
      live_seen++;
    end

    if (out_seq.size() >= 2 && rd_valid) overlap_cycles++;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      finish_test();
    end
    account();
    drive_write();
    commit_mode();
    drive_request();
    drive_readout();
    drive_hold();
  endtask

  task automatic run_crossings(int crossings);
    int stop;
    stop = cur_seq + crossings;
    while (cur_seq < stop) step();
  endtask

  task automatic set_traffic(int rec_per_mille, int desc_per_mille, int pop_per_mille);
    rec_rate  = rec_per_mille;
    desc_rate = desc_per_mille;
    pop_rate  = pop_per_mille;
  endtask

  // every request answered and read, and no trigger waiting
  task automatic drain_reads();
    while (rq_valid || rq_fire || req_seq.size() != 0 || out_seq.size() != 0 || desc_valid ||
           rd_valid || active || (queue.size() != 0 && !stall))
      step();
  endtask

  // Triggered and off crossings past the latency rule go at about one a
  // cycle once nothing holds them.
  task automatic check_freed_promptly(string where);
    int keep_rate;
    int keep_last;
    int closed;
    keep_rate       = trig_rate;
    keep_last       = last_cycle_rate;
    trig_rate       = 0;
    last_cycle_rate = 0;
    drain_reads();
    closed = wm_int();
    for (int i = 0; i < 2 * INDEX_DEPTH && int'(live) + lag_now <= closed; i++) step();
    if (int'(live) + lag_now <= closed)
      fail($sformatf(
           "%s: live %0d not freed at watermark %0d, lag %0d", where, live, closed, lag_now));
    trig_rate       = keep_rate;
    last_cycle_rate = keep_last;
  endtask

  // ---------------------------------------------------------------------------
  // Lookup rate
  // ---------------------------------------------------------------------------
  // Empty crossings are closed while the walk waits, then the writer stops so
  // that no index write takes the slot store port, and the walk requests them
  // back to back. Each lookup must chain on the one before and save its
  // prefetch read, which gives one descriptor a cycle. The index lookups of
  // the next request then overlap the copy of the current one, so a sector
  // drains a backlog of short crossings faster than they close.
  localparam int BURST_CROSSINGS = 24;
  localparam int LOOKUP_CYCLES = 1;

  task automatic check_lookup_rate();
    int     keep_desc;
    int     keep_pop;
    int     first;
    int     descriptors;
    longint span;

    keep_desc = desc_rate;
    keep_pop  = pop_rate;
    while (walk_seq <= wm_int() || rq_valid || rq_fire || req_seq.size() != 0 ||
           out_seq.size() != 0 || desc_valid || rd_valid)
      step();

    // closed crossings without records, then no writes
    walk_on    = 1'b0;
    records_on = 1'b0;
    run_crossings(BURST_CROSSINGS);
    writes_on = 1'b0;
    repeat (8) step();

    // back-to-back requests
    set_traffic(rec_rate, 1000, 1000);
    first   = pop_cycles.size();
    walk_on = 1'b1;
    while (walk_seq <= wm_int() || rq_valid || rq_fire || req_seq.size() != 0) step();
    drain_reads();

    descriptors = pop_cycles.size() - first;
    span        = (descriptors > 1) ? pop_cycles[$] - pop_cycles[first] : 0;
    $display("lookup rate: %0d descriptors in %0d cycles", descriptors, span + 1);
    if (descriptors < BURST_CROSSINGS)
      fail($sformatf("lookup rate: %0d descriptors for %0d requests", descriptors, BURST_CROSSINGS));
    else if (span > longint'(LOOKUP_CYCLES * (descriptors - 1)))
      fail($sformatf("lookup rate: %0d descriptors took %0d cycles, expected %0d a descriptor",
                     descriptors, span + 1, LOOKUP_CYCLES));

    writes_on  = 1'b1;
    records_on = 1'b1;
    set_traffic(rec_rate, keep_desc, keep_pop);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam int RATED = 167;  // 80 M records/s at 480 MHz
  localparam int OVERLOAD = 700;
  localparam int LIGHT = 83;

  int overflow_mark;
  int evict_mark;
  mode_e mix[5];

  initial begin
    model           = new();
    errors          = 0;
    cycle           = 0;
    serial          = 0;
    overflow_total  = 0;
    trig_drops      = 0;
    evict_pulses    = 0;
    max_live_lag    = 0;
    live_seen       = 0;
    stall           = 1'b0;
    records_on      = 1'b1;
    writes_on       = 1'b1;
    walk_on         = 1'b1;
    hold_tight      = 1'b0;
    rq_fire         = 1'b0;
    rq_from_trigger = 1'b0;
    active          = 1'b0;
    active_next     = 0;
    triggers_made   = 0;
    triggers_lost   = 0;
    triggers_served = 0;
    timeouts        = 0;
    discarded       = 0;
    repeat_reads    = 0;
    overlap_cycles  = 0;
    skipped_to      = 0;
    trig_rate       = 0;
    last_cycle_rate = 0;
    short_rate      = 20;
    lag_old         = 0;
    lag_changed_at  = 0;
    live_at_change  = 0;
    foreach (hold_valid_h[i]) begin
      hold_valid_h[i] = 1'b0;
      hold_seq_h[i]   = 0;
    end
    cfg         = '0;
    mode        = '{cur: MODE_STREAM, nxt: MODE_STREAM, c0: '0, pending: 1'b0};
    rst_n       = 1'b0;
    rec_valid   = 1'b0;
    rec         = '0;
    close_valid = 1'b0;
    close_first = 1'b0;
    close_xing  = '0;
    hold_valid  = 1'b0;
    hold_seq    = '0;
    rq_valid    = 1'b0;
    rq          = '0;
    desc_pop    = 1'b0;
    rd_pop      = 1'b0;
    cfg.latency = LATENCY_W'(100);
    cfg.window  = WINDOW_W'(1);
    lag_now     = 100;
    set_traffic(RATED, 900, 800);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // crossing 0 starts with the first cycle out of reset
    cur_seq    = 0;
    cur_xing   = '0;
    xing_cycle = 0;
    xing_len   = CYCLES_PER_XING;
    walk_seq   = 0;
    model.open(0, cur_xing, mode_of(mode, '0));

    // -------------------------------------------------------------------------
    // Stream
    // -------------------------------------------------------------------------
    $display("phase: stream at rated traffic");
    run_crossings(200);

    $display("phase: back-to-back stream requests, lookup rate");
    check_lookup_rate();

    $display("phase: stream overload");
    set_traffic(OVERLOAD, 900, 500);
    run_crossings(150);

    $display("phase: overload with the readout stalled, ring full");
    stall = 1'b1;
    run_crossings(SMALL ? 80 : 260);
    stall = 1'b0;
    set_traffic(RATED, 900, 950);
    run_crossings(SMALL ? 60 : 150);

    $display("phase: readout stalled past the index depth, stream eviction");
    stall = 1'b1;
    run_crossings(SMALL ? 240 : 800);
    stall = 1'b0;
    run_crossings(SMALL ? 100 : 150);

    $display("phase: off-mode crossings between stream ones");
    change_mode(MODE_OFF);
    run_crossings(40);
    change_mode(MODE_STREAM);
    run_crossings(100);

    // -------------------------------------------------------------------------
    // Triggered
    // -------------------------------------------------------------------------
    // No stream crossing is live from here to the mode mix, so every overflow
    // step in between is a ring drop of a triggered record.
    change_mode(MODE_TRIGGERED);
    while (mode.pending) step();
    drain_reads();
    overflow_mark = int'(overflow_total);
    evict_mark    = evict_pulses;

    $display("phase: triggered freeing, latency 1 to 4, window 1 to 4");
    set_traffic(RATED, 950, 950);
    short_rate      = 0;
    trig_rate       = 60;
    last_cycle_rate = 300;
    hold_tight      = 1'b1;
    for (int latency = 1; latency <= 4; latency++) begin
      for (int window = 1; window <= 4; window++) begin
        set_window(latency, window);
        run_crossings(20);
        check_freed_promptly($sformatf("latency %0d window %0d", latency, window));
      end
    end

    $display("phase: triggered, latency 40, window 4, overlapping windows");
    hold_tight = 1'b0;
    short_rate = 20;
    set_window(40, 4);
    trig_rate = 40;
    run_crossings(200);
    check_freed_promptly("latency 40");

    $display("phase: triggered overload with the readout stalled, ring full");
    set_window(30, 3);
    set_traffic(OVERLOAD, 950, 950);
    trig_rate = 10;
    stall     = 1'b1;
    run_crossings(SMALL ? 100 : 320);
    stall = 1'b0;
    set_traffic(LIGHT, 950, 950);
    run_crossings(60);
    check_freed_promptly("triggered overload");

    $display("phase: triggered, readout stalled past the index depth, silent eviction");
    set_window(100, 2);
    trig_rate = 15;
    stall     = 1'b1;
    run_crossings(EVICT_DIST + 60);
    stall = 1'b0;
    run_crossings(30);
    drain_reads();
    trig_drops = overflow_total - longint'(overflow_mark);
    if (evict_pulses != evict_mark) fail("eviction counted in triggered mode");
    if (model.trig_overflow_seen == 0) fail("no triggered crossing reported its overflow");
    if (timeouts == 0) fail("no trigger timed out after the silent eviction");

    // -------------------------------------------------------------------------
    // Mode mix
    // -------------------------------------------------------------------------
    $display("phase: stream, triggered, stream, off, stream with the readout stalled");
    set_window(20, 2);
    set_traffic(LIGHT, 900, 900);
    trig_rate = 40;
    mix = '{MODE_STREAM, MODE_TRIGGERED, MODE_STREAM, MODE_OFF, MODE_STREAM};
    foreach (mix[i]) begin
      stall = 1'b1;
      change_mode(mix[i]);
      run_crossings(15);
      stall = 1'b0;
      run_crossings(25);
    end

    $display("phase: off tail evicts the rest");
    records_on = 1'b0;
    change_mode(MODE_OFF);
    run_crossings(INDEX_DEPTH + 20);

    // drain
    while (walk_seq <= wm_int() || rq_valid || rq_fire || req_seq.size() != 0 ||
           out_seq.size() != 0 || desc_valid || rd_valid)
    step();
    repeat (20) step();

    $display("sent %0d stream, %0d other on, %0d off; popped %0d stream, %0d triggered",
             model.stream_sent, model.sent.size() - model.stream_sent, model.off_sent,
             model.stream_popped, model.trig_popped);
    $display("overflow %0d (%0d triggered), eviction pulses %0d, evicted answers %0d",
             overflow_total, trig_drops, evict_pulses, model.evicted_answers);
    $display("descriptors %0d, max lag %0d, repeated reads %0d, overlap cycles %0d",
             model.descriptors, max_live_lag, repeat_reads, overlap_cycles);
    $display("triggers %0d made, %0d lost, %0d served, %0d timed out, %0d discarded",
             triggers_made, triggers_lost, triggers_served, timeouts, discarded);

    // every stream record is read once or counted
    if (model.stream_sent != model.stream_popped + overflow_total - trig_drops)
      fail($sformatf(
           "stream records: %0d sent, %0d read + %0d counted",
           model.stream_sent,
           model.stream_popped,
           overflow_total - trig_drops
           ));
    if (overflow_total == 0) fail("no overflow seen");
    if (trig_drops == 0) fail("no triggered ring drop seen");
    if (evict_pulses == 0) fail("no eviction seen");
    if (model.evicted_answers == 0) fail("no evicted answer seen");
    if (repeat_reads == 0) fail("no crossing read by two triggers");
    if (overlap_cycles == 0) fail("no copy overlapped the next descriptor");
    if (model.trig_popped == 0) fail("no triggered record read");
    if (int'(live) < wm_int() - EVICT_DIST) fail("live crossing behind after the tail");

    finish_test();
  end

endmodule
