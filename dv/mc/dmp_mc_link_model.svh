// =============================================================================
// dmp_mc_link_model.svh : sender state, link counters and STATUS
// =============================================================================

// The sender's state is rebuilt from the frames offered at the uplink and the
// return words at i_ret. Every count is kept as a range: lo holds what surely
// happened and hi what may have. A count is exact where the two meet. Each
// step is also kept with the reads that count it, in the cycle the datasheet
// gives for its counter or, where it leaves the cycle open (the first read
// of a frame, a RESTART repeat), a range of cycles.
class dmp_mc_link_model;
  typedef enum {
    PHASE_QUIET,
    PHASE_AWAIT,
    PHASE_UP
  } phase_e;

  // latest cycle, after a return word at the port, of the sender's step
  localparam int     STEP_LATENCY = 8;
  // cycles by which the first read of a frame may go before its offer
  localparam int     OFFER_LEAD   = 16;
  localparam int     STEP_HISTORY = 512;

  dmp_mc_link_settings settings;

  phase_e phase = PHASE_QUIET;
  int     released;
  int     next_new = 1;
  bit     replaying;

  // a release during a replay, and the frames sent again after it
  longint release_cycle = -1;
  int     release_grace;

  // replay timer, restarted between early and late
  bit     timer_running;
  longint timer_early;
  longint timer_late;
  bit     timeout_maybe;

  // rewinds in a row without a release
  longint rewinds_lo;
  longint rewinds_hi;

  // counters and STATUS bits
  longint count_lo[LINK_COUNTERS-1];
  longint count_hi[LINK_COUNTERS-1];
  dmp_mc_counter history[LINK_COUNTERS-1];
  bit     fail_lo;
  bit     fail_hi;
  bit     up_lo;
  bit     up_hi;
  string  unsure[$];

  // cycles in which the link stepped, latest last
  longint steps[$];

  // cover points
  longint cover_nak_in_replay;
  longint cover_ack_in_replay;
  longint cover_timeout_rewind;
  longint cover_restart_repeat;
  longint cover_window_full;
  longint cover_link_fail;
  longint cover_return_ignored;
  longint cover_return_bad;
  longint cover_quiet_return;
  longint cover_restart_ack_up;
  longint cover_seq_wrap;
  int     errors;

  function new(dmp_mc_link_settings settings);
    this.settings = settings;
    reset();
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR link model: cycle %0d: %s", cycle, msg);
  endfunction

  function void maybe(string what);
    if (unsure.size() < 1000) unsure.push_back(what);
  endfunction

  function void stepped(longint cycle);
    steps.push_back(cycle);
    if (steps.size() > STEP_HISTORY) void'(steps.pop_front());
  endfunction

  // no step within span cycles of x
  function bit steady(longint x, int span);
    foreach (steps[i]) if (steps[i] >= x - span && steps[i] <= x + span) return 1'b0;
    return 1'b1;
  endfunction

  // A read whose access phase begins in cycle x counts the step if x is at
  // least lo, and for certain if x is at least hi.
  function void count(int field, longint cycle, longint lo, longint hi);
    count_lo[field]++;
    count_hi[field]++;
    history[field].step(lo, hi);
    stepped(cycle);
  endfunction

  function void reset();
    phase         = PHASE_QUIET;
    released      = 0;
    next_new      = 1;
    replaying     = 1'b0;
    release_cycle = -1;
    release_grace = 0;
    timer_running = 1'b0;
    timeout_maybe = 1'b0;
    rewinds_lo    = 0;
    rewinds_hi    = 0;
    fail_lo       = 1'b0;
    fail_hi       = 1'b0;
    up_lo         = 1'b0;
    up_hi         = 1'b0;
    foreach (count_lo[f]) begin
      count_lo[f] = 0;
      count_hi[f] = 0;
      history[f]  = new(MC_LINK_COUNT_MAX);
    end
    unsure.delete();
  endfunction

  function int unacked();
    return seq_distance(released, next_new) - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames at the uplink
  // ---------------------------------------------------------------------------
  // output_busy_from: the latest cycle before the offer in which the output
  // was empty or offered the word before the header
  function int header_offered(longint cycle, bit [31:0] header, longint output_busy_from);
    int     seq;
    longint read_from;
    seq = int'(header[7:0]);
    stepped(cycle);
    read_from = output_busy_from - OFFER_LEAD;

    if (header[27]) begin
      if (phase == PHASE_UP) begin
        fail(cycle, "RESTART frame after its acknowledgement was taken");
      end else if (phase == PHASE_AWAIT) begin
        count(LCNT_REPLAYS, cycle, read_from, cycle - 2);
        count(LCNT_TIMEOUTS, cycle, read_from - STEP_LATENCY, cycle - 2);
        cover_restart_repeat++;
      end
      phase = PHASE_AWAIT;
      return FRAME_RESTART;
    end

    if (phase != PHASE_UP) begin
      fail(cycle, $sformatf("data frame SEQ %0d before a RESTART acknowledgement", seq));
      return FRAME_WRONG;
    end

    if (seq == next_new) begin
      // unacknowledged from the first read, some cycles before the offer
      if (unacked() == 0) start_timer(read_from, cycle);
      next_new = seq_add(next_new, 1);
      count(LCNT_FRAMES, cycle, read_from, cycle - 2);
      replaying = 1'b0;
      if (unacked() > settings.window_bound)
        fail(cycle, $sformatf("data frame SEQ %0d makes %0d frames unacknowledged, LINK_WINDOW %0d",
                              seq, unacked(), settings.link_window));
      if (unacked() == settings.link_window) cover_window_full++;
      if (seq == 0) cover_seq_wrap++;
      return FRAME_NEW;
    end
    if (seq_distance(seq, next_new) >= 1 && seq_distance(seq, next_new) < LINK_SLOTS) begin
      count(LCNT_REPLAYS, cycle, read_from, cycle - 2);
      replaying = seq_add(seq, 1) != next_new;
      if (seq_distance(released, seq) == 0 || seq_distance(released, seq) > unacked()) released_again(cycle, seq);
      return FRAME_REPLAY;
    end
    fail(cycle, $sformatf("data frame SEQ %0d, neither new (%0d) nor among the last 63", seq, next_new));
    return FRAME_WRONG;
  endfunction

  // After a release in a replay, sending goes on with the oldest frame still
  // unacknowledged. The frame read before the sender took the release may
  // still go out, so one such frame is let through.
  function void released_again(longint cycle, int seq);
    if (release_cycle >= 0 && cycle <= release_cycle + STEP_LATENCY) return;
    if (release_grace > 0) begin
      release_grace--;
      return;
    end
    fail(cycle, $sformatf("frame SEQ %0d sent again after its release (oldest unacknowledged %0d)", seq,
                          seq_add(released, 1)));
  endfunction

  function void frame_done(longint cycle, dmp_mc_link_frame frame);
    stepped(cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Return words at i_ret
  // ---------------------------------------------------------------------------
  function void go_up();
    phase         = PHASE_UP;
    released      = 0;
    next_new      = 1;
    timer_running = 1'b0;
    rewinds_lo    = 0;
    rewinds_hi    = 0;
    up_lo         = 1'b1;
    up_hi         = 1'b1;
  endfunction

  function void ignored(longint cycle);
    count(LCNT_IGNORED, cycle, cycle + 1, cycle + 1);
    cover_return_ignored++;
  endfunction

  function void return_word(longint cycle, bit [31:0] word, bit error);
    int seq;
    int distance;
    int outstanding;

    stepped(cycle);
    if (error || !return_crc_good(word)) begin
      count(LCNT_BAD_RETURNS, cycle, cycle + 1, cycle + 1);
      cover_return_bad++;
      return;
    end
    seq = int'(word[15:8]);
    if (word[29:16] != 0) maybe($sformatf("cycle %0d: return word %08h with reserved bits set", cycle, word));

    case (phase)
      PHASE_QUIET: begin
        // STATUS.LINK_UP reads "arrived since reset", so an acknowledgement
        // in the quiet time may set it although the sender ignores it
        ignored(cycle);
        cover_quiet_return++;
        if (word[31:30] == RET_TYPE_RESTART) up_hi = 1'b1;
        return;
      end
      PHASE_AWAIT: begin
        if (word[31:30] == RET_TYPE_RESTART) go_up();
        else ignored(cycle);
        return;
      end
      default: ;
    endcase

    distance    = seq_distance(released, seq);
    outstanding = seq_distance(released, next_new);
    case (word[31:30])
      RET_TYPE_ACK: begin
        if (distance >= 1 && distance < outstanding) begin
          if (replaying) cover_ack_in_replay++;
          released = seq;
          release_frames(cycle);
        end else begin
          ignored(cycle);
        end
      end
      RET_TYPE_NAK: begin
        if (distance >= 1 && distance <= outstanding) begin
          count(LCNT_NAKS, cycle, cycle + 1, cycle + 1);
          if (replaying) cover_nak_in_replay++;
          if (distance > 1) begin
            released = seq_add(seq, -1);
            release_frames(cycle);
          end else begin
            rewinds_lo++;
            rewinds_hi++;
            fail_check(cycle);
            if (unacked() > 0) start_timer(cycle, cycle + STEP_LATENCY);
          end
          release_cycle = cycle;
          release_grace = 1;
        end else begin
          ignored(cycle);
        end
      end
      RET_TYPE_RESTART: begin
        cover_restart_ack_up++;
        ignored(cycle);
      end
      default: ignored(cycle);
    endcase
  endfunction

  function void release_frames(longint cycle);
    rewinds_lo    = 0;
    rewinds_hi    = 0;
    release_cycle = cycle;
    release_grace = 1;
    if (unacked() > 0) start_timer(cycle, cycle + STEP_LATENCY);
    else stop_timer();
  endfunction

  // a timeout that may have come before the timer stopped stays possible
  function void stop_timer();
    if (timer_running && timeout_maybe)
      history[LCNT_TIMEOUTS].step(timer_early + settings.replay_timeout - 1, MC_NEVER, -1, 1'b1);
    timer_running = 1'b0;
    timeout_maybe = 1'b0;
  endfunction

  function void start_timer(longint early, longint late);
    stop_timer();
    timer_running = 1'b1;
    timer_early   = early;
    timer_late    = late;
    timeout_maybe = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle, after the return word
  // ---------------------------------------------------------------------------
  function void tick(longint cycle);
    // a lower LINK_WINDOW binds once the frames above it are released
    if (unacked() <= settings.link_window) settings.window_bound = settings.link_window;
    if (phase != PHASE_UP || !timer_running) return;
    if (!timeout_maybe && cycle >= timer_early + settings.replay_timeout) begin
      timeout_maybe = 1'b1;
      count_hi[LCNT_TIMEOUTS]++;
      rewinds_hi++;
      stepped(cycle);
      fail_check(cycle);
    end
    if (cycle >= timer_late + settings.replay_timeout) begin
      // the rewind comes in the REPLAY_TIMEOUT-th cycle of the run
      if (!timeout_maybe) count_hi[LCNT_TIMEOUTS]++;
      history[LCNT_TIMEOUTS].step(timer_early + settings.replay_timeout - 1, timer_late + settings.replay_timeout - 1);
      count_lo[LCNT_TIMEOUTS]++;
      rewinds_lo++;
      cover_timeout_rewind++;
      stepped(cycle);
      timer_early  += settings.replay_timeout;
      timer_late   += settings.replay_timeout + 2;
      timeout_maybe = 1'b0;
      fail_check(cycle);
    end
  endfunction

  function void fail_check(longint cycle);
    if (rewinds_lo >= settings.replay_limit && !fail_lo) begin
      fail_lo = 1'b1;
      cover_link_fail++;
      stepped(cycle);
    end
    if (rewinds_hi >= settings.replay_limit && !fail_hi) begin
      fail_hi = 1'b1;
      stepped(cycle);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register writes, in force from the next cycle
  // ---------------------------------------------------------------------------
  // Whether LINK_FAIL is set again by the rewinds after the REPLAY_LIMIT-th
  // is open, so a clear while they go on leaves a range.
  function void written(longint cycle, int unsigned addr, int unsigned data);
    if (addr == LINK_ADDR_STATUS && data[0]) begin
      fail_lo = 1'b0;
      fail_hi = rewinds_hi >= settings.replay_limit;
      if (fail_hi) maybe("LINK_FAIL cleared while the rewinds in a row reach REPLAY_LIMIT");
    end
    if (addr >= LINK_ADDR_COUNT && addr < LINK_ADDR_COUNT + 4 * (LINK_COUNTERS - 1)) begin
      count_lo[(addr - LINK_ADDR_COUNT) / 4] = 0;
      count_hi[(addr - LINK_ADDR_COUNT) / 4] = 0;
      history[(addr - LINK_ADDR_COUNT) / 4].clear(cycle, null);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of values read over APB
  // ---------------------------------------------------------------------------
  function bit counter_wrong(int field, longint value);
    return value < count_lo[field] || value > count_hi[field];
  endfunction

  function bit status_wrong(int unsigned value);
    bit fail_bit;
    bit up_bit;
    fail_bit = value[0];
    up_bit   = value[1];
    if (fail_bit < fail_lo || fail_bit > fail_hi) return 1'b1;
    if (up_bit < up_lo || up_bit > up_hi) return 1'b1;
    return 1'b0;
  endfunction

  function bit exact(int field);
    return count_lo[field] == count_hi[field];
  endfunction

  function string range_text(int field);
    if (exact(field)) return $sformatf("%0d", count_lo[field]);
    return $sformatf("%0d to %0d", count_lo[field], count_hi[field]);
  endfunction

  function void report(string name);
    string text;
    text = "";
    for (int f = 0; f < LINK_COUNTERS - 1; f++)
      text = {text, $sformatf(" %s %s", link_counter_name(f), range_text(f))};
    $display("%s model:%s, LINK_FAIL %0d..%0d, LINK_UP %0d..%0d, unacknowledged %0d", name, text,
             fail_lo, fail_hi, up_lo, up_hi, unacked());
    foreach (unsure[i]) if (i < 5) $display("%s model: unsure %s", name, unsure[i]);
    if (unsure.size() > 5) $display("%s model: %0d more unsure steps", name, unsure.size() - 5);
  endfunction
endclass
