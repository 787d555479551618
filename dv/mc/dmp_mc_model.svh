// =============================================================================
// dmp_mc_model.svh : transaction-level reference model of the concentrator
// =============================================================================

// Where the datasheet leaves a cycle open (when the merge examines a chip,
// when a descriptor leaves its queue, when words are freed), the model keeps
// the cycle as a range. An outcome that differs across the range is
// undecided: the chip's state is kept once per outcome (a world), and the
// scoreboard keeps the worlds whose outcome the design gave.

localparam int OUT_MATCH   = 0;
localparam int OUT_MISSING = 1;
localparam int OUT_TRUNC   = 2;
localparam int OUT_LINK    = 3;
localparam int OUT_LATE    = 4;
localparam int OUT_NONE    = 5;

localparam int MC_WORLDS_MAX = 32;

function automatic string outcome_name(int kind);
  case (kind)
    OUT_MATCH:   return "match";
    OUT_MISSING: return "missing";
    OUT_TRUNC:   return "drop entry";
    OUT_LINK:    return "link";
    OUT_LATE:    return "late";
    default:     return "no block";
  endcase
endfunction

// -----------------------------------------------------------------------------
// Settings in force in a cycle
// -----------------------------------------------------------------------------
typedef struct {
  bit       enable;
  bit [7:0] chip_en;
  int       window;
  int       idle_close;
  int       event_timeout;
} dmp_mc_cfg_t;

// -----------------------------------------------------------------------------
// Descriptor queue entry
// -----------------------------------------------------------------------------
class dmp_mc_entry;
  int        serial;
  bit        drop;
  // a fragment that may have met a full buffer, stored or dropped until the
  // merge reaches it, with its ID queued (1), not (0) or open (-1) at close
  bit        maybe;
  int        maybe_queued;
  // a drop entry that the design may have merged into the one before it
  bit        loose;
  bit [31:0] words[$];
  longint    close_cycle;
  longint    vis_lo;
  longint    vis_hi;

  // trigger IDs, each in force from a cycle in change_lo to change_hi
  bit [7:0]  ids[$];
  longint    change_lo[$];
  longint    change_hi[$];

  function dmp_mc_entry copy();
    dmp_mc_entry other = new();
    other.serial      = serial;
    other.drop        = drop;
    other.maybe       = maybe;
    other.maybe_queued = maybe_queued;
    other.loose       = loose;
    other.words       = words;
    other.close_cycle = close_cycle;
    other.vis_lo      = vis_lo;
    other.vis_hi      = vis_hi;
    other.ids         = ids;
    other.change_lo   = change_lo;
    other.change_hi   = change_hi;
    return other;
  endfunction

  function longint visible(bit late);
    return late ? vis_hi : vis_lo;
  endfunction

  function bit [7:0] id_at(longint t, bit late);
    for (int k = ids.size() - 1; k > 0; k--) begin
      if (t >= (late ? change_hi[k] : change_lo[k])) return ids[k];
    end
    return ids[0];
  endfunction

  function bit [7:0] last_id();
    return ids[ids.size()-1];
  endfunction

  function string text();
    if (drop) return $sformatf("drop entry %0d (ID %0d)", serial, last_id());
    if (maybe) return $sformatf("fragment %0d (ID %0d, %0d words, or dropped)", serial, ids[0], words.size());
    return $sformatf("fragment %0d (ID %0d, %0d words)", serial, ids[0], words.size());
  endfunction
endclass

// -----------------------------------------------------------------------------
// Fragment being received
// -----------------------------------------------------------------------------
class dmp_mc_fragment;
  bit [7:0]  id;
  int        window;
  int        first_win;
  int        last_win;
  int        bcid;
  int        crossings;
  bit [8:0]  flags;
  bit        has_last;
  bit        timeout_only;
  bit [31:0] words[$];
  int        header_index;
  int        count;
  int        idle_run;
  longint    open_cycle;
  bit        dropping;
  longint    drop_cycle;
  bit        over;
  longint    over_cycle;
  bit        maybe;
  longint    maybe_cycle;

  function dmp_mc_fragment copy();
    dmp_mc_fragment other = new();
    other.id           = id;
    other.window       = window;
    other.first_win    = first_win;
    other.last_win     = last_win;
    other.bcid         = bcid;
    other.crossings    = crossings;
    other.flags        = flags;
    other.has_last     = has_last;
    other.timeout_only = timeout_only;
    other.words        = words;
    other.header_index = header_index;
    other.count        = count;
    other.idle_run     = idle_run;
    other.open_cycle   = open_cycle;
    other.dropping     = dropping;
    other.drop_cycle   = drop_cycle;
    other.over         = over;
    other.over_cycle   = over_cycle;
    other.maybe        = maybe;
    other.maybe_cycle  = maybe_cycle;
    return other;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Decision of one chip for one event
// -----------------------------------------------------------------------------
class dmp_mc_outcome;
  int        serial;
  int        kind;
  int        stale;
  int        stale_at[$];
  int        consumed;
  int        drops_discarded;
  bit        trunc_leave;
  bit        waited;
  bit        timeout_only;
  bit        has_crossings;
  bit [31:0] block[$];
  longint    dec_lo;
  longint    dec_hi;
  longint    pop_lo[$];
  longint    pop_hi[$];

  function bit same(dmp_mc_outcome other);
    return kind == other.kind && stale == other.stale && consumed == other.consumed &&
           block == other.block;
  endfunction

  function string text();
    string s;
    s = $sformatf("%s", outcome_name(kind));
    if (stale > 0) s = {s, $sformatf(", %0d stale", stale)};
    if (block.size() > 0) s = {s, ": ", block_text(block[0]), $sformatf(", %0d words", block.size())};
    return s;
  endfunction
endclass

