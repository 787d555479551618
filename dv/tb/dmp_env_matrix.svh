// =============================================================================
// dmp_env_matrix.svh : pixel matrix and sampler models
// =============================================================================

typedef struct {
  longint rise_bin;
  longint fall_bin;
} dmp_bin_span_t;

typedef struct {
  longint      time_ps;
  int unsigned group;
  int unsigned pattern;
  bit          flag;
} dmp_word_t;

typedef struct {
  int          sector;
  int unsigned group;
  int unsigned pattern;
  bit          flag;
} dmp_inj_group_t;

// jitter-free arrival of a word's reference edge, kept for the timing target
typedef struct {
  int          sector;
  int unsigned group;
  int unsigned pattern;
  bit          flag;
  longint      word_ps;
  longint      ref_skew_ps;
  longint      truth_bin;
} dmp_truth_t;

class dmp_matrix;
  dmp_env_cfg   cfg;
  dmp_rng       rng;
  dmp_ref_model model;

  int            skew_ps [MAX_SECTORS][NUM_LINES];
  dmp_bin_span_t spans   [MAX_SECTORS * NUM_LINES][$];
  dmp_word_t     directed[MAX_SECTORS][$];
  dmp_inj_group_t inj_groups[$];
  dmp_truth_t    truth[$];

  bit     traffic_on   [MAX_SECTORS];
  longint next_arrival [MAX_SECTORS];
  longint last_word_ps [MAX_SECTORS];
  longint words_sent   [MAX_SECTORS];
  longint pulses_sent;
  longint driven_cycle = -1;
  int     errors;

  function new(dmp_env_cfg cfg, dmp_rng rng, dmp_ref_model model);
    this.cfg   = cfg;
    this.rng   = rng;
    this.model = model;
    for (int s = 0; s < MAX_SECTORS; s++) last_word_ps[s] = -1_000_000;
    draw_skews(cfg.max_skew_ps);
  endfunction

  // ---------------------------------------------------------------------------
  // Skews and offsets
  // ---------------------------------------------------------------------------
  function void draw_skews(int max_ps);
    foreach (skew_ps[s, l]) skew_ps[s][l] = (max_ps > 0) ? int'(rng.range(0, max_ps)) : 0;
  endfunction

  // Offset that lines a line's deskewed edge up with the other lines of its
  // word: the centre offset minus the line's skew rounded to bins.
  function int offset_for(int s, int l);
    int skew_bins;
    skew_bins = int'((skew_ps[s][l] * BIN_DEN + BIN_NUM / 2) / BIN_NUM);
    return OFFSET_CENTRE - skew_bins;
  endfunction

  function longint horizon_ps(longint cycle);
    return bin_time_ps((cycle + 16) * BINS_PER_CYCLE);
  endfunction

  // ---------------------------------------------------------------------------
  // Pulses and words
  // ---------------------------------------------------------------------------
  function void add_line_pulse(int s, int l, longint rise_ps, longint fall_ps);
    line_pulse_t   pulse;
    dmp_bin_span_t span;
    int            index;
    int            at;

    pulse.sector  = s;
    pulse.line    = l;
    pulse.rise_ps = rise_ps;
    pulse.fall_ps = fall_ps;
    model.add_pulse(pulse);
    pulses_sent++;

    span.rise_bin = bin_at_or_after(rise_ps);
    span.fall_bin = bin_at_or_after(fall_ps);
    if (span.rise_bin < (driven_cycle + 1) * BINS_PER_CYCLE) begin
      $display("ERROR matrix: pulse on sector %0d line %0d at %0d ps is in the past", s, l, rise_ps);
      errors++;
    end
    if (span.fall_bin <= span.rise_bin) return;

    index = s * NUM_LINES + l;
    at = spans[index].size();
    while (at > 0 && spans[index][at-1].rise_bin > span.rise_bin) at--;
    spans[index].insert(at, span);
  endfunction

  function longint jitter();
    if (cfg.jitter_rms_ps == 0) return 0;
    return longint'(rng.gauss() * cfg.jitter_rms_ps);
  endfunction

  function void emit_word(int s, dmp_word_t w);
    bit [NUM_LINES-1:0] lines;
    dmp_truth_t         t;
    longint             start;

    lines                              = '0;
    lines[LINE_REF]                    = 1'b1;
    lines[LINE_GROUP +: 12]            = w.group[11:0];
    lines[LINE_PATTERN +: 8]           = w.pattern[7:0];
    lines[LINE_PARITY_A]               = ~(^w.group[11:0]);
    lines[LINE_PARITY_B]               = ^{w.pattern[7:0], w.flag};
    lines[LINE_FLAG]                   = w.flag;

    for (int l = 0; l < NUM_LINES; l++) begin
      if (lines[l]) begin
        start = w.time_ps + skew_ps[s][l];
        add_line_pulse(s, l, start + jitter(),
                       start + rng.range(cfg.min_width_ps, cfg.max_width_ps) + jitter());
      end
    end

    t.sector      = s;
    t.group       = w.group;
    t.pattern     = w.pattern;
    t.flag        = w.flag;
    t.word_ps     = w.time_ps;
    t.ref_skew_ps = skew_ps[s][LINE_REF];
    t.truth_bin   = bin_at_or_after(w.time_ps + skew_ps[s][LINE_REF]);
    truth.push_back(t);
    words_sent[s]++;
    if (w.time_ps > last_word_ps[s]) last_word_ps[s] = w.time_ps;
  endfunction

  // Directed word, placed at least 16 cycles ahead of the sampler.
  function void add_word(int s, longint time_ps, int unsigned group, int unsigned pattern, bit flag);
    dmp_word_t w;
    int        at;

    if (time_ps < horizon_ps(driven_cycle + 1)) begin
      $display("ERROR matrix: directed word at %0d ps is placed too late", time_ps);
      errors++;
    end
    w.time_ps = time_ps;
    w.group   = group;
    w.pattern = pattern;
    w.flag    = flag;
    at = directed[s].size();
    while (at > 0 && directed[s][at-1].time_ps > time_ps) at--;
    directed[s].insert(at, w);
  endfunction

  function dmp_word_t random_word(longint time_ps);
    dmp_word_t w;
    w.time_ps = time_ps;
    w.group   = int'(rng.range(0, 4095));
    w.pattern = int'(rng.range(1, 255));
    w.flag    = rng.chance(125);
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  function void start_traffic(int s);
    if (traffic_on[s]) return;
    traffic_on[s]   = 1'b1;
    next_arrival[s] = horizon_ps(driven_cycle + 1) + rng.exp_interval_ps(cfg.rate);
  endfunction

  function void stop_traffic(int s);
    traffic_on[s] = 1'b0;
  endfunction

  function void start_all();
    for (int s = 0; s < cfg.sectors; s++) start_traffic(s);
  endfunction

  function void stop_all();
    for (int s = 0; s < cfg.sectors; s++) stop_traffic(s);
  endfunction

  function longint total_words();
    longint sum = 0;
    for (int s = 0; s < cfg.sectors; s++) sum += words_sent[s];
    return sum;
  endfunction

  // Poisson arrivals queue behind the arbiter, which keeps words of one sector
  // spacing_ps apart. A random word never lands within that spacing of a
  // directed word.
  function void generate_words(longint cycle);
    longint horizon;
    longint candidate;

    horizon = horizon_ps(cycle);
    for (int s = 0; s < cfg.sectors; s++) begin
      forever begin
        candidate = next_arrival[s];
        if (candidate < last_word_ps[s] + cfg.spacing_ps) candidate = last_word_ps[s] + cfg.spacing_ps;

        if (directed[s].size() > 0 && directed[s][0].time_ps < horizon &&
            (!traffic_on[s] || directed[s][0].time_ps < candidate + cfg.spacing_ps)) begin
          emit_word(s, directed[s].pop_front());
          continue;
        end

        if (!traffic_on[s] || candidate >= horizon) break;
        if (directed[s].size() > 0 && candidate + cfg.spacing_ps > directed[s][0].time_ps) break;
        emit_word(s, random_word(candidate));
        next_arrival[s] += rng.exp_interval_ps(cfg.rate);
      end
    end
  endfunction

  // injected groups answer a rising edge of o_inj about 20 cycles later
  function void injection(longint cycle);
    longint t;
    t = horizon_ps(cycle + 4);
    foreach (inj_groups[i]) begin
      add_word(inj_groups[i].sector, t + i * cfg.spacing_ps,
               inj_groups[i].group, inj_groups[i].pattern, inj_groups[i].flag);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sampler
  // ---------------------------------------------------------------------------
  // Bin 2k of a cycle is ~P[k] and bin 2k+1 is N[k].
  function void drive_samples(virtual dmp_eoc_if vif, longint cycle);
    longint    base;
    bit [15:0] high;
    bit [16:0] upper;
    bit [16:0] lower;
    bit [7:0]  side_p;
    bit [7:0]  side_n;
    longint    low_bin;
    longint    high_bin;
    int        index;

    driven_cycle = cycle;
    generate_words(cycle);
    base = cycle * BINS_PER_CYCLE;

    for (int s = 0; s < cfg.sectors; s++) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        index = s * NUM_LINES + l;
        high  = '0;
        for (int k = 0; k < spans[index].size(); k++) begin
          if (spans[index][k].rise_bin >= base + BINS_PER_CYCLE) break;
          low_bin  = (spans[index][k].rise_bin > base) ? spans[index][k].rise_bin : base;
          high_bin = (spans[index][k].fall_bin < base + BINS_PER_CYCLE) ?
                     spans[index][k].fall_bin : base + BINS_PER_CYCLE;
          if (high_bin > low_bin) begin
            upper = (17'h1 << (high_bin - base)) - 17'h1;
            lower = (17'h1 << (low_bin - base)) - 17'h1;
            high |= 16'(upper & ~lower);
          end
        end
        while (spans[index].size() > 0 && spans[index][0].fall_bin <= base + BINS_PER_CYCLE)
          void'(spans[index].pop_front());

        for (int k = 0; k < 8; k++) begin
          side_p[k] = ~high[2*k];
          side_n[k] = high[2*k+1];
        end
        vif.samp_p[s][l] = side_p;
        vif.samp_n[s][l] = side_n;
      end
    end
  endfunction

  function bit idle();
    for (int i = 0; i < cfg.sectors * NUM_LINES; i++) if (spans[i].size() > 0) return 1'b0;
    for (int s = 0; s < cfg.sectors; s++) if (directed[s].size() > 0 || traffic_on[s]) return 1'b0;
    return 1'b1;
  endfunction
endclass
