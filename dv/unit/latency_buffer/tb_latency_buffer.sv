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
  localparam int EVICT_DIST = INDEX_DEPTH - 8;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int MAX_ERRORS = 20;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Records of one crossing are sent back to back, so each crossing is a
  // range of the list of sent records. A crossing read back must give an
  // in-order subset of its range, all of it unless its overflow bit is set.
  class lb_model;
    entry_t sent            [$];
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

    function new();
      stream_sent     = 0;
      stream_popped   = 0;
      trig_popped     = 0;
      off_sent        = 0;
      evicted_answers = 0;
      descriptors     = 0;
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

    // returns an error text, empty when the descriptor is right
    function string check_desc(int seq, read_desc_t desc, int wm);
      descriptors++;
      if (desc.xing != xing[seq])
        return $sformatf("descriptor for seq %0h, expected %0d", desc.xing.seq, seq);
      if (desc.evicted) begin
        evicted_answers++;
        if (desc.count != 0) return $sformatf("evicted seq %0d with count %0d", seq, desc.count);
        if (wm - seq < EVICT_DIST) return $sformatf("seq %0d evicted at watermark %0d", seq, wm);
        return "";
      end
      if (int'(desc.count) > count[seq])
        return $sformatf("seq %0d count %0d, only %0d sent", seq, desc.count, count[seq]);
      if (!desc.overflow && int'(desc.count) != count[seq])
        return $sformatf(
            "seq %0d count %0d, %0d sent and no overflow", seq, desc.count, count[seq]
        );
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
  lb_model model;
  int      errors;
  longint  cycle;

  // traffic knobs, per mille
  int      rec_rate;
  int      short_rate;
  int      desc_rate;
  int      pop_rate;
  bit      stall;
  bit      records_on;
  bit      keep_twice;

  // write side
  int      cur_seq;
  xing_t   cur_xing;
  int      xing_len;
  int      xing_cycle;
  int      serial;

  // walk and requests
  int      walk_seq;
  int      req_seq          [$];
  bit      req_keep         [$];
  bit      repeat_done;
  bit      rq_fire;

  // readout
  int      out_seq          [$];
  int      out_left         [$];
  int      out_position     [$];
  longint  overflow_total;
  int      evict_pulses;
  int      ring_drop_cycles;
  int      max_live_lag;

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
  // Records and closes
  // ---------------------------------------------------------------------------
  task automatic open_next();
    cur_seq++;
    cur_xing = xing_next(BUILD, cur_xing);
    model.open(cur_seq, cur_xing, mode_of(mode, seq_t'(cur_seq)));
    xing_cycle = 0;
    xing_len   = draw(short_rate) ? 1 + ($urandom % 11) : CYCLES_PER_XING;
  endtask

  task automatic drive_write();
    bit     do_close;
    bit     do_rec;
    bit     first;
    entry_t e;

    xing_cycle++;
    do_close = (xing_cycle >= xing_len);
    do_rec   = records_on && draw(rec_rate);
    first    = do_close && do_rec && ($urandom % 2);

    close_valid = do_close;
    close_first = first;
    close_xing  = xing_next(BUILD, cur_xing);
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

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------
  task automatic drive_request();
    // the request seen ready at the last falling edge was taken
    if (rq_fire) begin
      req_seq.push_back(walk_seq);
      req_keep.push_back(rq.keep);
      if (rq.keep && keep_twice && !repeat_done && draw(300)) begin
        repeat_done = 1'b1;
      end else begin
        repeat_done = 1'b0;
        walk_seq++;
      end
      rq_valid = 1'b0;
    end

    if (!rq_valid) begin
      // the walk may jump to the oldest live crossing after an eviction
      if (walk_seq < int'(live) && draw(500)) walk_seq = int'(live);
      while (walk_seq <= wm_int() && model.mode[walk_seq] == MODE_OFF) walk_seq++;
      if (walk_seq <= wm_int()) begin
        rq_valid = 1'b1;
        rq.xing  = model.xing[walk_seq];
        rq.keep  = (model.mode[walk_seq] == MODE_TRIGGERED);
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

    desc_pop = 1'b0;
    rd_pop   = 1'b0;
    if (stall) return;

    if (desc_valid && draw(desc_rate)) begin
      desc_pop = 1'b1;
      if (req_seq.size() == 0) begin
        fail("descriptor without request");
      end else begin
        text = model.check_desc(req_seq[0], desc, wm_int());
        if (text != "") fail(text);
        if (!desc.evicted && desc.count != 0) begin
          out_seq.push_back(req_seq[0]);
          out_left.push_back(int'(desc.count));
          out_position.push_back(model.first[req_seq[0]]);
        end
        void'(req_seq.pop_front());
        void'(req_keep.pop_front());
      end
    end

    if (rd_valid && out_seq.size() != 0 && draw(pop_rate)) begin
      rd_pop = 1'b1;
      position = out_position[0];
      text = model.check_record(out_seq[0], rd, position);
      out_position[0] = position;
      if (text != "") fail(text);
      out_left[0]--;
      if (out_left[0] == 0) begin
        void'(out_seq.pop_front());
        void'(out_left.pop_front());
        void'(out_position.pop_front());
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counters and live crossing
  // ---------------------------------------------------------------------------
  task automatic account();
    overflow_total += longint'(overflow_inc);
    if (evict_drop) begin
      evict_pulses++;
      if (overflow_inc == '0) fail("eviction pulse without a count");
    end
    if (wm_int() - int'(live) > max_live_lag) max_live_lag = wm_int() - int'(live);
    if (wm_int() - int'(live) >= EVICT_DIST + 4)
      fail($sformatf("live %0d lags watermark %0d", live, wm));
    if (rd_valid && out_seq.size() == 0 && !stall && desc_valid == 1'b0 && req_seq.size() == 0)
      fail("record in the readout FIFO with no descriptor");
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

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam int RATED = 167;  // 80 M records/s at 480 MHz
  localparam int OVERLOAD = 700;

  initial begin
    model            = new();
    errors           = 0;
    cycle            = 0;
    serial           = 0;
    overflow_total   = 0;
    evict_pulses     = 0;
    ring_drop_cycles = 0;
    max_live_lag     = 0;
    stall            = 1'b0;
    records_on       = 1'b1;
    keep_twice       = 1'b0;
    repeat_done      = 1'b0;
    rq_fire          = 1'b0;
    short_rate       = 20;
    cfg              = '0;
    mode             = '{cur: MODE_STREAM, nxt: MODE_STREAM, c0: '0, pending: 1'b0};
    rst_n            = 1'b0;
    rec_valid        = 1'b0;
    rec              = '0;
    close_valid      = 1'b0;
    close_first      = 1'b0;
    close_xing       = '0;
    rq_valid         = 1'b0;
    rq               = '0;
    desc_pop         = 1'b0;
    rd_pop           = 1'b0;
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

    $display("phase: stream at rated traffic");
    run_crossings(200);

    $display("phase: stream overload");
    set_traffic(OVERLOAD, 900, 500);
    run_crossings(150);

    $display("phase: overload with the readout stalled, ring full");
    stall = 1'b1;
    run_crossings(SMALL ? 80 : 260);
    stall = 1'b0;
    set_traffic(RATED, 900, 950);
    run_crossings(SMALL ? 60 : 150);

    $display("phase: readout stalled past the index depth, eviction");
    stall = 1'b1;
    run_crossings(SMALL ? 240 : 800);
    stall = 1'b0;
    run_crossings(SMALL ? 100 : 150);

    $display("phase: off-mode crossings between stream ones");
    change_mode(MODE_OFF);
    run_crossings(40);
    change_mode(MODE_STREAM);
    run_crossings(100);

    $display("phase: triggered crossings read twice");
    set_traffic(83, 900, 900);
    short_rate = 0;
    change_mode(MODE_TRIGGERED);
    keep_twice = 1'b1;
    run_crossings(150);

    $display("phase: off tail evicts the triggered crossings");
    records_on = 1'b0;
    change_mode(MODE_OFF);
    run_crossings(INDEX_DEPTH + 20);

    // drain
    while (walk_seq <= wm_int() || rq_valid || rq_fire || req_seq.size() != 0 || out_seq.size() != 0 ||
           desc_valid || rd_valid)
    step();
    repeat (20) step();

    $display("sent %0d stream, %0d other on, %0d off; popped %0d stream, %0d triggered",
             model.stream_sent, model.sent.size() - model.stream_sent, model.off_sent,
             model.stream_popped, model.trig_popped);
    $display("overflow %0d, eviction pulses %0d, evicted answers %0d, descriptors %0d, max lag %0d",
             overflow_total, evict_pulses, model.evicted_answers, model.descriptors, max_live_lag);

    // every stream record is read once or counted
    if (model.stream_sent != model.stream_popped + overflow_total)
      fail($sformatf(
           "stream records: %0d sent, %0d read + %0d counted",
           model.stream_sent,
           model.stream_popped,
           overflow_total
           ));
    if (overflow_total == 0) fail("no overflow seen");
    if (evict_pulses == 0) fail("no eviction seen");
    if (model.evicted_answers == 0) fail("no evicted answer seen");
    if (int'(live) < wm_int() - EVICT_DIST) fail("live crossing behind after the tail");

    finish_test();
  end

endmodule
