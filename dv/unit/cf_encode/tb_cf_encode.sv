// =============================================================================
// tb_cf_encode.sv : unit testbench of the cluster finder encoder
// =============================================================================

module tb_cf_encode;
  import dmp_cf_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 2_000;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MAX_D = 255;
  localparam int MAX_GROW = 63;
  localparam int THROUGHPUT_RECORDS = 200;

  // neighbours of a cluster word, in MAP bit order
  localparam int NEIGHBOUR_DC[7] = '{1, -1, 0, 1, -1, 0, 1};
  localparam int NEIGHBOUR_DR[7] = '{0, 1, 1, 1, 2, 2, 2};

  typedef struct {
    record_t     rec;
    bit          raw;
    raw_reason_e reason;
    bit          first;
    bit          last;
    bit          load_end;
  } in_rec_t;

  typedef struct {
    word_t       data;
    kind_e       kind;
    raw_reason_e reason;
    bit          load_end;
  } out_word_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  logic        in_valid;
  logic        in_ready;
  record_t     in_rec;
  logic        in_raw;
  raw_reason_e in_reason;
  logic        in_first;
  logic        in_last;
  logic        in_end;
  logic        out_valid;
  logic        out_ready;
  word_t       out_data;
  kind_e       out_kind;
  raw_reason_e out_reason;
  logic        out_end;
  logic        busy;

  dmp_cf_encode u_dut (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_valid  (in_valid),
    .o_ready  (in_ready),
    .i_rec    (in_rec),
    .i_raw    (in_raw),
    .i_reason (in_reason),
    .i_first  (in_first),
    .i_last   (in_last),
    .i_end    (in_end),
    .o_valid  (out_valid),
    .i_ready  (out_ready),
    .o_data   (out_data),
    .o_kind   (out_kind),
    .o_reason (out_reason),
    .o_end    (out_end),
    .o_busy   (busy)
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
  // Reference model
  // ---------------------------------------------------------------------------
  in_rec_t   stim       [$];
  out_word_t expected   [$];
  int        errors = 0;
  int        words_seen = 0;

  function automatic int record_d(record_t rec);
    return int'(rec.sector) * 64 + int'(rec.dcol);
  endfunction

  function automatic record_t make_record(int d, int grow, int pattern, int fine, bit flag = 1'b0,
                                          bit error = 1'b0);
    record_t rec;
    rec.sector  = 2'(d / 64);
    rec.dcol    = 6'(d % 64);
    rec.grow    = 6'(grow);
    rec.pattern = 8'(pattern);
    rec.flag    = flag;
    rec.fine    = 8'(fine);
    rec.error   = error;
    return rec;
  endfunction

  // Encodes one item the way the datasheet describes it, on matrix
  // coordinates, and queues the words it must produce.
  function automatic void model_item(in_rec_t recs[$], bit load_end);
    bit        hits    [int];
    out_word_t words   [$];
    int        fine_min;
    int        key;

    if (recs[0].raw) begin
      expected.push_back('{word_t'(recs[0].rec), KIND_RECORD, recs[0].reason, load_end});
      return;
    end

    fine_min = 1 << FINE_W;
    foreach (recs[i]) begin
      int d;
      d = record_d(recs[i].rec);
      for (int b = 0; b < 8; b++) begin
        if (recs[i].rec.pattern[b]) begin
          hits[(4*int'(recs[i].rec.grow)+b%4)*512+2*d+b/4] = 1'b1;
        end
      end
      if (int'(recs[i].rec.fine) < fine_min) fine_min = int'(recs[i].rec.fine);
    end

    while (hits.num() > 0) begin
      int          c;
      int          r;
      logic  [6:0] map;
      out_word_t   w;
      void'(hits.first(key));
      c = key % 512;
      r = key / 512;
      hits.delete(key);
      map = '0;
      for (int k = 0; k < 7; k++) begin
        int nc;
        int nr;
        nc = c + NEIGHBOUR_DC[k];
        nr = r + NEIGHBOUR_DR[k];
        if (nc >= 0 && nc < 512 && nr < 256 && hits.exists(nr * 512 + nc)) begin
          map[k] = 1'b1;
          hits.delete(nr * 512 + nc);
        end
      end
      w.data     = {9'(c), 8'(r), 8'(fine_min), map};
      w.kind     = KIND_CLUSTER;
      w.reason   = RAW_NONE;
      w.load_end = 1'b0;
      words.push_back(w);
    end

    if (words.size() <= recs.size()) begin
      words[words.size()-1].load_end = load_end;
      foreach (words[i]) expected.push_back(words[i]);
    end else begin
      foreach (recs[i]) begin
        expected.push_back('{word_t'(recs[i].rec), KIND_RECORD, RAW_FALLBACK,
                           load_end && (i == recs.size() - 1)});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  in_rec_t load_items[$][$];

  function automatic int random_pattern();
    return $urandom_range(1, 255);
  endfunction

  function automatic int random_fine();
    return $urandom_range(0, 191);
  endfunction

  // positions with one in eight at a matrix edge
  function automatic int random_d();
    if ($urandom_range(0, 7) == 0) return ($urandom_range(0, 1) != 0) ? 0 : MAX_D;
    return $urandom_range(0, MAX_D);
  endfunction

  function automatic int random_grow();
    if ($urandom_range(0, 7) == 0) return ($urandom_range(0, 1) != 0) ? 0 : MAX_GROW;
    return $urandom_range(0, MAX_GROW);
  endfunction

  // A piece around group (d, grow) with up to size - 1 other groups of its
  // frame in random order. Corners and edges offer fewer groups.
  function automatic void add_piece(int d, int grow, int size, int pattern = -1);
    in_rec_t item   [$];
    int      others [$];
    in_rec_t r;

    for (int dd = -1; dd <= 1; dd++) begin
      for (int dg = -1; dg <= 1; dg++) begin
        if ((dd != 0 || dg != 0) && d + dd >= 0 && d + dd <= MAX_D && grow + dg >= 0 &&
            grow + dg <= MAX_GROW) begin
          others.push_back((d + dd) * 64 + grow + dg);
        end
      end
    end
    others.shuffle();

    r.raw      = 1'b0;
    r.reason   = RAW_NONE;
    r.load_end = 1'b0;
    r.rec      = make_record(d, grow, (pattern < 0) ? random_pattern() : pattern, random_fine());
    item.push_back(r);
    for (int i = 0; i < size - 1 && i < others.size(); i++) begin
      r.rec = make_record(others[i] / 64, others[i] % 64, random_pattern(), random_fine());
      item.push_back(r);
    end
    foreach (item[i]) begin
      item[i].first = (i == 0);
      item[i].last  = (i == item.size() - 1);
    end
    load_items.push_back(item);
  endfunction

  function automatic void add_raw(int d, int grow);
    in_rec_t item[$];
    in_rec_t r;
    bit      flag;
    flag       = $urandom_range(0, 1);
    r.rec      = make_record(d, grow, $urandom_range(0, 255), $urandom_range(0, 255), flag, !flag);
    r.raw      = 1'b1;
    r.reason   = ($urandom_range(0, 1) != 0) ? RAW_ERROR : RAW_DISABLED;
    r.first    = 1'b1;
    r.last     = 1'b1;
    r.load_end = 1'b0;
    item.push_back(r);
    load_items.push_back(item);
  endfunction

  // closes the items added so far as one load
  function automatic void end_load();
    int last_item;
    int last_rec;
    if (load_items.size() == 0) return;
    last_item = load_items.size() - 1;
    last_rec  = load_items[last_item].size() - 1;
    load_items[last_item][last_rec].load_end = 1'b1;
    foreach (load_items[i]) begin
      model_item(load_items[i], i == last_item);
      for (int j = 0; j < load_items[i].size(); j++) stim.push_back(load_items[i][j]);
    end
    load_items.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Driver and monitor
  // ---------------------------------------------------------------------------
  int  max_gap = 0;
  int  ready_percent = 100;
  int  take_cycles   [$];
  int  out_cycles    [$];

  task automatic drive_all();
    while (stim.size() > 0) begin
      in_rec_t r;
      int      gap;
      r   = stim.pop_front();
      gap = (max_gap > 0) ? $urandom_range(0, max_gap) : 0;
      if (gap > 0 && $urandom_range(0, 1)) begin
        in_valid <= 1'b0;
        repeat (gap) @(posedge clk);
      end
      in_valid  <= 1'b1;
      in_rec    <= r.rec;
      in_raw    <= r.raw;
      in_reason <= r.reason;
      in_first  <= r.first;
      in_last   <= r.last;
      in_end    <= r.load_end;
      @(posedge clk);
      while (!in_ready) @(posedge clk);
      take_cycles.push_back(cycle_count);
    end
    in_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      out_word_t exp;
      out_cycles.push_back(cycle_count);
      words_seen++;
      if (expected.size() == 0) begin
        $error("unexpected word %08h kind %0d reason %0d end %0d", out_data, out_kind, out_reason,
               out_end);
        errors++;
      end else begin
        exp = expected.pop_front();
        if (out_data !== exp.data || out_kind !== exp.kind || out_reason !== exp.reason ||
            out_end !== exp.load_end) begin
          if (errors < 20) begin
            $error(
              "word %0d: got %08h %0d %0d %0d, expected %08h %0d %0d %0d (data kind reason end)",
              words_seen, out_data, out_kind, out_reason, out_end, exp.data, exp.kind, exp.reason,
              exp.load_end);
          end
          errors++;
        end
      end
    end
    out_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  task automatic run_phase(string name, int gap, int ready);
    int start;
    int count;
    max_gap       = gap;
    ready_percent = ready;
    count         = stim.size();
    take_cycles.delete();
    out_cycles.delete();
    drive_all();
    start = cycle_count;
    while ((expected.size() > 0 || busy) && cycle_count - start < DRAIN_CYCLES) @(posedge clk);
    repeat (4) @(posedge clk);
    if (expected.size() != 0 || busy) begin
      $error("%s: %0d words still expected, busy %0d", name, expected.size(), busy);
      errors++;
      expected.delete();
    end
    $display("%s: %0d records, %0d errors so far", name, count, errors);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // the two-record example of the datasheet, checked against its own words
  task automatic test_datasheet_example();
    in_rec_t item[$];
    in_rec_t r;
    r.raw      = 1'b0;
    r.reason   = RAW_NONE;
    r.first    = 1'b1;
    r.last     = 1'b0;
    r.load_end = 1'b0;
    r.rec      = make_record(10, 5, 'h03, 50);
    item.push_back(r);
    r.first    = 1'b0;
    r.last     = 1'b1;
    r.load_end = 1'b1;
    r.rec      = make_record(11, 5, 'h01, 90);
    item.push_back(r);
    load_items.push_back(item);
    end_load();
    if (expected.size() != 2 || expected[0].data != 32'h0A0A_1904 ||
        expected[1].data != 32'h0B0A_1900) begin
      $error("model disagrees with the datasheet example");
      errors++;
    end
    run_phase("datasheet_example", 0, 100);
  endtask

  // frames clipped at every matrix edge and corner
  task automatic test_edges();
    int ds[3] = '{0, 128, MAX_D};
    int gs[3] = '{0, 31, MAX_GROW};
    for (int rep = 0; rep < 20; rep++) begin
      foreach (ds[i]) begin
        foreach (gs[j]) begin
          add_piece(ds[i], gs[j], $urandom_range(1, 9));
          if ($urandom_range(0, 3) == 0) add_raw(ds[i], gs[j]);
        end
      end
      end_load();
    end
    run_phase("edges", 3, 70);
    for (int rep = 0; rep < 40; rep++) begin
      add_piece(($urandom_range(0, 1) != 0) ? 0 : MAX_D, ($urandom_range(0, 1) != 0) ? 0 : MAX_GROW,
                9, 'hFF);
      end_load();
    end
    run_phase("edge_corners_full", 0, 100);
  endtask

  // Back-to-back single records that need two words fall back. Each takes
  // the generator two cycles, so a record goes every second cycle.
  task automatic test_single_fallback();
    int span;
    for (int i = 0; i < THROUGHPUT_RECORDS; i++) begin
      add_piece(random_d(), random_grow(), 1, (i % 2 != 0) ? 'h81 : 'h09);
      if (i % 8 == 7) end_load();
    end
    end_load();
    run_phase("single_fallback", 0, 100);
    span = take_cycles[$] - take_cycles[0];
    if (span > 2 * THROUGHPUT_RECORDS - 1) begin
      $error("single_fallback: %0d records took %0d cycles", THROUGHPUT_RECORDS, span + 1);
      errors++;
    end
    for (int i = 0; i < 60; i++) begin
      add_piece(random_d(), random_grow(), 1, ($urandom_range(0, 1) != 0) ? 'h81 : 'h09);
      end_load();
    end
    run_phase("single_fallback_stalled", 2, 50);
  endtask

  // single-record single-word pieces go one per cycle in and out
  task automatic test_throughput();
    int in_span;
    int out_span;
    int one_word[6] = '{'h01, 'h03, 'h11, 'h33, 'h77, 'h10};
    for (int i = 0; i < THROUGHPUT_RECORDS; i++) begin
      add_piece(random_d(), random_grow(), 1, one_word[$urandom_range(0, 5)]);
      if (i % 16 == 15) end_load();
    end
    end_load();
    run_phase("throughput", 0, 100);
    in_span  = take_cycles[$] - take_cycles[0];
    out_span = out_cycles[$] - out_cycles[0];
    $display("throughput: %0d records in %0d cycles, %0d words out in %0d cycles",
             THROUGHPUT_RECORDS, in_span + 1, out_cycles.size(), out_span + 1);
    if (in_span != THROUGHPUT_RECORDS - 1 || out_span != THROUGHPUT_RECORDS - 1 ||
        out_cycles.size() != THROUGHPUT_RECORDS) begin
      $error("throughput: not one record per cycle");
      errors++;
    end
  endtask

  // random loads of pieces and raw items
  function automatic void add_random_loads(int loads);
    for (int l = 0; l < loads; l++) begin
      int items;
      items = $urandom_range(1, 8);
      for (int i = 0; i < items; i++) begin
        int d;
        int g;
        d = random_d();
        g = random_grow();
        if ($urandom_range(0, 5) == 0) add_raw(d, g);
        else if ($urandom_range(0, 2) == 0) add_piece(d, g, 1);
        else add_piece(d, g, $urandom_range(1, 9));
      end
      end_load();
    end
  endfunction

  task automatic test_random(int loads, int gap, int ready);
    add_random_loads(loads);
    run_phase($sformatf("random_gap%0d_ready%0d", gap, ready), gap, ready);
  endtask

  // Reset in mid-traffic empties the encoder, and a clean run follows.
  task automatic test_reset();
    add_random_loads(40);
    max_gap       = 1;
    ready_percent = 40;
    fork
      drive_all();
      repeat (150) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n    <= 1'b0;
    in_valid <= 1'b0;
    stim.delete();
    expected.delete();
    repeat (RESET_CYCLES) @(posedge clk);
    if (out_valid || busy) begin
      $error("reset: valid %0d busy %0d in reset", out_valid, busy);
      errors++;
    end
    rst_n <= 1'b1;
    @(posedge clk);
    test_random(60, 2, 70);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  bit finished = 1'b0;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_rec    = '0;
    in_raw    = 1'b0;
    in_reason = RAW_NONE;
    in_first  = 1'b0;
    in_last   = 1'b0;
    in_end    = 1'b0;
    out_ready = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_datasheet_example();
    test_edges();
    test_throughput();
    test_single_fallback();
    test_random(300, 0, 100);
    test_random(300, 3, 90);
    test_random(300, 1, 50);
    test_random(300, 6, 20);
    test_reset();

    finished = 1'b1;
    if (errors == 0) begin
      $display("%0d words checked", words_seen);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors in %0d words", errors, words_seen);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
