// =============================================================================
// dmp_mc_link_sink.svh : serializer at the uplink, with frame checks
// =============================================================================

class dmp_mc_link_sink;
  dmp_mc_link_rng      rng;
  dmp_mc_link_settings settings;
  dmp_mc_link_model    model;
  dmp_mc_link_channel  channel;

  // ready: per mille of random cycles, a repeated pattern, or held low
  int        ready_pm      = 667;
  bit        pattern[$];
  int        pattern_index;
  longint    low_from      = -1;
  longint    low_until     = -1;
  bit        ready;

  // cycle before
  bit        prev_checked;
  bit        prev_valid;
  bit        prev_ready;
  bit [31:0] prev_data;
  bit        prev_first;
  bit        prev_last;

  // frame being received
  dmp_mc_link_frame current;
  bit        header_seen;
  int        offered_kind;
  longint    last_low_cycle = -1;
  longint    last_crc_offer = -1;
  bit        crc_seen;

  // frames of this reset, by SEQ
  int               epoch;
  longint           cycle_out;
  longint           next_number;
  dmp_mc_link_frame by_seq[LINK_SEQ_VALUES];
  longint           last_restart_cycle = -1;
  int               restarts_this_reset;

  // statistics
  longint    words;
  longint    frames;
  longint    new_frames;
  longint    replays;
  longint    restart_frames;
  longint    cut_frames;
  longint    stalled_cycles;
  longint    held_cycles;
  longint    longest_hold;
  longint    hold_run;
  longint    shortest_restart_gap = -1;
  longint    longest_restart_gap;
  longint    first_valid_after_reset = -1;

  // gaps with ready high, inside frames and between frames of one replay
  longint    inside_gap;
  longint    longest_inside_gap;
  longint    longest_replay_gap = -1;
  longint    last_done_cycle = -1;
  int        last_done_seq = -1;
  bit        last_done_replay;
  int        errors;

  function new(dmp_mc_link_rng rng, dmp_mc_link_settings settings, dmp_mc_link_model model,
               dmp_mc_link_channel channel);
    this.rng      = rng;
    this.settings = settings;
    this.model    = model;
    this.channel  = channel;
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR link sink: cycle %0d: %s", cycle, msg);
  endfunction

  function void hold_low(longint from_cycle, longint cycles);
    low_from  = from_cycle;
    low_until = from_cycle + cycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Drive
  // ---------------------------------------------------------------------------
  function bit drive(longint cycle);
    if (cycle >= low_from && cycle < low_until) begin
      ready = 1'b0;
    end else if (pattern.size() > 0) begin
      ready         = pattern[pattern_index];
      pattern_index = (pattern_index + 1) % pattern.size();
    end else begin
      ready = rng.range(0, 999) < ready_pm;
    end
    return ready;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample
  // ---------------------------------------------------------------------------
  function void sample(longint cycle, bit rst_n, logic valid, logic [31:0] data, logic first,
                       logic last);
    if (!rst_n) begin
      if (valid !== 1'b0) fail(cycle, "o_valid is not low in reset");
      if (current != null) begin
        current.cut        = 1'b1;
        current.last_cycle = cycle;
        cut_frames++;
        channel.send_frame(current.copy(), cycle);
        current = null;
      end
      if (cycle_out > 0 || epoch == 0) begin
        epoch++;
        next_number         = 1;
        restarts_this_reset = 0;
        foreach (by_seq[s]) by_seq[s] = null;
      end
      cycle_out     = 0;
      last_done_replay = 1'b0;
      prev_checked  = 1'b0;
      header_seen   = 1'b0;
      crc_seen      = 1'b0;
      first_valid_after_reset = -1;
      return;
    end
    cycle_out++;

    if ($isunknown(valid)) begin
      fail(cycle, "o_valid is unknown");
      return;
    end
    if (valid && ($isunknown(data) || $isunknown(first) || $isunknown(last)))
      fail(cycle, "o_data, o_first or o_last unknown with o_valid");

    // quiet time after reset
    if (valid && first_valid_after_reset < 0) begin
      first_valid_after_reset = cycle_out;
      if (cycle_out <= settings.restart_quiet)
        fail(cycle, $sformatf("o_valid in cycle %0d after reset, inside RESTART_QUIET %0d",
                              cycle_out, settings.restart_quiet));
    end

    // hold rule
    if (prev_checked && prev_valid && !prev_ready) begin
      stalled_cycles++;
      if (!valid) fail(cycle, "o_valid fell before its word transferred");
      else if (data !== prev_data || first !== prev_first || last !== prev_last)
        fail(cycle, $sformatf("word changed while stalled: %08h first %0b last %0b -> %08h first %0b last %0b",
                              prev_data, prev_first, prev_last, data, first, last));
      else held_cycles++;
      hold_run++;
      if (hold_run > longest_hold) longest_hold = hold_run;
    end else begin
      hold_run = 0;
    end

    // a header offered counts as sent; the sender may act on it from now on
    if (valid && first && !header_seen) begin
      header_seen = 1'b1;
      header_offered(cycle, data);
    end
    if (valid && last && !crc_seen) begin
      crc_seen       = 1'b1;
      last_crc_offer = cycle;
    end
    if (!valid) last_low_cycle = cycle;

    if (valid && ready) word_in(cycle, data, first, last);

    if (current != null && !valid && ready) begin
      inside_gap++;
      if (inside_gap > longest_inside_gap) longest_inside_gap = inside_gap;
    end else begin
      inside_gap = 0;
    end

    prev_checked = 1'b1;
    prev_valid   = valid;
    prev_ready   = ready;
    prev_data    = data;
    prev_first   = first;
    prev_last    = last;
  endfunction

  function void header_offered(longint cycle, bit [31:0] header);
    if (header[31:28] != LINK_FRAME_MARKER || header[26:13] != 0)
      fail(cycle, $sformatf("frame header %08h has a wrong marker or reserved bits", header));
    if (header[27]) begin
      if (header[7:0] != 0 || header[12:8] != 0)
        fail(cycle, $sformatf("RESTART frame header %08h has SEQ or LENGTH set", header));
      if (restarts_this_reset > 0) begin
        longint gap;
        gap = cycle - last_restart_cycle;
        if (shortest_restart_gap < 0 || gap < shortest_restart_gap) shortest_restart_gap = gap;
        if (gap > longest_restart_gap) longest_restart_gap = gap;
        if (gap < settings.replay_timeout)
          fail(cycle, $sformatf("RESTART frame sent again after %0d cycles, REPLAY_TIMEOUT is %0d",
                                gap, settings.replay_timeout));
      end
      restarts_this_reset++;
      last_restart_cycle = cycle;
    end else if (header[12:8] < 1 || header[12:8] > settings.frame_max_bound) begin
      fail(cycle, $sformatf("data frame header %08h has LENGTH %0d, FRAME_MAX %0d", header,
                            header[12:8], settings.frame_max_bound));
    end
    // The sender may have read the frame while the output still held the
    // word before it, but not before the output last stood empty.
    offered_kind = model.header_offered(cycle, header,
                                        last_crc_offer > last_low_cycle ? last_crc_offer : last_low_cycle);
    if (offered_kind == FRAME_REPLAY && last_done_replay && header[7:0] == 8'(last_done_seq + 1) &&
        cycle - last_done_cycle - 1 > longest_replay_gap && pattern.size() == 1 && pattern[0])
      longest_replay_gap = cycle - last_done_cycle - 1;
  endfunction

  function void word_in(longint cycle, bit [31:0] data, bit first, bit last);
    words++;
    if (first) begin
      if (current != null) fail(cycle, $sformatf("o_first inside %s", current.text()));
      current             = new();
      current.first_cycle = cycle;
      current.epoch       = epoch;
    end else if (current == null) begin
      fail(cycle, $sformatf("word %08h outside a frame", data));
      return;
    end
    current.words.push_back(data);
    if (current.words.size() > LINK_PAYLOAD_MAX + 2) begin
      fail(cycle, "frame longer than 32 words without o_last");
      current = null;
      return;
    end
    if (last) begin
      if (first) fail(cycle, "o_first and o_last on one word");
      current.last_cycle = cycle;
      frame_done(cycle, current);
      current     = null;
      header_seen = 1'b0;
      crc_seen    = 1'b0;
    end
  endfunction

  function void frame_done(longint cycle, dmp_mc_link_frame frame);
    int seq;
    frames++;
    seq = frame.seq();
    if (!frame.well_formed())
      fail(cycle, $sformatf("%s: LENGTH does not match its words", frame.text()));
    if (!frame.crc_good())
      fail(cycle, $sformatf("%s: CRC %08h, %08h expected", frame.text(), frame.words[frame.words.size()-1],
                            link_frame_crc(frame.words, frame.words.size() - 1)));
    if (frame.restart()) begin
      restart_frames++;
      frame.number = 0;
    end else if (offered_kind == FRAME_NEW) begin
      new_frames++;
      frame.number = next_number++;
      by_seq[seq]  = frame;
    end else if (offered_kind == FRAME_REPLAY) begin
      replays++;
      frame.replay = 1'b1;
      if (by_seq[seq] == null) begin
        fail(cycle, $sformatf("%s sent again, but never sent first", frame.text()));
      end else begin
        frame.number   = by_seq[seq].number;
        frame.original = by_seq[seq];
        if (frame.words != by_seq[seq].words)
          fail(cycle, $sformatf("%s sent again with other words than at first", frame.text()));
      end
    end else begin
      frame.number = -1;
    end
    model.frame_done(cycle, frame);
    channel.send_frame(frame.copy(), cycle);
    last_done_cycle  = cycle;
    last_done_seq    = seq;
    last_done_replay = frame.replay;
  endfunction

  function void report(string name);
    $display("%s sink: words %0d, frames %0d (new %0d, replays %0d, RESTART %0d, cut %0d), stalled cycles %0d, longest hold %0d",
             name, words, frames, new_frames, replays, restart_frames, cut_frames, stalled_cycles, longest_hold);
    if (shortest_restart_gap >= 0)
      $display("%s sink: RESTART repeat gap %0d to %0d cycles", name, shortest_restart_gap,
               longest_restart_gap);
  endfunction
endclass
