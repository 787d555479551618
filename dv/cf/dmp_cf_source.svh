// =============================================================================
// dmp_cf_source.svh : EOC-format word streams for the input port
// =============================================================================

typedef struct {
  bit [31:0] data;
  bit        ctrl;
  longint    not_before;
} dmp_cf_word_t;

typedef struct {
  int        sector;
  longint    time_ps;
  bit [31:0] word;
} dmp_cf_timed_record_t;

// -----------------------------------------------------------------------------
// Crossing stream
// -----------------------------------------------------------------------------
// Particles arrive as a Poisson process on the matrix. Each group a particle
// touches is a record on its sector bus, and a bus sends words at least
// SPACING_PS apart, so records of one particle can slip into the next
// crossing. Crossings leave in the EOC's order: the header, then sector 0
// first and by time within a sector.
class dmp_cf_stream;
  localparam longint CROSSING_PS = 25000;
  localparam longint BIN_NUM     = 3125;
  localparam longint BIN_DEN     = 24;

  dmp_cf_rng     rng;
  dmp_cf_traffic traffic;

  // traffic
  real           records_per_crossing = 8.0;
  int            spacing_ps           = 5000;
  int            spacing_extra_ps     = 400;
  int            random_pm            = 0;    // crossings with added random records
  int            error_pm             = 0;    // records with ERROR or FLAG

  // headers
  int            trigger_pm           = 0;    // type 2 in place of type 1
  int            flag_pm              = 0;    // each of DROP, TRIG_LOST, OVERFLOW
  int            timeout_pm           = 0;    // type 3 header ahead of a crossing
  int            empty_pm             = 0;    // header without records ahead of a crossing
  int            burst_pm             = 0;    // burst of 2 to 24 bare headers
  int            burst_max            = 24;

  // pacing, 0 offers every word at once
  int            cycles_per_crossing  = 0;
  longint        start_cycle;
  int            latency_cycles       = 24;

  // state
  real           particles_per_ps;
  longint        particle_ps;
  longint        bus_free_ps[4];
  dmp_cf_timed_record_t pending[longint][$];
  longint        next_crossing;

  // statistics
  longint        crossings;
  longint        records;
  longint        headers;
  longint        split_particles;
  longint        particles;

  function new(dmp_cf_rng rng, int unsigned seed);
    this.rng = rng;
    traffic  = new(seed);
  endfunction

  // Groups per particle of the traffic model, measured once by its own draws.
  function void start(longint cycle);
    dmp_cf_traffic probe;
    dmp_cf_pixel_t pixels[$];
    dmp_cf_group_t groups[$];
    longint        total;
    probe = new(12345);
    for (int i = 0; i < 20000; i++) begin
      probe.particle(pixels);
      dmp_cf_traffic::groups(pixels, groups);
      total += longint'(groups.size());
    end
    particles_per_ps = records_per_crossing / (real'(total) / 20000.0) / real'(CROSSING_PS);
    start_cycle      = cycle;
    particle_ps      = 0;
    next_crossing    = 0;
    foreach (bus_free_ps[s]) bus_free_ps[s] = 0;
    pending.delete();
  endfunction

  function int fine_of(longint time_ps);
    return int'(((time_ps % CROSSING_PS) * BIN_DEN) / BIN_NUM);
  endfunction

  function bit [2:0] draw_flags();
    bit [2:0] flags;
    for (int b = 0; b < 3; b++) flags[b] = rng.chance(flag_pm);
    return flags;
  endfunction

  function bit [31:0] bare_header(longint crossing);
    int kind;
    kind = int'(rng.range(0, 2));
    if (kind == 0) return make_header(TYPE_TIMEOUT, int'(crossing % 4096), int'(rng.range(0, 255)), 0, draw_flags());
    if (kind == 1) return make_header(TYPE_TRIGGER, int'(crossing % 4096), int'(rng.range(0, 255)),
                                      int'(rng.range(0, 3)), draw_flags());
    return make_header(TYPE_CROSSING, int'(crossing % 4096), 0, 0, draw_flags() | 3'b001);
  endfunction

  function void add_record(int sector, longint time_ps, bit [31:0] word);
    dmp_cf_timed_record_t record;
    record.sector  = sector;
    record.time_ps = time_ps;
    record.word    = word;
    pending[time_ps / CROSSING_PS].push_back(record);
  endfunction

  function void add_particle();
    dmp_cf_pixel_t pixels[$];
    dmp_cf_group_t groups[$];
    longint        first_crossing;

    traffic.particle(pixels);
    dmp_cf_traffic::groups(pixels, groups);
    particles++;
    first_crossing = -1;
    foreach (groups[g]) begin
      longint    time_ps;
      int        s;
      bit [31:0] word;
      s        = int'(groups[g].sector);
      time_ps  = particle_ps > bus_free_ps[s] ? particle_ps : bus_free_ps[s];
      bus_free_ps[s] = time_ps + spacing_ps + rng.range(0, spacing_extra_ps);
      word     = make_record(s * 64 + int'(groups[g].dcol), int'(groups[g].grow),
                             int'(groups[g].pattern), fine_of(time_ps));
      if (error_pm > 0 && rng.chance(error_pm)) begin
        if (rng.range(0, 1) == 0) word[0] = 1'b1;
        else word[9] = 1'b1;
      end
      if (first_crossing < 0) first_crossing = time_ps / CROSSING_PS;
      else if (time_ps / CROSSING_PS != first_crossing) split_particles++;
      add_record(s, time_ps, word);
    end
  endfunction

  function void add_random_records(longint crossing);
    int count;
    count = int'(rng.range(1, 3));
    for (int i = 0; i < count; i++) begin
      longint    time_ps;
      int        s;
      bit [31:0] word;
      s       = int'(rng.range(0, 3));
      time_ps = crossing * CROSSING_PS + rng.range(0, CROSSING_PS - 1);
      word    = make_record(s * 64 + int'(rng.range(0, 63)), int'(rng.range(0, 63)),
                            int'(rng.range(0, 255)), fine_of(time_ps));
      // other sources may send FINE above 191
      if (rng.chance(100)) word[8:1] = 8'(rng.range(192, 255));
      if (rng.chance(error_pm)) word[0] = 1'b1;
      if (rng.chance(error_pm)) word[9] = 1'b1;
      add_record(s, time_ps, word);
    end
  endfunction

  // Appends the words of the next crossing with records or headers.
  function void next(ref dmp_cf_word_t words[$]);
    while (1) begin
      longint               crossing;
      longint               ready;
      dmp_cf_timed_record_t records_of[$];
      dmp_cf_timed_record_t sorted[$];
      bit                   sent;
      bit [31:0]            word;

      crossing = next_crossing;
      while (particle_ps < (crossing + 1) * CROSSING_PS) begin
        add_particle();
        particle_ps += longint'(-$ln(rng.unit()) / particles_per_ps);
      end
      if (random_pm > 0 && rng.chance(random_pm)) add_random_records(crossing);
      next_crossing++;

      ready = cycles_per_crossing == 0 ? 0 :
              start_cycle + (crossing + 1) * cycles_per_crossing + latency_cycles;
      sent  = 1'b0;

      // bare headers ahead of the crossing
      if (timeout_pm > 0 && rng.chance(timeout_pm)) begin
        word = make_header(TYPE_TIMEOUT, int'(crossing % 4096), int'(rng.range(0, 255)), 0, draw_flags());
        push(words, word, 1'b1, ready);
        sent = 1'b1;
      end
      if (empty_pm > 0 && rng.chance(empty_pm)) begin
        word = bare_header(crossing);
        push(words, word, 1'b1, ready);
        sent = 1'b1;
      end
      if (burst_pm > 0 && rng.chance(burst_pm)) begin
        int count;
        count = int'(rng.range(2, burst_max));
        for (int i = 0; i < count; i++) begin
          word = bare_header(crossing);
          push(words, word, 1'b1, ready);
        end
        sent = 1'b1;
      end

      if (pending.exists(crossing)) begin
        records_of = pending[crossing];
        pending.delete(crossing);
        for (int s = 0; s < 4; s++) begin
          dmp_cf_timed_record_t of_sector[$];
          foreach (records_of[i]) if (records_of[i].sector == s) of_sector.push_back(records_of[i]);
          of_sector.sort() with (item.time_ps);
          foreach (of_sector[i]) sorted.push_back(of_sector[i]);
        end
        if (trigger_pm > 0 && rng.chance(trigger_pm))
          word = make_header(TYPE_TRIGGER, int'(crossing % 4096), int'(rng.range(0, 255)), int'(rng.range(0, 3)),
                             draw_flags());
        else
          word = make_header(TYPE_CROSSING, int'(crossing % 4096), 0, 0, draw_flags());
        push(words, word, 1'b1, ready);
        foreach (sorted[i]) begin
          push(words, sorted[i].word, 1'b0, ready);
          records++;
        end
        crossings++;
        sent = 1'b1;
      end
      if (sent) return;
    end
  endfunction

  function void push(ref dmp_cf_word_t words[$], input bit [31:0] data, input bit ctrl, input longint ready);
    dmp_cf_word_t word;
    word.data       = data;
    word.ctrl       = ctrl;
    word.not_before = ready;
    words.push_back(word);
    if (ctrl) headers++;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Driver of the input port
// -----------------------------------------------------------------------------
class dmp_cf_source;
  dmp_cf_rng    rng;
  dmp_cf_word_t queue[$];
  dmp_cf_stream stream;
  longint       record_budget;

  // offer policy, per mille of cycles
  int           gap_pm;         // i_valid low although a word is due
  int           idle_pm;        // idle word although a word is due
  int           idle_fill_pm;   // idle word when no word is due
  int           idle_bits_pm;   // idle words with low bits set

  // held word, offered until it transfers
  bit           holding;
  bit           held_queued;
  dmp_cf_word_t held;

  // statistics
  longint       offered_cycles;
  longint       inserted_idles;

  function new(dmp_cf_rng rng);
    this.rng = rng;
  endfunction

  function void push(bit [31:0] data, bit ctrl, longint not_before = 0);
    dmp_cf_word_t word;
    word.data       = data;
    word.ctrl       = ctrl;
    word.not_before = not_before;
    queue.push_back(word);
  endfunction

  // ahead of every queued word but the one offered
  function void push_next(bit [31:0] data, bit ctrl);
    dmp_cf_word_t word;
    word.data       = data;
    word.ctrl       = ctrl;
    word.not_before = 0;
    queue.insert(holding && held_queued ? 1 : 0, word);
  endfunction

  function void push_record(bit [31:0] data, longint not_before = 0);
    push(data, 1'b0, not_before);
  endfunction

  function void push_idle(longint not_before = 0);
    push(32'h0, 1'b1, not_before);
  endfunction

  function bit busy();
    return holding || queue.size() > 0 || (stream != null && stream.records < record_budget);
  endfunction

  function void flush();
    queue   = {};
    holding = 1'b0;
    if (stream != null) record_budget = stream.records;
  endfunction

  function bit [31:0] idle_word();
    if (idle_bits_pm > 0 && rng.chance(idle_bits_pm)) return {2'b00, 30'(rng.next())};
    return 32'h0;
  endfunction

  function void drive(virtual dmp_cf_if vif, longint cycle);
    if (stream != null) begin
      while (queue.size() < 64 && stream.records < record_budget) stream.next(queue);
    end

    if (!holding) begin
      if (queue.size() > 0 && queue[0].not_before <= cycle) begin
        if (gap_pm > 0 && rng.chance(gap_pm)) begin
        end else if (idle_pm > 0 && rng.chance(idle_pm)) begin
          hold_idle();
        end else begin
          held        = queue[0];
          holding     = 1'b1;
          held_queued = 1'b1;
        end
      end else if (idle_fill_pm > 0 && rng.chance(idle_fill_pm)) begin
        hold_idle();
      end
    end

    vif.in_valid = holding;
    vif.in_data  = holding ? held.data : 32'(rng.next());
    vif.in_ctrl  = holding ? held.ctrl : rng.next() >= 64'h8000_0000_0000_0000;
    if (holding) offered_cycles++;
  endfunction

  function void hold_idle();
    held.data   = idle_word();
    held.ctrl   = 1'b1;
    holding     = 1'b1;
    held_queued = 1'b0;
    inserted_idles++;
  endfunction

  function void transferred();
    if (held_queued) void'(queue.pop_front());
    holding = 1'b0;
  endfunction
endclass
