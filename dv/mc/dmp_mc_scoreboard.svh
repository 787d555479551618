// =============================================================================
// dmp_mc_scoreboard.svh : delivered events against the reference model
// =============================================================================

class dmp_mc_scoreboard;
  dmp_mc_model          model;
  dmp_mc_payload_parser parser;
  dmp_mc_payload_event  waiting[$];

  // the model's epoch that the delivered stream belongs to, 0 before the
  // first RESTART frame
  int                   stream_epoch;
  int                   next_serial;
  longint               words_in;
  int                   marks_done;
  longint               waiting_since = -1;

  // figures
  longint               events_checked;
  longint               blocks_checked;
  longint               records_checked;
  longint               words_checked;
  longint               events_cut;
  longint               events_dropped_by_reset;
  longint               undecided_resolved;
  longint               empty_blocks;
  longint               trig_lost_events;
  longint               flags_seen[MC_FLAGS];
  longint               outcome_seen[6];
  longint               stale_discards;
  longint               drop_discards;
  longint               trunc_leaves;
  longint               trunc_stays;
  longint               waits;
  longint               lock_blocks;
  int                   errors;
  int                   event_errors;

  function new(dmp_mc_model model);
    this.model = model;
    parser     = new();
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR scoreboard: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Delivered words
  // ---------------------------------------------------------------------------
  function void step(longint cycle, dmp_mc_uplink_end uplink);
    dmp_mc_pkg::word_t word;
    forever begin
      if (marks_done < uplink.restart_marks.size() && words_in >= uplink.restart_marks[marks_done]) begin
        if (words_in != uplink.restart_marks[marks_done])
          fail(cycle, $sformatf("restart mark at %0d words, %0d taken", uplink.restart_marks[marks_done], words_in));
        restart(cycle);
        marks_done++;
        continue;
      end
      if (!uplink.delivered.try_get(word)) break;
      begin
        dmp_mc_payload_event done;
        words_in++;
        done = parser.feed(word, cycle);
        if (done != null) waiting.push_back(done);
      end
    end
    while (waiting.size() > 0) begin
      if (!ready(cycle)) break;
      compare(cycle, waiting.pop_front());
    end
  endfunction

  // The stream of the previous reset ends here, and the current one starts.
  function void restart(longint cycle);
    int cut;
    while (waiting.size() > 0 && ready(cycle)) compare(cycle, waiting.pop_front());
    events_dropped_by_reset += waiting.size();
    waiting = {};
    cut     = parser.clear();
    if (cut > 0) events_cut++;
    stream_epoch = model.epoch;
    next_serial  = 0;
  endfunction

  function bit ready(longint cycle);
    dmp_mc_event events[$];
    if (stream_epoch == 0) begin
      fail(cycle, "payload delivered before the first RESTART frame");
      waiting = {};
      return 1'b0;
    end
    if (stream_epoch == model.epoch) events = model.events;
    else if (stream_epoch == model.past_epoch) events = model.past_events;
    else begin
      waiting = {};
      return 1'b0;
    end
    if (next_serial >= events.size()) begin
      if (stream_epoch == model.epoch && model.deferred) return 1'b0;
      if (waiting_since < 0) waiting_since = cycle;
      if (cycle - waiting_since > 64) begin
        fail(cycle, $sformatf("event with ID %0d delivered, but only %0d triggers were accepted", waiting[0].words[0][27:20],
                              events.size()));
        void'(waiting.pop_front());
        waiting_since = -1;
      end
      return 1'b0;
    end
    waiting_since = -1;
    return events[next_serial].decided;
  endfunction

  // ---------------------------------------------------------------------------
  // Event compare
  // ---------------------------------------------------------------------------
  function void compare(longint cycle, dmp_mc_payload_event got);
    dmp_mc_event      e;
    dmp_mc_chip_model chips[MC_CHIPS];
    bit [31:0]        header;
    int               blocks;
    int               b;
    int               reference;
    int               errors_before;

    errors_before = errors;
    if (stream_epoch == model.epoch) begin
      e     = model.events[next_serial];
      chips = model.chips;
    end else begin
      e     = model.past_events[next_serial];
      chips = model.past_chips;
    end
    next_serial++;
    e.compared = 1'b1;

    header = got.words[0];
    blocks = $countones(e.sample);
    if (header[31:28] != MARK_EVENT || header[27:20] != e.id || header[19] != e.trig_lost ||
        header[10:4] != 0 || int'(header[3:0]) != blocks)
      fail(cycle, $sformatf("event %0d: header %08h, expected marker E, ID %0d, TRIG_LOST %0d, %0d blocks",
                            e.serial, header, e.id, e.trig_lost, blocks));
    if (header[19]) trig_lost_events++;
    if (got.block_start.size() != blocks) begin
      fail(cycle, $sformatf("event %0d (ID %0d): %0d blocks delivered, %0d expected", e.serial, e.id,
                            got.block_start.size(), blocks));
      drop_outcomes(chips, e);
      events_checked++;
      event_errors++;
      return;
    end

    b         = 0;
    reference = -1;
    for (int c = 0; c < MC_CHIPS; c++) begin
      bit [31:0]     block[$];
      dmp_mc_world   kept[$];
      dmp_mc_outcome chosen;
      bit            expect_bcid;

      if (!e.sample[c]) begin
        if (header[11 + c])
          fail(cycle, $sformatf("event %0d (ID %0d): EMPTY bit %0d set for a disabled chip", e.serial, e.id, c));
        foreach (chips[c].worlds[w]) void'(chips[c].worlds[w].outcomes.pop_front());
        continue;
      end
      got.block(b, block);
      b++;
      blocks_checked++;

      // worlds whose outcome is the block delivered
      chosen = null;
      foreach (chips[c].worlds[w]) begin
        dmp_mc_outcome o;
        o = chips[c].worlds[w].outcomes[0];
        if (o.serial != e.serial) begin
          fail(cycle, $sformatf("chip %0d: model outcome for event %0d where %0d is compared", c, o.serial, e.serial));
          continue;
        end
        if (block_equal(o.block, block)) begin
          kept.push_back(chips[c].worlds[w]);
          if (chosen == null) chosen = o;
        end
      end
      if (chosen == null) begin
        fail(cycle, $sformatf("event %0d (ID %0d) chip %0d: delivered %s, %0d words", e.serial, e.id, c,
                              block_text(block[0]), block.size()));
        foreach (chips[c].worlds[w]) begin
          if (w < 3) $display("ERROR scoreboard:   model: %s", chips[c].worlds[w].outcomes[0].text());
        end
        show_difference(chips[c].worlds[0].outcomes[0].block, block);
        foreach (chips[c].worlds[w]) void'(chips[c].worlds[w].outcomes.pop_front());
        continue;
      end
      if (kept.size() < chips[c].worlds.size()) undecided_resolved++;
      chips[c].worlds = kept;
      foreach (chips[c].worlds[w]) void'(chips[c].worlds[w].outcomes.pop_front());
      outcome_seen[chosen.kind]++;
      stale_discards += chosen.stale;
      drop_discards  += chosen.drops_discarded;
      if (chosen.waited) waits++;
      if (chosen.kind == OUT_TRUNC && chosen.trunc_leave) trunc_leaves++;
      if (chosen.kind == OUT_TRUNC && !chosen.trunc_leave) trunc_stays++;

      // EMPTY marks a block without a fragment
      if (header[11 + c] != (chosen.kind != OUT_MATCH))
        fail(cycle, $sformatf("event %0d (ID %0d): EMPTY bit %0d is %0d", e.serial, e.id, c, header[11 + c]));
      if (chosen.kind != OUT_MATCH) empty_blocks++;
      if (chosen.kind == OUT_MATCH && block[0][16 + FLAG_LINK]) lock_blocks++;

      // BCID against the first block with crossings
      expect_bcid = 1'b0;
      if (chosen.has_crossings && block.size() > 1) begin
        int start;
        start = window_start(block[1]);
        if (reference < 0) reference = start;
        else expect_bcid = start != reference;
      end
      if (block[0][16 + FLAG_BCID] != expect_bcid)
        fail(cycle, $sformatf("event %0d (ID %0d) chip %0d: BCID flag %0d, window start %0d, reference %0d",
                              e.serial, e.id, c, block[0][16 + FLAG_BCID],
                              block.size() > 1 ? window_start(block[1]) : -1, reference));
      for (int f = 0; f < MC_FLAGS; f++) if (block[0][16 + f]) flags_seen[f]++;
      records_checked += block.size() - 1 - int'(block[0][3:1]);
      words_checked   += block.size();
    end
    events_checked++;
    if (errors != errors_before) event_errors++;
  endfunction

  function void drop_outcomes(dmp_mc_chip_model chips[MC_CHIPS], dmp_mc_event e);
    foreach (chips[c]) foreach (chips[c].worlds[w])
      if (chips[c].worlds[w].outcomes.size() > 0 && chips[c].worlds[w].outcomes[0].serial == e.serial)
        void'(chips[c].worlds[w].outcomes.pop_front());
  endfunction

  // the BCID flag is checked on its own
  function bit block_equal(bit [31:0] expected[$], bit [31:0] got[$]);
    bit [31:0] mask;
    if (expected.size() != got.size()) return 1'b0;
    mask                  = '1;
    mask[16 + FLAG_BCID]  = 1'b0;
    if ((expected[0] & mask) != (got[0] & mask)) return 1'b0;
    for (int i = 1; i < got.size(); i++) if (expected[i] != got[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void show_difference(bit [31:0] expected[$], bit [31:0] got[$]);
    int shown;
    shown = 0;
    for (int i = 0; i < expected.size() || i < got.size(); i++) begin
      string a;
      string b;
      a = i < expected.size() ? $sformatf("%08h", expected[i]) : "--------";
      b = i < got.size() ? $sformatf("%08h", got[i]) : "--------";
      if (a != b && shown < 4) begin
        $display("ERROR scoreboard:   word %0d: expected %s, delivered %s", i, a, b);
        shown++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  function bit all_compared();
    return stream_epoch == model.epoch && next_serial == model.events.size() && waiting.size() == 0 &&
           parser.idle();
  endfunction

  function void final_check(longint cycle);
    if (stream_epoch != model.epoch) fail(cycle, "no RESTART frame delivered since the last reset");
    else if (next_serial != model.events.size())
      fail(cycle, $sformatf("%0d of %0d accepted triggers have their event", next_serial, model.events.size()));
    if (waiting.size() > 0) fail(cycle, $sformatf("%0d delivered events not compared", waiting.size()));
    if (!parser.idle()) fail(cycle, "the delivered stream ends inside an event");
  endfunction
endclass
