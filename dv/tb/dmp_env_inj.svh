// =============================================================================
// dmp_env_inj.svh : injection responder and output monitor for calibration
// =============================================================================

localparam int unsigned CAL_GROUP   = 'hFFF;
localparam int unsigned CAL_PATTERN = 'hFF;

typedef struct {
  longint      cycle;
  int          sector;
  int unsigned group;
  int unsigned pattern;
  bit          flag;
  int          fine;
  bit          error;
  longint      xing;
} dmp_seen_record_t;

// outcome of comparing the output records with the words the matrix sent
typedef struct {
  longint words;
  longint exact;
  longint flagged;
  longint missing;
  longint wrong;
} dmp_integrity_t;

class dmp_inj_monitor;
  dmp_env            env;
  virtual dmp_eoc_if vif;

  // injection pulses
  longint rise_cycles[$];
  int     widths[$];
  bit     prev_inj;
  int     high_run;

  // words placed on every pulse, and on odd pulses when the second list is set
  dmp_inj_group_t groups[$];
  dmp_inj_group_t groups_odd[$];
  int             pair_bins[$];
  longint         injected_words;

  // output words
  bit               have_high;
  bit [15:0]        high_half;
  bit               high_ctrl;
  longint           xing;
  bit               keep_records = 1'b1;
  dmp_seen_record_t records[$];
  int               hits[longint];
  longint           clean_records;
  longint           error_records;

  function new(dmp_env env);
    this.env = env;
    this.vif = env.vif;
  endfunction

  task start();
    fork
      forever begin
        @(negedge vif.clk);
        #1;
        sample();
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------
  // Words placed on the buses
  // ---------------------------------------------------------------------------
  function void calibration_words(int copies);
    groups.delete();
    for (int k = 0; k < copies; k++)
      for (int s = 0; s < env.cfg.sectors; s++) add_group(groups, s, CAL_GROUP, CAL_PATTERN, 1'b1);
  endfunction

  function void add_group(ref dmp_inj_group_t list[$], input int s, input int unsigned group,
                          input int unsigned pattern, input bit flag);
    dmp_inj_group_t g;
    g.sector  = s;
    g.group   = group;
    g.pattern = pattern;
    g.flag    = flag;
    list.push_back(g);
  endfunction

  // Words of one sector follow each other at the rated spacing, or, with
  // pair_bins set, exactly that many bins apart, one entry per pulse in turn.
  function void respond(longint cycle);
    dmp_inj_group_t list[$];
    int             next_slot[MAX_SECTORS];
    longint         base_bin;
    longint         t;

    list     = (groups_odd.size() > 0 && rise_cycles.size() % 2 == 0) ? groups_odd : groups;
    base_bin = (cycle + 20) * BINS_PER_CYCLE;
    foreach (next_slot[s]) next_slot[s] = 0;
    foreach (list[i]) begin
      int s;
      s = list[i].sector;
      if (pair_bins.size() > 0)
        t = bin_time_ps(base_bin + next_slot[s] * pair_bins[(rise_cycles.size() - 1) % pair_bins.size()]);
      else t = env.matrix.horizon_ps(cycle + 4) + next_slot[s] * env.cfg.spacing_ps;
      env.matrix.add_word(s, t, list[i].group, list[i].pattern, list[i].flag);
      next_slot[s]++;
      injected_words++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling, after the inputs of the cycle are driven
  // ---------------------------------------------------------------------------
  function void sample();
    longint cycle;
    bit     inj;

    cycle = env.cycle;
    if (!env.rst_n) begin
      have_high = 1'b0;
      prev_inj  = 1'b0;
      return;
    end

    inj = (vif.inj === 1'b1);
    if (inj && !prev_inj) begin
      rise_cycles.push_back(cycle);
      high_run = 0;
      respond(cycle);
    end
    if (inj) high_run++;
    if (!inj && prev_inj) widths.push_back(high_run);
    prev_inj = inj;

    if (vif.valid === 1'b1 && env.sink.ready) begin
      if (!env.cfg.small_build) word(cycle, vif.data, vif.ctrl);
      else if (vif.first === 1'b1) begin
        have_high = 1'b1;
        high_half = vif.data[15:0];
        high_ctrl = vif.ctrl;
      end else if (have_high) begin
        have_high = 1'b0;
        word(cycle, {high_half, vif.data[15:0]}, high_ctrl);
      end
    end
  endfunction

  function void word(longint cycle, bit [31:0] data, bit ctrl);
    dmp_seen_record_t r;

    if (ctrl) begin
      // The header leaves shortly after its crossing, which fixes the wrap
      // count of the 12-bit BCID. No test here uses BC resets.
      if (data[31:30] == 2'd1) begin
        longint now;
        now  = (cycle - env.release_cycle) / CYCLES_PER_BC;
        xing = data[29:18] + 4096 * ((now - longint'(data[29:18]) + 2048) / 4096);
      end
      return;
    end

    r.cycle   = cycle;
    r.sector  = data[31:30];
    r.group   = data[29:18];
    r.pattern = data[17:10];
    r.flag    = data[9];
    r.fine    = data[8:1];
    r.error   = data[0];
    r.xing    = xing;
    if (r.error) error_records++;
    else begin
      clean_records++;
      for (int b = 0; b < 8; b++)
        if (r.pattern[b]) hits[pixel_key(r.sector, r.group, b)]++;
    end
    if (keep_records) records.push_back(r);
  endfunction

  function longint pixel_key(int s, int unsigned group, int b);
    return (longint'(s) << 16) | (longint'(group) << 3) | b;
  endfunction

  function void clear_output();
    records.delete();
    hits.delete();
    clean_records = 0;
    error_records = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Integrity against the matrix truth
  // ---------------------------------------------------------------------------
  // A record belongs to a word of its sector whose jitter-free reference bin
  // lies within two bins of the record's time. A clean record must rebuild
  // such a word exactly. A word without a clean copy must have a flagged
  // record within MERGE_DIST bins, or it is missing and must be counted.
  function dmp_integrity_t integrity(longint from_bin, int merge_dist);
    dmp_integrity_t result;
    longint         origin;

    result = '{default: 0};
    origin = env.release_cycle * BINS_PER_CYCLE;
    for (int s = 0; s < env.cfg.sectors; s++) begin
      longint truth_bin[$];
      int     truth_index[$];
      bit     rebuilt[$];
      bit     flagged[$];
      longint flag_bins[$];

      foreach (env.matrix.truth[i]) begin
        if (env.matrix.truth[i].sector != s || env.matrix.truth[i].truth_bin < from_bin) continue;
        truth_bin.push_back(env.matrix.truth[i].truth_bin - origin);
        truth_index.push_back(i);
        rebuilt.push_back(1'b0);
        flagged.push_back(1'b0);
      end

      foreach (records[k]) begin
        longint at;
        int     lo;
        bit     found;
        if (records[k].sector != s) continue;
        at = records[k].xing * BINS_PER_BC + records[k].fine;
        if (at + origin < from_bin - 64) continue;
        if (records[k].error) begin
          flag_bins.push_back(at);
          continue;
        end
        found = 1'b0;
        lo = last_at_or_before(truth_bin, at - 3);
        for (int i = (lo < 0) ? 0 : lo; i < truth_bin.size() && truth_bin[i] <= at + 2; i++) begin
          dmp_truth_t t;
          t = env.matrix.truth[truth_index[i]];
          if (truth_bin[i] >= at - 2 && t.group == records[k].group && t.pattern == records[k].pattern &&
              t.flag == records[k].flag && !rebuilt[i]) begin
            rebuilt[i] = 1'b1;
            found      = 1'b1;
            break;
          end
        end
        if (!found) begin
          result.wrong++;
          if (result.wrong <= 10)
            $display("ERROR integrity: cycle %0d: clean record s%0d grp %03h pat %02h flag %0d fine %0d rebuilds no word",
                     records[k].cycle, s, records[k].group, records[k].pattern, records[k].flag, records[k].fine);
        end
      end

      flag_bins.sort();
      foreach (truth_bin[i]) begin
        result.words++;
        if (rebuilt[i]) result.exact++;
        else if (nearest_distance(flag_bins, truth_bin[i]) <= merge_dist) result.flagged++;
        else result.missing++;
      end
    end
    return result;
  endfunction
endclass
