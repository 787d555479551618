// =============================================================================
// tb_word_assembler.sv : unit testbench of the word assembler
// =============================================================================

module tb_word_assembler;
  import dmp_pkg::*;


  localparam int DRAIN_CYCLES = 40;
  localparam int RESET_CYCLES = 3;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int MAX_XINGS = 4096;

  localparam int WINDOWS[4] = '{0, 1, 7, 15};
  localparam int SPREADS[2] = '{3, 8};
  localparam int PAIR_DISTS[3] = '{10, 32, 63};
  localparam int ORPHAN_DISTS[6] = '{0, 3, 7, 15, 32, 63};

  // ---------------------------------------------------------------------------
  // Stimulus, one entry per input cycle
  // ---------------------------------------------------------------------------
  class asm_stim;
    int      cycles;
    edges_t  edges  [];
    stamp_t  stamp  [];
    marker_t marker [];
    bit      guard  [];
    bit      stuck  [];

    function new(int cycles);
      this.cycles = cycles;
      edges = new[cycles];
      stamp = new[cycles];
      marker = new[cycles];
      guard = new[cycles];
      stuck = new[cycles];
      foreach (edges[c]) begin
        edges[c]  = '0;
        stamp[c]  = '0;
        marker[c] = '0;
        guard[c]  = 1'b0;
        stuck[c]  = 1'b0;
      end
    endfunction

    // Two edges of one line in one cycle fold into the earlier, with multi
    // set, as the deskew does.
    function void add_edge(int line, int t, bit multi = 1'b0);
      int c;
      int b;
      if (t < 0 || t >= cycles * BINS_PER_CYCLE) return;
      c = t / BINS_PER_CYCLE;
      b = t % BINS_PER_CYCLE;
      if (edges[c][line].valid) begin
        if (b < int'(edges[c][line].bin)) edges[c][line].bin = BIN_W'(b);
        edges[c][line].multi = 1'b1;
      end else begin
        edges[c][line].valid = 1'b1;
        edges[c][line].bin   = BIN_W'(b);
        edges[c][line].multi = multi;
      end
      if (multi) edges[c][line].multi = 1'b1;
    endfunction

    function void add_ref(int t, stamp_t ref_stamp, bit multi = 1'b0);
      int c;
      int b;
      if (t < 0 || t >= cycles * BINS_PER_CYCLE) return;
      c = t / BINS_PER_CYCLE;
      b = t % BINS_PER_CYCLE;
      if (!edges[c][LINE_REF].valid || b < int'(edges[c][LINE_REF].bin)) stamp[c] = ref_stamp;
      add_edge(LINE_REF, t, multi);
    endfunction

    function bit has_markers();
      foreach (marker[c]) if (marker[c].valid) return 1'b1;
      return 1'b0;
    endfunction

    function void add_marker(int t, xing_t xing);
      int c;
      if (t < 0 || t >= cycles * BINS_PER_CYCLE) return;
      c = t / BINS_PER_CYCLE;
      if (marker[c].valid) $fatal(1, "testbench placed two markers in cycle %0d", c);
      marker[c].valid = 1'b1;
      marker[c].bin   = BIN_W'(t % BINS_PER_CYCLE);
      marker[c].xing  = xing;
    endfunction

    // data lines of a word at t + skew, bit k of `lines` being line k + 1
    function void add_lines(int t, logic [NUM_DATA_LINES-1:0] lines, int skew[NUM_DATA_LINES],
                            bit multi = 1'b0);
      for (int l = 1; l < NUM_LINES; l++) begin
        if (lines[l-1]) add_edge(l, t + skew[l-1], multi);
      end
    endfunction
  endclass

  // line vector of a word with correct parity
  function automatic logic [NUM_DATA_LINES-1:0] word_lines(
      logic [GROUP_W-1:0] group, logic [PATTERN_W-1:0] pattern, logic flag);
    logic [NUM_DATA_LINES-1:0] lines;
    lines = '0;
    lines[LINE_ADDR-1+:GROUP_W] = group;
    lines[LINE_PAT-1+:PATTERN_W] = pattern;
    lines[LINE_PAR_A-1] = ~^group;
    lines[LINE_PAR_B-1] = ^{pattern, flag};
    lines[LINE_FLAG-1] = flag;
    return lines;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     is_close;
    int     cycle;
    entry_t rec;
    xing_t  xing;
  } item_t;

  class asm_model;
    item_t items[$];
    int    parity_count;
    int    merged_count;
    int    lost_count;

    static function int abs_int(int value);
      return (value < 0) ? -value : value;
    endfunction

    static function int time_of(int cycle, logic [BIN_W-1:0] bin);
      return cycle * BINS_PER_CYCLE + int'(bin);
    endfunction

    function entry_t build_record(asm_stim st, cfg_t cfg, int c);
      entry_t                      rec;
      logic   [NUM_DATA_LINES-1:0] bits;
      int                          t_ref;
      int                          t_other;
      int                          distance;
      bit                          merged;
      bit                          par_a;
      bit                          par_b;

      t_ref  = time_of(c, st.edges[c][LINE_REF].bin);
      bits   = '0;
      merged = st.edges[c][LINE_REF].multi || st.guard[c];
      for (int cc = c - 5; cc <= c + 5; cc++) begin
        if (cc < 0 || cc >= st.cycles) continue;
        if (cc != c && st.edges[cc][LINE_REF].valid) begin
          t_other = time_of(cc, st.edges[cc][LINE_REF].bin);
          if (abs_int(t_other - t_ref) < int'(cfg.merge_dist)) merged = 1'b1;
        end
        for (int l = 1; l < NUM_LINES; l++) begin
          if (!st.edges[cc][l].valid) continue;
          distance = abs_int(time_of(cc, st.edges[cc][l].bin) - t_ref);
          if (distance <= int'(cfg.asm_window)) begin
            if (bits[l-1]) merged = 1'b1;
            bits[l-1] = 1'b1;
            if (st.edges[cc][l].multi) merged = 1'b1;
            if (distance > int'(cfg.spread)) merged = 1'b1;
          end else if (distance <= int'(cfg.merge_dist)) begin
            merged = 1'b1;
          end
        end
      end

      par_a          = ^{bits[LINE_ADDR-1+:GROUP_W], bits[LINE_PAR_A-1]};
      par_b          = ^{bits[LINE_PAT-1+:PATTERN_W], bits[LINE_FLAG-1], bits[LINE_PAR_B-1]};

      rec.group      = bits[LINE_ADDR-1+:GROUP_W];
      rec.pattern    = bits[LINE_PAT-1+:PATTERN_W];
      rec.flag       = bits[LINE_FLAG-1];
      rec.fine       = st.stamp[c].fine;
      rec.parity_err = (par_a != 1'b1) || (par_b != 1'b0);
      rec.merged     = merged;
      rec.stuck      = st.stuck[c];
      rec.tag        = {st.stamp[c].xing.wrap, st.stamp[c].xing.slot[TAG_W-2:0]};
      return rec;
    endfunction

    function void count_lost(asm_stim st, cfg_t cfg);
      int group_end;
      int t_data;
      bit near_ref;
      group_end  = -1000;
      lost_count = 0;
      for (int c = 0; c < st.cycles; c++) begin
        for (int b = 0; b < BINS_PER_CYCLE; b++) begin
          for (int l = 1; l < NUM_LINES; l++) begin
            if (!st.edges[c][l].valid || int'(st.edges[c][l].bin) != b) continue;
            t_data   = time_of(c, st.edges[c][l].bin);
            near_ref = 1'b0;
            for (int cc = c - 5; cc <= c + 5; cc++) begin
              if (cc < 0 || cc >= st.cycles || !st.edges[cc][LINE_REF].valid) continue;
              if (abs_int(time_of(cc, st.edges[cc][LINE_REF].bin) - t_data) <= int'(cfg.merge_dist))
                near_ref = 1'b1;
            end
            if (near_ref) continue;
            if (t_data > group_end) begin
              lost_count++;
              group_end = t_data + int'(cfg.merge_dist);
            end
          end
        end
      end
    endfunction

    function void predict(asm_stim st, cfg_t cfg);
      seq_t  open_seq;
      int    late_count;
      item_t rec_item;
      item_t close_item;
      bit    has_rec;
      bit    has_close;
      items.delete();
      parity_count = 0;
      merged_count = 0;
      open_seq  = '0;
      late_count = 0;
      for (int c = 0; c < st.cycles; c++) begin
        has_rec   = st.edges[c][LINE_REF].valid;
        has_close = st.marker[c].valid;
        if (has_rec) begin
          rec_item = '{is_close: 1'b0, cycle: c, rec: build_record(st, cfg, c), xing: '0};
        end
        if (has_close) begin
          close_item = '{is_close: 1'b1, cycle: c, rec: '0, xing: st.marker[c].xing};
        end

        // the marker goes first on a tie
        if (has_close && (!has_rec || st.marker[c].bin <= st.edges[c][LINE_REF].bin)) begin
          items.push_back(close_item);
          open_seq  = close_item.xing.seq;
          has_close = 1'b0;
        end

        // a record behind the marker of a later crossing is dropped as lost
        if (has_rec && (st.stamp[c].xing.seq != open_seq)) begin
          late_count++;
        end else if (has_rec) begin
          items.push_back(rec_item);
          parity_count += int'(rec_item.rec.parity_err);
          merged_count += int'(rec_item.rec.merged);
        end
        if (has_close) begin
          items.push_back(close_item);
          open_seq = close_item.xing.seq;
        end
      end
      count_lost(st, cfg);
      lost_count += late_count;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  cfg_t                cfg;
  edges_t              edges;
  stamp_t              stamp;
  marker_t             marker;
  logic                guard;
  logic                stuck_any;
  logic                rec_valid;
  entry_t              rec;
  logic                close_valid;
  logic                close_first;
  xing_t               close_xing;
  logic    [INC_W-1:0] parity_inc;
  logic    [INC_W-1:0] merged_inc;
  logic    [INC_W-1:0] lost_inc;

  dmp_word_assembler u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_edges      (edges),
      .i_stamp      (stamp),
      .i_marker     (marker),
      .i_guard      (guard),
      .i_stuck_any  (stuck_any),
      .o_rec_valid  (rec_valid),
      .o_rec        (rec),
      .o_close_valid(close_valid),
      .o_close_first(close_first),
      .o_close_xing (close_xing),
      .o_parity_inc (parity_inc),
      .o_merged_inc (merged_inc),
      .o_lost_inc   (lost_inc)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;

  initial begin
    wait (cycle_count >= WATCHDOG_CYCLES);
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  // ---------------------------------------------------------------------------
  // Run and compare
  // ---------------------------------------------------------------------------
  bit    finished = 1'b0;
  int    errors = 0;
  int    tests = 0;
  int    hold_delay = -1;
  xing_t xing_table[MAX_XINGS];

  task automatic drive_idle();
    edges     = '0;
    stamp     = '0;
    marker    = '0;
    guard     = 1'b0;
    stuck_any = 1'b0;
  endtask

  task automatic drive_cycle(asm_stim st, int c);
    edges     = st.edges[c];
    stamp     = st.stamp[c];
    marker    = st.marker[c];
    guard     = st.guard[c];
    stuck_any = st.stuck[c];
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic string item_text(item_t item);
    if (item.is_close) return $sformatf("close(seq %0d)", item.xing.seq);
    return $sformatf(
        "rec(group %03h pattern %02h flag %0d fine %0d par %0d merged %0d stuck %0d tag %02h)",
        item.rec.group,
        item.rec.pattern,
        item.rec.flag,
        item.rec.fine,
        item.rec.parity_err,
        item.rec.merged,
        item.rec.stuck,
        item.rec.tag
    );
  endfunction

  // Drive one stimulus from reset and compare every item, the counters and
  // the hold delay against the model.
  task automatic run_test(string name, cfg_t test_cfg, asm_stim st);
    asm_model model;
    item_t    seen        [$];
    item_t    item;
    int       parity_sum;
    int       merged_sum;
    int       lost_sum;
    int       test_errors;
    int       delay;

    // crossings at reference offset 32 where a case places no markers
    if (!st.has_markers()) begin
      for (int x = 1; x * BINS_PER_XING + 32 < st.cycles * BINS_PER_CYCLE; x++) begin
        st.add_marker(x * BINS_PER_XING + 32, xing_table[x+2]);
      end
    end

    model = new();
    model.predict(st, test_cfg);
    cfg = test_cfg;
    apply_reset();

    parity_sum = 0;
    merged_sum = 0;
    lost_sum   = 0;
    for (int k = 0; k < st.cycles + DRAIN_CYCLES; k++) begin
      // outputs of the edge before, then inputs for the next edge
      if (k > 0) begin
        if (close_valid && close_first) seen.push_back('{1'b1, k - 1, '0, close_xing});
        if (rec_valid) seen.push_back('{1'b0, k - 1, rec, '0});
        if (close_valid && !close_first) seen.push_back('{1'b1, k - 1, '0, close_xing});
        parity_sum += int'(parity_inc);
        merged_sum += int'(merged_inc);
        lost_sum += int'(lost_inc);
      end
      if (k < st.cycles) drive_cycle(st, k);
      else drive_idle();
      @(negedge clk);
    end

    test_errors = 0;
    if (seen.size() != model.items.size()) begin
      $error("%s: %0d items seen, %0d expected", name, seen.size(), model.items.size());
      test_errors++;
    end
    for (int i = 0; i < seen.size() && i < model.items.size(); i++) begin
      item  = model.items[i];
      delay = seen[i].cycle - item.cycle;
      if (hold_delay < 0) hold_delay = delay;
      if (seen[i].is_close != item.is_close ||
          (item.is_close && seen[i].xing != item.xing) ||
          (!item.is_close && seen[i].rec != item.rec) || delay != hold_delay) begin
        if (test_errors < 10) begin
          $error(
              "%s: item %0d input cycle %0d\n  expected %s\n  seen     %s (delay %0d, fixed %0d)",
              name, i, item.cycle, item_text(item), item_text(seen[i]), delay, hold_delay);
        end
        test_errors++;
      end
    end
    if (parity_sum != model.parity_count || merged_sum != model.merged_count ||
        lost_sum != model.lost_count) begin
      $error("%s: counts parity %0d/%0d merged %0d/%0d lost %0d/%0d (seen/expected)", name,
             parity_sum, model.parity_count, merged_sum, model.merged_count, lost_sum,
             model.lost_count);
      test_errors++;
    end
    $display("%-28s items %5d  parity %4d  merged %4d  lost %4d  %s", name, seen.size(),
             parity_sum, merged_sum, lost_sum, (test_errors == 0) ? "ok" : "MISMATCH");
    errors += test_errors;
    tests++;
  endtask

  // Drive part of a stimulus and stop without checking, so that the next
  // reset lands in mid-traffic.
  task automatic run_partial(cfg_t test_cfg, asm_stim st, int cycles);
    cfg = test_cfg;
    apply_reset();
    for (int k = 0; k < cycles && k < st.cycles; k++) begin
      drive_cycle(st, k);
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic cfg_t make_cfg(int window, int spread, int merge_dist);
    cfg_t result;
    result            = '0;
    result.asm_window = ASM_WINDOW_W'(window);
    result.spread     = ASM_WINDOW_W'(spread);
    result.merge_dist = MERGE_DIST_W'(merge_dist);
    result.min_width  = 4'd3;
    return result;
  endfunction

  // stamp of a reference edge at deskewed time t with reference offset o
  function automatic stamp_t stamp_at(int t, int ref_offset);
    stamp_t result;
    int     raw;
    raw         = t - ref_offset + 2 * BINS_PER_XING;
    result.xing = xing_table[(raw/BINS_PER_XING)%MAX_XINGS];
    result.bcid = bcid_t'(raw / BINS_PER_XING);
    result.fine = FINE_W'(raw % BINS_PER_XING);
    return result;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic test_window_edges();
    asm_stim st;
    int      skew[NUM_DATA_LINES];
    int      t;
    foreach (skew[l]) skew[l] = 0;

    // window edges at exactly +/- asm_window, and one bin outside
    foreach (WINDOWS[i]) begin
      int   window;
      cfg_t test_cfg;
      window   = WINDOWS[i];
      test_cfg = make_cfg(window, 15, 40);
      st       = new(200);
      t        = 16 * 4;
      for (int w = 0; w < 12; w++) begin
        // bins 0, 15 and 16 of a cycle for the reference
        int ref_time;
        ref_time = t + ((w % 3 == 0) ? 0 : (w % 3 == 1) ? 15 : 16);
        st.add_ref(ref_time, stamp_at(ref_time, 32));
        for (int l = 0; l < NUM_DATA_LINES; l++) begin
          case ((l + w) % 5)
            0: skew[l] = -window;
            1: skew[l] = window;
            2: skew[l] = 0;
            3: skew[l] = -window - 1;
            default: skew[l] = window + 1;
          endcase
        end
        st.add_lines(ref_time, word_lines(12'hA5C, 8'h3C, 1'b1) | 23'h155555, skew);
        t += 16 * 8;
      end
      run_test($sformatf("window_edges_w%0d", window), test_cfg, st);
    end
  endtask

  task automatic test_last_bin();
    asm_stim st;
    int      skew       [NUM_DATA_LINES];
    int      ref_offset;
    cfg_t    test_cfg;
    test_cfg = make_cfg(6, 6, 32);
    foreach (skew[l]) skew[l] = (l % 7) - 1;

    // reference at fine 191, data lines in the next crossing
    ref_offset = 32;
    st = new(80);
    for (int x = 1; x < 6; x++) st.add_marker(x * BINS_PER_XING + ref_offset, xing_table[x+2]);
    st.add_ref(BINS_PER_XING + ref_offset - 1, stamp_at(BINS_PER_XING + ref_offset - 1, 32));
    st.add_lines(BINS_PER_XING + ref_offset - 1, word_lines(12'h123, 8'h45, 1'b0), skew);

    // reference at the marker bin, which closes first
    t_at_marker(st, 2 * BINS_PER_XING + ref_offset, skew);

    // one bin after the marker
    t_at_marker(st, 3 * BINS_PER_XING + ref_offset + 1, skew);

    // just before the marker, held together with it
    t_at_marker(st, 4 * BINS_PER_XING + ref_offset - 2, skew);
    run_test("last_bin_and_marker_ties", test_cfg, st);
  endtask

  function automatic void t_at_marker(asm_stim st, int t, int skew[NUM_DATA_LINES]);
    st.add_ref(t, stamp_at(t, 32));
    st.add_lines(t, word_lines(12'hFFF, 8'hFF, 1'b1), skew);
  endfunction

  task automatic test_fused_pair();
    asm_stim st;
    int      skew     [NUM_DATA_LINES];
    cfg_t    test_cfg;
    foreach (skew[l]) skew[l] = 0;

    // A = 0x007/0x01 and B = 0x019/0x01 eight bins later, references fused
    foreach (SPREADS[i]) begin
      int spread;
      spread   = SPREADS[i];
      test_cfg = make_cfg(15, spread, 32);
      st       = new(60);
      st.add_ref(100, stamp_at(100, 32));
      st.add_lines(100, word_lines(12'h007, 8'h01, 1'b0), skew);
      st.add_lines(108, word_lines(12'h019, 8'h01, 1'b0) & ~word_lines(12'h007, 8'h01, 1'b0), skew);
      run_test($sformatf("fused_007_019_spread%0d", spread), test_cfg, st);
    end
  endtask

  task automatic test_fused_references();
    asm_stim st;
    int      skew     [NUM_DATA_LINES];
    cfg_t    test_cfg;
    int      t;
    foreach (skew[l]) skew[l] = 0;

    // second word 5 to 30 bins later with no reference edge of its own
    test_cfg = make_cfg(4, 4, 32);
    st       = new(26 * 10 + 20);
    t        = 64;
    for (int distance = 5; distance <= 30; distance++) begin
      st.add_ref(t, stamp_at(t, 32));
      st.add_lines(t, word_lines(12'h0F0, 8'h11, 1'b0), skew);
      st.add_lines(t + distance, word_lines(12'h30C, 8'h80, 1'b1), skew);
      t += 160;
    end
    run_test("fused_refs_5_to_30", test_cfg, st);
  endtask

  task automatic test_reference_pairs();
    asm_stim st;
    int      skew     [NUM_DATA_LINES];
    cfg_t    test_cfg;
    int      t;
    foreach (skew[l]) skew[l] = 0;

    // reference pairs around merge_dist, for small and large merge_dist
    foreach (PAIR_DISTS[i]) begin
      int merge_dist;
      merge_dist = PAIR_DISTS[i];
      test_cfg   = make_cfg(3, 3, merge_dist);
      st         = new(800);
      t          = 80;
      for (int delta = -2; delta <= 2; delta++) begin
        st.add_ref(t, stamp_at(t, 32));
        st.add_lines(t, word_lines(12'h111, 8'h22, 1'b0), skew);
        st.add_ref(t + merge_dist + delta, stamp_at(t + merge_dist + delta, 32));
        st.add_lines(t + merge_dist + delta, word_lines(12'h222, 8'h44, 1'b1), skew);
        t += 2 * merge_dist + 200;

        // bare references, so that no data edge masks the pair rule
        st.add_ref(t, stamp_at(t, 32));
        st.add_ref(t + merge_dist + delta, stamp_at(t + merge_dist + delta, 32));
        t += 2 * merge_dist + 200;
      end
      run_test($sformatf("ref_pairs_d%0d", merge_dist), test_cfg, st);
    end
  endtask

  task automatic test_orphans();
    asm_stim st;
    cfg_t    test_cfg;
    int      t;

    // orphan groups, including several groups per cycle at small merge_dist
    foreach (ORPHAN_DISTS[i]) begin
      int merge_dist;
      merge_dist = ORPHAN_DISTS[i];
      test_cfg   = make_cfg(2, 2, merge_dist);
      st         = new(300);
      t          = 40;
      st.add_edge(1, t);
      st.add_edge(2, t + merge_dist);
      st.add_edge(3, t + merge_dist + 1);
      st.add_edge(4, t + 2 * merge_dist + 1);
      st.add_edge(5, t + 2 * merge_dist + 2);
      t += 3 * merge_dist + 80;
      for (int b = 0; b < 16; b++) st.add_edge(1 + b, t + b);
      for (int b = 0; b < 16; b++) st.add_edge(1 + b, t + 16 + 2 * b);
      t += 200;
      // a reference nearby keeps data edges from being orphans
      st.add_ref(t, stamp_at(t, 32));
      st.add_edge(7, t + merge_dist);
      st.add_edge(8, t + merge_dist + 1);
      st.add_edge(9, t - merge_dist - 1);
      run_test($sformatf("orphans_d%0d", merge_dist), test_cfg, st);
    end
  endtask

  task automatic test_flags();
    asm_stim st;
    int      skew     [NUM_DATA_LINES];
    cfg_t    test_cfg;
    foreach (skew[l]) skew[l] = 0;

    // guard and stuck in the reference cycle, multi on the reference and a line
    test_cfg = make_cfg(5, 5, 32);
    st       = new(120);
    st.add_ref(0, stamp_at(0, 32));
    st.add_lines(0, word_lines(12'h001, 8'h01, 1'b0), skew);
    st.add_ref(200, stamp_at(200, 32));
    st.add_lines(200, word_lines(12'h800, 8'h80, 1'b1), skew);
    st.guard[200/16]   = 1'b1;
    st.guard[200/16+1] = 1'b1;
    st.add_ref(400, stamp_at(400, 32));
    st.add_lines(400, word_lines(12'h0FF, 8'h0F, 1'b1), skew);
    st.stuck[400/16]   = 1'b1;
    st.stuck[400/16-1] = 1'b1;
    st.add_ref(600, stamp_at(600, 32), 1'b1);
    st.add_lines(600, word_lines(12'hF00, 8'hF0, 1'b0), skew);
    st.add_ref(800, stamp_at(800, 32));
    st.add_lines(800, word_lines(12'h5A5, 8'hA5, 1'b0), skew);
    st.add_edge(6, 803, 1'b1);
    st.add_ref(1000, stamp_at(1000, 32));
    st.add_lines(1000, word_lines(12'h5A5, 8'hA5, 1'b0) ^ 23'h000100, skew);
    st.guard[1100/16] = 1'b1;
    run_test("guard_stuck_multi_parity", test_cfg, st);
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic asm_stim random_stim(int cycles, cfg_t test_cfg, int ref_offset, int min_gap,
                                          int max_gap);
    asm_stim                      st;
    int                           skew       [NUM_DATA_LINES];
    logic    [NUM_DATA_LINES-1:0] lines;
    int                           t;
    int                           kind;
    int                           reach;
    int                           stuck_left;

    st = new(cycles);
    for (int x = 1; x * BINS_PER_XING + ref_offset < cycles * BINS_PER_CYCLE; x++) begin
      st.add_marker(x * BINS_PER_XING + ref_offset, xing_table[x+2]);
    end

    t = rand_range(0, 40);
    while (t < cycles * BINS_PER_CYCLE) begin
      kind  = rand_range(0, 99);
      lines = word_lines(GROUP_W'($urandom), PATTERN_W'($urandom), 1'($urandom));
      if (kind < 6) lines ^= NUM_DATA_LINES'(1) << rand_range(0, NUM_DATA_LINES - 1);
      reach = (kind % 4 == 0) ? int'(test_cfg.asm_window) + 3 : int'(test_cfg.asm_window);
      foreach (skew[l]) skew[l] = rand_range(-reach, reach);
      if (kind < 8 || kind >= 12) st.add_ref(t, stamp_at(t, ref_offset), (kind == 90));
      st.add_lines(t, lines, skew, (kind == 91));
      if (kind == 92) st.add_edge(rand_range(1, NUM_LINES - 1), t + rand_range(-60, 60));
      t += (rand_range(0, 9) == 0) ? rand_range(5, 40) : rand_range(min_gap, max_gap);
    end

    stuck_left = 0;
    for (int c = 0; c < cycles; c++) begin
      st.guard[c] = (rand_range(0, 99) == 0);
      if (stuck_left == 0 && rand_range(0, 299) == 0) stuck_left = rand_range(1, 30);
      if (stuck_left > 0) begin
        st.stuck[c] = 1'b1;
        stuck_left--;
      end
    end
    return st;
  endfunction

  task automatic test_random(int runs, int cycles);
    cfg_t    test_cfg;
    asm_stim st;
    int      ref_offset;
    for (int r = 0; r < runs; r++) begin
      case (r % 4)
        0: test_cfg = make_cfg(6, 6, 32);
        1: test_cfg = make_cfg(rand_range(0, 15), rand_range(0, 15), rand_range(0, 63));
        2: test_cfg = make_cfg(rand_range(4, 12), rand_range(0, 8), rand_range(16, 63));
        default: test_cfg = make_cfg(rand_range(0, 6), rand_range(0, 6), rand_range(0, 12));
      endcase
      ref_offset = rand_range(0, 63);
      st = random_stim(cycles, test_cfg, ref_offset, (r % 2 == 0) ? 38 : 20, 160);
      if (r == 2) begin
        // reset lands in mid-traffic, then a checked run from clean state
        run_partial(test_cfg, st, cycles / 2);
      end
      run_test(
          $sformatf(
          "random_%0d_w%0d_s%0d_d%0d", r, test_cfg.asm_window, test_cfg.spread, test_cfg.merge_dist
          ), test_cfg, st);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    // index 2 is crossing 0, the one open after reset
    xing_table[0] = '{seq: 16'hFFFE, slot: slot_t'({7'd127, 3'd3}), wrap: 1'b1};
    for (int x = 1; x < MAX_XINGS; x++) xing_table[x] = xing_next(BUILD_LARGE, build_index_depth(BUILD_LARGE), xing_table[x-1]);

    rst_n = 1'b0;
    cfg   = make_cfg(6, 6, 32);
    drive_idle();

    test_window_edges();
    test_last_bin();
    test_fused_pair();
    test_fused_references();
    test_reference_pairs();
    test_orphans();
    test_flags();
    test_random(12, 3000);

    finished = 1'b1;
    if (errors == 0) begin
      $display("%0d tests, hold delay %0d cycles", tests, hold_delay);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d mismatches in %0d tests", errors, tests);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
