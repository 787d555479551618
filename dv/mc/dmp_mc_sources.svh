// =============================================================================
// dmp_mc_sources.svh : chip links in the EOC triggered format, and triggers
// =============================================================================

typedef struct {
  bit [31:0] data;
  bit        ctrl;
  bit        error;
} dmp_mc_word_t;

typedef struct {
  bit [7:0] id;
  int       bcid;
  longint   cycle;
  int       plan;
} dmp_mc_trig_t;

// readout kinds a test can ask of a chip, trigger by trigger
localparam int PLAN_RANDOM  = 0;
localparam int PLAN_NORMAL  = 1;
localparam int PLAN_LOST    = 2;
localparam int PLAN_TIMEOUT = 3;
localparam int PLAN_PARTIAL = 4;
localparam int PLAN_FORMAT  = 5;
localparam int PLAN_LATE    = 6;
localparam int PLAN_BCID    = 7;

// -----------------------------------------------------------------------------
// Chip source
// -----------------------------------------------------------------------------
// One EOC in triggered mode behind its link. A readout starts after the
// trigger's latency and once the one before has left; the link sends one word
// every SPACING cycles and idle words when nothing is ready.
class dmp_mc_chip_source;
  int             chip;
  dmp_mc_rng      rng;

  // link
  int             spacing      = 12;
  bit             idle_fill    = 1'b1;
  longint         next_slot;
  longint         lock_from    = -1;
  longint         lock_until   = -1;

  // traffic, per mille of readouts unless named otherwise
  real            records_mean = 7.0;
  int             window       = 3;
  int             latency_min  = 24;
  int             latency_max  = 120;
  int             event_timeout = MC_TIMEOUT_RESET;
  int             lost_pm;
  int             timeout_pm;
  int             partial_pm;
  int             late_pm;
  int             format_pm;
  int             bcid_pm;
  int             protocol_pm;
  int             lock_pm;
  int             flags_pm;
  int             decode_ppm;
  int             rate_ppm;
  int             records_fixed = -1;
  bit             active       = 1'b1;
  bit             hold;
  longint         pause_until  = -1;
  int             plan[$];

  // state
  dmp_mc_trig_t   readouts[$];
  longint         start_at[$];
  dmp_mc_word_t   words[$];
  longint         late_until   = -1;
  longint         extra_at     = -1;
  dmp_mc_word_t   extra;
  longint         forced_at    = -1;
  dmp_mc_word_t   forced;

  // statistics
  longint         sent_words;
  longint         sent_records;
  longint         sent_idles;
  longint         fragments;
  longint         records_total;
  longint         lost;
  longint         timeouts;
  longint         partials;
  longint         lates;
  longint         formats;
  longint         decode_errors;
  longint         rate_errors;
  longint         protocol_runs;
  longint         lock_losses;
  longint         longest_idle_run;
  longint         idle_run;

  function new(int chip, dmp_mc_rng rng);
    this.chip = chip;
    this.rng  = rng;
    next_slot = rng.range(0, spacing - 1);
  endfunction

  function void push(bit [31:0] data, bit ctrl, bit error = 1'b0);
    dmp_mc_word_t word;
    word.data  = data;
    word.ctrl  = ctrl;
    word.error = error;
    words.push_back(word);
  endfunction

  function void push_idles(int count);
    repeat (count) push(32'h0, 1'b1);
  endfunction

  function bit busy();
    return words.size() > 0 || readouts.size() > 0;
  endfunction

  // one word in a given cycle, ahead of the queue and outside the spacing
  function void word_at(longint cycle, bit [31:0] data, bit ctrl);
    forced_at    = cycle;
    forced.data  = data;
    forced.ctrl  = ctrl;
    forced.error = 1'b0;
  endfunction

  function void lock_low(longint from_cycle, longint cycles);
    lock_from  = from_cycle;
    lock_until = from_cycle + cycles;
  endfunction

  // ---------------------------------------------------------------------------
  // Readouts
  // ---------------------------------------------------------------------------
  function void trigger(longint cycle, bit [7:0] id, int bcid);
    dmp_mc_trig_t item;
    int           kind;
    if (!active) return;
    kind = plan.size() > 0 ? plan.pop_front() : PLAN_RANDOM;
    if (kind == PLAN_RANDOM) begin
      if (cycle < late_until || rng.chance(lost_pm)) kind = PLAN_LOST;
      else if (rng.chance(late_pm)) kind = PLAN_LATE;
      else if (rng.chance(timeout_pm)) kind = PLAN_TIMEOUT;
      else if (rng.chance(partial_pm)) kind = PLAN_PARTIAL;
      else if (window > 1 && rng.chance(format_pm)) kind = PLAN_FORMAT;
      else if (rng.chance(bcid_pm)) kind = PLAN_BCID;
      else kind = PLAN_NORMAL;
    end
    if (kind == PLAN_LOST) begin
      lost++;
      return;
    end
    item.id    = id;
    item.bcid  = bcid;
    item.cycle = cycle;
    item.plan  = kind;
    readouts.push_back(item);
    if (kind == PLAN_LATE) begin
      // A late readout leaves well after the deadline, and the chip loses
      // the triggers of the meantime as its own queue would.
      start_at.push_back(cycle + event_timeout + rng.range(600, 1500));
      late_until = start_at[start_at.size()-1];
      lates++;
    end else begin
      start_at.push_back(cycle + rng.range(latency_min, latency_max));
    end
  endfunction

  function bit [7:0] header_flags();
    if (!rng.chance(flags_pm)) return 8'h00;
    return rng.chance(500) ? 8'(rng.range(1, 7)) : 8'(rng.next());
  endfunction

  function void crossing(bit [7:0] id, int bcid, int win, int count);
    push(chip_header_word(HDR_TRIGGER, bcid, id, win, header_flags()), 1'b1);
    repeat (count) push(32'(rng.next()), 1'b0);
    records_total += count;
  endfunction

  function int draw_count();
    int count;
    if (records_fixed >= 0) return records_fixed;
    count = rng.poisson(records_mean);
    return count > MC_RECORDS_MAX ? MC_RECORDS_MAX : count;
  endfunction

  // The window ends S - LATENCY + WINDOW - 1 crossings after the trigger's
  // crossing S, and a type-3 header carries the BCID of S.
  function void readout(dmp_mc_trig_t item);
    int bcid;
    int first;
    bcid = (item.bcid + 4096 - 400) % 4096;
    if (item.plan == PLAN_BCID) bcid = (bcid + int'(rng.range(1, 8))) % 4096;

    if (rng.chance(protocol_pm)) begin
      protocol_runs++;
      push(chip_header_word(HDR_STREAM, bcid, 0, 0), 1'b1);
      repeat (int'(rng.range(0, 4))) push(32'(rng.next()), 1'b0);
    end
    if (item.plan == PLAN_TIMEOUT) begin
      timeouts++;
      push(chip_header_word(HDR_TIMEOUT, item.bcid, item.id, 0, header_flags()), 1'b1);
      return;
    end
    fragments++;
    first = 0;
    if (item.plan == PLAN_FORMAT) begin
      formats++;
      first = 1;
    end
    if (item.plan == PLAN_PARTIAL) begin
      int crossings;
      partials++;
      crossings = int'(rng.range(1, window > 1 ? window - 1 : 1));
      for (int w = first; w < first + crossings && w < window; w++)
        crossing(item.id, (bcid + w) % 4096, w, draw_count());
      push(chip_header_word(HDR_TIMEOUT, item.bcid, item.id, 0, header_flags()), 1'b1);
      return;
    end
    for (int w = first; w < window; w++) crossing(item.id, (bcid + w) % 4096, w, draw_count());
  endfunction

  // ---------------------------------------------------------------------------
  // Drive, for the cycle that begins
  // ---------------------------------------------------------------------------
  function void drive(virtual dmp_mc_if vif, longint cycle);
    dmp_mc_word_t word;
    bit           send;

    vif.chip_locked[chip] = !(cycle >= lock_from && cycle < lock_until);
    vif.chip_valid[chip]  = 1'b0;
    vif.chip_ctrl[chip]   = rng.chance(500);
    vif.chip_error[chip]  = rng.chance(100);
    vif.chip_data[chip]   = 32'(rng.next());

    if (cycle == forced_at) begin
      vif.chip_valid[chip] = 1'b1;
      vif.chip_data[chip]  = forced.data;
      vif.chip_ctrl[chip]  = forced.ctrl;
      vif.chip_error[chip] = 1'b0;
      if (next_slot < cycle + spacing) next_slot = cycle + spacing;
      return;
    end

    // a word inside the spacing, to be dropped by the rate check
    if (cycle == extra_at) begin
      vif.chip_valid[chip] = 1'b1;
      vif.chip_data[chip]  = extra.data;
      vif.chip_ctrl[chip]  = extra.ctrl;
      vif.chip_error[chip] = extra.error;
      rate_errors++;
      return;
    end
    if (cycle < next_slot || cycle < pause_until) return;

    send = 1'b1;
    if (words.size() == 0 && readouts.size() > 0 && start_at[0] <= cycle && !hold) begin
      if (rng.chance(lock_pm)) begin
        lock_losses++;
        lock_low(cycle + rng.range(0, 400), rng.range(100, 3000));
      end
      readout(readouts.pop_front());
      void'(start_at.pop_front());
    end
    if (words.size() > 0) begin
      word = words.pop_front();
    end else if (idle_fill) begin
      word.data  = 32'h0;
      word.ctrl  = 1'b1;
      word.error = 1'b0;
    end else begin
      send = 1'b0;
    end
    if (!send) return;

    next_slot = cycle + spacing;
    if (!word.error && rng.chance_ppm(decode_ppm) && !(word.ctrl && word.data[31:30] == HDR_IDLE)) begin
      word.error = 1'b1;
      decode_errors++;
    end
    vif.chip_valid[chip] = 1'b1;
    vif.chip_data[chip]  = word.data;
    vif.chip_ctrl[chip]  = word.ctrl;
    vif.chip_error[chip] = word.error;

    sent_words++;
    if (word.ctrl && word.data[31:30] == HDR_IDLE) begin
      sent_idles++;
      idle_run++;
    end else begin
      if (!word.ctrl) sent_records++;
      if (idle_run > longest_idle_run && !word.ctrl) longest_idle_run = idle_run;
      idle_run = 0;
      if (rng.chance_ppm(rate_ppm) && spacing > 1) begin
        extra_at    = cycle + rng.range(1, MC_MIN_SPACING - 1);
        extra.data  = 32'(rng.next());
        extra.ctrl  = rng.chance(300);
        extra.error = rng.chance(100);
        if (extra_at >= next_slot) extra_at = -1;
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Trigger source
// -----------------------------------------------------------------------------
// Poisson triggers with counting IDs. A trigger whose outcome here the
// datasheet leaves open waits, or is sent in the second access cycle of a
// STATUS read, whose TRIG_LEVEL then decides it.
class dmp_mc_trigger_source;
  dmp_mc_rng         rng;
  dmp_mc_model       model;
  dmp_mc_chip_source chips[MC_CHIPS];

  real               mean_gap     = 480.0;
  bit                running;
  longint            next_at;
  int                next_id;
  int                duplicate_pm;
  bit                sync_reads;
  longint            stop_at      = MC_NEVER;

  // directed triggers: cycle and ID, sent in order
  longint            directed_at[$];
  bit [7:0]          directed_id[$];

  // driven this cycle
  bit                trig;
  bit [7:0]          id;
  bit                sync_cycle;

  // a duplicate of the trigger just sent
  longint            duplicate_at = -1;
  bit [7:0]          duplicate_id;

  longint            sent;
  longint            duplicates;
  longint            waits;
  longint            synced;

  function new(dmp_mc_rng rng, dmp_mc_model model);
    this.rng   = rng;
    this.model = model;
  endfunction

  function void start(longint cycle);
    running = 1'b1;
    next_at = cycle + rng.exponential(mean_gap) + 1;
  endfunction

  function void stop();
    running = 1'b0;
  endfunction

  function bit busy();
    return directed_at.size() > 0 || duplicate_at >= 0;
  endfunction

  function void at(longint cycle, bit [7:0] trig_id);
    directed_at.push_back(cycle);
    directed_id.push_back(trig_id);
  endfunction

  function int bcid_of(longint cycle);
    return int'((cycle / MC_CYCLES_PER_BC) % 4096);
  endfunction

  // status_second: this cycle is the second access cycle of a STATUS read
  function void drive(virtual dmp_mc_if vif, longint cycle, bit rst_n, bit status_second);
    bit       want;
    bit [7:0] want_id;
    bit       from_directed;
    bit       from_duplicate;
    int       outcome;

    trig          = 1'b0;
    sync_cycle    = 1'b0;
    vif.trig      = 1'b0;
    vif.trig_id   = 8'(rng.next());

    want           = 1'b0;
    from_directed  = 1'b0;
    from_duplicate = 1'b0;
    if (directed_at.size() > 0 && cycle >= directed_at[0]) begin
      want          = 1'b1;
      want_id       = directed_id[0];
      from_directed = 1'b1;
    end else if (duplicate_at >= 0 && cycle >= duplicate_at) begin
      want           = 1'b1;
      want_id        = duplicate_id;
      from_duplicate = 1'b1;
    end else if (running && cycle >= next_at && cycle < stop_at) begin
      want    = 1'b1;
      want_id = 8'(next_id);
    end
    if (!want || !rst_n) return;

    // keep clear of outcomes the datasheet leaves open
    outcome = model.trigger_outcome(want_id);
    if (outcome < 0 && !(sync_reads && status_second)) begin
      waits++;
      return;
    end
    if (outcome < 0) begin
      sync_cycle = 1'b1;
      synced++;
    end

    trig        = 1'b1;
    id          = want_id;
    vif.trig    = 1'b1;
    vif.trig_id = want_id;
    sent++;
    foreach (chips[c]) if (chips[c] != null) chips[c].trigger(cycle, want_id, bcid_of(cycle));
    if (from_directed) begin
      void'(directed_at.pop_front());
      void'(directed_id.pop_front());
    end else if (from_duplicate) begin
      duplicate_at = -1;
    end else begin
      next_id = (next_id + 1) % 256;
      next_at = cycle + rng.exponential(mean_gap) + 1;
      if (rng.chance(duplicate_pm)) begin
        duplicates++;
        duplicate_at = cycle + rng.range(1, 3);
        duplicate_id = want_id;
      end
    end
  endfunction
endclass
