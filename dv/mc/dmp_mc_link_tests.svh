// =============================================================================
// dmp_mc_link_tests.svh : uplink tests of the concentrator
// =============================================================================

class dmp_mc_link_tests;
  localparam int  UP_LIMIT            = 40000;
  localparam int  WAIT_LIMIT          = 200000;
  localparam int  RATED_GAP           = 480;
  // Short frames fill the window from a few events, so that the chip
  // buffers keep room while the window is held.
  localparam int  SHORT_FRAME         = 8;
  localparam real RETRY_FRAME_ERRORS  = 1.0e-2;
  localparam real RETRY_RETURN_LOSSES = 1.0e-2;
  // about 10^6 records at the rated load
  localparam int  TARGET_TRIGGERS     = 6000;

  dmp_mc_env      env;
  dmp_mc_link     link;
  int             target_misses;
  int             retry_triggers = 300;
  int             retry_run;

  function new(dmp_mc_env env, longint seed);
    this.env = env;
    void'($cast(link, env.uplink));
    void'($value$plusargs("retry_triggers=%d", retry_triggers));
  endfunction

  function void fail(string msg);
    if (link != null) begin
      link.fail(env.cycle, msg);
      return;
    end
    $display("ERROR link test: %s", msg);
    target_misses++;
  endfunction

  function bit known(string name);
    case (name)
      "link_basic", "link_ready", "link_nak", "link_nak_in_replay", "link_ack_in_replay",
      "link_returns", "link_lost_acks", "link_dup_tail", "link_replay_limit", "link_window",
      "link_window_wide", "link_reset_inflight", "link_lost_restart", "link_bad_restart",
      "link_lost_restart_ack", "link_stale_restart_ack", "link_restart_pending_ack",
      "link_reset_midframe", "link_slot_reuse", "link_pipeline", "link_bypass", "link_no_ack_delay",
      "link_random",
      "retry_short",
      "retry_target":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    if (link == null) begin
      fail("the environment runs another DAQ end than the link testbench");
      return;
    end
    env.wait_until(env.reset_to + 16);
    env.configure();
    env.enable();
    case (name)
      "link_basic":               basic_test();
      "link_ready":               ready_test();
      "link_nak":                 nak_test();
      "link_nak_in_replay":       in_replay_test(1'b1);
      "link_ack_in_replay":       in_replay_test(1'b0);
      "link_returns":             returns_test();
      "link_lost_acks":           lost_acks_test();
      "link_dup_tail":            dup_tail_test();
      "link_replay_limit":        replay_limit_test();
      "link_window":              window_test();
      "link_window_wide":         window_wide_test();
      "link_reset_inflight":      reset_inflight_test();
      "link_lost_restart":        restart_test(1'b0, 1'b0);
      "link_bad_restart":         restart_test(1'b1, 1'b0);
      "link_lost_restart_ack":    restart_test(1'b0, 1'b1);
      "link_stale_restart_ack":   stale_restart_ack_test();
      "link_restart_pending_ack": pending_ack_test();
      "link_reset_midframe":      reset_midframe_test();
      "link_slot_reuse":          slot_reuse_test();
      "link_pipeline":            pipeline_test();
      "link_bypass":              bypass_test();
      "link_no_ack_delay":        no_ack_delay_test();
      "link_random":              random_test();
      "retry_short":              retry_test(retry_triggers, 1'b0);
      "retry_target":             retry_test(retry_triggers > TARGET_TRIGGERS ? retry_triggers : TARGET_TRIGGERS, 1'b1);
      default: ;
    endcase
    end_test();
    if (retry_run > 0) retry_result(retry_triggers, retry_run == 2);
  endtask

  task end_test();
    env.drain();
    env.check_registers();
    env.sb.final_check(env.cycle);
    env.report();
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task write(int unsigned addr, int unsigned data);
    bit slverr;
    env.write(addr, data, slverr);
    if (slverr) fail($sformatf("write of %08h to %05h refused", data, addr));
  endtask

  task read(int unsigned addr, output int unsigned data);
    bit slverr;
    env.read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %05h refused", addr));
  endtask

  // Poisson triggers of the intake side's traffic, gap cycles apart on average
  task traffic(int triggers, int gap = RATED_GAP);
    longint sent;
    longint start;
    sent  = env.trig.sent;
    start = env.cycle;
    env.trig.mean_gap = real'(gap);
    env.trig.start(env.cycle);
    while (env.trig.sent < sent + triggers) begin
      if (env.cycle - start > longint'(triggers) * gap * 20 + WAIT_LIMIT) begin
        fail($sformatf("%0d of %0d triggers sent", env.trig.sent - sent, triggers));
        break;
      end
      env.wait_cycles(1);
    end
    env.trig.stop();
  endtask

  task start_traffic(int gap = RATED_GAP);
    env.trig.mean_gap = real'(gap);
    env.trig.start(env.cycle);
  endtask

  task stop_traffic();
    env.trig.stop();
  endtask

  // every event of the triggers sent so far delivered, the return path aside
  task wait_events();
    longint start;
    env.wait_chips();
    start = env.cycle;
    while (!env.sb.all_compared()) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail("events not delivered");
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // CTRL returns to ENABLE low in reset, so it is written again
  task reset_now(int cycles);
    env.schedule_reset(env.cycle + 1, cycles);
    env.wait_cycles(cycles + 1);
    env.configure();
    env.enable();
  endtask

  // ---------------------------------------------------------------------------
  // Waiting on the link
  // ---------------------------------------------------------------------------
  task wait_up();
    longint start;
    start = env.cycle;
    while (link.model.phase != dmp_mc_link_model::PHASE_UP) begin
      if (env.cycle - start > UP_LIMIT) begin
        fail("no RESTART acknowledgement taken");
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_quiet();
    longint start;
    start = env.cycle;
    while (!link.quiet(env.cycle)) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail($sformatf("link busy after %0d cycles, %0d frames unacknowledged", WAIT_LIMIT,
                       link.model.unacked()));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_replay();
    longint start;
    longint replays;
    start   = env.cycle;
    replays = link.model.count_lo[LCNT_REPLAYS];
    while (link.model.count_lo[LCNT_REPLAYS] == replays) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail("no frame sent again");
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // the header of a frame sent again on the uplink
  task wait_replay_offered();
    longint start;
    start = env.cycle;
    while (!(link.sink.header_seen && link.sink.offered_kind == FRAME_REPLAY)) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail("no frame sent again");
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_window_full();
    longint start;
    start = env.cycle;
    while (link.model.unacked() < link.settings.link_window) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail($sformatf("window never full, %0d frames unacknowledged", link.model.unacked()));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_frames(longint count);
    longint start;
    start = env.cycle;
    while (link.sink.new_frames < count) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail($sformatf("%0d frames sent, %0d awaited", link.sink.new_frames, count));
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Link counters and STATUS over APB at rest. The link checks each read
  // against its model once the cycles after it are seen, and every read here
  // must be checked.
  task check_registers();
    int unsigned value;
    longint      checked;
    wait_quiet();
    env.wait_cycles(2 * dmp_mc_link::STEADY_CYCLES);
    checked = link.reads_checked + link.counts_exact;
    for (int f = 0; f < LINK_COUNTERS - 1; f++) read(LINK_ADDR_COUNT + 4 * f, value);
    read(LINK_ADDR_STATUS, value);
    env.wait_cycles(dmp_mc_link::STEADY_CYCLES + 8);
    if (link.reads_checked + link.counts_exact != checked + LINK_COUNTERS)
      fail($sformatf("%0d of %0d link register reads checked exactly at rest",
                     link.reads_checked + link.counts_exact - checked, LINK_COUNTERS));
  endtask

  // the model against what the test's own stimulus gives
  function void expect_count(int field, longint value);
    if (link.model.count_lo[field] != value || link.model.count_hi[field] != value)
      fail($sformatf("%s is %s in the model, the test expects %0d", link_counter_name(field),
                     link.model.range_text(field), value));
  endfunction

  function void expect_exact();
    for (int f = 0; f < LINK_COUNTERS - 1; f++)
      if (!link.model.exact(f))
        fail($sformatf("%s is %s in the model, an exact count expected", link_counter_name(f),
                       link.model.range_text(f)));
  endfunction

  function void expect_cover(string name, longint hits);
    if (hits == 0) fail($sformatf("cover point %s not reached", name));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task basic_test();
    wait_up();
    traffic(300);
    env.drain();
    expect_count(LCNT_REPLAYS, 0);
    expect_count(LCNT_NAKS, 0);
    expect_count(LCNT_TIMEOUTS, 0);
    expect_count(LCNT_BAD_RETURNS, 0);
    expect_count(LCNT_IGNORED, 0);
    expect_count(LCNT_FRAMES, link.receiver.frames_delivered);
    check_registers();
  endtask

  // Ready patterns, then a stall inside a frame shorter than the replay
  // timeout. Triggers are spaced to what each pattern carries, so that the
  // chip buffers keep room.
  task ready_test();
    bit patterns[4][$];
    int gaps[4] = '{480, 720, 2880, 540};
    patterns[0] = '{1'b1};
    patterns[1] = '{1'b1, 1'b0};
    patterns[2] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
    patterns[3] = '{1'b0, 1'b1, 1'b1};
    wait_up();
    foreach (patterns[p]) begin
      link.sink.pattern       = patterns[p];
      link.sink.pattern_index = 0;
      traffic(30, gaps[p]);
      env.drain();
    end
    link.sink.pattern.delete();
    link.sink.ready_pm = 333;

    // the hold below must not reach the replay timeout
    write(LINK_ADDR_TIMEOUT, 4096);
    fork
      traffic(30, 1080);
      begin
        while (link.sink.current == null || link.sink.current.words.size() < 3) env.wait_cycles(1);
        link.sink.hold_low(env.cycle + 1, 2500);
      end
    join
    env.drain();
    link.sink.ready_pm = 667;
    expect_count(LCNT_REPLAYS, 0);
    expect_count(LCNT_TIMEOUTS, 0);
    if (link.sink.longest_hold < 2500) fail("the stall inside a frame did not happen");
    check_registers();
  endtask

  // one corrupted and one lost frame under traffic
  task nak_test();
    wait_up();
    fork
      traffic(300);
      begin
        wait_frames(40);
        link.channel.corrupt_seqs.push_back(seq_add(link.model.next_new, 3));
        wait_frames(120);
        link.channel.drop_seqs.push_back(seq_add(link.model.next_new, 3));
      end
    join
    env.drain();
    expect_count(LCNT_NAKS, 2);
    expect_count(LCNT_TIMEOUTS, 0);
    expect_count(LCNT_BAD_RETURNS, 0);
    expect_count(LCNT_IGNORED, 0);
    if (link.model.count_lo[LCNT_REPLAYS] == 0) fail("no frame sent again after a NAK");
    check_registers();
  endtask

  // Return words are lost until the window is full and the timeout rewinds
  // to the oldest frame. The serializer is slowed so that the frames sent
  // again take longer than the round trip, and the ACKs for them arrive
  // during the replay. With a NAK, a frame of the window is lost first and a
  // frame of the replay is corrupted. The window fills from a quiet link, and
  // triggers stop once it is full, so that the chip buffers keep room.
  task in_replay_test(bit with_nak);
    wait_up();
    write(LINK_ADDR_FRAME_MAX, SHORT_FRAME);
    wait_quiet();
    link.channel.return_cut = 1'b1;
    start_traffic();
    if (with_nak) begin
      link.channel.drop_seqs.push_back(seq_add(link.model.next_new, 4));
      link.channel.corrupt_replayed_seqs.push_back(seq_add(link.model.next_new, 7));
    end
    wait_window_full();
    stop_traffic();
    wait_replay();
    link.channel.return_cut = 1'b0;
    link.sink.ready_pm      = 150;
    env.wait_cycles(3000);
    link.sink.ready_pm      = 667;
    env.drain();
    if (with_nak) expect_cover("mc_link_nak_in_replay", link.model.cover_nak_in_replay);
    expect_cover("mc_link_ack_in_replay", link.model.cover_ack_in_replay);
    expect_cover("mc_link_timeout_rewind", link.model.cover_timeout_rewind);
    expect_cover("mc_link_window_full", link.model.cover_window_full);
    check_registers();
  endtask

  // return words of every kind the sender ignores or refuses, on an idle link
  // and with frames unacknowledged
  task returns_test();
    int        seq;
    longint    base;
    bit [31:0] word;
    wait_up();
    traffic(20);
    env.drain();

    seq  = link.model.next_new;
    base = env.cycle + 20;
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, -1)), 1'b0, base);
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, 10)), 1'b0, base + 40);
    link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, 10)), 1'b0, base + 80);
    link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, -1)), 1'b0, base + 120);
    link.channel.inject(make_return(RET_TYPE_RESERVED, seq), 1'b0, base + 160);
    word    = make_return(RET_TYPE_ACK, seq_add(seq, -1));
    word[3] = !word[3];
    link.channel.inject(word, 1'b0, base + 200);
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, -1)), 1'b1, base + 240);
    link.channel.inject(make_return(RET_TYPE_NAK, seq), 1'b1, base + 280);
    // the next frame to send, with nothing unacknowledged
    link.channel.inject(make_return(RET_TYPE_NAK, seq), 1'b0, base + 320);
    env.wait_cycles(400);
    expect_count(LCNT_IGNORED, 5);
    expect_count(LCNT_BAD_RETURNS, 3);
    expect_count(LCNT_NAKS, 1);
    check_registers();

    // with frames unacknowledged, the return path held
    link.channel.return_held = 1'b1;
    fork
      traffic(30);
      begin
        while (link.model.unacked() < 6) env.wait_cycles(1);
        seq  = link.model.next_new;
        base = env.cycle + 4;
        link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, 40)), 1'b0, base);
        link.channel.inject(make_return(RET_TYPE_ACK, link.model.released), 1'b0, base + 8);
        link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, 40)), 1'b0, base + 16);
        link.channel.inject(make_return(RET_TYPE_RESERVED, seq_add(seq, -1)), 1'b0, base + 24);
        env.wait_cycles(40);
        link.channel.return_held = 1'b0;
      end
    join
    env.drain();
    if (link.model.count_lo[LCNT_IGNORED] < 9) fail("injected return words not all ignored");
    check_registers();
  endtask

  task lost_acks_test();
    wait_up();
    link.channel.return_drop_ppm = 100_000;
    traffic(300);
    env.drain();
    link.channel.return_drop_ppm = 0;
    if (link.channel.returns_dropped == 0) fail("no return word lost");
    expect_count(LCNT_NAKS, 0);
    check_registers();
  endtask

  // One event, fewer frames than ACK_INTERVAL, then no traffic. Its
  // acknowledgement is lost, the timeout sends every frame again, and each
  // one is answered with the same ACK, of which the first releases them all.
  task dup_tail_test();
    longint frames;
    wait_up();
    link.channel.return_cut = 1'b1;
    traffic(1);
    wait_events();
    wait_replay();
    link.channel.return_cut = 1'b0;
    env.drain();
    frames = link.sink.new_frames;
    if (frames < 2 || frames >= link.receiver.ack_interval)
      fail($sformatf("the event took %0d frames, 2 to %0d wanted", frames, link.receiver.ack_interval - 1));
    expect_count(LCNT_FRAMES, frames);
    expect_count(LCNT_TIMEOUTS, 1);
    expect_count(LCNT_REPLAYS, frames);
    expect_count(LCNT_IGNORED, frames - 1);
    expect_count(LCNT_NAKS, 0);
    if (link.receiver.frames_delivered != frames)
      fail($sformatf("%0d frames delivered, %0d sent", link.receiver.frames_delivered, frames));
    if (link.receiver.frames_behind != frames)
      fail($sformatf("%0d frames answered as sent again, %0d expected", link.receiver.frames_behind, frames));
    check_registers();
  endtask

  // The return path is held through REPLAY_LIMIT timeouts and more, then let go.
  task replay_limit_test();
    localparam int LIMIT   = 3;
    localparam int TIMEOUT = 1500;
    int unsigned value;
    longint      timeouts;
    longint      start;
    wait_up();
    write(LINK_ADDR_LIMIT, LIMIT);
    write(LINK_ADDR_TIMEOUT, TIMEOUT);
    link.channel.return_held = 1'b1;
    traffic(4);
    start = env.cycle;
    while (link.model.count_lo[LCNT_TIMEOUTS] < LIMIT && env.cycle - start < WAIT_LIMIT) env.wait_cycles(1);
    env.wait_cycles(TIMEOUT / 2);
    read(LINK_ADDR_STATUS, value);
    if (!value[0]) fail("LINK_FAIL not set after REPLAY_LIMIT timeouts in a row");
    expect_count(LCNT_TIMEOUTS, LIMIT);
    expect_cover("mc_link_link_fail", link.model.cover_link_fail);

    // retry goes on
    timeouts = link.model.count_lo[LCNT_TIMEOUTS];
    env.wait_cycles(2 * TIMEOUT);
    if (link.model.count_lo[LCNT_TIMEOUTS] < timeouts + 2) fail("retry stopped at LINK_FAIL");
    link.channel.return_held = 1'b0;
    env.drain();
    read(LINK_ADDR_STATUS, value);
    if (!value[0]) fail("LINK_FAIL cleared without a write");
    write(LINK_ADDR_STATUS, LINK_STATUS_FAIL);
    read(LINK_ADDR_STATUS, value);
    if (value[0]) fail("LINK_FAIL not cleared by writing 1");
    traffic(20);
    env.drain();
    check_registers();
  endtask

  // LINK_WINDOW of 4, 1 and 63 against a held return path
  task window_test();
    int windows[3] = '{4, 1, 63};
    wait_up();
    write(LINK_ADDR_FRAME_MAX, SHORT_FRAME);
    foreach (windows[w]) begin
      write(LINK_ADDR_WINDOW, windows[w]);
      link.channel.return_held = 1'b1;
      start_traffic();
      wait_window_full();
      env.wait_cycles(1500);
      stop_traffic();
      link.channel.return_held = 1'b0;
      env.drain();
    end
    expect_cover("mc_link_window_full", link.model.cover_window_full);
    check_registers();
  endtask

  // At LINK_WINDOW 63 the DAQ end sees frames up to 62 ahead after a loss,
  // and frames up to 63 behind when a full window is sent again. Each phase
  // starts from a quiet link, so the window holds only the frames it sends.
  task window_wide_test();
    wait_up();
    write(LINK_ADDR_FRAME_MAX, SHORT_FRAME);
    write(LINK_ADDR_WINDOW, 63);
    for (int phase = 0; phase < 2; phase++) begin
      wait_quiet();
      link.channel.return_cut = 1'b1;
      if (phase == 0) link.channel.drop_seqs.push_back(link.model.next_new);
      start_traffic();
      wait_window_full();
      stop_traffic();
      wait_replay();
      link.channel.return_cut = 1'b0;
      link.sink.ready_pm      = 250;
      env.wait_cycles(4000);
      link.sink.ready_pm      = 667;
      env.drain();
    end
    if (link.receiver.farthest_ahead < 62)
      fail($sformatf("farthest frame ahead %0d, 62 wanted", link.receiver.farthest_ahead));
    if (link.receiver.farthest_behind < 63)
      fail($sformatf("farthest frame behind %0d, 63 wanted", link.receiver.farthest_behind));
    check_registers();
  endtask

  // reset with frames on the uplink and return words in flight
  task reset_inflight_test();
    wait_up();
    fork
      traffic(200);
      begin
        while (link.sink.new_frames < 60 || link.channel.frames.size() == 0 ||
               link.channel.returns.size() == 0)
          env.wait_cycles(1);
        reset_now(6);
      end
    join
    wait_up();
    traffic(60);
    env.drain();
    if (link.receiver.restarts < 2) fail("the RESTART after the reset was not received");
    expect_cover("mc_link_quiet_return", link.model.cover_quiet_return);
    check_registers();
  endtask

  // the first RESTART frame lost or corrupted, or its acknowledgement lost
  task restart_test(bit corrupt, bit lose_ack);
    if (lose_ack) link.channel.drop_return_types.push_back(RET_TYPE_RESTART);
    else if (corrupt) link.channel.corrupt_restarts = 1;
    else link.channel.drop_restarts = 1;
    wait_up();
    expect_count(LCNT_REPLAYS, 1);
    expect_count(LCNT_TIMEOUTS, 1);
    expect_count(LCNT_IGNORED, corrupt ? 1 : 0);
    expect_cover("mc_link_restart_repeat", link.model.cover_restart_repeat);
    traffic(40);
    env.drain();
    if (lose_ack && link.receiver.restarts != 2)
      fail($sformatf("the DAQ end saw %0d RESTART frames, 2 expected", link.receiver.restarts));
    check_registers();
  endtask

  // A REPLAY_TIMEOUT shorter than the round trip repeats the RESTART frame,
  // so a second acknowledgement is in flight when the first one is taken.
  // Once up, it is ignored. After a reset, with the new RESTART lost, it
  // arrives in the quiet time and must not complete the new handshake.
  task stale_restart_ack_test();
    write(LINK_ADDR_TIMEOUT, 600);
    wait_up();
    env.wait_cycles(1000);
    expect_count(LCNT_IGNORED, 1);
    expect_cover("mc_link_restart_ack_up", link.model.cover_restart_ack_up);
    check_registers();

    reset_now(4);
    write(LINK_ADDR_TIMEOUT, 600);
    wait_up();
    link.channel.drop_restarts = 1;
    reset_now(4);
    wait_up();
    expect_count(LCNT_IGNORED, 1);
    expect_count(LCNT_REPLAYS, 1);
    expect_count(LCNT_TIMEOUTS, 1);
    expect_cover("mc_link_quiet_return", link.model.cover_quiet_return);
    traffic(40);
    env.drain();
    check_registers();
  endtask

  // A DAQ end that keeps its pending ACK over a RESTART returns ACK(0)
  // after the acknowledgement, which the sender ignores.
  task pending_ack_test();
    longint frames;
    wait_up();
    link.receiver.ack_delay           = 20000;
    link.receiver.keep_ack_at_restart = 1'b1;
    traffic(1);
    wait_events();
    frames = link.receiver.frames_delivered;
    if (frames == 0 || frames >= link.receiver.ack_interval)
      fail($sformatf("%0d frames delivered, 1 to 7 wanted", frames));
    reset_now(4);
    wait_up();
    env.wait_cycles(link.receiver.ack_delay + 1200);
    link.receiver.ack_delay           = 64;
    link.receiver.keep_ack_at_restart = 1'b0;
    expect_count(LCNT_IGNORED, 1);
    traffic(40);
    env.drain();
    check_registers();
  endtask

  // resets with a frame stalled on its header, in its payload and on its CRC
  task reset_midframe_test();
    wait_up();
    for (int position = 0; position < 3; position++) begin
      fork
        traffic(60);
        begin
          wait_frames(link.sink.new_frames + 10);
          if (position == 0) begin
            while (link.sink.current != null) env.wait_cycles(1);
            link.sink.hold_low(env.cycle + 1, WAIT_LIMIT);
            while (!link.sink.header_seen) env.wait_cycles(1);
          end else begin
            while (link.sink.current == null || link.sink.current.words.size() <
                   (position == 1 ? 3 : link.sink.current.length() + 1))
              env.wait_cycles(1);
            link.sink.hold_low(env.cycle + 1, WAIT_LIMIT);
          end
          env.wait_cycles(10);
          reset_now(4);
          link.sink.low_until = -1;
        end
      join
      wait_up();
      env.drain();
    end
    if (link.sink.cut_frames < 2) fail($sformatf("%0d frames cut by reset, 2 wanted", link.sink.cut_frames));
    check_registers();
  endtask

  // At LINK_WINDOW 63 with a frame waiting in the last free slot, an ACK
  // releases the whole window while the first frame of the replay is read,
  // and the framer writes the slot of that frame for the frame 64 later.
  task slot_reuse_test();
    wait_up();
    write(LINK_ADDR_FRAME_MAX, SHORT_FRAME);
    write(LINK_ADDR_WINDOW, 63);
    start_traffic();
    wait_frames(4);
    link.channel.return_cut = 1'b1;
    wait_window_full();
    stop_traffic();
    link.sink.ready_pm = 150;
    wait_replay_offered();
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(link.model.next_new, -1)), 1'b0, env.cycle + 2);
    env.wait_cycles(200);
    link.channel.return_cut = 1'b0;
    link.sink.ready_pm      = 667;
    env.drain();
    expect_cover("mc_link_ack_in_replay", link.model.cover_ack_in_replay);
    check_registers();
  endtask

  // Short frames from one chip, a window of 1 or 2 and a round trip of 40
  // cycles, so that ACKs, NAKs and timeouts meet the framer and the send
  // pipeline in every cycle.
  task pipeline_test();
    link.channel.forward_delay = 20;
    link.channel.return_delay  = 20;
    wait_up();
    env.enable(8'h01);
    write(LINK_ADDR_TIMEOUT, 300);
    link.channel.frame_corrupt_ppm = 50_000;
    link.channel.return_drop_ppm   = 50_000;
    for (int round = 0; round < 4; round++) begin
      write(LINK_ADDR_FRAME_MAX, 1 + round % 2);
      write(LINK_ADDR_WINDOW, 1 + round / 2);
      link.sink.ready_pm = round % 2 ? 1000 : 500;
      traffic(15, 2000);
      env.drain();
    end
    link.channel.frame_corrupt_ppm = 0;
    link.channel.return_drop_ppm   = 0;
    expect_cover("NAK accepted", link.model.count_lo[LCNT_NAKS]);
    expect_cover("mc_link_timeout_rewind", link.model.cover_timeout_rewind);
    check_registers();
  endtask

  // Serializer always ready: a frame misses a cycle only after a framer
  // write, which comes at most twice in a row (a full row and the CRC word's
  // row), and frames of a replay follow each other within 3 cycles.
  task bypass_test();
    link.sink.pattern = '{1'b1};
    wait_up();
    write(LINK_ADDR_FRAME_MAX, SHORT_FRAME);
    start_traffic();
    wait_frames(10);
    link.channel.return_cut = 1'b1;
    wait_window_full();
    stop_traffic();
    wait_replay();
    link.channel.return_cut = 1'b0;
    env.drain();
    if (link.sink.longest_inside_gap > 2)
      fail($sformatf("a frame missed %0d cycles in a row with ready high", link.sink.longest_inside_gap));
    if (link.sink.longest_replay_gap < 0) fail("no two frames of a replay seen with ready high");
    else if (link.sink.longest_replay_gap > 3)
      fail($sformatf("%0d cycles between frames of a replay with ready high", link.sink.longest_replay_gap));
    $display("link: longest gap inside a frame %0d, between frames of a replay %0d", link.sink.longest_inside_gap,
             link.sink.longest_replay_gap);
    check_registers();
  endtask

  // A DAQ end without ACK_DELAY leaves the last frames of a burst
  // unacknowledged. The timeout sends them again, and the ACK for a frame
  // behind the expected SEQ releases them.
  task no_ack_delay_test();
    wait_up();
    link.receiver.ack_delay = 1_000_000_000;
    for (int burst = 0; burst < 3; burst++) begin
      traffic(3);
      wait_events();
      env.wait_cycles(link.settings.replay_timeout + 3000);
    end
    env.drain();
    link.receiver.ack_delay = 64;
    expect_cover("mc_link_timeout_rewind", link.model.cover_timeout_rewind);
    if (link.receiver.delay_acks != 0) fail("an ACK sent after ACK_DELAY");
    check_registers();
  endtask

  // Every error of the channel at once, with a random serializer. The rates
  // and a short REPLAY_TIMEOUT keep the replays and the stalls after lost
  // NAKs within the chip buffers.
  task random_test();
    wait_up();
    write(LINK_ADDR_TIMEOUT, 1500);
    link.sink.ready_pm              = int'(link.rng.range(600, 1000));
    link.channel.frame_corrupt_ppm  = int'(link.rng.range(0, 3_000));
    link.channel.frame_drop_ppm     = int'(link.rng.range(0, 3_000));
    link.channel.return_drop_ppm    = int'(link.rng.range(0, 20_000));
    link.channel.return_corrupt_ppm = int'(link.rng.range(0, 10_000));
    link.channel.return_error_ppm   = int'(link.rng.range(0, 10_000));
    $display("link: ready %0d per mille, frames corrupted %0d and lost %0d, return words lost %0d, corrupted %0d and marked %0d, in 10^6",
             link.sink.ready_pm, link.channel.frame_corrupt_ppm, link.channel.frame_drop_ppm,
             link.channel.return_drop_ppm, link.channel.return_corrupt_ppm, link.channel.return_error_ppm);
    fork
      traffic(250);
      read_counters_under_traffic();
    join
    env.drain();
    link.channel.frame_corrupt_ppm  = 0;
    link.channel.frame_drop_ppm     = 0;
    link.channel.return_drop_ppm    = 0;
    link.channel.return_corrupt_ppm = 0;
    link.channel.return_error_ppm   = 0;
    link.sink.ready_pm              = 667;
    check_registers();
  endtask

  // a link counter read every 20 to 80 cycles while triggers are sent
  task read_counters_under_traffic();
    env.wait_cycles(16);
    while (env.trig.busy() || env.trig.running) begin
      if (!env.apb.busy())
        void'(env.apb.post(1'b0, LINK_ADDR_COUNT + 4 * int'(link.rng.range(0, LINK_COUNTERS - 1)), 0));
      env.wait_cycles(int'(link.rng.range(20, 80)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Retry under errors
  // ---------------------------------------------------------------------------
  // STATUS and the TRUNCATED counts are read whenever the APB is free, so
  // that TRIG_LEVEL bounds the events built while the window is held and the
  // counts settle the fragments that may have met a full buffer.
  task retry_test(int triggers, bit target);
    wait_up();
    env.status_poll = 1'b1;
    link.channel.frame_corrupt_ppm = int'(RETRY_FRAME_ERRORS * 1.0e6);
    link.channel.return_drop_ppm   = int'(RETRY_RETURN_LOSSES * 1.0e6);
    traffic(triggers);
    env.drain();
    env.status_poll                = 1'b0;
    link.channel.frame_corrupt_ppm = 0;
    link.channel.return_drop_ppm   = 0;
    check_registers();
    retry_triggers = triggers;
    retry_run      = target ? 2 : 1;
  endtask

  // Every accepted trigger's event delivered once and in order, and equal to
  // the model's, which flags a chip buffer overflow in the event it hits and
  // counts it in CHIP_COUNT TRUNCATED.
  function void retry_result(int triggers, bit target);
    bit     met;
    longint accepted;
    longint drops;
    int     errors;
    string  text;
    accepted = env.model.accepted;
    errors   = env.sb.errors + env.env_errors();
    met      = errors == 0 && env.sb.events_checked == accepted && accepted >= triggers * 9 / 10;
    drops    = 0;
    foreach (env.model.chips[c]) drops += env.model.chips[c].worlds[0].count[CNT_TRUNCATED].total;
    text = $sformatf("%0d of %0d events delivered and checked, %0d records, %0d frames (%0d corrupted), %0d return words (%0d lost), %0d fragments dropped whole and followed (%0d fragments at a full buffer settled by counter reads and blocks), %0d blocks flagged TRUNCATED, REPLAY_TIMEOUT %0d, %0d errors",
                     env.sb.events_checked, accepted, env.sb.records_checked, link.sink.frames,
                     link.channel.frames_corrupted, link.channel.returns_sent, link.channel.returns_dropped,
                     drops, env.model.maybe_read + env.model.maybe_split, env.sb.flags_seen[FLAG_TRUNCATED],
                     link.settings.replay_timeout, errors);
    if (!target) begin
      $display("link: retry under errors, %s", text);
      return;
    end
    $display("TARGET Retry under errors: %s (limit 0 errors) %s", text, met ? "MET" : "MISSED");
    if (!met) target_misses++;
  endfunction
endclass