// -----------------------------------------------------------------------------
// One possible state of a chip's receiver, buffer and queue
// -----------------------------------------------------------------------------
class dmp_mc_world;
  int             chip;
  int             serial;
  string          origin;

  // receiver
  bit             resync = 1'b1;
  bit             protocol;
  dmp_mc_fragment open;
  longint         formed_cycle = -MC_NEVER;

  // each fall of i_chip_locked and the cycle from which the merge takes the
  // chip as down after it
  longint         fall_cycle[$];
  longint         down_from[$];

  // room found at a first header while the queue count was open, kept until
  // later bounds settle or refute it
  int             claim_kind[$];
  longint         claim_at[$];
  longint         claim_to[$];
  int             claim_words[$];
  bit             claim_room[$];

  // queue: per entry the event that took it, and when it leaves
  dmp_mc_entry    entries[$];
  int             taken_by[$];
  longint         leave_lo[$];
  longint         leave_fixed_hi[$];
  bit             leave_known[$];
  bit             read_later[$];
  int             head;
  int             next_event;

  // decisions not yet compared
  dmp_mc_outcome  outcomes[$];

  dmp_mc_counter  count[MC_CHIP_COUNTERS];

  // evaluation
  longint         retry_at;
  bit             dirty = 1'b1;
  dmp_mc_outcome  found[$];
  longint         early_decided;
  longint         early_retry;
  int             may_take = MC_DESC_DEPTH + 1;

  function new(int chip);
    this.chip = chip;
    for (int f = 0; f < MC_CHIP_COUNTERS; f++) count[f] = new(MC_CHIP_COUNT_MAX);
  endfunction

  function dmp_mc_world copy();
    dmp_mc_world other = new(chip);
    other.origin   = origin;
    other.resync   = resync;
    other.protocol = protocol;
    other.open     = open == null ? null : open.copy();
    other.formed_cycle = formed_cycle;
    other.fall_cycle   = fall_cycle;
    other.down_from    = down_from;
    other.claim_kind   = claim_kind;
    other.claim_at     = claim_at;
    other.claim_to     = claim_to;
    other.claim_words  = claim_words;
    other.claim_room   = claim_room;
    foreach (entries[i]) other.entries.push_back(entries[i].copy());
    other.taken_by       = taken_by;
    other.leave_lo       = leave_lo;
    other.leave_fixed_hi = leave_fixed_hi;
    other.leave_known    = leave_known;
    other.read_later     = read_later;
    other.head           = head;
    other.next_event     = next_event;
    other.outcomes       = outcomes;
    for (int f = 0; f < MC_CHIP_COUNTERS; f++) other.count[f] = count[f].copy();
    other.retry_at = retry_at;
    other.may_take = may_take;
    other.dirty    = 1'b1;
    return other;
  endfunction

  // kind 0 queue room, 2 trigger ID queued (words holds it), 3 drop entry
  // renamed (words holds the serial of the renamed entry)
  function void claim(int kind, longint t, int words, bit room, longint to = 0);
    claim_kind.push_back(kind);
    claim_at.push_back(t);
    claim_to.push_back(to);
    claim_words.push_back(words);
    claim_room.push_back(room);
  endfunction

  function void add_entry(dmp_mc_entry entry);
    entries.push_back(entry);
    taken_by.push_back(-1);
    leave_lo.push_back(MC_NEVER);
    leave_fixed_hi.push_back(MC_NEVER);
    leave_known.push_back(1'b0);
    read_later.push_back(1'b0);
    dirty = 1'b1;
  endfunction

  function int entry_index(int serial);
    for (int i = entries.size() - 1; i >= 0; i--) if (entries[i].serial == serial) return i;
    return -1;
  endfunction

  // drops entries that left long ago
  function void trim(longint cutoff, dmp_mc_model model);
    while (head > 0 && entries.size() > 0 && taken_by[0] >= 0 && free_hi(0, model) < cutoff) begin
      void'(entries.pop_front());
      void'(taken_by.pop_front());
      void'(leave_lo.pop_front());
      void'(leave_fixed_hi.pop_front());
      void'(leave_known.pop_front());
      void'(read_later.pop_front());
      head--;
    end
  endfunction

  // Last cycle in which entry i may still be in the queue. A descriptor
  // leaves its queue when the merge decides on it; the words of a fragment
  // taken as a block are freed as they are read, by the event's build.
  function longint leave_hi(int i, dmp_mc_model model);
    longint hi;
    hi = leave_fixed_hi[i];
    if (taken_by[i] >= 0) begin
      longint built;
      built = model.build_hi_of(taken_by[i]);
      if (built < hi) hi = built;
    end
    return hi;
  endfunction

  function longint free_hi(int i, dmp_mc_model model);
    if (read_later[i] && taken_by[i] >= 0) return model.build_hi_of(taken_by[i]);
    return leave_hi(i, model);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Accepted trigger and its event
// -----------------------------------------------------------------------------
class dmp_mc_event;
  int       serial;
  bit [7:0] id;
  longint   accept;
  longint   deadline;
  bit       trig_lost;

  longint   s_lo;
  longint   s_hi = MC_NEVER;
  longint   build_lo;
  longint   build_hi = MC_NEVER;
  longint   not_built_before;

  bit       sample_known;
  bit [7:0] sample;
  bit       chip_done[MC_CHIPS];
  bit       decided;
  bit       compared;
  int       undecided_chips;
endclass

// -----------------------------------------------------------------------------
// One chip link
// -----------------------------------------------------------------------------
class dmp_mc_chip_model;
  int            chip;
  dmp_mc_world   worlds[$];
  longint        last_passed = -MC_NEVER;
  bit            was_enabled;
  bit            was_locked;
  bit            lock_known;
  bit            crowded;
  longint        lock_edge[$];
  bit            lock_value[$];
  longint        enable_edge[$];

  function new(int chip);
    this.chip = chip;
    reset();
  endfunction

  function void reset();
    dmp_mc_world world = new(chip);
    world.origin = "reset";
    worlds       = '{world};
    last_passed  = -MC_NEVER;
    was_enabled  = 1'b0;
    lock_known   = 1'b0;
    lock_edge    = {};
    lock_value   = {};
    enable_edge  = {};
  endfunction

  function bit locked_at(longint t);
    for (int i = lock_edge.size() - 1; i >= 0; i--) if (lock_edge[i] <= t) return lock_value[i];
    return lock_value.size() > 0 ? lock_value[0] : 1'b1;
  endfunction

  // cycle of the last fall up to t
  function longint last_fall(longint t);
    for (int i = lock_edge.size() - 1; i >= 0; i--) if (lock_edge[i] <= t && !lock_value[i]) return lock_edge[i];
    return -MC_NEVER;
  endfunction

  // first border after t, MC_NEVER if none seen yet
  function longint next_edge(longint t);
    longint found;
    found = MC_NEVER;
    for (int i = lock_edge.size() - 1; i >= 0 && lock_edge[i] > t; i--) found = lock_edge[i];
    return found;
  endfunction

  function bit enable_changed(longint from_cycle, longint to_cycle);
    foreach (enable_edge[i]) if (enable_edge[i] > from_cycle && enable_edge[i] <= to_cycle) return 1'b1;
    return 1'b0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
class dmp_mc_model;
  dmp_mc_chip_model chips[MC_CHIPS];
  dmp_mc_event      events[$];
  int               front;
  int               epoch;

  // the events and chips of the previous reset, while their words drain
  dmp_mc_chip_model past_chips[MC_CHIPS];
  dmp_mc_event      past_events[$];
  int               past_epoch = -1;
  longint           now = -1;

  // built counts of the last query, for monotone queries
  longint           sure_time = -MC_NEVER;
  int               sure_count;
  longint           possible_time = -MC_NEVER;
  int               possible_count;
  int               world_serial;
  int               entry_serial;

  // triggers
  bit               lost_pending;
  bit               deferred;
  longint           deferred_cycle;
  bit [7:0]         deferred_id;
  longint           accepted;
  longint           lost_full;
  longint           lost_duplicate;
  longint           ignored_triggers;
  dmp_mc_counter    trig_lost_count;

  // settings in force, with the CHIP_EN history of this reset
  dmp_mc_cfg_t      cfg;
  longint           chip_en_edge[$];
  bit [7:0]         chip_en_value[$];

  // choices of the pass in progress
  bit               script[$];
  int               script_pos;
  bit               taken[$];
  int               unforced[$];

  // undecided outcomes and what the tests did not keep clear of
  longint           undecided_decisions;
  longint           undecided_receiver;
  longint           maybe_fragments;
  longint           maybe_split;
  longint           maybe_read;
  longint           undecided_drop_entry;
  longint           undecided_triggers;
  longint           claims_refuted;
  longint           unclear;
  int               errors;
  bit               trace;
  bit               debug;

  // cover
  longint           cover_buffer_full;
  longint           cover_queue_full;
  longint           cover_trigger_full;
  longint           cover_trigger_duplicate;
  longint           cover_drop_update;
  longint           cover_over_255;
  longint           cover_timeout_end;
  longint           cover_idle_close;
  longint           cover_lock_close;
  longint           cover_lock_wait;
  longint           cover_flush;
  longint           cover_flags[MC_FLAGS];

  function new();
    for (int c = 0; c < MC_CHIPS; c++) chips[c] = new(c);
    trig_lost_count = new(MC_LINK_COUNT_MAX);
    trace           = $test$plusargs("trace");
    debug           = $test$plusargs("debug_split");
    reset_cfg();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR model: cycle %0d: %s", now, msg);
  endfunction

  // a case the test meant to keep clear of
  function void not_clear(string msg);
    unclear++;
    fail({"not kept clear: ", msg});
  endfunction

  function void reset_cfg();
    cfg.enable        = MC_CTRL_RESET[0];
    cfg.chip_en       = MC_CTRL_RESET[15:8];
    cfg.window        = 3;
    cfg.idle_close    = 16;
    cfg.event_timeout = MC_TIMEOUT_RESET;
  endfunction

  function void reset(longint cycle);
    now         = cycle;
    past_epoch  = epoch;
    past_events = events;
    past_chips  = chips;
    epoch++;
    foreach (chips[c]) chips[c] = new(c);
    events           = {};
    front            = 0;
    sure_time        = -MC_NEVER;
    sure_count       = 0;
    possible_time    = -MC_NEVER;
    possible_count   = 0;
    lost_pending     = 1'b0;
    deferred         = 1'b0;
    trig_lost_count  = new(MC_LINK_COUNT_MAX);
    reset_cfg();
    chip_en_edge  = '{cycle};
    chip_en_value = '{cfg.chip_en};
  endfunction

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // new values in force from cycle
  function void set_cfg(dmp_mc_cfg_t next, longint cycle);
    if (next.chip_en != cfg.chip_en) begin
      chip_en_edge.push_back(cycle);
      chip_en_value.push_back(next.chip_en);
    end
    cfg = next;
  endfunction

  function bit [7:0] chip_en_at(longint t);
    for (int i = chip_en_edge.size() - 1; i >= 0; i--) if (chip_en_edge[i] <= t) return chip_en_value[i];
    return chip_en_value[0];
  endfunction

  function bit chip_en_changed(longint from_cycle, longint to_cycle);
    foreach (chip_en_edge[i]) if (chip_en_edge[i] > from_cycle && chip_en_edge[i] <= to_cycle) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Event bounds
  // ---------------------------------------------------------------------------
  function longint build_hi_of(int serial);
    if (serial < 0 || serial >= events.size()) return MC_NEVER;
    return events[serial].build_hi;
  endfunction

  function longint build_lo_of(int serial);
    dmp_mc_event e;
    longint      lo;
    if (serial < 0) return -MC_NEVER;
    e  = events[serial];
    lo = e.decided ? e.build_lo : event_s_lo(serial);
    if (!e.decided && serial == front && e.build_lo > lo) lo = e.build_lo;
    if (e.not_built_before > lo) lo = e.not_built_before;
    return lo;
  endfunction

  function longint event_s_lo(int serial);
    longint lo;
    lo = events[serial].accept + 1;
    if (serial > 0) begin
      longint cutoff;
      cutoff = build_lo_of(serial - 1) + 1;
      if (cutoff > lo) lo = cutoff;
    end
    return lo;
  endfunction

  function longint event_s_hi(int serial);
    longint hi;
    hi = events[serial].accept + 1;
    if (serial > 0) begin
      if (events[serial-1].build_hi == MC_NEVER) return MC_NEVER;
      if (events[serial-1].build_hi + 1 > hi) hi = events[serial-1].build_hi + 1;
    end
    return hi;
  endfunction

  // Events built by the end of cycle t, for certain and at most. Events are
  // built in order, so an upper bound of one holds for those before it, and
  // a count found for a cycle holds for later cycles.
  function int built_surely(longint t);
    int n;
    n = t >= sure_time ? sure_count : 0;
    while (n < events.size() && events[n].build_hi <= t) n++;
    if (t >= sure_time) begin
      sure_time  = t;
      sure_count = n;
    end
    return n;
  endfunction

  function int built_possibly(longint t);
    int n;
    n = t >= possible_time ? possible_count : 0;
    while (n < events.size() && build_lo_of(n) <= t) n++;
    if (t >= possible_time) begin
      possible_time  = t;
      possible_count = n;
    end
    return n;
  endfunction

  function void set_build_hi(int serial, longint cycle);
    for (int i = serial; i >= 0 && events[i].build_hi > cycle; i--) events[i].build_hi = cycle;
  endfunction

  // Frames seen on the uplink: the event was built by this cycle.
  function void built_by(int serial, longint cycle);
    if (serial >= events.size()) begin
      fail($sformatf("event %0d of this reset sent, but only %0d triggers accepted", serial, events.size()));
      return;
    end
    set_build_hi(serial, cycle);
    if (events[serial].build_hi < build_lo_of(serial))
      fail($sformatf("event %0d (ID %0d) sent in cycle %0d, before it can have been built (cycle %0d)",
                     serial, events[serial].id, cycle, build_lo_of(serial)));
    mark_dirty();
  endfunction

  // A TRIG_LEVEL read: level held in cycle x + 1, so the events built by x
  function void level_read(longint x, int level);
    int queued_before;
    int built;
    int lo;
    int hi;
    queued_before = events.size();
    while (queued_before > 0 && events[queued_before-1].accept > x) queued_before--;
    built = queued_before - level;
    lo    = built_surely(x);
    hi    = built_possibly(x);
    if (level < 0 || level > MC_TRIG_DEPTH || built < lo || built > hi) begin
      fail($sformatf("STATUS.TRIG_LEVEL %0d after cycle %0d: %0d triggers accepted, %0d to %0d events built",
                     level, x, queued_before, lo, hi));
      return;
    end
    if (built > 0) set_build_hi(built - 1, x);
    for (int i = built; i < events.size(); i++)
      if (x + 1 > events[i].not_built_before) events[i].not_built_before = x + 1;
    mark_dirty();
  endfunction

  function void mark_dirty();
    foreach (chips[c]) foreach (chips[c].worlds[w]) chips[c].worlds[w].dirty = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Triggers
  // ---------------------------------------------------------------------------
  // 1 accepted, 0 lost, -1 undecided, for a trigger that sees the events
  // built up to cycle upto (by default the cycle after now)
  function int trigger_outcome(bit [7:0] id, longint upto = -1);
    int lo;
    int hi;
    bit accept_lo;
    bit accept_hi;
    if (deferred) return -1;
    if (upto < 0) upto = now;
    lo        = built_surely(upto);
    hi        = built_possibly(upto);
    accept_lo = trigger_fits(id, lo);
    accept_hi = trigger_fits(id, hi);
    if (accept_lo == accept_hi) return accept_lo;
    return -1;
  endfunction

  function bit trigger_fits(bit [7:0] id, int built);
    if (events.size() - built >= MC_TRIG_DEPTH) return 1'b0;
    for (int i = built; i < events.size(); i++) if (events[i].id == id) return 1'b0;
    return 1'b1;
  endfunction

  function void trigger(longint t, bit [7:0] id, bit sync_read);
    int outcome;
    if (!cfg.enable) begin
      ignored_triggers++;
      return;
    end
    if (deferred) begin
      not_clear($sformatf("trigger ID %0d while the trigger of cycle %0d waits for its STATUS read", id,
                          deferred_cycle));
      return;
    end
    outcome = trigger_outcome(id, t - 1);
    if (outcome < 0) begin
      if (sync_read) begin
        deferred       = 1'b1;
        deferred_cycle = t;
        deferred_id    = id;
        return;
      end
      undecided_triggers++;
      not_clear($sformatf("trigger ID %0d: queue level %0d to %0d, accepted or lost is open", id,
                          events.size() - built_possibly(t - 1), events.size() - built_surely(t - 1)));
      outcome = trigger_fits(id, built_surely(t - 1));
    end
    take_trigger(t, id, outcome == 1);
  endfunction

  function void take_trigger(longint t, bit [7:0] id, bit fits);
    dmp_mc_event e;
    if (!fits) begin
      if (events.size() - built_surely(t - 1) >= MC_TRIG_DEPTH) begin
        lost_full++;
        cover_trigger_full++;
      end else begin
        lost_duplicate++;
        cover_trigger_duplicate++;
      end
      lost_pending = 1'b1;
      trig_lost_count.step(t + MC_COUNT_TRIGGER, t + MC_COUNT_TRIGGER);
      if (trace) $display("model: cycle %0d: trigger ID %0d lost", t, id);
      return;
    end
    e           = new();
    e.serial    = events.size();
    e.id        = id;
    e.accept    = t;
    e.deadline  = t + cfg.event_timeout;
    e.trig_lost = lost_pending;
    e.build_lo  = t + 1;
    lost_pending = 1'b0;
    events.push_back(e);
    accepted++;
    mark_dirty();
    if (trace) $display("model: cycle %0d: trigger ID %0d accepted as event %0d", t, id, e.serial);
  endfunction

  // the trigger of a STATUS read's second access cycle, once the read answers
  function void deferred_level(int level);
    int built;
    int queued_before;
    if (!deferred) return;
    deferred      = 1'b0;
    queued_before = events.size();
    built         = queued_before - level;
    if (built < built_surely(deferred_cycle - 1) || built > built_possibly(deferred_cycle - 1) || level < 0) begin
      fail($sformatf("STATUS.TRIG_LEVEL %0d with %0d triggers accepted, %0d to %0d events built", level,
                     queued_before, built_surely(deferred_cycle - 1), built_possibly(deferred_cycle - 1)));
      built = built_surely(deferred_cycle - 1);
    end
    if (built > 0) set_build_hi(built - 1, deferred_cycle - 1);
    for (int i = built; i < events.size(); i++)
      if (deferred_cycle > events[i].not_built_before) events[i].not_built_before = deferred_cycle;
    take_trigger(deferred_cycle, deferred_id, trigger_fits(deferred_id, built));
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  function void step(longint t, bit [7:0] valid, bit [7:0][31:0] data, bit [7:0] ctrl, bit [7:0] error,
                     bit [7:0] locked, bit trig, bit [7:0] trig_id, bit sync_read);
    now = t;
    if (trig) trigger(t, trig_id, sync_read);
    for (int c = 0; c < MC_CHIPS; c++) chip_cycle(c, t, valid[c], data[c], ctrl[c], error[c], locked[c]);
    advance();
    if (t % 8 == 0) foreach (chips[c]) check_claims(chips[c]);
    if (t % 1024 == 0) housekeeping();
  endfunction

  function void housekeeping();
    trig_lost_count.prune(now - 64, this);
    foreach (chips[c]) begin
      foreach (chips[c].worlds[w]) begin
        chips[c].worlds[w].trim(now - 2048, this);
        foreach (chips[c].worlds[w].count[f]) chips[c].worlds[w].count[f].prune(now - 64, this);
      end
      while (chips[c].lock_edge.size() > 2 && chips[c].lock_edge[1] < now - 200000) begin
        void'(chips[c].lock_edge.pop_front());
        void'(chips[c].lock_value.pop_front());
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver
  // ---------------------------------------------------------------------------
  function void chip_cycle(int c, longint t, bit valid, bit [31:0] data, bit ctrl, bit error, bit locked);
    dmp_mc_chip_model chip;
    dmp_mc_world      snapshot[$];
    bit               enabled;
    bit               fell;
    chip    = chips[c];
    enabled = cfg.enable && cfg.chip_en[c];

    // lock history, for the merge's view
    fell = chip.lock_known && chip.was_locked && !locked;
    if (!chip.lock_known || locked != chip.was_locked) begin
      chip.lock_edge.push_back(t);
      chip.lock_value.push_back(locked);
      foreach (chip.worlds[w]) chip.worlds[w].dirty = 1'b1;
    end
    chip.was_locked = locked;
    chip.lock_known = 1'b1;

    // disabled: the open fragment goes without a trace, resync on enable
    if (enabled != chip.was_enabled) chip.enable_edge.push_back(t);
    chip.was_enabled = enabled;
    if (!enabled) begin
      foreach (chip.worlds[w]) begin
        dmp_mc_world world = chip.worlds[w];
        if (world.open != null) discard_open(world, t);
        world.resync   = 1'b1;
        world.protocol = 1'b0;
      end
      return;
    end

    // loss of lock closes the open fragment, resync when it returns
    if (!locked) begin
      snapshot = chip.worlds;
      foreach (snapshot[w]) branches(chip, snapshot[w], t, 1'b1, data, ctrl);
      if (fell) cover_lock_close++;
      if (fell && front < events.size() && events[front].accept < t && !events[front].chip_done[c]) cover_lock_wait++;
      return;
    end
    if (!valid) return;

    // rate check first, then decode errors
    if (t - chip.last_passed < MC_MIN_SPACING) begin
      foreach (chip.worlds[w]) chip.worlds[w].count[CNT_RATE].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
      return;
    end
    chip.last_passed = t;
    snapshot         = chip.worlds;
    foreach (snapshot[w]) begin
      if (error) begin
        snapshot[w].count[CNT_DECODE].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
        if (snapshot[w].open != null && !snapshot[w].resync && !snapshot[w].protocol) begin
          snapshot[w].open.flags[FLAG_CORRUPT] = 1'b1;
          snapshot[w].open.idle_run            = 0;
        end
      end else begin
        branches(chip, snapshot[w], t, 1'b0, data, ctrl);
      end
    end
  endfunction

  // One word (or a loss of lock) on one world, and on a copy for every open
  // choice met on the way.
  function void branches(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit lock_fall, bit [31:0] data,
                         bit ctrl);
    dmp_mc_world start_state;
    bit          first_taken[$];
    int          first_unforced[$];
    start_state = world.open != null && world.open.dropping ? world.copy() : null;
    script = {};
    run(chip, world, t, lock_fall, data, ctrl);
    if (start_state == null || unforced.size() == 0) return;
    first_taken    = taken;
    first_unforced = unforced;
    explore(chip, start_state, t, lock_fall, data, ctrl, first_taken, first_unforced);
  endfunction

  function void run(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit lock_fall, bit [31:0] data, bit ctrl);
    script_pos = 0;
    taken      = {};
    unforced   = {};
    if (lock_fall) begin
      // A fragment closed by the fall, or formed by a type-3 header in the
      // cycle before, delays the down state by a cycle.
      if (chip.lock_edge[chip.lock_edge.size()-1] == t) begin
        world.fall_cycle.push_back(t);
        world.down_from.push_back(world.open != null || world.formed_cycle == t - 1 ? t + 2 : t + 1);
        if (world.fall_cycle.size() > 4) begin
          void'(world.fall_cycle.pop_front());
          void'(world.down_from.pop_front());
        end
      end
      if (world.open != null && chip.lock_edge[chip.lock_edge.size()-1] == t) begin
        world.open.flags[FLAG_LINK] = 1'b1;
        close_fragment(world, t);
      end
      world.resync   = 1'b1;
      world.protocol = 1'b0;
    end else begin
      world_word(chip, world, t, data, ctrl);
    end
  endfunction

  function void explore(dmp_mc_chip_model chip, dmp_mc_world start_state, longint t, bit lock_fall, bit [31:0] data,
                        bit ctrl, bit path[$], int points[$]);
    foreach (points[k]) begin
      dmp_mc_world other;
      bit          next_path[$];
      int          next_points[$];
      script = {};
      for (int i = 0; i < points[k]; i++) script.push_back(path[i]);
      script.push_back(1'b1);
      other        = start_state.copy();
      other.serial = ++world_serial;
      run(chip, other, t, lock_fall, data, ctrl);
      next_path   = taken;
      next_points = unforced;
      add_world(chip, other);
      explore(chip, start_state, t, lock_fall, data, ctrl, next_path, next_points);
    end
    script = {};
  endfunction

  function void discard_open(dmp_mc_world world, longint t);
    world.open = null;
  endfunction

  function void world_word(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit [31:0] data, bit ctrl);
    bit [1:0] kind;
    kind = data[31:30];

    if (world.resync) begin
      if (ctrl && (kind == HDR_TRIGGER || kind == HDR_TIMEOUT)) begin
        world.resync = 1'b0;
      end else begin
        if (!(ctrl && kind == HDR_IDLE)) world.count[CNT_RESYNC].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
        return;
      end
    end
    if (world.protocol) begin
      if (ctrl && (kind == HDR_TRIGGER || kind == HDR_TIMEOUT)) world.protocol = 1'b0;
      else begin
        if (!(ctrl && kind == HDR_IDLE))
          world.count[CNT_PROTOCOL].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
        return;
      end
    end

    if (!ctrl) begin
      record_in(chip, world, t, data);
      return;
    end
    case (kind)
      HDR_IDLE: begin
        if (world.open != null && world.open.has_last) begin
          world.open.idle_run++;
          if (world.open.idle_run >= cfg.idle_close) begin
            cover_idle_close++;
            close_fragment(world, t);
          end
        end
      end
      HDR_STREAM: begin
        close_fragment(world, t);
        world.protocol = 1'b1;
        world.count[CNT_PROTOCOL].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
      end
      HDR_TRIGGER: trigger_header(chip, world, t, data);
      default:     timeout_header(chip, world, t, data);
    endcase
  endfunction

  function void record_in(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit [31:0] data);
    dmp_mc_fragment open;
    open = world.open;
    if (open == null) begin
      world.count[CNT_PROTOCOL].step(t + MC_COUNT_WORD, t + MC_COUNT_WORD);
      return;
    end
    open.idle_run = 0;
    if (open.dropping) return;
    if (open.count == MC_RECORDS_MAX) begin
      if (!open.over) begin
        open.over       = 1'b1;
        open.over_cycle = t;
        cover_over_255++;
      end
      open.flags[FLAG_TRUNCATED] = 1'b1;
      return;
    end
    if (!store_words(chip, world, t, 1)) return;
    open.words.push_back(data);
    open.count++;
  endfunction

  function void trigger_header(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit [31:0] data);
    dmp_mc_fragment open;
    bit [7:0]       id;
    int             win;
    open = world.open;
    id   = data[17:10];
    win  = int'(data[9:8]);

    // next crossing of the open fragment
    if (open != null && !open.timeout_only && id == open.id && win == open.last_win + 1 && win < open.window) begin
      open.idle_run = 0;
      open.last_win = win;
      open.has_last = (win == open.window - 1);
      if (open.dropping) return;
      end_crossing(open);
      if (!store_words(chip, world, t, 1)) return;
      open.words.push_back(data);
      open.header_index = open.words.size() - 1;
      open.count        = 0;
      open.crossings++;
      return;
    end

    close_fragment(world, t);
    open              = new();
    open.id           = id;
    open.window       = cfg.window;
    open.first_win    = win;
    open.last_win     = win;
    open.bcid         = int'(data[29:18]);
    open.crossings    = 1;
    open.has_last     = (win == cfg.window - 1);
    open.open_cycle   = t;
    open.flags[FLAG_FORMAT] = (win != 0);
    world.open        = open;
    if (!queue_room(chip, world, t)) return;
    if (!store_words(chip, world, t, 2)) return;
    open.words.push_back(32'h0);
    open.words.push_back(data);
    open.header_index = 1;
  endfunction

  function void timeout_header(dmp_mc_chip_model chip, dmp_mc_world world, longint t, bit [31:0] data);
    dmp_mc_fragment open;
    bit [7:0]       id;
    bit             second;
    id = data[17:10];
    if (world.open != null && world.open.id == id) begin
      world.open.flags[FLAG_CHIP_TIMEOUT] = 1'b1;
      cover_timeout_end++;
      close_fragment(world, t);
      return;
    end
    second = world.open != null;
    close_fragment(world, t);
    world.formed_cycle = t;
    open              = new();
    open.id           = id;
    open.window       = cfg.window;
    open.bcid         = int'(data[29:18]);
    open.timeout_only = 1'b1;
    open.open_cycle   = t;
    open.flags[FLAG_CHIP_TIMEOUT] = 1'b1;
    world.open        = open;
    if (queue_room(chip, world, t) && store_words(chip, world, t, 1)) open.words.push_back(32'h0);
    close_fragment(world, t, second ? MC_CLOSE_LATENCY + 1 : MC_CLOSE_LATENCY, MC_COUNT_WORD + 1);
  endfunction

  function void end_crossing(dmp_mc_fragment open);
    if (open.header_index > 0) open.words[open.header_index][17:10] = 8'(open.count);
  endfunction

  // ---------------------------------------------------------------------------
  // Close, drop and room
  // ---------------------------------------------------------------------------
  // A descriptor, or the drop entry in its place, is visible to the merge a
  // fixed latency after the word or condition that closes the fragment.
  function void close_fragment(dmp_mc_world world, longint t, int latency = MC_CLOSE_LATENCY,
                              int count_lag = MC_COUNT_WORD);
    dmp_mc_fragment open;
    dmp_mc_entry    entry;
    longint         seen;
    longint         at;
    open = world.open;
    if (open == null) return;
    world.open = null;
    seen       = t + latency;
    at         = t + count_lag;

    if (open.flags[FLAG_FORMAT]) world.count[CNT_FORMAT].step(at, at);
    if (open.dropping) begin
      place_drop_entry(world, open, t, seen);
      world.count[CNT_TRUNCATED].step(at, at);
      return;
    end

    end_crossing(open);
    open.words[0] = {2'(open.first_win), 5'b0, open.flags, 12'(open.bcid), 3'(open.timeout_only ? 0 : open.crossings), 1'b0};
    entry             = new();
    entry.serial      = entry_serial++;
    entry.words       = open.words;
    entry.close_cycle = t;
    entry.vis_lo      = seen;
    entry.vis_hi      = seen;
    entry.ids         = '{open.id};
    entry.change_lo   = '{seen};
    entry.change_hi   = '{seen};
    world.add_entry(entry);

    // The steps of either case carry tags until the merge settles the case.
    // A fragment with records over 255 steps TRUNCATED once in both.
    if (open.maybe) begin
      entry.maybe        = 1'b1;
      entry.maybe_queued = id_queued(open.id, t, seen);
      maybe_fragments++;
      world.count[CNT_FRAGMENTS].step(at, at, -1, 1'b0, 2 * entry.serial);
      if (open.over) world.count[CNT_TRUNCATED].step(at, at);
      else world.count[CNT_TRUNCATED].step(at, at, -1, 1'b0, 2 * entry.serial + 1);
      if (trace)
        $display("model: cycle %0d: chip %0d world %0d closes %s", t, world.chip, world.serial, entry.text());
      return;
    end
    world.count[CNT_FRAGMENTS].step(at, at);
    if (open.over) world.count[CNT_TRUNCATED].step(at, at);
    if (trace)
      $display("model: cycle %0d: chip %0d world %0d closes %s", t, world.chip, world.serial, entry.text());
  endfunction

  // A choice the datasheet leaves open inside the handling of one word or
  // condition. The first pass takes 0 at every point; each point it did not
  // force is then taken as 1 by a pass of its own on a copy of the world.
  function bit fork_point();
    bit choice;
    choice = script_pos < script.size() ? script[script_pos] : 1'b0;
    if (script_pos >= script.size()) unforced.push_back(script_pos);
    taken.push_back(choice);
    script_pos++;
    if (script_pos > script.size()) undecided_drop_entry++;
    return choice;
  endfunction

  // 1 if the ID is in the map of queued IDs in every cycle from lo to hi, 0
  // if in none, -1 if that is open. The mark is set the cycle after the
  // trigger and cleared the cycle after its event is built.
  function int id_queued(bit [7:0] id, longint lo, longint hi);
    for (int i = events.size() - 1; i >= 0 && i >= events.size() - 2 * MC_TRIG_DEPTH; i--) begin
      if (events[i].id != id || events[i].accept >= hi) continue;
      if (build_hi_of(i) < lo) continue;
      if (events[i].accept < lo && build_lo_of(i) >= hi) return 1;
      return -1;
    end
    return 0;
  endfunction

  // A drop entry takes the place of the dropped fragment's descriptor, or
  // renames the drop entry that ends the queue unless that one is at the
  // head. A fragment whose trigger is not queued leaves no entry.
  function void place_drop_entry(dmp_mc_world world, dmp_mc_fragment open, longint t, longint seen);
    int     last;
    int     choice;
    int     queued_now;
    last   = world.entries.size() - 1;

    // The world left without the entry claims the ID not queued in some
    // cycle of the window, the one with it claims the ID queued in some.
    queued_now = id_queued(open.id, t, seen);
    if (queued_now < 0) begin
      if (fork_point()) begin
        world.claim(2, t, int'(open.id), 1'b1, seen);
        world.origin = $sformatf("drop entry of ID %0d left out at cycle %0d", open.id, t);
        return;
      end
      world.claim(2, t, int'(open.id), 1'b0, seen);
    end
    if (queued_now == 0) return;

    choice = last >= 0 ? drop_choice(world, world.entries[last].serial, t, seen) : 0;
    if (choice == 2) begin
      if (fork_point()) begin
        world.claim(3, t, world.entries[last].serial, 1'b0, seen);
        world.origin = $sformatf("drop entry renamed at cycle %0d", t);
        choice       = 1;
      end else begin
        world.claim(3, t, world.entries[last].serial, 1'b1, seen);
        choice = 0;
      end
    end
    if (choice == 1) begin
      rename_drop(world, last, open.id, seen);
      return;
    end
    begin
      dmp_mc_entry entry = new();
      entry.serial      = entry_serial++;
      entry.drop        = 1'b1;
      entry.close_cycle = t;
      entry.vis_lo      = seen;
      entry.vis_hi      = seen;
      entry.ids         = '{open.id};
      entry.change_lo   = '{seen};
      entry.change_hi   = '{seen};
      world.add_entry(entry);
    end
    if (trace) $display("model: cycle %0d: chip %0d world %0d drop entry ID %0d", t, world.chip, world.serial, open.id);
  endfunction

  // 0 a new drop entry, 1 a rename of entry last (by serial), 2 open: the
  // last entry renames if it is a drop entry still in the queue and not at
  // its head when the new entry is written, from cycle t to seen
  function int drop_choice(dmp_mc_world world, int serial, longint t, longint seen);
    int last;
    bit last_present;
    bit last_gone;
    bit earlier_present;
    bit earlier_open;
    last = world.entry_index(serial);
    if (last < 0 || !world.entries[last].drop) return 0;
    last_present    = leave_lo_of(world, last) > seen;
    last_gone       = world.leave_hi(last, this) < t;
    earlier_present = 1'b0;
    earlier_open    = 1'b0;
    for (int i = 0; i < last; i++) begin
      if (leave_lo_of(world, i) > seen) earlier_present = 1'b1;
      else if (world.leave_hi(i, this) >= t) earlier_open = 1'b1;
    end
    if (last_gone || (!earlier_present && !earlier_open)) return 0;
    if (last_present && earlier_present) return 1;
    return 2;
  endfunction

  function void rename_drop(dmp_mc_world world, int index, bit [7:0] id, longint seen);
    dmp_mc_entry entry;
    entry = world.entries[index];
    entry.ids.push_back(id);
    entry.change_lo.push_back(seen);
    entry.change_hi.push_back(seen);
    world.dirty = 1'b1;
    cover_drop_update++;
  endfunction

  // Entries from the head that the event can take: up to the first whose
  // ID is the event's or queued behind it, whatever the cycle.
  function int reach(dmp_mc_world world, dmp_mc_event e);
    for (int i = world.head; i < world.entries.size(); i++) begin
      dmp_mc_entry entry;
      entry = world.entries[i];
      foreach (entry.ids[k]) begin
        if (entry.ids[k] == e.id) return i - world.head + 1;
        for (int j = e.serial + 1; j < events.size(); j++) if (events[j].id == entry.ids[k]) return i - world.head + 1;
      end
    end
    return world.entries.size() - world.head + 1;
  endfunction

  // Earliest cycle at which entry i, which no decided event took, can
  // leave: the next event may take the entries it reaches, and the ones
  // behind them wait for a later event.
  function longint frontier(dmp_mc_world world, int i);
    int next;
    next = world.next_event;
    if (next >= events.size()) return now + 2;
    if (i < world.head + world.may_take) return event_s_lo(next) + 1;
    return build_lo_of(next) + 2;
  endfunction

  function longint leave_lo_of(dmp_mc_world world, int i);
    return world.leave_known[i] ? world.leave_lo[i] : frontier(world, i);
  endfunction

  // The words of a fragment taken as a block are read once every chip of its
  // event is decided, from the cycle the event header is offered.
  function longint free_lo_of(dmp_mc_world world, int i);
    longint lo;
    lo = leave_lo_of(world, i);
    if (world.read_later[i] && world.taken_by[i] >= 0) begin
      longint offered;
      offered = build_lo_of(world.taken_by[i]) - 1;
      if (offered > lo) lo = offered;
    end
    return lo;
  endfunction

  // 1 if the fragment may be stored, after splitting the world where open
  function bit queue_room(dmp_mc_chip_model chip, dmp_mc_world world, longint t);
    int     present_lo;
    int     present_hi;
    present_lo = 0;
    present_hi = 0;
    foreach (world.entries[i]) begin
      if (leave_lo_of(world, i) > t && !world.entries[i].maybe && !world.entries[i].loose) present_lo++;
      if (world.leave_hi(i, this) >= t) present_hi++;
    end
    if (present_hi < MC_DESC_FRAGMENTS) return 1'b1;
    if (present_lo >= MC_DESC_FRAGMENTS) begin
      cover_queue_full++;
      drop_fragment(chip, world, t);
      return 1'b0;
    end
    undecided_receiver++;
    if (debug) dump(world, t);
    begin
      dmp_mc_world other;
      other = split(chip, world, $sformatf("queue count %0d to %0d at cycle %0d", present_lo, present_hi, t), 1'b1, t);
      other.claim(0, t, 0, 1'b0);
      world.claim(0, t, 0, 1'b1);
    end
    return 1'b1;
  endfunction

  // A word that may or may not find room marks the fragment as maybe
  // dropped, and the model goes on storing it. A TRUNCATED read settles the
  // case, or else the merge splits the state when it reaches the fragment
  // and the delivered block picks the one the design took. A drop is thus
  // accepted only where the buffer could have been full.
  function bit store_words(dmp_mc_chip_model chip, dmp_mc_world world, longint t, int needed);
    int     used_lo;
    int     used_hi;
    used_lo = world.open.words.size();
    used_hi = used_lo;
    foreach (world.entries[i]) begin
      if (world.entries[i].drop) continue;
      if (free_lo_of(world, i) > t && !world.entries[i].maybe) used_lo += world.entries[i].words.size();
      if (world.free_hi(i, this) >= t) used_hi += world.entries[i].words.size();
    end
    if (used_hi + needed <= MC_BUF_WORDS) return 1'b1;
    if (used_lo + needed > MC_BUF_WORDS) begin
      cover_buffer_full++;
      drop_fragment(chip, world, t);
      return 1'b0;
    end
    if (!world.open.maybe) begin
      undecided_receiver++;
      world.open.maybe       = 1'b1;
      world.open.maybe_cycle = t;
      if (trace)
        $display("model: cycle %0d: chip %0d world %0d: buffer use %0d to %0d, fragment ID %0d may drop", t,
                 chip.chip, world.serial, used_lo, used_hi, world.open.id);
    end
    return 1'b1;
  endfunction

  // The fragments that event e may reach and that no counter read has
  // settled are taken as stored in this world and as dropped in a copy,
  // before the merge decides on them.
  function void settle_maybe(dmp_mc_chip_model chip, dmp_mc_world world, dmp_mc_event e);
    int limit;
    bit any;
    any = 1'b0;
    for (int i = world.head; i < world.entries.size(); i++) any |= world.entries[i].maybe;
    if (!any) return;
    limit = world.head + reach(world, e);
    for (int i = world.head; i < world.entries.size() && i < limit; i++) begin
      dmp_mc_world other;
      if (!world.entries[i].maybe) continue;
      other        = world.copy();
      other.serial = ++world_serial;
      other.origin = $sformatf("fragment ID %0d dropped at a full buffer", world.entries[i].ids[0]);
      if (trace)
        $display("model: cycle %0d: chip %0d world %0d splits: fragment %0d stored or dropped", now, chip.chip,
                 world.serial, world.entries[i].serial);
      settle_entry(other, i, 1'b0);
      settle_entry(world, i, 1'b1);
      maybe_split++;
      add_world(chip, other);
    end
  endfunction

  // Settles entry i as stored or dropped, with its counter steps. A dropped
  // fragment whose ID was not queued leaves no entry.
  function void settle_entry(dmp_mc_world world, int i, bit stored);
    dmp_mc_entry entry;
    int          serial;
    entry  = world.entries[i];
    serial = entry.serial;
    foreach (world.count[f]) begin
      world.count[f].settle(2 * serial, stored);
      world.count[f].settle(2 * serial + 1, !stored);
    end
    world.dirty = 1'b1;
    entry.maybe = 1'b0;
    if (stored) return;
    entry.drop  = 1'b1;
    entry.words = {};
    if (entry.maybe_queued == 0) begin
      remove_entry(world, i);
      return;
    end

    // A drop entry before it that was last in the queue and not at its head
    // takes the ID instead, by the bounds known now. Where that stays open,
    // the entry counts as at most present.
    if (entry.maybe_queued < 0) entry.loose = 1'b1;
    else if (i > 0 && world.entries[i-1].drop) begin
      int choice;
      choice = drop_choice(world, world.entries[i-1].serial, entry.close_cycle, entry.vis_lo);
      if (choice == 1) begin
        rename_drop(world, i - 1, entry.ids[0], entry.vis_lo);
        remove_entry(world, i);
      end else if (choice == 2) begin
        entry.loose = 1'b1;
      end
    end
  endfunction

  function void remove_entry(dmp_mc_world world, int i);
    world.entries.delete(i);
    world.taken_by.delete(i);
    world.leave_lo.delete(i);
    world.leave_fixed_hi.delete(i);
    world.leave_known.delete(i);
    world.read_later.delete(i);
    world.dirty = 1'b1;
  endfunction

  // A read of FRAGMENTS or TRUNCATED settles the fragments whose steps are
  // past at the read, where nothing else is open in the count and the value
  // says that all or none of them happened.
  function void settle_by_count(int c, int field, longint x, longint value);
    if (field != CNT_FRAGMENTS && field != CNT_TRUNCATED) return;
    foreach (chips[c].worlds[w]) begin
      dmp_mc_world   world;
      dmp_mc_counter count;
      longint        sure;
      int            open_steps;
      int            tags[$];
      world      = chips[c].worlds[w];
      count      = world.count[field];
      sure       = count.base;
      open_steps = 0;
      foreach (count.steps[k]) begin
        dmp_mc_step_t item;
        longint       hi;
        item = count.steps[k];
        if (item.lo > x) continue;
        hi = count.step_hi(item, this);
        if (item.tag >= 0 && hi <= x && !item.maybe) tags.push_back(item.tag);
        else if (item.maybe || item.tag >= 0 || hi > x) open_steps++;
        else sure++;
      end
      if (open_steps > 0 || tags.size() == 0 || value >= count.limit) continue;
      if (value != sure && value != sure + tags.size()) continue;
      foreach (tags[k]) begin
        int  index;
        bit  happened;
        bit  stored;
        happened = value != sure;
        stored   = (tags[k] % 2 == 0) == happened;
        index    = world.entry_index(tags[k] / 2);
        if (index >= 0 && world.entries[index].maybe) settle_entry(world, index, stored);
        else foreach (world.count[f]) begin
          world.count[f].settle(2 * (tags[k] / 2), stored);
          world.count[f].settle(2 * (tags[k] / 2) + 1, !stored);
        end
        if (w == 0) maybe_read++;
      end
    end
  endfunction

  // keeps this world as the stored case and adds one with the fragment dropped
  function dmp_mc_world split(dmp_mc_chip_model chip, dmp_mc_world world, string why, bit dropped, longint t);
    dmp_mc_world other;
    other        = world.copy();
    other.serial = ++world_serial;
    other.origin = why;
    if (dropped) drop_fragment(chip, other, t);
    add_world(chip, other);
    if (trace) $display("model: cycle %0d: chip %0d world %0d splits: %s", t, chip.chip, world.serial, why);
    return other;
  endfunction

  // entries in the queue at cycle t, for certain and at most; only entries
  // closed by then count
  function void held_at(dmp_mc_world world, longint t, output int lo, output int hi);
    lo = 0;
    hi = 0;
    foreach (world.entries[i]) begin
      if (world.entries[i].close_cycle > t) continue;
      if (leave_lo_of(world, i) > t && !world.entries[i].maybe && !world.entries[i].loose) lo++;
      if (world.leave_hi(i, this) >= t) hi++;
    end
  endfunction

  // Drops the worlds whose room, or lack of it, later bounds refute.
  function void check_claims(dmp_mc_chip_model chip);
    dmp_mc_world kept[$];
    if (chip.worlds.size() < 2) return;
    foreach (chip.worlds[w]) begin
      dmp_mc_world world;
      bit          refuted;
      int          k;
      world   = chip.worlds[w];
      refuted = 1'b0;
      k       = 0;
      while (k < world.claim_at.size()) begin
        int lo;
        int hi;
        int limit;
        bit settled;
        if (world.claim_kind[k] == 3) begin
          int choice;
          choice = drop_choice(world, world.claim_words[k], world.claim_at[k], world.claim_to[k]);
          lo    = choice == 1 ? 1 : 0;
          hi    = choice == 0 ? 0 : 1;
          limit = 1;
        end else if (world.claim_kind[k] == 2) begin
          int queued_then;
          queued_then = id_queued(8'(world.claim_words[k]), world.claim_at[k], world.claim_to[k]);
          lo    = queued_then == 1 ? 1 : 0;
          hi    = queued_then == 0 ? 0 : 1;
          limit = 1;
        end else begin
          held_at(world, world.claim_at[k], lo, hi);
          limit = MC_DESC_FRAGMENTS;
        end
        if (world.claim_room[k] ? lo >= limit : hi < limit) refuted = 1'b1;
        if (debug)
          $display("model: cycle %0d: chip %0d world %0d claims %0d %s at %0d, held %0d..%0d, limit %0d%s", now,
                   chip.chip, world.serial, world.claim_kind[k], world.claim_room[k] ? "room" : "no room",
                   world.claim_at[k], lo, hi, limit, refuted ? ", refuted" : "");
        settled = world.claim_room[k] ? hi < limit : lo >= limit;
        if (settled || world.claim_at[k] < now - 1500) begin
          world.claim_kind.delete(k);
          world.claim_at.delete(k);
          world.claim_to.delete(k);
          world.claim_words.delete(k);
          world.claim_room.delete(k);
        end else begin
          k++;
        end
      end
      if (!refuted) kept.push_back(world);
    end
    if (kept.size() > 0 && kept.size() < chip.worlds.size()) begin
      claims_refuted += chip.worlds.size() - kept.size();
      chip.worlds = kept;
    end
  endfunction

  function void dump(dmp_mc_world world, longint t);
    $display("model: cycle %0d: front %0d (s %0d..%0d, build %0d..%0d), chip %0d world %0d next %0d head %0d",
             t, front, front < events.size() ? events[front].s_lo : -1,
             front < events.size() ? events[front].s_hi : -1, front < events.size() ? build_lo_of(front) : -1,
             front < events.size() ? events[front].build_hi : -1, world.chip, world.serial, world.next_event,
             world.head);
    foreach (world.entries[i])
      $display("model:   %s taken %0d known %0d leave %0d..%0d words %0d..%0d", world.entries[i].text(),
               world.taken_by[i], world.leave_known[i], leave_lo_of(world, i), world.leave_hi(i, this),
               free_lo_of(world, i), world.free_hi(i, this));
  endfunction

  function void add_world(dmp_mc_chip_model chip, dmp_mc_world world);
    if (chip.worlds.size() >= MC_WORLDS_MAX) begin
      if (!chip.crowded) not_clear($sformatf("chip %0d has %0d undecided states", chip.chip, chip.worlds.size()));
      chip.crowded = 1'b1;
      return;
    end
    chip.worlds.push_back(world);
    if (debug) $display("model: cycle %0d: chip %0d world %0d added: %s", now, chip.chip, world.serial, world.origin);
  endfunction

  // Drops the open fragment whole; its entry comes at its close.
  function void drop_fragment(dmp_mc_chip_model chip, dmp_mc_world world, longint t);
    dmp_mc_fragment open;
    open            = world.open;
    open.dropping   = 1'b1;
    open.drop_cycle = t;
    open.words      = {};
    if (trace) $display("model: cycle %0d: chip %0d world %0d drops fragment ID %0d", t, world.chip, world.serial, open.id);
  endfunction

  // ---------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------
  // IDs in the map in cycle t: the event's own and those of triggers
  // accepted behind it before t
  function bit queued(bit [7:0] id, longint t, dmp_mc_event e);
    if (id == e.id) return 1'b1;
    for (int i = e.serial + 1; i < events.size(); i++) begin
      if (events[i].accept >= t) break;
      if (events[i].id == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One decision under one reading of the open cycles, null while it waits
  // on cycles not seen yet. The merge examines the chip in every cycle from
  // the one after the start, and two cycles after a discard. combo bit 0
  // takes the latest start, bit 1 the latest entry of each descriptor.
  function dmp_mc_outcome evaluate(dmp_mc_chip_model chip, dmp_mc_world world, dmp_mc_event e, int combo,
                                   output longint retry, output longint discarded[$]);
    bit            entry_late;
    longint        t;
    int            i;
    int            stale;
    int            drops;
    bit            waited;
    longint        pops[$];
    int            stale_at[$];
    dmp_mc_outcome result;

    entry_late = combo[1];
    t          = (combo[0] ? e.s_hi : e.s_lo) + 1;
    i          = world.head;
    stale      = 0;
    drops      = 0;
    waited     = 1'b0;
    retry      = MC_NEVER;

    discarded = {};
    forever begin
      longint next;
      if (t > now || (deferred && t > deferred_cycle)) begin
        retry     = t;
        discarded = pops;
        return null;
      end
      next = MC_NEVER;
      if (i < world.entries.size()) begin
        dmp_mc_entry entry;
        longint      vis;
        entry = world.entries[i];
        vis   = entry.visible(entry_late);
        if (vis <= t) begin
          bit [7:0] id;
          id = entry.id_at(t, entry_late);
          if (!queued(id, t, e)) begin
            if (!entry.drop) begin
              stale++;
              stale_at.push_back(pops.size());
            end else begin
              drops++;
            end
            pops.push_back(t);
            i++;
            t += 2;
            continue;
          end
          result = new();
          if (entry.drop) begin
            result.kind = OUT_TRUNC;
            if (id == e.id) begin
              result.trunc_leave = 1'b1;
              pops.push_back(t);
              i++;
            end
          end else if (id == e.id) begin
            result.kind = OUT_MATCH;
            pops.push_back(t);
            i++;
          end else begin
            result.kind = OUT_MISSING;
          end
          break;
        end
        next = vis;
      end
      if (down_at(chip, world, t)) begin
        result      = new();
        result.kind = OUT_LINK;
        break;
      end
      if (t >= e.deadline) begin
        result      = new();
        result.kind = OUT_LATE;
        break;
      end
      begin
        longint border;
        border = chip.next_edge(t - 1) + 1;
        if (border < next) next = border;
        border = down_pending(chip, world, t);
        if (border < next) next = border;
      end
      if (e.deadline < next) next = e.deadline;
      if (next <= t) next = t + 1;
      t      = next;
      waited = 1'b1;
    end

    result.serial          = e.serial;
    result.drops_discarded = drops;
    result.waited          = waited;
    result.stale           = stale;
    result.stale_at        = stale_at;
    result.consumed        = i - world.head;
    result.dec_lo          = t;
    result.dec_hi          = t;
    result.pop_lo          = pops;
    result.pop_hi          = pops;
    discarded              = pops;
    make_block(world.chip, world, result);
    return result;
  endfunction

  // The merge takes a chip as down in cycle t once i_chip_locked was low in
  // the cycle before, from the cycle set at its fall.
  function bit down_at(dmp_mc_chip_model chip, dmp_mc_world world, longint t);
    longint fall;
    if (chip.locked_at(t - 1)) return 1'b0;
    fall = chip.last_fall(t - 1);
    for (int k = world.fall_cycle.size() - 1; k >= 0; k--)
      if (world.fall_cycle[k] == fall) return t >= world.down_from[k];
    return 1'b1;
  endfunction

  // cycle in which a chip that is not down yet after a fall becomes down
  function longint down_pending(dmp_mc_chip_model chip, dmp_mc_world world, longint t);
    longint fall;
    if (chip.locked_at(t - 1)) return MC_NEVER;
    fall = chip.last_fall(t - 1);
    for (int k = world.fall_cycle.size() - 1; k >= 0; k--)
      if (world.fall_cycle[k] == fall && t < world.down_from[k]) return world.down_from[k];
    return MC_NEVER;
  endfunction

  function void make_block(int chip, dmp_mc_world world, dmp_mc_outcome result);
    bit [8:0] flags;
    flags = '0;
    if (result.stale > 0) flags[FLAG_STALE] = 1'b1;
    if (result.kind == OUT_MATCH) begin
      dmp_mc_entry entry;
      bit [31:0]   reserved;
      entry                = world.entries[world.head + result.consumed - 1];
      reserved             = entry.words[0];
      flags               |= reserved[24:16];
      result.block         = entry.words;
      result.block[0]      = block_header(chip, flags, int'(reserved[15:4]), int'(reserved[3:1]));
      result.has_crossings = reserved[3:1] != 0;
      result.timeout_only  = reserved[3:1] == 0;
      return;
    end
    case (result.kind)
      OUT_MISSING: flags[FLAG_MISSING] = 1'b1;
      OUT_TRUNC:   flags[FLAG_TRUNCATED] = 1'b1;
      OUT_LINK:    flags[FLAG_LINK] = 1'b1;
      OUT_LATE:    flags[FLAG_LATE] = 1'b1;
      default: ;
    endcase
    result.block = '{block_header(chip, flags, 0, 0)};
  endfunction

  // Decides what can be decided, event by event in trigger order.
  function void advance();
    while (front < events.size()) begin
      dmp_mc_event e;
      bit          done;
      longint      lo;
      e      = events[front];
      e.s_lo = event_s_lo(front);
      e.s_hi = event_s_hi(front);

      // CHIP_EN sampled in the start cycle
      if (!e.sample_known) begin
        if (e.s_hi > now) begin
          early_bound(e);
          return;
        end
        if (chip_en_changed(e.s_lo, e.s_hi)) begin
          not_clear($sformatf("CHIP_EN changed while event %0d (ID %0d) may start, cycles %0d to %0d",
                              e.serial, e.id, e.s_lo, e.s_hi));
        end
        e.sample       = chip_en_at(e.s_hi);
        e.sample_known = 1'b1;
        foreach (chips[c]) begin
          if (!e.sample[c]) begin
            if (chips[c].enable_changed(e.s_lo, e.s_hi + 1) && cfg.chip_en[c])
              not_clear($sformatf("chip %0d enabled again cutoff the flush of event %0d", c, e.serial));
            flush(chips[c], e);
          end
        end
      end

      done = 1'b1;
      lo   = e.s_lo;
      foreach (chips[c]) begin
        longint      chip_lo;
        dmp_mc_world snapshot[$];
        if (!e.sample[c]) continue;
        snapshot = chips[c].worlds;
        foreach (snapshot[w]) if (snapshot[w].next_event == e.serial) settle_maybe(chips[c], snapshot[w], e);
        chip_lo = decide_chip(chips[c], e);
        if (!e.chip_done[c]) done = 1'b0;
        if (chip_lo > lo) lo = chip_lo;
      end
      // The header is offered two cycles after the last decision, the framer
      // takes at most a word a cycle, a block is at least its chip header,
      // and the event is built the cycle after its last word.
      if (lo + 3 + $countones(e.sample) > e.build_lo) e.build_lo = lo + 3 + $countones(e.sample);
      if (e.not_built_before > e.build_lo) e.build_lo = e.not_built_before;
      if (!done) return;
      e.decided = 1'b1;
      if (e.build_hi < e.build_lo)
        fail($sformatf("event %0d (ID %0d) sent in cycle %0d, decided no earlier than cycle %0d", e.serial,
                       e.id, e.build_hi, e.build_lo));
      front++;
    end
  endfunction

  // earliest build of an event that cannot be decided yet
  function void early_bound(dmp_mc_event e);
    longint   lo;
    bit [7:0] chip_en;
    lo      = e.s_lo;
    chip_en = chip_en_at(e.s_lo);
    foreach (chips[c]) begin
      longint chip_lo;
      if (!chip_en[c]) continue;
      chip_lo = MC_NEVER;
      foreach (chips[c].worlds[w]) begin
        dmp_mc_world world = chips[c].worlds[w];
        if (world.next_event != e.serial) continue;
        if (world.dirty || now >= world.retry_at) evaluate_world(chips[c], world, e, 1'b1);
        if (early_lo(world) < chip_lo) chip_lo = early_lo(world);
      end
      if (chip_lo > lo) lo = chip_lo;
    end
    if (lo > e.build_lo) e.build_lo = lo;
  endfunction

  // evaluates every world of a chip, splits where outcomes differ, and
  // returns the earliest decision cycle
  function longint decide_chip(dmp_mc_chip_model chip, dmp_mc_event e);
    dmp_mc_world snapshot[$];
    longint      lo;
    bit          all_done;
    lo       = MC_NEVER;
    all_done = 1'b1;
    snapshot = chip.worlds;
    foreach (snapshot[w]) begin
      dmp_mc_world world = snapshot[w];
      if (world.next_event > e.serial) begin
        if (world.outcomes.size() > 0 && world.outcomes[world.outcomes.size()-1].dec_lo < lo)
          lo = world.outcomes[world.outcomes.size()-1].dec_lo;
        continue;
      end
      if (!(world.dirty || now >= world.retry_at)) begin
        all_done = 1'b0;
        if (early_lo(world) < lo) lo = early_lo(world);
        continue;
      end
      evaluate_world(chip, world, e, 1'b0);
      if (early_lo(world) < lo) lo = early_lo(world);
      if (world.found.size() == 0) begin
        all_done = 1'b0;
        continue;
      end
      if (world.found.size() > 1) begin
        undecided_decisions++;
        if (trace) begin
          $display("model: cycle %0d: chip %0d event %0d (ID %0d) undecided:", now, chip.chip, e.serial, e.id);
          foreach (world.found[k]) $display("model:   %s", world.found[k].text());
        end
        for (int k = 1; k < world.found.size(); k++) begin
          dmp_mc_world other;
          other        = world.copy();
          other.serial = ++world_serial;
          other.origin = $sformatf("event %0d decided as %s", e.serial, outcome_name(world.found[k].kind));
          apply(other, e, world.found[k]);
          add_world(chip, other);
        end
      end
      apply(world, e, world.found[0]);
    end
    e.chip_done[chip.chip] = all_done;
    return lo;
  endfunction

  // Fills world.found with the distinct outcomes once every reading is
  // decided, or leaves it empty; early_only looks at the early start only.
  function void evaluate_world(dmp_mc_chip_model chip, dmp_mc_world world, dmp_mc_event e, bit early_only);
    longint retry_min;
    bit     pending;
    int     sure_count;
    longint sure_lo[$];
    longint sure_hi[$];
    world.found         = {};
    world.early_decided = MC_NEVER;
    world.early_retry   = MC_NEVER;
    retry_min           = MC_NEVER;
    pending             = 1'b0;
    sure_count          = -1;
    world.may_take      = reach(world, e);
    for (int combo = 0; combo < 4; combo++) begin
      dmp_mc_outcome result;
      longint        retry;
      longint        discarded[$];
      bit            known;
      int            count;
      if (early_only && combo[0]) continue;
      result = evaluate(chip, world, e, combo, retry, discarded);

      // entries discarded under every reading so far, with their cycles
      count = result == null ? discarded.size() : result.stale + result.drops_discarded;

      if (sure_count < 0 || count < sure_count) sure_count = count;
      for (int k = 0; k < count; k++) begin
        if (k >= sure_lo.size()) begin
          sure_lo.push_back(discarded[k]);
          sure_hi.push_back(discarded[k]);
        end else begin
          if (discarded[k] < sure_lo[k]) sure_lo[k] = discarded[k];
          if (discarded[k] > sure_hi[k]) sure_hi[k] = discarded[k];
        end
      end

      if (result == null) begin
        pending = 1'b1;
        if (retry < retry_min) retry_min = retry;
        if (!combo[0] && retry < world.early_retry) world.early_retry = retry;
        continue;
      end
      if (!combo[0] && result.dec_lo < world.early_decided) world.early_decided = result.dec_lo;
      known = 1'b0;
      foreach (world.found[k]) begin
        if (world.found[k].same(result)) begin
          known = 1'b1;
          if (result.dec_lo < world.found[k].dec_lo) world.found[k].dec_lo = result.dec_lo;
          if (result.dec_hi > world.found[k].dec_hi) world.found[k].dec_hi = result.dec_hi;
          foreach (result.pop_lo[p]) begin
            if (result.pop_lo[p] < world.found[k].pop_lo[p]) world.found[k].pop_lo[p] = result.pop_lo[p];
            if (result.pop_hi[p] > world.found[k].pop_hi[p]) world.found[k].pop_hi[p] = result.pop_hi[p];
          end
        end
      end
      if (!known) world.found.push_back(result);
    end
    world.dirty    = 1'b0;
    world.retry_at = retry_min;
    if (pending || early_only) world.found = {};

    // a stale discard while the decision still waits frees its place now
    if (pending && !early_only) begin
      for (int k = 0; k < sure_count; k++) begin
        int index;
        index = world.head + k;
        if (world.taken_by[index] >= 0) continue;
        world.leave_lo[index]       = sure_lo[k];
        world.leave_fixed_hi[index] = sure_hi[k];
        world.leave_known[index]    = 1'b1;
      end
    end
  endfunction

  // Earliest decision of a world at its latest evaluation. A reading still
  // waiting may be decided by a descriptor not yet seen, from the next cycle.
  function longint early_lo(dmp_mc_world world);
    longint lo;
    lo = world.early_decided;
    if (world.early_retry != MC_NEVER || world.early_decided == MC_NEVER) begin
      longint waiting;
      waiting = world.early_retry < now + 1 ? world.early_retry : now + 1;
      if (waiting < lo) lo = waiting;
    end
    return lo;
  endfunction

  function void apply(dmp_mc_world world, dmp_mc_event e, dmp_mc_outcome result);
    for (int k = 0; k < result.consumed; k++) begin
      int index;
      bit read_later;
      index                       = world.head + k;
      read_later                  = result.kind == OUT_MATCH && k == result.consumed - 1;
      world.taken_by[index]       = e.serial;
      world.leave_lo[index]       = result.pop_lo.size() > k ? result.pop_lo[k] : result.dec_lo;
      world.leave_fixed_hi[index] = result.pop_hi.size() <= k ? MC_NEVER : result.pop_hi[k];
      world.leave_known[index]    = 1'b1;
      world.read_later[index]     = read_later;
    end
    world.head      += result.consumed;
    world.next_event = e.serial + 1;
    world.may_take   = MC_DESC_DEPTH + 1;
    world.dirty      = 1'b1;
    world.retry_at   = MC_NEVER;
    foreach (result.stale_at[k])
      world.count[CNT_STALE].step(result.pop_lo[result.stale_at[k]] + MC_COUNT_MERGE,
                                  result.pop_hi[result.stale_at[k]] + MC_COUNT_MERGE);
    if (result.kind == OUT_MISSING)
      world.count[CNT_MISSING].step(result.dec_lo + MC_COUNT_MERGE, result.dec_hi + MC_COUNT_MERGE);
    if (result.kind == OUT_LATE)
      world.count[CNT_LATE].step(result.dec_lo + MC_COUNT_MERGE, result.dec_hi + MC_COUNT_MERGE);
    world.outcomes.push_back(result);
  endfunction

  // A chip left out of an event is emptied in the cycle after it starts.
  function void flush(dmp_mc_chip_model chip, dmp_mc_event e);
    dmp_mc_outcome none;
    none          = new();
    none.serial   = e.serial;
    none.kind     = OUT_NONE;
    none.dec_lo   = e.s_lo;
    none.dec_hi   = e.s_hi;
    foreach (chip.worlds[w]) begin
      dmp_mc_world world = chip.worlds[w];
      for (int i = world.head; i < world.entries.size(); i++) begin
        if (world.entries[i].close_cycle > e.s_hi + 1 && world.entries[i].close_cycle != MC_NEVER) break;
        world.taken_by[i]       = e.serial;
        world.leave_lo[i]       = e.s_lo + 1;
        world.leave_fixed_hi[i] = e.s_hi + 1;
        world.leave_known[i]    = 1'b1;
        world.head              = i + 1;
        cover_flush++;
      end
      world.next_event = e.serial + 1;
      world.outcomes.push_back(none);
      world.dirty = 1'b1;
    end
    e.chip_done[chip.chip] = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  function void chip_count_bounds(int c, int field, longint x, output longint sure, output longint possible);
    sure     = MC_NEVER;
    possible = -1;
    foreach (chips[c].worlds[w]) begin
      longint s;
      longint p;
      chips[c].worlds[w].count[field].bounds(x, this, s, p);
      if (s < sure) sure = s;
      if (p > possible) possible = p;
    end
  endfunction

  // keeps the worlds whose count agrees with a read, where any does
  function void chip_count_seen(int c, int field, longint x, longint value);
    dmp_mc_world kept[$];
    if (chips[c].worlds.size() < 2) return;
    foreach (chips[c].worlds[w]) begin
      longint s;
      longint p;
      chips[c].worlds[w].count[field].bounds(x, this, s, p);
      if (value >= s && value <= p) kept.push_back(chips[c].worlds[w]);
    end
    if (kept.size() > 0) chips[c].worlds = kept;
  endfunction

  // every merge step of chip c up to cycle x applied in every world
  function bit counts_known(int c, longint x);
    foreach (chips[c].worlds[w]) begin
      int next;
      next = chips[c].worlds[w].next_event;
      if (next < events.size() && event_s_lo(next) + 1 <= x) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void chip_count_clear(int c, int field, longint at);
    foreach (chips[c].worlds[w]) chips[c].worlds[w].count[field].clear(at, this);
  endfunction

  function int worlds_total();
    int n;
    n = 0;
    foreach (chips[c]) n += chips[c].worlds.size();
    return n;
  endfunction
endclass
