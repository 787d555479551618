// =============================================================================
// dmp_mc_link_tests.svh : uplink tests of the concentrator
// =============================================================================

class dmp_mc_link_tests;
  localparam int     UP_LIMIT     = 40000;
  localparam int     WAIT_LIMIT   = 200000;
  localparam real    RETRY_FRAME_ERRORS  = 1.0e-2;
  localparam real    RETRY_RETURN_LOSSES = 1.0e-2;

  dmp_mc_env      env;
  dmp_mc_link     link;
  dmp_mc_link_rng rng;
  int             target_misses;
  int             errors;
  int             retry_triggers = 3000;

  function new(dmp_mc_env env, longint seed);
    this.env  = env;
    this.link = env.link;
    rng       = new(seed ^ 64'h11F7_0C3A);
    void'($value$plusargs("retry_triggers=%d", retry_triggers));
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR link test: cycle %0d: %s", env.cycle, msg);
  endfunction

  function bit known(string name);
    case (name)
      "link_basic", "link_ready", "link_nak", "link_nak_in_replay", "link_ack_in_replay",
      "link_returns", "link_lost_acks", "link_dup_tail", "link_replay_limit", "link_window",
      "link_reset_inflight", "link_lost_restart", "link_bad_restart", "link_lost_restart_ack",
      "link_reset_midframe", "retry_short", "retry_target":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    case (name)
      "link_basic":            basic_test();
      "link_ready":            ready_test();
      "link_nak":              nak_test();
      "link_nak_in_replay":    in_replay_test(1'b1);
      "link_ack_in_replay":    in_replay_test(1'b0);
      "link_returns":          returns_test();
      "link_lost_acks":        lost_acks_test();
      "link_dup_tail":         dup_tail_test();
      "link_replay_limit":     replay_limit_test();
      "link_window":           window_test();
      "link_reset_inflight":   reset_inflight_test();
      "link_lost_restart":     restart_test(1'b0, 1'b0);
      "link_bad_restart":      restart_test(1'b1, 1'b0);
      "link_lost_restart_ack": restart_test(1'b0, 1'b1);
      "link_reset_midframe":   reset_midframe_test();
      "retry_short":           retry_test(retry_triggers);
      "retry_target":          retry_test(retry_triggers > 20000 ? retry_triggers : 20000);
      default: ;
    endcase
    link.report();
  endtask

  function int error_count();
    return errors;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment calls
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

  // triggers of the intake side's traffic, one every gap cycles on average
  task traffic(int triggers, int gap = 480);
    env.send_triggers(triggers, gap);
  endtask

  task drain();
    env.drain();
  endtask

  // CTRL returns to ENABLE low in reset, so it is written again
  task reset_now(int cycles);
    env.schedule_reset(env.cycle + 1, cycles);
    env.wait_cycles(cycles + 1);
    write(LINK_ADDR_CTRL, LINK_CTRL_RUN);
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

  task wait_idle();
    longint start;
    start = env.cycle;
    while (!link.idle(env.cycle)) begin
      if (env.cycle - start > WAIT_LIMIT) begin
        fail($sformatf("link not idle after %0d cycles, %0d frames unacknowledged", WAIT_LIMIT,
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
    replays = link.sink.replays;
    while (link.sink.replays == replays) begin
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  // Registers against the model, where the model allows a range or one value.
  task check_registers();
    int unsigned value;
    for (int f = 0; f < LINK_COUNTERS - 1; f++) begin
      read(LINK_ADDR_COUNT + 4 * f, value);
      if (link.model.counter_wrong(f, value))
        fail($sformatf("LINK_COUNT %s reads %0d, %s expected", link_counter_name(f), value,
                       link.model.range_text(f)));
    end
    read(LINK_ADDR_STATUS, value);
    if (link.model.status_wrong(value))
      fail($sformatf("STATUS reads %08h, LINK_FAIL %0d..%0d and LINK_UP %0d..%0d expected", value,
                     link.model.fail_lo, link.model.fail_hi, link.model.up_lo, link.model.up_hi));
    if (link.idle(env.cycle) && value[21:16] != 0)
      fail($sformatf("STATUS.UNACKED reads %0d on an idle link", value[21:16]));
  endtask

  // the model against what the test's own stimulus gives
  function void expect_count(int field, longint value);
    if (link.model.count_lo[field] != value || link.model.count_hi[field] != value)
      fail($sformatf("%s is %s in the model, the test expects %0d", link_counter_name(field),
                     link.model.range_text(field), value));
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
    drain();
    wait_idle();
    expect_count(LCNT_REPLAYS, 0);
    expect_count(LCNT_NAKS, 0);
    expect_count(LCNT_TIMEOUTS, 0);
    expect_count(LCNT_BAD_RETURNS, 0);
    expect_count(LCNT_IGNORED, 0);
    expect_count(LCNT_FRAMES, link.receiver.frames_delivered);
    check_registers();
  endtask

  // ready patterns, then a stall inside a frame shorter than the replay timeout
  task ready_test();
    bit patterns[4][$];
    patterns[0] = '{1'b1};
    patterns[1] = '{1'b1, 1'b0};
    patterns[2] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
    patterns[3] = '{1'b0, 1'b1, 1'b1};
    wait_up();
    foreach (patterns[p]) begin
      link.sink.pattern       = patterns[p];
      link.sink.pattern_index = 0;
      traffic(60);
      drain();
    end
    link.sink.pattern.delete();
    link.sink.ready_pm = 333;
    fork
      traffic(60);
      begin
        while (link.sink.current == null || link.sink.current.words.size() < 3) env.wait_cycles(1);
        link.sink.hold_low(env.cycle + 1, 2500);
      end
    join
    drain();
    wait_idle();
    expect_count(LCNT_REPLAYS, 0);
    expect_count(LCNT_TIMEOUTS, 0);
    if (link.sink.longest_hold < 2500) fail("the stall inside a frame did not happen");
    check_registers();
  endtask

  // one corrupted and one lost frame under traffic
  task nak_test();
    wait_up();
    fork
      traffic(400, 240);
      begin
        while (link.sink.new_frames < 40) env.wait_cycles(1);
        link.channel.corrupt_seqs.push_back(seq_add(link.model.next_new, 3));
        while (link.sink.new_frames < 120) env.wait_cycles(1);
        link.channel.drop_seqs.push_back(seq_add(link.model.next_new, 3));
      end
    join
    drain();
    wait_idle();
    expect_count(LCNT_NAKS, 2);
    expect_count(LCNT_TIMEOUTS, 0);
    expect_count(LCNT_BAD_RETURNS, 0);
    expect_count(LCNT_IGNORED, 0);
    if (link.model.count_lo[LCNT_REPLAYS] == 0) fail("no frame sent again after a NAK");
    check_registers();
  endtask

  // Return words are lost until the window is full and the timeout rewinds
  // to the oldest frame. The frames sent again take longer than the round
  // trip, so acknowledgements of the frames before them arrive in the replay.
  // With a NAK, a frame of the window was lost first and a frame of the
  // replay is corrupted.
  task in_replay_test(bit with_nak);
    int oldest;
    wait_up();
    fork
      traffic(200, 200);
      begin
        while (link.sink.new_frames < 20) env.wait_cycles(1);
        link.channel.return_cut = 1'b1;
        oldest = seq_add(link.model.released, 1);
        if (with_nak) begin
          link.channel.drop_seqs.push_back(seq_add(link.model.next_new, 4));
          link.channel.corrupt_replayed_seqs.push_back(seq_add(link.model.next_new, 7));
        end
        wait_window_full();
        wait_replay();
        link.channel.return_cut = 1'b0;
        link.sink.ready_pm      = 250;
        env.wait_cycles(3000);
        link.sink.ready_pm      = 667;
      end
    join
    drain();
    wait_idle();
    if (with_nak) expect_cover("mc_link_nak_in_replay", link.model.cover_nak_in_replay);
    expect_cover("mc_link_ack_in_replay", link.model.cover_ack_in_replay);
    expect_cover("mc_link_timeout_rewind", link.model.cover_timeout_rewind);
    expect_cover("mc_link_window_full", link.model.cover_window_full);
    check_registers();
  endtask

  // return words of every kind the sender ignores or refuses, on an idle link
  // and with frames unacknowledged
  task returns_test();
    int  seq;
    int  base;
    bit [31:0] word;
    wait_up();
    traffic(40);
    drain();
    wait_idle();

    seq  = link.model.next_new;
    base = int'(env.cycle) + 20;
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, -1)), 1'b0, base);
    link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, 10)), 1'b0, base + 40);
    link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, 10)), 1'b0, base + 80);
    link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, -1)), 1'b0, base + 120);
    link.channel.inject(make_return(RET_TYPE_RESERVED, seq), 1'b0, base + 160);
    word = make_return(RET_TYPE_ACK, seq_add(seq, -1));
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
      traffic(40);
      begin
        while (link.model.unacked() < 6) env.wait_cycles(1);
        seq  = link.model.next_new;
        base = int'(env.cycle) + 4;
        link.channel.inject(make_return(RET_TYPE_ACK, seq_add(seq, 40)), 1'b0, base);
        link.channel.inject(make_return(RET_TYPE_ACK, link.model.released), 1'b0, base + 8);
        link.channel.inject(make_return(RET_TYPE_NAK, seq_add(seq, 40)), 1'b0, base + 16);
        link.channel.inject(make_return(RET_TYPE_RESERVED, seq_add(seq, -1)), 1'b0, base + 24);
        env.wait_cycles(40);
        link.channel.return_held = 1'b0;
      end
    join
    drain();
    wait_idle();
    if (link.model.count_lo[LCNT_IGNORED] < 9) fail("injected return words not all ignored");
    check_registers();
  endtask

  task lost_acks_test();
    wait_up();
    link.channel.return_drop_ppm = 100_000;
    traffic(500, 240);
    drain();
    link.channel.return_drop_ppm = 0;
    wait_idle();
    if (link.channel.returns_dropped == 0) fail("no return word lost");
    expect_count(LCNT_NAKS, 0);
    check_registers();
  endtask

  // One event, then no traffic. Its acknowledgement is lost, the timeout
  // sends every frame again, and each one is answered with the same ACK.
  task dup_tail_test();
    longint frames;
    wait_up();
    write(LINK_ADDR_FRAME_MAX, 4);
    link.channel.return_cut = 1'b1;
    traffic(1);
    drain();
    wait_replay();
    link.channel.return_cut = 1'b0;
    wait_idle();
    frames = link.sink.new_frames;
    if (frames < 2 || frames > 16) fail($sformatf("the event took %0d frames, 2 to 16 wanted", frames));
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
    longint      first_timeout;
    wait_up();
    write(LINK_ADDR_LIMIT, LIMIT);
    write(LINK_ADDR_TIMEOUT, TIMEOUT);
    link.channel.return_held = 1'b1;
    traffic(4);
    while (link.model.count_lo[LCNT_TIMEOUTS] < LIMIT) env.wait_cycles(1);
    env.wait_cycles(TIMEOUT / 2);
    read(LINK_ADDR_STATUS, value);
    if (!value[0]) fail("LINK_FAIL not set after REPLAY_LIMIT timeouts in a row");
    expect_count(LCNT_TIMEOUTS, LIMIT);
    check_registers();
    expect_cover("mc_link_link_fail", link.model.cover_link_fail);

    // retry goes on
    first_timeout = link.model.count_lo[LCNT_TIMEOUTS];
    env.wait_cycles(2 * TIMEOUT);
    if (link.model.count_lo[LCNT_TIMEOUTS] < first_timeout + 2) fail("retry stopped at LINK_FAIL");
    link.channel.return_held = 1'b0;
    drain();
    wait_idle();
    read(LINK_ADDR_STATUS, value);
    if (!value[0]) fail("LINK_FAIL cleared without a write");
    write(LINK_ADDR_STATUS, LINK_STATUS_FAIL);
    read(LINK_ADDR_STATUS, value);
    if (value[0]) fail("LINK_FAIL not cleared by writing 1");
    traffic(40);
    drain();
    wait_idle();
    check_registers();
  endtask

  // LINK_WINDOW of 4, 1 and 63 against a held return path
  task window_test();
    int windows[3] = '{4, 1, 63};
    wait_up();
    foreach (windows[w]) begin
      write(LINK_ADDR_WINDOW, windows[w]);
      link.channel.return_held = 1'b1;
      fork
        traffic(windows[w] == 63 ? 150 : 30, 120);
        begin
          wait_window_full();
          env.wait_cycles(300);
          link.channel.return_held = 1'b0;
        end
      join
      drain();
      wait_idle();
    end
    expect_cover("mc_link_window_full", link.model.cover_window_full);
    check_registers();
  endtask

  // reset with frames on the uplink and return words in flight
  task reset_inflight_test();
    wait_up();
    fork
      traffic(300, 240);
      begin
        while (link.sink.new_frames < 60 || link.channel.frames.size() == 0 ||
               link.channel.returns.size() == 0)
          env.wait_cycles(1);
        reset_now(6);
      end
    join
    wait_up();
    traffic(100);
    drain();
    wait_idle();
    if (link.receiver.restarts < 2) fail("the RESTART after the reset was not received");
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
    traffic(60);
    drain();
    wait_idle();
    if (lose_ack && link.receiver.restarts != 2)
      fail($sformatf("the DAQ end saw %0d RESTART frames, 2 expected", link.receiver.restarts));
    check_registers();
  endtask

  // resets with a frame stalled on its header, in its payload and on its CRC
  task reset_midframe_test();
    wait_up();
    for (int position = 0; position < 3; position++) begin
      fork
        traffic(80, 240);
        begin
          while (link.sink.new_frames < 10) env.wait_cycles(1);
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
      drain();
      wait_idle();
    end
    if (link.sink.cut_frames < 2) fail($sformatf("%0d frames cut by reset, 2 wanted", link.sink.cut_frames));
    check_registers();
  endtask

  // ---------------------------------------------------------------------------
  // Retry under errors
  // ---------------------------------------------------------------------------
  task retry_test(int triggers);
    wait_up();
    link.channel.frame_corrupt_ppm = int'(RETRY_FRAME_ERRORS * 1.0e6);
    link.channel.return_drop_ppm   = int'(RETRY_RETURN_LOSSES * 1.0e6);
    traffic(triggers);
    drain();
    wait_idle();
    check_registers();
    retry_target(triggers);
  endtask

  function void retry_target(int triggers);
    bit met;
    met = env.events_checked() >= triggers && env.event_errors() == 0 && link.error_count() == 0 &&
          errors == 0;
    $display("TARGET Retry under errors: %0d events over %0d frames (%0d corrupted), %0d return words lost, %0d errors %s",
             env.events_checked(), link.sink.frames, link.channel.frames_corrupted,
             link.channel.returns_dropped, env.event_errors() + link.error_count() + errors,
             met ? "MET" : "MISSED");
    if (!met) target_misses++;
  endfunction
endclass
