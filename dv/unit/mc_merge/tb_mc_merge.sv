// =============================================================================
// tb_mc_merge.sv : unit testbench of the trigger queue and event merge
// =============================================================================

module tb_mc_merge;
  import dmp_mc_pkg::*;

  localparam int NUM_CHIPS = 8;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int NEVER = 32'h3fff_ffff;
  localparam int DRAIN_CYCLES = 40_000;

  typedef logic [NUM_CHIPS-1:0] chips_t;

  // decision cases of the classification table, and further cover points
  typedef enum int {
    C_STALE,
    C_DROP_STALE,
    C_TAKE,
    C_MISSING,
    C_DROP_HERE,
    C_DROP_BEHIND,
    C_LINK,
    C_LATE,
    C_WAITED,
    C_TAKEN_AFTER_DEADLINE,
    C_BCID_FLAG,
    C_TYPE3_FIRST,
    C_QUEUE_FULL,
    C_LOST_ON_LEAVING_ID,
    C_ACCEPTED_AFTER_LEAVE,
    C_LOST_FULL_AT_LEAVE,
    C_EN_AT_START,
    C_EN_AFTER_START,
    C_FLUSH,
    C_TRIG_LOST_FLAG,
    C_STALL,
    C_LATE_AFTER_WRAP,
    NUM_COVER
  } cover_e;

  // ===========================================================================
  // Fragments, triggers and chips of the model
  // ===========================================================================
  class fragment;
    bit    drop;
    int    id;
    int    arrival;
    int    visible;
    word_t words   [$];

    function int length();
      return words.size();
    endfunction
  endclass

  class trigger;
    int id;
    int accept;
    int built;
    bit lost;
    int deadline;
  endclass

  class chip_state;
    fragment pending      [$];
    fragment desc         [$];
    fragment buffer       [$];
    fragment model        [$];
    int      cursor;
    int      buffer_words;
    int      return_cycle [$];
    word_t   return_word  [$];
    int      lock_from    [$];
    bit      lock_value   [$];
    int      last_arrival;

    function bit locked_at(int cycle);
      for (int i = lock_from.size() - 1; i >= 0; i--) begin
        if (lock_from[i] <= cycle) return lock_value[i];
      end
      return 1'b1;
    endfunction

    function int next_unlock(int cycle);
      if (!locked_at(cycle)) return cycle;
      foreach (lock_from[i]) begin
        if (lock_from[i] > cycle && !lock_value[i]) return lock_from[i];
      end
      return NEVER;
    endfunction
  endclass

  // ===========================================================================
  // Units under test
  // ===========================================================================
  logic                                clk;
  logic                                rst_n;

  logic                                trig;
  trig_id_t                            trig_id;
  logic                                enable;
  logic          [EVENT_TIMEOUT_W-1:0] event_timeout;
  chips_t                              chip_en;
  chips_t                              chip_locked;

  logic                                head_valid;
  trig_id_t                            head_id;
  logic                                head_trig_lost;
  logic                                head_expired;
  logic                                head_pop;
  logic          [        NUM_IDS-1:0] id_map;
  logic          [   TRIG_LEVEL_W-1:0] trig_level;
  logic                                trig_lost_event;

  chips_t                              desc_valid;
  descriptor_t   [      NUM_CHIPS-1:0] desc;
  chips_t                              desc_pop;
  chips_t                              flush;
  chips_t                              read;
  chips_t                              read_ready;
  chips_t                              read_valid;
  word_t         [      NUM_CHIPS-1:0] read_data;
  chips_t                              skip;
  buf_len_t      [      NUM_CHIPS-1:0] skip_length;
  merge_events_t [      NUM_CHIPS-1:0] merge_events;

  logic                                payload_valid;
  logic                                payload_ready;
  word_t                               payload_data;

  dmp_mc_trigger u_trigger (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_trig           (trig),
      .i_trig_id        (trig_id),
      .i_enable         (enable),
      .i_event_timeout  (event_timeout),
      .o_head_valid     (head_valid),
      .o_head_id        (head_id),
      .o_head_trig_lost (head_trig_lost),
      .o_head_expired   (head_expired),
      .i_head_pop       (head_pop),
      .o_id_map         (id_map),
      .o_level          (trig_level),
      .o_trig_lost_event(trig_lost_event)
  );

  dmp_mc_merge #(
      .NUM_CHIPS(NUM_CHIPS)
  ) u_merge (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_chip_en       (chip_en),
      .i_chip_down     (~chip_locked),
      .i_head_valid    (head_valid),
      .i_head_id       (head_id),
      .i_head_trig_lost(head_trig_lost),
      .i_head_expired  (head_expired),
      .o_head_pop      (head_pop),
      .i_id_map        (id_map),
      .i_desc_valid    (desc_valid),
      .i_desc          (desc),
      .o_desc_pop      (desc_pop),
      .o_flush         (flush),
      .o_read          (read),
      .i_read_ready    (read_ready),
      .i_read_valid    (read_valid),
      .i_read_data     (read_data),
      .o_skip          (skip),
      .o_skip_length   (skip_length),
      .o_events        (merge_events),
      .o_valid         (payload_valid),
      .i_ready         (payload_ready),
      .o_data          (payload_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Test state
  // ===========================================================================
  string                     test_name;
  int                        read_latency = 1;
  bit                        running = 1'b0;
  bit                        finished = 1'b0;
  int                        errors = 0;
  int                        now = 0;
  int                        reached                    [NUM_COVER];

  // stimulus knobs, per mille a cycle or per cent
  int                        trig_rate = 6;
  int                        ready_percent = 90;
  int                        read_ready_percent = 75;
  int                        long_stall_rate = 0;
  int                        duplicate_rate = 0;
  int                        lock_drop_rate = 0;
  int                        chip_en_rate = 0;
  int                        enable_rate = 0;
  int                        skip_percent = 3;
  int                        late_percent = 3;
  int                        drop_percent = 3;
  int                        type3_percent = 3;
  int                        bcid_percent = 3;
  int                        first_win_percent = 20;
  int                        flag_percent = 5;
  int                        max_records = 12;
  int                        delay_min = 8;
  int                        delay_max = 120;
  int                        timeout = 600;
  bit                        unbounded_queues = 1'b0;
  bit                        leave_triggers = 1'b0;
  bit                        en_at_starts = 1'b0;
  bit                        triggers_on = 1'b0;
  bit                        bcid_request = 1'b0;
  int                        trigger_requests = 0;
  int                        outage_until = -1;

  // model of the trigger queue
  trigger                    trigs                      [        $];
  int                        head_index = 0;
  int                        events_done = 0;
  bit                        model_map                  [  NUM_IDS];
  int                        model_level = 0;
  bit                        pending_lost = 1'b0;
  int                        next_id = 0;
  int                        lost_total = 0;
  int                        dut_lost_total = 0;

  chip_state                 chips                      [NUM_CHIPS];
  int                        en_from                    [        $];
  chips_t                    en_value                   [        $];

  // payload
  word_t                     expected_words             [        $];
  int                        current_event = -1;
  bit                        previous_valid = 1'b0;
  bit                        previous_taken = 1'b0;
  word_t                     previous_data;
  int                        valid_since = 0;
  int                        last_word_cycle = 0;

  // counts
  int                        expected_stale             [NUM_CHIPS];
  int                        expected_missing           [NUM_CHIPS];
  int                        expected_late              [NUM_CHIPS];
  int                        dut_stale                  [NUM_CHIPS];
  int                        dut_missing                [NUM_CHIPS];
  int                        dut_late                   [NUM_CHIPS];
  int                        words_total = 0;
  int                        blocks_total = 0;
  int                        discarded_arrivals = 0;
  int                        max_level = 0;
  int                        worst_header_latency = 0;
  int                        chip_en_pending_event = -1;

  // inputs of the next cycle, applied at the falling edge
  logic                      trig_next;
  trig_id_t                  trig_id_next;
  logic                      enable_next;
  chips_t                    chip_en_next;
  chips_t                    locked_next;
  logic                      ready_next;
  chips_t                    read_ready_next;
  chips_t                    read_valid_next;
  word_t     [NUM_CHIPS-1:0] read_data_next;
  int                        ready_hold = 0;
  int                        unlock_until               [NUM_CHIPS];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", now, text);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1);
    end
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int per_cent);
    return pick(0, 99) < per_cent;
  endfunction

  function automatic chips_t en_at(int cycle);
    for (int i = en_from.size() - 1; i >= 0; i--) begin
      if (en_from[i] <= cycle) return en_value[i];
    end
    return '1;
  endfunction

  // ===========================================================================
  // Fragment generation
  // ===========================================================================
  function automatic fragment make_fragment(int chip, int id, bcid_t start, bit type3);
    fragment        f;
    stored_header_t reserved;
    int             crossings;
    int             first_win;
    int             room;
    bcid_t          window;
    f        = new();
    f.drop   = 1'b0;
    f.id     = id;
    reserved = '0;
    window   = start;
    if (chance(bcid_percent)) window = start + bcid_t'(pick(1, 4095));
    if (type3) begin
      reserved.bcid               = window + bcid_t'(400);
      reserved.flags.chip_timeout = 1'b1;
      f.words.push_back(word_t'(reserved));
      return f;
    end
    crossings          = pick(1, WINDOW_MAX);
    first_win          = chance(first_win_percent) ? pick(0, WINDOW_MAX - crossings) : 0;
    reserved.first_win = 2'(first_win);
    reserved.bcid      = window + bcid_t'(first_win);
    reserved.crossings = 3'(crossings);
    if (chance(flag_percent)) begin
      case (pick(
          0, 4
      ))
        0: reserved.flags.truncated = 1'b1;
        1: reserved.flags.format = 1'b1;
        2: reserved.flags.corrupt = 1'b1;
        3: reserved.flags.link = 1'b1;
        default: reserved.flags.chip_timeout = 1'b1;
      endcase
    end
    f.words.push_back(word_t'(reserved));
    room = 200;
    for (int x = 0; x < crossings; x++) begin
      chip_header_word_t header;
      int                count;
      count = pick(0, max_records);
      if (max_records > 60 && chance(10)) count = pick(60, 120);
      if (count > room) count = room;
      room -= count;
      header          = chip_header_word_t'($urandom);
      header.htype    = HDR_TRIGGER;
      header.bcid     = reserved.bcid + bcid_t'(x);
      header.trig_id  = trig_id_t'(count);
      header.win_idx  = 2'(first_win + x);
      header.reserved = '0;
      f.words.push_back(word_t'(header));
      for (int r = 0; r < count; r++) f.words.push_back(word_t'($urandom));
    end
    return f;
  endfunction

  // Every chip sees every trigger, whether or not it is accepted here.
  function automatic void chips_see_trigger(int id, int cycle);
    bcid_t start;
    start = bcid_t'($urandom);
    for (int c = 0; c < NUM_CHIPS; c++) begin
      fragment f;
      int      arrival;
      if (chance(skip_percent)) continue;
      if (chance(drop_percent)) begin
        f      = new();
        f.drop = 1'b1;
        f.id   = id;
      end else begin
        f = make_fragment(c, id, start, chance(type3_percent));
      end
      arrival = cycle + pick(delay_min, delay_max);
      if (chance(late_percent)) arrival = cycle + timeout + pick(20, 200);
      if (arrival <= chips[c].last_arrival) arrival = chips[c].last_arrival + 1;
      chips[c].last_arrival = arrival;
      f.arrival = arrival;
      chips[c].pending.push_back(f);
    end
  endfunction

  // Type-3 block first, then type-2 blocks of one window with several
  // FIRST_WIN values and one block of another window.
  function automatic void bcid_fragments(int id, int cycle);
    bcid_t start;
    start = bcid_t'($urandom);
    for (int c = 0; c < NUM_CHIPS; c++) begin
      fragment           f;
      stored_header_t    reserved;
      chip_header_word_t header;
      int                first_win;
      f         = new();
      f.drop    = 1'b0;
      f.id      = id;
      reserved  = '0;
      first_win = c % 3;
      if (c == 0) begin
        reserved.bcid               = start + bcid_t'(400);
        reserved.flags.chip_timeout = 1'b1;
        f.words.push_back(word_t'(reserved));
      end else begin
        reserved.first_win = 2'(first_win);
        reserved.crossings = 3'd1;
        reserved.bcid      = start + bcid_t'(first_win) + ((c == 3) ? bcid_t'(7) : bcid_t'(0));
        header             = '0;
        header.htype       = HDR_TRIGGER;
        header.bcid        = reserved.bcid;
        header.trig_id     = 8'd1;
        header.win_idx     = 2'(first_win);
        f.words.push_back(word_t'(reserved));
        f.words.push_back(word_t'(header));
        f.words.push_back(word_t'($urandom));
      end
      f.arrival = cycle + 20 + c;
      if (f.arrival <= chips[c].last_arrival) f.arrival = chips[c].last_arrival + 1;
      chips[c].last_arrival = f.arrival;
      chips[c].pending.push_back(f);
    end
  endfunction

  // ===========================================================================
  // Event prediction
  // ===========================================================================
  // The model decides each chip cycle by cycle from the event's start, from
  // the logs of descriptor arrivals, locks and triggers. It runs when the
  // event header is taken, after every decision of the event.
  function automatic bit queued_at(int id, int cycle, int event_index);
    for (int k = event_index; k < trigs.size(); k++) begin
      if (trigs[k].id == id && trigs[k].accept + 1 <= cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void predict_event();
    trigger                            t;
    int                                start;
    chips_t                            enabled;
    int                                last_decision;
    logic          [NUM_CHIPS_MAX-1:0] empty;
    chip_flags_t                       flags           [NUM_CHIPS];
    fragment                           taken           [NUM_CHIPS];
    event_header_t                     header;
    bit                                reference_valid;
    bcid_t                             reference;
    bit                                first_block;

    current_event = events_done;
    if (current_event >= trigs.size()) begin
      fail("event header with no accepted trigger left");
      return;
    end
    t     = trigs[current_event];
    start = t.accept + 1;
    if (current_event > 0 && trigs[current_event-1].built + 1 > start)
      start = trigs[current_event-1].built + 1;
    enabled       = en_at(start);
    last_decision = start;
    empty         = '0;

    for (int c = 0; c < NUM_CHIPS; c++) begin
      chip_state cs;
      int        e;
      cs       = chips[c];
      flags[c] = '0;
      taken[c] = null;
      if (!enabled[c]) begin
        while (cs.model.size() > 0 && cs.model[0].visible <= start + 1) void'(cs.model.pop_front());
        continue;
      end
      e = start + 1;
      forever begin
        if (cs.model.size() > 0 && cs.model[0].visible <= e) begin
          fragment f;
          bit      queued;
          bit      match;
          f      = cs.model[0];
          queued = queued_at(f.id, e, current_event);
          match  = (f.id == t.id);
          if (!queued) begin
            if (!f.drop) begin
              flags[c].stale = 1'b1;
              expected_stale[c]++;
              reached[C_STALE]++;
            end else begin
              reached[C_DROP_STALE]++;
            end
            void'(cs.model.pop_front());
            e += 2;
            continue;
          end
          if (!f.drop && match) begin
            taken[c] = f;
            void'(cs.model.pop_front());
            reached[C_TAKE]++;
            if (e > start + 1) reached[C_WAITED]++;
            if (e >= t.deadline) reached[C_TAKEN_AFTER_DEADLINE]++;
          end else if (!f.drop) begin
            flags[c].missing = 1'b1;
            expected_missing[c]++;
            reached[C_MISSING]++;
          end else if (match) begin
            flags[c].truncated = 1'b1;
            void'(cs.model.pop_front());
            reached[C_DROP_HERE]++;
          end else begin
            flags[c].truncated = 1'b1;
            reached[C_DROP_BEHIND]++;
          end
          break;
        end
        if (!cs.locked_at(e)) begin
          flags[c].link = 1'b1;
          reached[C_LINK]++;
          break;
        end
        if (e >= t.deadline) begin
          flags[c].late = 1'b1;
          expected_late[c]++;
          reached[C_LATE]++;
          if (e - t.deadline >= 32_768) reached[C_LATE_AFTER_WRAP]++;
          break;
        end
        begin
          int next;
          next = t.deadline;
          if (cs.model.size() > 0 && cs.model[0].visible < next) next = cs.model[0].visible;
          if (cs.next_unlock(e) < next) next = cs.next_unlock(e);
          e = next;
        end
      end
      if (e > last_decision) last_decision = e;
      if (taken[c] == null) empty[c] = 1'b1;
    end

    // header two cycles after the last decision
    if (valid_since != last_decision + 2)
      fail($sformatf(
           "event %0d (ID %0d): header offered in cycle %0d, expected %0d",
           current_event,
           t.id,
           valid_since,
           last_decision + 2
           ));
    if (last_decision + 2 - start > worst_header_latency)
      worst_header_latency = last_decision + 2 - start;

    header           = '0;
    header.marker    = EVENT_MARKER;
    header.trig_id   = trig_id_t'(t.id);
    header.trig_lost = t.lost;
    header.empty     = empty;
    header.blocks    = 4'($countones(enabled));
    if (t.lost) reached[C_TRIG_LOST_FLAG]++;
    expected_words.push_back(word_t'(header));

    reference_valid = 1'b0;
    reference       = '0;
    first_block     = 1'b1;
    for (int c = 0; c < NUM_CHIPS; c++) begin
      chip_header_t chip_header;
      if (!enabled[c]) continue;
      blocks_total++;
      chip_header        = '0;
      chip_header.marker = CHIP_MARKER;
      chip_header.chip   = CHIP_W'(c);
      if (taken[c] == null) begin
        chip_header.flags = flags[c];
        expected_words.push_back(word_t'(chip_header));
      end else begin
        stored_header_t stored;
        bcid_t          window;
        stored                = stored_header_t'(taken[c].words[0]);
        window                = stored.bcid - bcid_t'(stored.first_win);
        chip_header.flags     = stored.flags | flags[c];
        chip_header.bcid      = stored.bcid;
        chip_header.crossings = stored.crossings;
        if (stored.crossings != 0) begin
          if (!reference_valid) begin
            reference_valid = 1'b1;
            reference       = window;
          end else if (window != reference) begin
            chip_header.flags.bcid = 1'b1;
            reached[C_BCID_FLAG]++;
          end
        end else if (first_block) begin
          reached[C_TYPE3_FIRST]++;
        end
        expected_words.push_back(word_t'(chip_header));
        for (int w = 1; w < taken[c].length(); w++) expected_words.push_back(taken[c].words[w]);
      end
      first_block = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Per-cycle check and model step
  // ===========================================================================
  task automatic step_triggers();
    bit accept;
    bit lose;
    bit pop_expected;
    accept = 1'b0;
    lose   = 1'b0;
    if (trig && enable) begin
      if (model_level == TRIG_DEPTH || model_map[trig_id]) lose = 1'b1;
      else accept = 1'b1;
    end
    if (trig_lost_event !== lose)
      fail($sformatf("lost trigger pulse %b, expected %b", trig_lost_event, lose));
    if (int'(trig_level) != model_level)
      fail($sformatf("level %0d, expected %0d", trig_level, model_level));
    if (model_level > max_level) max_level = model_level;
    if (model_level == TRIG_DEPTH) reached[C_QUEUE_FULL]++;
    dut_lost_total += int'(trig_lost_event);

    pop_expected = (head_index < trigs.size()) && (trigs[head_index].built == now);
    if (head_pop !== pop_expected)
      fail($sformatf("head pop %b, expected %b", head_pop, pop_expected));
    if (pop_expected) begin
      if (trig && enable && trig_id == trig_id_t'(trigs[head_index].id))
        reached[C_LOST_ON_LEAVING_ID]++;
      if (trig && enable && model_level == TRIG_DEPTH) reached[C_LOST_FULL_AT_LEAVE]++;
      model_map[trigs[head_index].id] = 1'b0;
      model_level--;
      head_index++;
    end
    if (head_index > 0 && trigs[head_index-1].built == now - 1 && accept &&
        trig_id == trig_id_t'(trigs[head_index-1].id))
      reached[C_ACCEPTED_AFTER_LEAVE]++;

    if (lose) begin
      pending_lost = 1'b1;
      lost_total++;
    end
    if (accept) begin
      trigger t;
      t            = new();
      t.id         = int'(trig_id);
      t.accept     = now;
      t.built      = NEVER;
      t.lost       = pending_lost;
      t.deadline   = now + int'(event_timeout);
      pending_lost = 1'b0;
      trigs.push_back(t);
      model_map[t.id] = 1'b1;
      model_level++;
    end
  endtask

  task automatic step_payload();
    bit taken;
    taken = payload_valid && payload_ready;
    if (previous_valid && !previous_taken) begin
      if (!payload_valid || payload_data !== previous_data)
        fail("payload word changed while stalled");
      reached[C_STALL]++;
    end
    if (payload_valid && (!previous_valid || previous_taken)) valid_since = now;
    if (taken) begin
      word_t expected;
      if (expected_words.size() == 0) predict_event();
      if (expected_words.size() == 0) begin
        fail("payload word with no event expected");
      end else begin
        expected = expected_words.pop_front();
        if (payload_data !== expected)
          fail($sformatf(
               "event %0d: word %h, expected %h (%0d words left)",
               current_event,
               payload_data,
               expected,
               expected_words.size()
               ));
        words_total++;
        last_word_cycle = now;
        if (expected_words.size() == 0) begin
          trigs[current_event].built = now + 1;
          events_done++;
        end
      end
    end
    previous_valid = payload_valid;
    previous_taken = taken;
    previous_data  = payload_data;
  endtask

  task automatic step_chips();
    for (int c = 0; c < NUM_CHIPS; c++) begin
      chip_state cs;
      cs = chips[c];
      if (merge_events[c].stale) dut_stale[c]++;
      if (merge_events[c].missing) dut_missing[c]++;
      if (merge_events[c].late) dut_late[c]++;

      if (desc_pop[c]) begin
        if (cs.desc.size() == 0) begin
          fail($sformatf("chip %0d: descriptor pop with none", c));
        end else begin
          fragment f;
          f = cs.desc.pop_front();
          if (skip[c]) begin
            if (f.drop) fail($sformatf("chip %0d: skip of a drop entry", c));
            else if (cs.buffer.size() == 0 || cs.buffer[0] != f || cs.cursor != 0)
              fail($sformatf("chip %0d: skip not at the fragment's start", c));
            else begin
              if (int'(skip_length[c]) != f.length())
                fail($sformatf(
                     "chip %0d: skip of %0d words, fragment has %0d", c, skip_length[c], f.length()
                     ));
              void'(cs.buffer.pop_front());
              cs.buffer_words -= f.length();
            end
          end
        end
      end else if (skip[c]) begin
        fail($sformatf("chip %0d: skip without a descriptor pop", c));
      end

      if (read[c] && read_ready[c]) begin
        if (cs.buffer.size() == 0) begin
          fail($sformatf("chip %0d: read of an empty buffer", c));
        end else if (cs.desc.size() > 0 && cs.desc[0] == cs.buffer[0]) begin
          fail($sformatf("chip %0d: read of a fragment whose descriptor is queued", c));
        end else begin
          cs.return_cycle.push_back(now + read_latency);
          cs.return_word.push_back(cs.buffer[0].words[cs.cursor]);
          cs.cursor++;
          if (cs.cursor == cs.buffer[0].length()) begin
            cs.buffer_words -= cs.buffer[0].length();
            void'(cs.buffer.pop_front());
            cs.cursor = 0;
          end
        end
      end

      if (flush[c]) begin
        if (cs.return_cycle.size() != 0 || cs.cursor != 0)
          fail($sformatf("chip %0d: flush during a read", c));
        cs.desc.delete();
        cs.buffer.delete();
        cs.buffer_words = 0;
        reached[C_FLUSH]++;
      end
    end
  endtask

  // ===========================================================================
  // Stimulus of the next cycle
  // ===========================================================================
  task automatic plan_inputs();
    int next_cycle;
    next_cycle = now + 1;

    // triggers
    trig_next    = 1'b0;
    trig_id_next = trig_id;
    if (triggers_on && pick(0, 999) < trig_rate) begin
      trig_next = 1'b1;
      if (duplicate_rate > 0 && model_level > 0 && chance(duplicate_rate)) begin
        trig_id_next = trig_id_t'(trigs[trigs.size()-1].id);
      end else begin
        trig_id_next = trig_id_t'(next_id);
        next_id      = (next_id + 1) % NUM_IDS;
      end
    end
    // triggers of a directed test, one a cycle
    if (trigger_requests > 0) begin
      trigger_requests--;
      trig_next    = 1'b1;
      trig_id_next = trig_id_t'(next_id);
      next_id      = (next_id + 1) % NUM_IDS;
    end
    // a trigger in the cycle the head event leaves, or in the cycle after
    if (leave_triggers) begin
      if (head_index < trigs.size() && trigs[head_index].built == next_cycle && chance(50)) begin
        trig_next    = 1'b1;
        trig_id_next = trig_id_t'(trigs[head_index].id);
      end else if (head_index > 0 && trigs[head_index-1].built == now && chance(50)) begin
        trig_next    = 1'b1;
        trig_id_next = trig_id_t'(trigs[head_index-1].id);
      end
    end
    if (bcid_request) begin
      bcid_request = 1'b0;
      trig_next    = 1'b1;
      trig_id_next = trig_id_t'(next_id);
      next_id      = (next_id + 1) % NUM_IDS;
      bcid_fragments(int'(trig_id_next), next_cycle);
    end else if (trig_next) begin
      chips_see_trigger(int'(trig_id_next), next_cycle);
    end

    // CTRL.ENABLE
    enable_next = enable;
    if (enable_rate > 0 && pick(0, 9999) < enable_rate) enable_next = !enable;
    if (!enable && pick(0, 99) < 2) enable_next = 1'b1;

    // CHIP_EN, also in force exactly at an event start or in the cycle after
    chip_en_next = chip_en;
    if (chip_en_rate > 0 && pick(0, 9999) < chip_en_rate) begin
      int chip;
      chip               = pick(0, NUM_CHIPS - 1);
      chip_en_next[chip] = !chip_en[chip];
    end
    for (int k = head_index; en_at_starts && k < trigs.size() && k <= head_index + 1; k++) begin
      int start;
      start = trigs[k].accept + 1;
      if (k > 0 && trigs[k-1].built + 1 > start) start = trigs[k-1].built + 1;
      if ((next_cycle == start || next_cycle == start + 1) && chip_en_pending_event != k && chance(
              30
          )) begin
        chip_en_pending_event = k;
        chip_en_next[pick(0, NUM_CHIPS-1)] ^= 1'b1;
        if (next_cycle == start) reached[C_EN_AT_START]++;
        else reached[C_EN_AFTER_START]++;
      end
    end
    if (chip_en_next != chip_en) begin
      en_from.push_back(next_cycle);
      en_value.push_back(chip_en_next);
    end

    // locks
    locked_next = chip_locked;
    for (int c = 0; c < NUM_CHIPS; c++) begin
      if (chip_locked[c] && lock_drop_rate > 0 && pick(0, 9999) < lock_drop_rate) begin
        locked_next[c]  = 1'b0;
        unlock_until[c] = next_cycle + pick(5, 400);
      end else if (!chip_locked[c] && next_cycle >= unlock_until[c]) begin
        locked_next[c] = 1'b1;
      end
      if (locked_next[c] != chip_locked[c]) begin
        chips[c].lock_from.push_back(next_cycle);
        chips[c].lock_value.push_back(locked_next[c]);
      end
    end

    // fragments closing at the receivers
    for (int c = 0; c < NUM_CHIPS; c++) begin
      chip_state cs;
      cs = chips[c];
      while (cs.pending.size() > 0 && cs.pending[0].arrival <= next_cycle) begin
        fragment f;
        f = cs.pending.pop_front();
        if (!enable_next || !chip_en_next[c] || !locked_next[c]) begin
          discarded_arrivals++;
          continue;
        end
        if (!f.drop && !unbounded_queues &&
            (cs.desc.size() >= DESC_FRAGMENT_MAX ||
             cs.buffer_words + f.length() > BUF_DEPTH)) begin
          f.drop = 1'b1;
          f.words.delete();
        end
        if (f.drop && cs.desc.size() >= 2 && cs.desc[cs.desc.size()-1].drop) begin
          cs.desc[cs.desc.size()-1].id = f.id;
          continue;
        end
        f.visible = next_cycle;
        cs.desc.push_back(f);
        cs.model.push_back(f);
        if (!f.drop) begin
          cs.buffer.push_back(f);
          cs.buffer_words += f.length();
        end
      end
    end

    // read returns and read ready
    for (int c = 0; c < NUM_CHIPS; c++) begin
      chip_state cs;
      cs                 = chips[c];
      read_valid_next[c] = 1'b0;
      read_data_next[c]  = word_t'($urandom);
      if (cs.return_cycle.size() > 0 && cs.return_cycle[0] == next_cycle) begin
        read_valid_next[c] = 1'b1;
        read_data_next[c]  = cs.return_word.pop_front();
        void'(cs.return_cycle.pop_front());
      end
      read_ready_next[c] = chance(read_ready_percent);
    end

    // payload stalls
    if (ready_hold > 0) begin
      ready_hold--;
      ready_next = 1'b0;
    end else if (now < outage_until) begin
      ready_next = 1'b0;
    end else if (long_stall_rate > 0 && pick(0, 9999) < long_stall_rate) begin
      ready_hold = pick(20, 600);
      ready_next = 1'b0;
    end else begin
      ready_next = chance(ready_percent);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && running) begin
      step_triggers();
      step_payload();
      step_chips();
      plan_inputs();
    end
    now <= now + 1;
  end

  always @(negedge clk) begin
    if (running) begin
      trig          <= trig_next;
      trig_id       <= trig_id_next;
      enable        <= enable_next;
      chip_en       <= chip_en_next;
      chip_locked   <= locked_next;
      payload_ready <= ready_next;
      read_ready    <= read_ready_next;
      read_valid    <= read_valid_next;
      read_data     <= read_data_next;
      for (int c = 0; c < NUM_CHIPS; c++) begin
        desc_valid[c] <= 1'b0;
        desc[c]       <= '0;
      end
      for (int c = 0; c < NUM_CHIPS; c++) begin
        if (chips[c].desc.size() > 0) begin
          desc_valid[c]   <= 1'b1;
          desc[c].drop    <= chips[c].desc[0].drop;
          desc[c].trig_id <= trig_id_t'(chips[c].desc[0].id);
          desc[c].length  <= buf_len_t'(chips[c].desc[0].length());
        end
      end
    end
  end

  initial begin
    wait (now >= WATCHDOG_CYCLES);
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic run_triggers(int cycles);
    triggers_on = 1'b1;
    wait_cycles(cycles);
    triggers_on = 1'b0;
  endtask

  // Everything accepted has left and no fragment is still on its way.
  task automatic drain();
    int waited;
    triggers_on  = 1'b0;
    waited       = 0;
    ready_hold   = 0;
    outage_until = -1;
    while (waited < DRAIN_CYCLES) begin
      bit pending;
      pending = 1'b0;
      for (int c = 0; c < NUM_CHIPS; c++) pending |= (chips[c].pending.size() != 0);
      if (!pending && model_level == 0 && expected_words.size() == 0 && !payload_valid &&
          (now - last_word_cycle) > 8)
        break;
      @(posedge clk);
      waited++;
    end
    if (waited >= DRAIN_CYCLES) fail("not drained");
  endtask

  task automatic report();
    string line;
    line = "";
    for (int k = 0; k < NUM_COVER; k++) line = {line, $sformatf(" %0d", reached[k])};
    $display("%0d events, %0d blocks, %0d words, %0d triggers lost here, highest level %0d",
             events_done, blocks_total, words_total, lost_total, max_level);
    $display("cases stale/drop-stale/take/missing/drop-here/drop-behind/link/late:%s", line);
    $display("worst start to header %0d cycles, %0d arrivals discarded while disabled",
             worst_header_latency, discarded_arrivals);
  endtask

  task automatic require(cover_e point, string what);
    if (reached[point] == 0) fail($sformatf("not reached: %s", what));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("read_latency=%d", read_latency)) read_latency = 1;
    void'($urandom(seed));
    $display("test %s, seed %0d, read latency %0d", test_name, seed, read_latency);

    for (int c = 0; c < NUM_CHIPS; c++) begin
      chips[c]              = new();
      chips[c].last_arrival = 0;
      chips[c].cursor       = 0;
      chips[c].buffer_words = 0;
      unlock_until[c]       = 0;
    end
    foreach (model_map[id]) model_map[id] = 1'b0;
    foreach (reached[k]) reached[k] = 0;
    for (int c = 0; c < NUM_CHIPS; c++) begin
      expected_stale[c]   = 0;
      expected_missing[c] = 0;
      expected_late[c]    = 0;
      dut_stale[c]        = 0;
      dut_missing[c]      = 0;
      dut_late[c]         = 0;
    end

    case (test_name)
      "cases": begin
        trig_rate      = 5;
        skip_percent   = 8;
        late_percent   = 5;
        drop_percent   = 8;
        type3_percent  = 5;
        bcid_percent   = 5;
        lock_drop_rate = 10;
        duplicate_rate = 5;
        timeout        = 300;
        delay_max      = 200;
      end
      "outage", "outage_deep": begin
        trig_rate        = 125;
        skip_percent     = 0;
        late_percent     = 0;
        drop_percent     = 0;
        type3_percent    = 0;
        max_records      = 4;
        delay_min        = 20;
        delay_max        = 60;
        timeout          = 400;
        unbounded_queues = (test_name == "outage_deep");
      end
      "queue_full": begin
        trig_rate   = 400;
        max_records = 4;
        timeout     = 2000;
      end
      "leave": begin
        trig_rate      = 3;
        leave_triggers = 1'b1;
        max_records    = 6;
      end
      "chip_en": begin
        trig_rate    = 4;
        en_at_starts = 1'b1;
        chip_en_rate = 5;
        max_records  = 6;
      end
      "stall": begin
        ready_percent   = 30;
        long_stall_rate = 20;
        max_records     = 30;
      end
      "bcid": begin
        trig_rate = 2;
      end
      "long_wait": begin
        trig_rate     = 0;
        skip_percent  = 0;
        late_percent  = 0;
        drop_percent  = 0;
        type3_percent = 0;
        bcid_percent  = 0;
        max_records   = 4;
        timeout       = 400;
      end
      default: begin
        lock_drop_rate = 1;
        duplicate_rate = 1;
        chip_en_rate   = 1;
        enable_rate    = 2;
        max_records    = 40;
        long_stall_rate = 5;
      end
    endcase

    rst_n           = 1'b0;
    trig            = 1'b0;
    trig_id         = '0;
    enable          = 1'b1;
    event_timeout   = EVENT_TIMEOUT_W'(timeout);
    chip_en         = '1;
    chip_locked     = '1;
    payload_ready   = 1'b0;
    read_ready      = '0;
    read_valid      = '0;
    read_data       = '0;
    desc_valid      = '0;
    desc            = '0;
    trig_next       = 1'b0;
    trig_id_next    = '0;
    enable_next     = 1'b1;
    chip_en_next    = '1;
    locked_next     = '1;
    ready_next      = 1'b0;
    read_ready_next = '0;
    read_valid_next = '0;
    read_data_next  = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;

    case (test_name)
      "bcid": begin
        for (int k = 0; k < 20; k++) begin
          bcid_request = 1'b1;
          wait_cycles(300);
        end
        run_triggers(20_000);
      end
      "outage", "outage_deep": begin
        // the uplink stops for long enough to lose over 128 triggers here
        run_triggers(500);
        outage_until = now + 1600;
        run_triggers(1600);
        run_triggers(4000);
        if (lost_total <= 128) fail($sformatf("only %0d triggers lost here", lost_total));
      end
      // Events wait behind a stalled uplink for longer than the 16-bit
      // deadline's range, away from queue entry 0, and have no fragments.
      "long_wait": begin
        trigger_requests = 5;
        wait_cycles(2000);
        outage_until     = now + 40_000;
        trigger_requests = 1;
        wait_cycles(300);
        skip_percent     = 100;
        trigger_requests = 3;
        wait_cycles(40_000);
      end
      "queue_full": begin
        for (int k = 0; k < 6; k++) begin
          outage_until = now + 300;
          run_triggers(300);
          trig_rate = 2;
          run_triggers(3000);
          trig_rate = 400;
        end
      end
      default: run_triggers(test_name == "cases" ? 60_000 : 40_000);
    endcase
    drain();

    for (int c = 0; c < NUM_CHIPS; c++) begin
      if (dut_stale[c] != expected_stale[c] || dut_missing[c] != expected_missing[c] ||
          dut_late[c] != expected_late[c])
        fail($sformatf(
             "chip %0d: stale/missing/late counts %0d/%0d/%0d, expected %0d/%0d/%0d",
             c,
             dut_stale[c],
             dut_missing[c],
             dut_late[c],
             expected_stale[c],
             expected_missing[c],
             expected_late[c]
             ));
    end
    if (dut_lost_total != lost_total)
      fail($sformatf("%0d lost trigger pulses, expected %0d", dut_lost_total, lost_total));
    if (events_done != trigs.size())
      fail($sformatf("%0d events for %0d accepted triggers", events_done, trigs.size()));

    report();

    // the stimulus must reach what each test is written for
    case (test_name)
      "cases": begin
        require(C_STALE, "stale fragment");
        require(C_DROP_STALE, "stale drop entry");
        require(C_TAKE, "fragment taken");
        require(C_MISSING, "missing fragment");
        require(C_DROP_HERE, "drop entry of the head trigger");
        require(C_DROP_BEHIND, "drop entry of a later trigger");
        require(C_LINK, "chip not locked");
        require(C_LATE, "deadline passed");
        require(C_WAITED, "fragment taken after waiting");
        require(C_TAKEN_AFTER_DEADLINE, "fragment taken after its deadline");
        require(C_BCID_FLAG, "BCID flag");
        require(C_TRIG_LOST_FLAG, "TRIG_LOST flag");
      end
      "bcid": begin
        require(C_BCID_FLAG, "BCID flag");
        require(C_TYPE3_FIRST, "type-3 block first");
      end
      "outage", "outage_deep": begin
        require(C_STALE, "stale fragment");
        require(C_QUEUE_FULL, "full trigger queue");
      end
      "queue_full": begin
        require(C_QUEUE_FULL, "full trigger queue");
        require(C_TRIG_LOST_FLAG, "TRIG_LOST flag");
      end
      "leave": begin
        require(C_LOST_ON_LEAVING_ID, "trigger on the leaving event's ID");
        require(C_ACCEPTED_AFTER_LEAVE, "trigger on the left event's ID a cycle later");
      end
      "chip_en": begin
        require(C_EN_AT_START, "CHIP_EN in force at an event start");
        require(C_EN_AFTER_START, "CHIP_EN in force a cycle after an event start");
        require(C_FLUSH, "flush of a disabled chip");
      end
      "stall": require(C_STALL, "payload stall");
      "long_wait": require(C_LATE_AFTER_WRAP, "deadline 32,768 cycles before the start");
      default: ;
    endcase

    finished = 1'b1;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
