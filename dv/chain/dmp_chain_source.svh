// =============================================================================
// dmp_chain_source.svh : cluster traffic on the EOC's sector buses
// =============================================================================

class dmp_chain_source;
  localparam int     SECTORS       = 4;
  localparam int     PROBE_DRAWS   = 20000;
  localparam longint SPACING_PS    = 5000;
  localparam real    SECTOR_RATE   = 80.0e6;

  dmp_env        env;
  dmp_cf_traffic traffic;
  dmp_rng        rng;
  int            flag_pm;

  real    groups_per_particle;
  real    particle_rate;
  bit     on;
  longint next_ps;
  longint last_ps [SECTORS];

  // statistics
  longint first_ps = -1;
  longint final_ps;
  longint particles;
  longint words;
  longint words_by_sector [SECTORS];
  longint flagged;
  longint split_particles;
  longint spread_particles;

  function new(dmp_env env, longint seed, int flag_pm);
    dmp_cf_traffic       probe;
    dmp_cf_pixel_t       pixels[$];
    dmp_cf_group_t       touched[$];
    longint              groups;

    this.env     = env;
    this.flag_pm = flag_pm;
    traffic      = new(32'(seed));
    rng          = new(seed ^ 64'h00C1_A57E_2F1D_0001);
    foreach (last_ps[s]) last_ps[s] = -1_000_000;

    // The particle rate that gives the record rate per sector, from the mean
    // number of groups a particle touches in a probe of its own.
    probe  = new(32'(seed) + 32'h5EED);
    groups = 0;
    for (int i = 0; i < PROBE_DRAWS; i++) begin
      probe.particle(pixels);
      dmp_cf_traffic::groups(pixels, touched);
      groups += touched.size();
    end
    groups_per_particle = real'(groups) / PROBE_DRAWS;
    particle_rate       = SECTORS * SECTOR_RATE / groups_per_particle;
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // Arrivals begin past the sampler horizon of the next cycle, so that no word
  // is placed in the past.
  function void start();
    on      = 1'b1;
    next_ps = env.matrix.horizon_ps(env.cycle + 2) + rng.exp_interval_ps(particle_rate);
    if (first_ps < 0) first_ps = next_ps;
  endfunction

  function void stop();
    on = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Particles
  // ---------------------------------------------------------------------------
  // Called before the inputs of `cycle` are driven. Particles are added up to
  // the horizon of the cycle after it, which the matrix emits a cycle later.
  function void generate_words(longint cycle);
    longint limit;
    limit = env.matrix.horizon_ps(cycle + 1);
    while (on && next_ps < limit) begin
      particle(next_ps);
      next_ps += rng.exp_interval_ps(particle_rate);
    end
  endfunction

  // Each group becomes one word on its sector bus, queued behind the words
  // already there.
  function void particle(longint arrival_ps);
    dmp_cf_pixel_t pixels[$];
    dmp_cf_group_t touched[$];
    longint        crossings[$];
    longint        word_ps;
    longint        spread_from;
    longint        spread_to;
    bit            flag;
    int            s;

    traffic.particle(pixels);
    dmp_cf_traffic::groups(pixels, touched);
    particles++;
    spread_from = -1;
    spread_to   = -1;
    foreach (touched[i]) begin
      s       = int'(touched[i].sector);
      word_ps = arrival_ps;
      if (word_ps < last_ps[s] + SPACING_PS) word_ps = last_ps[s] + SPACING_PS;
      last_ps[s] = word_ps;
      flag       = (flag_pm > 0) && rng.chance(flag_pm);
      env.matrix.add_word(s, word_ps, dmp_cf_traffic::address(touched[i]), touched[i].pattern, flag);

      words++;
      words_by_sector[s]++;
      if (flag) flagged++;
      if (word_ps > final_ps) final_ps = word_ps;
      crossings.push_back(crossing_of(s, word_ps));
      if (spread_from < 0 || word_ps < spread_from) spread_from = word_ps;
      if (word_ps > spread_to) spread_to = word_ps;
    end

    foreach (crossings[i]) begin
      if (crossings[i] != crossings[0]) begin
        split_particles++;
        break;
      end
    end
    if (spread_to > spread_from) spread_particles++;
  endfunction

  // crossing of the jitter-free reference edge, counted from the last BC reset
  function longint crossing_of(int s, longint word_ps);
    longint cycle;
    cycle = bin_at_or_after(word_ps + env.matrix.skew_ps[s][0]) / 16;
    return (cycle - env.origin_cycle) / 12;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function real sector_rate(int s);
    if (final_ps <= first_ps) return 0.0;
    return real'(words_by_sector[s]) * 1.0e12 / real'(final_ps - first_ps);
  endfunction

  function void report();
    $display("source: %0d particles, %0.3f groups each, %0.1f M particles/s, %0d words (%0d flagged)",
             particles, groups_per_particle, particle_rate / 1.0e6, words, flagged);
    $display("source: %0d particles on more than one word, %0d of them split over two crossings",
             spread_particles, split_particles);
    $display("source: particles of size 1 to 4: %0d / %0d / %0d / %0d",
             traffic.size_count[1], traffic.size_count[2], traffic.size_count[3], traffic.size_count[4]);
    $display("source: words per sector %0d / %0d / %0d / %0d, %0.1f / %0.1f / %0.1f / %0.1f M words/s",
             words_by_sector[0], words_by_sector[1], words_by_sector[2], words_by_sector[3],
             sector_rate(0) / 1.0e6, sector_rate(1) / 1.0e6, sector_rate(2) / 1.0e6,
             sector_rate(3) / 1.0e6);
  endfunction
endclass
