// =============================================================================
// dmp_mc_tests.svh : concentrator top-level tests and targets
// =============================================================================

class dmp_mc_tests;
  localparam longint LOSSLESS_RECORDS = 1_000_000;

  dmp_mc_env env;
  dmp_mc_rng rng;
  int        target_misses;
  longint    run_cycles;
  longint    lossless_records = LOSSLESS_RECORDS;
  bit        lossless_target;
  bit        trigger_target;

  function new(dmp_mc_env env, longint seed);
    this.env = env;
    rng      = new(seed ^ 64'h4D43_5445_5354);
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 0;
    void'($value$plusargs("records=%d", lossless_records));
  endfunction

  function bit known(string name);
    case (name)
      "registers", "id_cases", "idle_close", "buffer_full", "trig_full", "outage", "type3", "chip_en",
      "window", "reset", "errors", "random", "target_trigger_id", "lossless", "lock_open", "lock_idle",
      "lock_close":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    model_check();
    case (name)
      "registers":         registers_test();
      "id_cases":          id_cases_test();
      "idle_close":        idle_close_test();
      "buffer_full":       buffer_full_test();
      "trig_full":         trig_full_test();
      "outage":            outage_test();
      "type3":             type3_test();
      "chip_en":           chip_en_test();
      "window":            window_test();
      "reset":             reset_test();
      "errors":            errors_test();
      "random":            random_test(run_cycles > 0 ? run_cycles : 120_000);
      "target_trigger_id": trigger_id_target();
      "lossless":          lossless_test();
      "lock_open":         lock_open_test();
      "lock_idle":         lock_idle_test();
      "lock_close":        lock_close_test();
      default: ;
    endcase
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Model against hand-worked fragments
  // ---------------------------------------------------------------------------
  function void model_check();
    dmp_mc_model        model;
    dmp_mc_cfg_t        cfg;
    bit [31:0]          words[$];
    bit                 ctrl[$];
    bit [31:0]          expect0[$];
    bit [31:0]          expect1[$];
    bit [31:0]          expect2[$];
    longint             t;
    dmp_mc_world        world;

    model = new();
    model.reset(0);
    cfg         = model.cfg;
    cfg.enable  = 1'b1;
    cfg.chip_en = 8'h01;
    model.set_cfg(cfg, 1);

    // three crossings, closed by 16 idle words
    words = '{chip_header_word(HDR_TRIGGER, 100, 5, 0), 32'h1111_0001, 32'h1111_0002,
              chip_header_word(HDR_TRIGGER, 101, 5, 1), 32'h1111_0003,
              chip_header_word(HDR_TRIGGER, 102, 5, 2)};
    ctrl  = '{1, 0, 0, 1, 0, 1};
    repeat (16) begin
      words.push_back(32'h0);
      ctrl.push_back(1'b1);
    end
    // a partial readout ended by a type-3 header, then a lone type-3 header
    words.push_back(chip_header_word(HDR_TRIGGER, 200, 6, 0, 8'h05));
    words.push_back(32'h2222_0001);
    words.push_back(chip_header_word(HDR_TIMEOUT, 900, 6, 0));
    words.push_back(chip_header_word(HDR_TIMEOUT, 901, 9, 0));
    ctrl.push_back(1'b1);
    ctrl.push_back(1'b0);
    ctrl.push_back(1'b1);
    ctrl.push_back(1'b1);

    t = 1;
    foreach (words[i]) begin
      bit [7:0][31:0] data;
      data    = '0;
      data[0] = words[i];
      model.step(t, 8'h01, data, {7'h0, ctrl[i]}, 8'h00, 8'hFF, 1'b0, 8'h00, 1'b0);
      t += 4;
    end

    expect0 = '{{2'd0, 5'd0, 9'h000, 12'd100, 3'd3, 1'b0}, chip_header_word(HDR_TRIGGER, 100, 2, 0),
                32'h1111_0001, 32'h1111_0002, chip_header_word(HDR_TRIGGER, 101, 1, 1), 32'h1111_0003,
                chip_header_word(HDR_TRIGGER, 102, 0, 2)};
    expect1 = '{{2'd0, 5'd0, 9'h100, 12'd200, 3'd1, 1'b0}, chip_header_word(HDR_TRIGGER, 200, 1, 0, 8'h05),
                32'h2222_0001};
    expect2 = '{{2'd0, 5'd0, 9'h100, 12'd901, 3'd0, 1'b0}};
    world   = model.chips[0].worlds[0];
    if (world.entries.size() != 3 || world.entries[0].words != expect0 || world.entries[1].words != expect1 ||
        world.entries[2].words != expect2 || world.entries[2].ids[0] != 9)
      env.fail("the model does not give the hand-worked stored fragments");
  endfunction

  // ---------------------------------------------------------------------------
  // Building blocks
  // ---------------------------------------------------------------------------
  // Waits out reset and the quiet time of the link, then sets the intake up.
  // Waits out reset and the link's RESTART handshake, then sets the intake
  // up. STATUS is read whenever the APB is free from then on.
  task start(int window = 3, int timeout = MC_TIMEOUT_RESET, int idle_close = 16, bit [7:0] chip_en = 8'hFF);
    int unsigned value;
    bit          slverr;
    longint      limit;
    env.wait_until(env.reset_to + 16);
    limit = env.cycle + 40000;
    do begin
      env.read(MC_ADDR_STATUS, value, slverr);
      if (!value[1]) env.wait_cycles(64);
    end while (!value[1] && env.cycle < limit);
    if (!value[1]) env.fail("STATUS.LINK_UP still low 40,000 cycles after reset");
    env.configure(window, timeout, idle_close);
    env.enable(chip_en);
    env.status_poll = 1'b1;
  endtask

  task manual_chips(int spacing = 4);
    foreach (env.chips[c]) begin
      env.chips[c].active    = 1'b0;
      env.chips[c].spacing   = spacing;
      env.chips[c].idle_fill = 1'b1;
    end
  endtask

  // one fragment of the given crossings into a chip's word queue
  function void fragment(int c, int id, int crossings, int records, int first_win = 0, int bcid = 100);
    for (int w = first_win; w < first_win + crossings; w++) begin
      env.chips[c].push(chip_header_word(HDR_TRIGGER, (bcid + w) % 4096, id, w), 1'b1);
      for (int r = 0; r < records; r++) env.chips[c].push(32'(rng.next()), 1'b0);
    end
  endfunction

  task wait_chips_idle(int margin = 200);
    env.wait_chips();
    env.wait_cycles(margin);
  endtask

  // waits until the first count events are built for certain
  task wait_built(int count, longint limit = 200000);
    longint start;
    start = env.cycle;
    while (env.model.built_surely(env.cycle) < count) begin
      if (env.cycle - start > limit) begin
        env.fail($sformatf("%0d events built for certain after %0d cycles, %0d awaited",
                           env.model.built_surely(env.cycle), limit, count));
        return;
      end
      env.wait_cycles(4);
    end
  endtask

  task wait_queue_empty(longint limit = 200000);
    wait_built(env.model.events.size(), limit);
  endtask

  // triggers one at a time, each accepted for certain
  task send_triggers(int first_id, int count, int gap = 20);
    for (int k = 0; k < count; k++) env.trig.at(env.cycle + 4 + k * gap, 8'(first_id + k));
    while (env.trig.busy()) env.wait_cycles(1);
  endtask

  // random register traffic alongside a run
  function void random_access(int clear_pm);
    longint start;
    int     kind;
    start = env.cycle + rng.range(1, 300);
    kind  = int'(rng.range(0, 9));
    if (kind < 4) begin
      void'(env.apb.post(1'b0, chip_count_addr(int'(rng.range(0, 7)), int'(rng.range(0, 9))), 0, start));
    end else if (kind < 6) begin
      void'(env.apb.post(1'b0, MC_ADDR_STATUS, 0, start));
    end else if (kind < 7) begin
      void'(env.apb.post(1'b0, link_count_addr(int'(rng.range(0, MC_LINK_COUNTERS - 1))), 0, start));
    end else if (kind < 8 && rng.chance(clear_pm)) begin
      void'(env.apb.post(1'b1, chip_count_addr(int'(rng.range(0, 7)), int'(rng.range(0, 9))), int'(rng.next()),
                         start));
    end else begin
      void'(env.apb.post(1'b0, 4 * int'(rng.range(0, 11)), 0, start));
    end
  endfunction

  task run_traffic(longint cycles, int access_pm = 0, int clear_pm = 0);
    longint stop;
    stop = env.cycle + cycles;
    while (env.cycle < stop) begin
      if (access_pm > 0 && env.apb.queue.size() == 0 && rng.chance(access_pm)) random_access(clear_pm);
      env.wait_cycles(16);
    end
  endtask

  // rated traffic: 24 M words/s a link at 1 MHz triggers and window 3
  function void rated_chips();
    foreach (env.chips[c]) begin
      env.chips[c].active       = 1'b1;
      env.chips[c].spacing      = 12;
      env.chips[c].idle_fill    = 1'b1;
      env.chips[c].records_mean = 7.0;
    end
  endfunction

  function void error_mix(int scale);
    foreach (env.chips[c]) begin
      env.chips[c].lost_pm     = 10 * scale;
      env.chips[c].timeout_pm  = 10 * scale;
      env.chips[c].partial_pm  = 5 * scale;
      env.chips[c].late_pm     = 2 * scale;
      env.chips[c].format_pm   = 3 * scale;
      env.chips[c].bcid_pm     = 3 * scale;
      env.chips[c].protocol_pm = 3 * scale;
      env.chips[c].lock_pm     = 2 * scale;
      env.chips[c].flags_pm    = 50;
      env.chips[c].decode_ppm  = 300 * scale;
      env.chips[c].rate_ppm    = 300 * scale;
    end
    env.trig.duplicate_pm = 5 * scale;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task registers_test();
    int unsigned value;
    bit          slverr;
    int unsigned refused_writes[$];
    int unsigned refused_data[$];
    int unsigned edges[$];
    int unsigned edge_data[$];
    int unsigned unmapped[$];

    env.wait_until(env.reset_to + 4);

    // reset values
    for (int unsigned addr = MC_ADDR_ID; addr <= MC_ADDR_STATUS; addr += 4) env.read(addr, value, slverr);
    for (int c = 0; c < MC_CHIPS; c++)
      for (int f = 0; f < MC_CHIP_COUNTERS; f++) env.read(chip_count_addr(c, f), value, slverr);
    for (int f = 0; f < MC_LINK_COUNTERS; f++) env.read(link_count_addr(f), value, slverr);

    // refused values leave the register as it was
    refused_writes = '{MC_ADDR_WINDOW, MC_ADDR_WINDOW, MC_ADDR_WINDOW, MC_ADDR_WINDOW, MC_ADDR_IDLE_CLOSE,
                       MC_ADDR_IDLE_CLOSE, MC_ADDR_TIMEOUT, MC_ADDR_TIMEOUT, MC_ADDR_FRAME_MAX, MC_ADDR_FRAME_MAX,
                       MC_ADDR_FRAME_MAX, MC_ADDR_FLUSH, MC_ADDR_LINK_WIN, MC_ADDR_LINK_WIN, MC_ADDR_REPLAY_TO,
                       MC_ADDR_REPLAY_TO, MC_ADDR_REPLAY_LIM, MC_ADDR_QUIET};
    refused_data   = '{0, 5, 7, 'h18, 0, 'h100, 0, 'h8000, 0, 31, 'h20, 'hF00, 0, 'h40, 0, 'h10000, 'h100, 0};
    foreach (refused_writes[i]) begin
      env.write(refused_writes[i], refused_data[i], slverr);
      env.read(refused_writes[i], value, slverr);
    end

    // unmapped and misaligned addresses
    unmapped = '{'h00030, 'h0007C, 'h0009C, 'h000FC, 'h00128, 'h0013C, 'h00300, 'h00400, 'hFFFFC, 'h00001,
                 'h00006, 'h00102, 'h00083, 'h0002E};
    foreach (unmapped[i]) begin
      env.read(unmapped[i], value, slverr);
      env.write(unmapped[i], 'hFFFF_FFFF, slverr);
    end

    // accepted values at the ends of each range, and bits outside the fields
    edges     = '{MC_ADDR_WINDOW, MC_ADDR_WINDOW, MC_ADDR_WINDOW, MC_ADDR_IDLE_CLOSE, MC_ADDR_IDLE_CLOSE,
                  MC_ADDR_TIMEOUT, MC_ADDR_TIMEOUT, MC_ADDR_FRAME_MAX, MC_ADDR_FRAME_MAX, MC_ADDR_FLUSH,
                  MC_ADDR_FLUSH, MC_ADDR_LINK_WIN, MC_ADDR_LINK_WIN, MC_ADDR_REPLAY_TO, MC_ADDR_REPLAY_TO,
                  MC_ADDR_REPLAY_LIM, MC_ADDR_REPLAY_LIM, MC_ADDR_QUIET, MC_ADDR_QUIET, MC_ADDR_CTRL,
                  MC_ADDR_CTRL};
    edge_data = '{1, 4, 'hFFFF_FFFC, 1, 'hFFFF_FFFF, 1, 'hFFFF_7FFF, 1, 'hFFFF_FFFE, 1, 255, 1, 63, 1,
                  'hFFFF_FFFF, 1, 255, 1, 65535, 'hFFFF_FFFE, 'hFFFF_FFFF};
    foreach (edges[i]) begin
      env.write(edges[i], edge_data[i], slverr);
      env.read(edges[i], value, slverr);
    end

    // read-only and write-to-clear registers
    env.write(MC_ADDR_ID, 'h1234_5678, slverr);
    env.read(MC_ADDR_ID, value, slverr);
    env.write(MC_ADDR_STATUS, 'hFFFF_FFFF, slverr);
    env.read(MC_ADDR_STATUS, value, slverr);
    env.write(chip_count_addr(7, 9), 'h0, slverr);
    env.write(link_count_addr(6), 'h1, slverr);
    env.read(chip_count_addr(7, 9), value, slverr);

    // back to the reset values
    env.write_ok(MC_ADDR_CTRL, MC_CTRL_RESET);
    env.write_ok(MC_ADDR_WINDOW, 3);
    env.write_ok(MC_ADDR_IDLE_CLOSE, 16);
    env.write_ok(MC_ADDR_TIMEOUT, MC_TIMEOUT_RESET);
    env.write_ok(MC_ADDR_FRAME_MAX, 30);
    env.write_ok(MC_ADDR_FLUSH, 16);
    env.write_ok(MC_ADDR_LINK_WIN, 32);
    env.write_ok(MC_ADDR_REPLAY_TO, LINK_TIMEOUT_RESET);
    env.write_ok(MC_ADDR_REPLAY_LIM, 8);
    env.write_ok(MC_ADDR_QUIET, LINK_QUIET_RESET);

    // a short run to show the block works after it all
    start();
    rated_chips();
    env.trig.start(env.cycle);
    run_traffic(20_000, 100, 300);
  endtask

  // ---------------------------------------------------------------------------
  // Every case of the trigger-ID table
  // ---------------------------------------------------------------------------
  // The merge waits on chip 3 for the first trigger while the other chips
  // queue fragments: chip 1 a fragment of the second trigger and stale ones
  // behind it, chip 2 fragments of queued triggers up to a full queue and
  // drop entries behind them.
  task id_cases_test();
    longint deadline;
    start(1, 20000, 16, 8'h0F);
    manual_chips();
    send_triggers(0, 18);

    for (int k = 0; k < 14; k++) fragment(0, k, 1, 2);
    fragment(1, 1, 1, 2);
    for (int s = 0; s < 16; s++) fragment(1, 100 + s, 1, 1);
    for (int k = 1; k < 18; k++) fragment(2, k, 1, 2);
    wait_chips_idle();

    // chip 3 lets the merge go
    for (int k = 0; k < 18; k++) fragment(3, k, 1, 3);
    wait_chips_idle();

    // chip 1 waits at the third event behind its stale fragments
    wait_built(2);
    for (int k = 14; k < 18; k++) fragment(0, k, 1, 2);
    for (int k = 2; k < 18; k++) fragment(1, k, 1, 1);
    wait_chips_idle();
    wait_queue_empty();

    // no lock, no fragment: LINK
    env.chips[0].lock_low(env.cycle + 2, 1_000_000);
    send_triggers(18, 1);
    for (int c = 1; c < 4; c++) fragment(c, 18, 1, 2);
    wait_queue_empty();
    env.chips[0].lock_until = env.cycle + 1;
    env.wait_cycles(100);

    // Deadline passed: LATE. The chip's fragment, dropped at a full buffer,
    // closes in the cycle after the LATE decision, so its drop entry is
    // written while the trigger is still queued and found not queued by the
    // next event.
    env.write_ok(MC_ADDR_TIMEOUT, 1500);
    env.chips[0].idle_fill = 1'b0;
    send_triggers(19, 1);
    deadline = env.model.events[env.model.events.size()-1].deadline;
    for (int c = 1; c < 4; c++) fragment(c, 19, 1, 2);
    fragment(0, 19, 1, 300);
    wait_chips_idle(0);
    if (env.cycle >= deadline) env.fail("the dropped fragment did not arrive before the deadline");
    env.chips[0].word_at(deadline + 1, chip_header_word(HDR_TIMEOUT, 300, 19, 0), 1'b1);
    env.wait_until(deadline + 20);
    env.chips[0].idle_fill = 1'b1;
    wait_queue_empty();
    send_triggers(20, 1);
    for (int c = 0; c < 4; c++) fragment(c, 20, 1, 2);
    wait_chips_idle();
  endtask

  // ---------------------------------------------------------------------------
  // IDLE_CLOSE just under and at the limit
  // ---------------------------------------------------------------------------
  // The chip stays silent after its idle words, so a fragment that is not
  // closed by them can only be LATE.
  task idle_close_test();
    start(3, 3000, 16, 8'h01);
    manual_chips();
    env.chips[0].idle_fill = 1'b0;
    idle_rounds(16, 0);
    env.write_ok(MC_ADDR_IDLE_CLOSE, 3);
    idle_rounds(3, 10);
    env.write_ok(MC_ADDR_IDLE_CLOSE, 1);
    idle_rounds(1, 20);
  endtask

  task idle_rounds(int limit, int first_id);
    // at the limit
    send_triggers(first_id, 1);
    fragment(0, first_id, 3, 2);
    env.chips[0].push_idles(limit);
    wait_queue_empty();

    // one short
    send_triggers(first_id + 1, 1);
    fragment(0, first_id + 1, 3, 1);
    env.chips[0].push_idles(limit - 1);
    wait_queue_empty();

    // a record after a run one short restarts the count
    send_triggers(first_id + 2, 1);
    fragment(0, first_id + 2, 3, 1);
    env.chips[0].push_idles(limit - 1);
    env.chips[0].push(32'h5A5A_0001, 1'b0);
    env.chips[0].push_idles(limit - 1);
    env.wait_cycles(limit * 8 + 400);
    env.chips[0].push_idles(1);
    wait_queue_empty();

    // without its last window header no idle run closes a fragment
    send_triggers(first_id + 3, 1);
    fragment(0, first_id + 3, 2, 1);
    env.chips[0].push_idles(limit + 40);
    wait_queue_empty();

    // the next header closes it, and it is stale
    send_triggers(first_id + 4, 1);
    fragment(0, first_id + 4, 3, 1);
    env.chips[0].push_idles(limit);
    wait_queue_empty();
  endtask

  // ---------------------------------------------------------------------------
  // Full chip buffer
  // ---------------------------------------------------------------------------
  // Chip 1 holds the merge, chip 0 misses the first trigger so that nothing
  // leaves its queue, and its fragments fill the 256 words.
  task buffer_full_test();
    start(3, 30000, 16, 8'h03);
    manual_chips();

    // mid-crossing, exactly full, and at a first header
    send_triggers(0, 7);
    fragment(0, 1, 3, 40);
    fragment(0, 2, 3, 40);
    fragment(0, 3, 3, 40);
    fragment(0, 4, 3, 0);
    fragment(0, 5, 3, 0);
    fragment(0, 6, 3, 5);
    wait_chips_idle();
    for (int k = 0; k < 7; k++) fragment(1, k, 3, 1);
    wait_chips_idle();
    wait_queue_empty();

    // at the header of a later crossing
    send_triggers(7, 4);
    fragment(0, 8, 3, 80);
    fragment(0, 9, 1, 10);
    env.chips[0].push(chip_header_word(HDR_TRIGGER, 101, 9, 1), 1'b1);
    env.chips[0].push(32'h7777_0001, 1'b0);
    env.chips[0].push(chip_header_word(HDR_TRIGGER, 102, 9, 2), 1'b1);
    fragment(0, 10, 3, 0);
    wait_chips_idle();
    for (int k = 7; k < 11; k++) fragment(1, k, 3, 1);
    wait_chips_idle();
    wait_queue_empty();

    // a crossing of more than 255 records cannot be stored with its headers,
    // while 254 records fill a fragment of one crossing exactly
    env.write_ok(MC_ADDR_WINDOW, 1);
    foreach (env.chips[c]) env.chips[c].window = 1;
    send_triggers(11, 3);
    fragment(0, 11, 1, 300);
    fragment(0, 12, 1, 254);
    fragment(0, 13, 1, 253);
    wait_chips_idle();
    for (int k = 11; k < 14; k++) fragment(1, k, 1, 1);
    wait_chips_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Full trigger queue
  // ---------------------------------------------------------------------------
  // The chips' readouts, held while the queue fills, are spaced so that
  // their own descriptor queues never fill.
  task trig_full_test();
    start(1, 32767, 16, 8'h03);
    foreach (env.chips[c]) begin
      env.chips[c].active       = 1'b1;
      env.chips[c].hold         = 1'b1;
      env.chips[c].spacing      = 16;
      env.chips[c].records_mean = 1.0;
      env.chips[c].latency_min  = 8;
      env.chips[c].latency_max  = 16;
    end

    // a queued ID lost, then 64 accepted and the rest lost
    send_triggers(0, 30, 30);
    send_triggers(5, 1);
    send_triggers(30, 40, 30);

    // triggers while ENABLE is low are not counted
    env.write_ok(MC_ADDR_CTRL, 'h0000_0300);
    send_triggers(70, 1);
    env.enable(8'h03);
    send_triggers(71, 1);

    // the chips let the merge go; the fragments of lost triggers are stale
    foreach (env.chips[c]) env.chips[c].hold = 1'b0;
    wait_chips_idle();
    wait_queue_empty();
    send_triggers(72, 3);
    wait_chips_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Uplink outage
  // ---------------------------------------------------------------------------
  // Ready held low long enough to lose more than 128 triggers here. While
  // the queue is near full, triggers go in the second access cycle of
  // back-to-back STATUS reads, whose TRIG_LEVEL decides them.
  task outage_test();
    longint outage;
    start();
    rated_chips();
    foreach (env.chips[c]) env.chips[c].records_mean = 1.0;
    env.trig.sync_reads = 1'b1;
    env.trig.start(env.cycle);
    run_traffic(40_000);
    outage = 150_000;
    env.uplink.hold_ready(env.cycle + 1, outage);
    run_traffic(outage + 160_000);
    if (env.model.lost_full + env.model.lost_duplicate <= 128)
      env.fail($sformatf("the outage lost %0d triggers here, more than 128 wanted",
                         env.model.lost_full + env.model.lost_duplicate));
  endtask

  // ---------------------------------------------------------------------------
  // Type-3 headers
  // ---------------------------------------------------------------------------
  task type3_test();
    start();
    manual_chips();

    // a readout cut short ends with its own type-3 header
    send_triggers(0, 1);
    for (int c = 0; c < 8; c++) begin
      if (c == 5) begin
        fragment(5, 0, 1, 7);
        env.chips[5].push(chip_header_word(HDR_TIMEOUT, 3000, 0, 0), 1'b1);
      end else begin
        fragment(c, 0, 3, 3);
      end
    end
    send_triggers(1, 1);
    for (int c = 0; c < 8; c++) fragment(c, 1, 3, 2);
    wait_queue_empty();

    // a lone type-3 block first, type-2 blocks behind it
    send_triggers(2, 1);
    env.chips[0].push(chip_header_word(HDR_TIMEOUT, 3500, 2, 0), 1'b1);
    for (int c = 1; c < 8; c++) fragment(c, 2, 3, 2, 0, 700);
    wait_queue_empty();

    // a partial readout first is the reference, and a shifted chip is flagged
    send_triggers(3, 1);
    fragment(0, 3, 2, 2, 0, 800);
    env.chips[0].push(chip_header_word(HDR_TIMEOUT, 3600, 3, 0), 1'b1);
    for (int c = 1; c < 8; c++) fragment(c, 3, 3, 2, 0, c == 2 ? 805 : 800);
    wait_queue_empty();

    // a first window header of another ID in the middle: FORMAT and stale
    send_triggers(4, 1);
    fragment(1, 4, 1, 2, 0, 900);
    env.chips[1].push(chip_header_word(HDR_TIMEOUT, 3700, 99, 0), 1'b1);
    for (int c = 0; c < 8; c++) if (c != 1) fragment(c, 4, 3, 1, 0, 900);
    send_triggers(5, 1);
    for (int c = 0; c < 8; c++) fragment(c, 5, 3, 1, 0, 910);
    wait_queue_empty();

    // a type-3 header with no fragment open, and one with another ID
    send_triggers(6, 1);
    env.chips[3].push_idles(20);
    env.chips[3].push(chip_header_word(HDR_TIMEOUT, 3800, 6, 0), 1'b1);
    fragment(4, 6, 2, 1, 0, 920);
    env.chips[4].push(chip_header_word(HDR_TIMEOUT, 3800, 7, 0), 1'b1);
    for (int c = 0; c < 8; c++) if (c != 3 && c != 4) fragment(c, 6, 3, 1, 0, 920);
    send_triggers(7, 1);
    for (int c = 0; c < 8; c++) if (c != 4) fragment(c, 7, 3, 1, 0, 930);
    wait_chips_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Loss of lock while an event waits
  // ---------------------------------------------------------------------------
  // Chip 1 sends its fragment of each trigger at once, so the event waits on
  // chip 0 when its lock falls. Chip 0 sends no idle words of its own, and a
  // forced word or the fall is placed in an exact cycle once its queue is
  // empty. The lock rises again 200 cycles later.
  localparam int LOCK_LOW = 200;

  longint lock_links;
  longint lock_matches;
  longint lock_closed;
  longint lock_waits;

  task lock_setup();
    start(1, 20000, 16, 8'h03);
    manual_chips();
    env.chips[0].idle_fill = 1'b0;
  endtask

  task lock_event(int id, int window = 1);
    send_triggers(id, 1);
    fragment(1, id, window, 2);
    wait_chips_idle(20);
    lock_links   = env.sb.outcome_seen[OUT_LINK];
    lock_matches = env.sb.outcome_seen[OUT_MATCH];
    lock_closed  = env.sb.lock_blocks;
    lock_waits   = env.model.cover_lock_wait;
  endtask

  // The event is delivered, and chip 0's block is as named: a fragment
  // closed by the fall (LINK), an empty LINK block, or a fragment closed
  // before the fall (plain).
  task lock_result(string name, string block);
    longint start;
    start = env.cycle;
    env.wait_until(env.chips[0].lock_until + 16);
    while (!env.sb.all_compared() && env.cycle - start < 100_000) env.wait_cycles(8);
    if (env.model.cover_lock_wait != lock_waits + 1)
      env.fail($sformatf("%s: the lock fell with no event waiting on the chip", name));
    case (block)
      "LINK": if (env.sb.lock_blocks != lock_closed + 1)
        env.fail($sformatf("%s: no fragment closed by the fall delivered as the block", name));
      "empty": if (env.sb.outcome_seen[OUT_LINK] != lock_links + 1)
        env.fail($sformatf("%s: no empty LINK block delivered", name));
      default: if (env.sb.outcome_seen[OUT_MATCH] != lock_matches + 2 || env.sb.lock_blocks != lock_closed)
        env.fail($sformatf("%s: chip 0's fragment not delivered as its block without LINK", name));
    endcase
  endtask

  // A fragment open at the fall, after its header, after a record and in the
  // second crossing of a window of 3.
  task lock_open_test();
    lock_setup();
    for (int k = 0; k < 3; k++) begin
      lock_event(10 + k);
      env.chips[0].push(chip_header_word(HDR_TRIGGER, 200 + 4 * k, 10 + k, 0), 1'b1);
      repeat (k) env.chips[0].push(32'(rng.next()), 1'b0);
      wait_chips_idle(0);
      env.chips[0].lock_low(env.cycle + 3 + k, LOCK_LOW);
      lock_result($sformatf("open fragment %0d", k), "LINK");
    end
    env.configure(3, 20000, 16);
    lock_event(13, 3);
    fragment(0, 13, 1, 3, 0, 300);
    env.chips[0].push(chip_header_word(HDR_TRIGGER, 301, 13, 1), 1'b1);
    env.chips[0].push(32'(rng.next()), 1'b0);
    wait_chips_idle(0);
    env.chips[0].lock_low(env.cycle + 4, LOCK_LOW);
    lock_result("open fragment in its second crossing", "LINK");
  endtask

  // No fragment open at the fall: right after a fragment of an earlier
  // trigger closed, and long after.
  task lock_idle_test();
    lock_setup();
    lock_event(20);
    env.chips[0].lock_low(env.cycle + 5, LOCK_LOW);
    lock_result("no fragment", "empty");
    lock_event(21);
    fragment(0, 21, 1, 2);
    env.chips[0].push_idles(16);
    lock_event(22);
    env.chips[0].lock_low(env.cycle + 1, LOCK_LOW);
    lock_result("no fragment after a close", "empty");
  endtask

  // The word that closes a fragment one cycle before the fall and in the
  // cycle of the fall, and a lone type-3 header one cycle before it.
  task lock_close_test();
    longint at;
    lock_setup();
    for (int k = 0; k < 2; k++) begin
      lock_event(30 + k);
      fragment(0, 30 + k, 1, 2, 0, 400 + k);
      env.chips[0].push_idles(15);
      wait_chips_idle(0);
      at = env.cycle + 8;
      env.chips[0].word_at(at, 32'h0, 1'b1);
      env.chips[0].lock_low(at + 1 - k, LOCK_LOW);
      lock_result($sformatf("idle close %0d cycle before the fall", 1 - k), k == 0 ? "plain" : "LINK");
    end
    lock_event(32);
    at = env.cycle + 8;
    env.chips[0].word_at(at, chip_header_word(HDR_TIMEOUT, 500, 32, 0), 1'b1);
    env.chips[0].lock_low(at + 1, LOCK_LOW);
    lock_result("type-3 header one cycle before the fall", "plain");
  endtask

  // ---------------------------------------------------------------------------
  // CHIP_EN under traffic
  // ---------------------------------------------------------------------------
  // A CHIP_EN write is kept clear of the cycles in which an event may start,
  // except in the exact cases, where the queue is empty and the start cycle
  // is the one after the trigger.
  task chip_en_test();
    bit [7:0] values[$];
    start();
    rated_chips();
    error_mix(0);
    values = '{8'hF0, 8'h0F, 8'hFF, 8'h00, 8'hA5, 8'hFF};
    env.trig.start(env.cycle);
    foreach (values[i]) begin
      run_traffic(20_000, 50, 0);
      env.trig.stop();
      wait_queue_empty();
      env.write_ok(MC_ADDR_CTRL, {16'h0, values[i], 8'h01});
      env.trig.start(env.cycle);
    end
    run_traffic(10_000);

    // the write answered in the start cycle is not seen, the one before is
    env.trig.stop();
    wait_queue_empty();
    env.status_poll = 1'b0;
    while (env.apb.busy()) env.wait_cycles(1);
    exact_chip_en(8'h7F, 1);
    exact_chip_en(8'hFF, 0);
    exact_chip_en(8'hFE, 1);

    // A chip left out of an event loses a stale fragment in its queue to the
    // flush, so its next block carries no STALE.
    env.trig.stop();
    wait_chips_idle();
    wait_queue_empty();
    manual_chips(12);
    fragment(7, 250, 3, 2);
    env.chips[7].push_idles(20);
    wait_chips_idle();
    env.write_ok(MC_ADDR_CTRL, 'h0000_7F01);
    send_triggers(env.trig.next_id, 1);
    for (int c = 0; c < 7; c++) fragment(c, env.trig.next_id, 3, 2);
    wait_chips_idle();
    wait_queue_empty();
    env.write_ok(MC_ADDR_CTRL, 'h0000_FF01);
    send_triggers(env.trig.next_id + 1, 1);
    for (int c = 0; c < 8; c++) fragment(c, env.trig.next_id + 1, 3, 2);
    wait_chips_idle();
    wait_queue_empty();
    env.trig.next_id = (env.trig.next_id + 2) % 256;

    rated_chips();
    env.status_poll = 1'b1;
    env.trig.start(env.cycle);
    run_traffic(10_000);
  endtask

  // write answered in the cycle the event starts (at_start) or the one before
  task exact_chip_en(bit [7:0] chip_en, bit at_start);
    longint trigger_cycle;
    wait_queue_empty();
    trigger_cycle = env.cycle + 40;
    void'(env.apb.post(1'b1, MC_ADDR_CTRL, {16'h0, chip_en, 8'h01},
                       trigger_cycle - MC_APB_WAITS - 1 + (at_start ? 1 : 0)));
    env.trig.at(trigger_cycle, 8'(env.trig.next_id));
    env.trig.next_id = (env.trig.next_id + 1) % 256;
    while (env.trig.busy() || env.apb.busy()) env.wait_cycles(1);
    wait_queue_empty();
  endtask

  // ---------------------------------------------------------------------------
  // WINDOW under traffic
  // ---------------------------------------------------------------------------
  task window_test();
    int windows[$];
    start();
    rated_chips();
    windows = '{2, 4, 1, 3};
    env.trig.start(env.cycle);
    foreach (windows[i]) begin
      run_traffic(20_000, 50, 0);
      // the chips change first and the register follows under traffic
      foreach (env.chips[c]) env.chips[c].window = windows[i];
      env.wait_cycles(int'(rng.range(100, 1500)));
      env.write_ok(MC_ADDR_WINDOW, windows[i]);
    end
    run_traffic(10_000);
    env.trig.stop();
    wait_chips_idle();
    wait_queue_empty();

    // a write answered in the cycle a fragment opens is not seen by it
    env.status_poll = 1'b0;
    while (env.apb.busy()) env.wait_cycles(1);
    manual_chips(12);
    exact_window(1, 1, 0);
    exact_window(3, 0, 1);
    exact_window(1, 0, 2);
    exact_window(3, 1, 3);
  endtask

  task exact_window(int window, bit at_open, int id);
    longint header_cycle;
    header_cycle = env.cycle + 60;
    void'(env.apb.post(1'b1, MC_ADDR_WINDOW, window, header_cycle - MC_APB_WAITS - 1 - (at_open ? 0 : 1)));
    foreach (env.chips[c]) begin
      env.chips[c].pause_until = header_cycle;
      env.chips[c].next_slot   = header_cycle;
      fragment(c, 200 + id, 3, 1, 0, 50);
      env.chips[c].push_idles(16);
    end
    send_triggers(200 + id, 1, 0);
    wait_chips_idle();
    wait_queue_empty();
    foreach (env.chips[c]) env.chips[c].window = window;
  endtask

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // Reset in mid-event under traffic; in the first cycle after it an APB
  // access, a trigger, a chip word and a return word.
  task reset_test();
    longint first;
    dmp_mc_apb_request request;
    start();
    rated_chips();
    error_mix(1);
    env.trig.start(env.cycle);
    run_traffic(30_000, 100, 200);

    for (int round = 0; round < 2; round++) begin
      longint from;
      env.status_poll = 1'b0;
      while (env.apb.busy()) env.wait_cycles(1);
      from  = env.cycle + rng.range(10, 500);
      first = from + 20;
      env.schedule_reset(from, 20);
      env.trig.at(first, 8'hEE);
      env.chips[2].word_at(first, chip_header_word(HDR_TRIGGER, 5, 8'hEE, 0), 1'b1);
      env.uplink.inject_return(32'h0000_0000, 1'b0, first);
      request = env.apb.post(1'b0, round == 0 ? MC_ADDR_CTRL : MC_ADDR_STATUS, 0, first - round);
      request.in_reset_ok = 1'b1;
      env.trig.stop();
      env.wait_until(first + 50);
      if (!request.done || request.done_cycle != first + MC_APB_WAITS + (round == 0 ? 1 : 0))
        env.fail($sformatf("access set up in cycle %0d answered in cycle %0d", first - round, request.done_cycle));
      start();
      env.trig.start(env.cycle);
      run_traffic(40_000, 100, 200);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Chip link errors
  // ---------------------------------------------------------------------------
  task errors_test();
    start();
    rated_chips();
    foreach (env.chips[c]) begin
      env.chips[c].decode_ppm  = 4000;
      env.chips[c].rate_ppm    = 4000;
      env.chips[c].protocol_pm = 40;
      env.chips[c].lock_pm     = 10;
      env.chips[c].format_pm   = 20;
      env.chips[c].flags_pm    = 100;
    end
    env.trig.start(env.cycle);
    run_traffic(100_000, 100, 200);
  endtask

  // ---------------------------------------------------------------------------
  // Random runs and the trigger-ID target
  // ---------------------------------------------------------------------------
  // A late chip holds the merge until the deadline, so the deadline is kept
  // short enough that the other chips' buffers do not fill meanwhile.
  task random_test(longint cycles);
    start(3, 2000);
    rated_chips();
    error_mix(int'(rng.range(1, 3)));
    foreach (env.chips[c]) env.chips[c].records_mean = 3.0 + real'(rng.range(0, 40)) / 10.0;
    env.uplink.set_ready_pm(int'(rng.range(600, 1000)));
    env.trig.start(env.cycle);
    run_traffic(cycles, 100, 200);
  endtask

  task trigger_id_target();
    trigger_target = 1'b1;
    random_test(run_cycles > 0 ? run_cycles : 400_000);
  endtask

  // ---------------------------------------------------------------------------
  // Lossless target
  // ---------------------------------------------------------------------------
  // With +reset_records=N the block is reset once, after N records were
  // checked, in a cycle that has a frame on the uplink and a record on a chip
  // link. +frame_ppm and +return_ppm raise the channel's error rates for runs
  // too short to meet an error at the rated ones.
  task lossless_test();
    longint reset_records;
    int     frame_ppm;
    int     return_ppm;
    lossless_target = 1'b1;
    if (!$value$plusargs("reset_records=%d", reset_records)) reset_records = 0;
    if (!$value$plusargs("frame_ppm=%d", frame_ppm)) frame_ppm = 1000;
    if (!$value$plusargs("return_ppm=%d", return_ppm)) return_ppm = 1000;
    if (!env.uplink.set_channel(frame_ppm, return_ppm, 1000)) begin
      env.fail("the uplink end has no channel with frame corruption and return loss");
      return;
    end
    env.uplink.set_ready_pm(667);
    start();
    rated_chips();
    env.trig.start(env.cycle);
    while (env.sb.records_checked < lossless_records) begin
      run_traffic(20_000, 20, 0);
      if (reset_records > 0 && env.sb.records_checked >= reset_records) begin
        reset_records = 0;
        reset_in_frame();
      end
    end
  endtask

  task reset_in_frame();
    env.status_poll = 1'b0;
    while (env.apb.busy()) env.wait_cycles(1);
    while (!(env.vif.up_valid === 1'b1 && env.vif.up_first === 1'b0 && env.vif.up_last === 1'b0 &&
             (env.vif.chip_valid & ~env.vif.chip_ctrl) != '0))
      env.wait_cycles(1);
    env.schedule_reset(env.cycle + 1, 20);
    env.trig.stop();
    start();
    env.trig.start(env.cycle);
  endtask

  // ---------------------------------------------------------------------------
  // End of every test
  // ---------------------------------------------------------------------------
  task end_test();
    env.drain();
    env.check_registers();
    env.sb.final_check(env.cycle);
    env.report();
    if (trigger_target) target_misses += trigger_id_result();
    if (lossless_target) target_misses += lossless_result();
  endtask

  function int trigger_id_result();
    bit    met;
    int    errors;
    errors = env.sb.errors + env.env_errors();
    met    = errors == 0 && env.sb.events_checked > 0 && env.reads_exact > 0;
    $display("TARGET Trigger-ID checking: %0d errors over %0d events, %0d blocks, %0d counter reads (%0d exact), %0d undecided resolved (limit 0 errors) %s",
             errors, env.sb.events_checked, env.sb.blocks_checked, env.reads_exact + env.reads_bounded,
             env.reads_exact, env.sb.undecided_resolved, met ? "MET" : "MISSED");
    return met ? 0 : 1;
  endfunction

  function int lossless_result();
    bit     met;
    longint overflows;
    int     errors;
    overflows = 0;
    foreach (env.model.chips[c]) foreach (env.model.chips[c].worlds[w])
      if (w == 0) overflows += env.model.chips[c].worlds[w].count[CNT_TRUNCATED].total;
    // the trigger queue must never fill at the rated load
    if (env.level_reads == 0 || env.level_highest >= MC_TRIG_DEPTH)
      env.fail($sformatf("trigger queue highest level %0d of %0d over %0d STATUS reads", env.level_highest,
                         MC_TRIG_DEPTH, env.level_reads));
    errors = env.sb.errors + env.env_errors();
    met    = errors == 0 && env.sb.records_checked >= lossless_records && overflows == 0;
    $display("TARGET Lossless: %0d errors over %0d events and %0d records, %0d chip buffer overflows (limit 0 errors, %0d records) %s",
             errors, env.sb.events_checked, env.sb.records_checked, overflows, lossless_records,
             met ? "MET" : "MISSED");
    return met ? 0 : 1;
  endfunction
endclass
