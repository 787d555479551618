// =============================================================================
// tb_cf_table.sv : unit testbench of the cluster finder table and walk
// =============================================================================

module tb_cf_table;
  import dmp_cf_pkg::*;

  localparam int NUM_LOADS = 4000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RESET_CYCLES = 3;
  localparam int MAX_ERRORS = 20;

  // closing word at the table to the first record offered (datasheet 6
  // cycles from the input port, which presents a word a cycle after it)
  localparam int CLOSE_LATENCY = 5;

  localparam int NUM_DCOLUMNS = NUM_COLUMNS / GROUP_COLUMNS;
  localparam int NUM_GROWS = NUM_ROWS / GROUP_ROWS;
  localparam int DCOL_SPAN = NUM_DCOLUMNS / 4;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    record_t     rec;
    logic        raw;
    raw_reason_e reason;
    logic        first;
    logic        last;
    logic        load_end;
  } walk_item_t;

  class cf_load;
    int         index;
    record_t    recs            [       $];
    cf_cfg_t    cfg;
    bit         by_close;
    bit         scramble_cfg;
    int         close_cycle;

    bit         raw             [LOAD_MAX];
    bit         repeated        [LOAD_MAX];
    entry_vec_t member          [LOAD_MAX];
    entry_vec_t frame           [LOAD_MAX];
    entry_vec_t valid;
    entry_vec_t raw_vec;
    walk_item_t items           [       $];
    int         pieces;
    int         split_clusters;
    int         repeats;
    int         raws;
    int         largest_cluster;
    int         parent          [LOAD_MAX];

    function new(int number);
      index       = number;
      close_cycle = -1;
    endfunction

    static function int dcolumn_of(record_t record);
      return int'(record.sector) * DCOL_SPAN + int'(record.dcol);
    endfunction

    static function bit adjacent(record_t a, record_t b);
      int dd;
      int dg;
      dd = dcolumn_of(a) - dcolumn_of(b);
      dg = int'(a.grow) - int'(b.grow);
      return (dd >= -1) && (dd <= 1) && (dg >= -1) && (dg <= 1);
    endfunction

    function bit close_in_time(record_t a, record_t b);
      int df;
      int window;
      window = int'(cfg.time_win);
      if (window == TIME_WIN_MAX) return 1'b1;
      df = int'(a.fine) - int'(b.fine);
      return (df >= -window) && (df <= window);
    endfunction

    // Clusters by union-find over the links, pieces by the frame rule, and
    // items in the order of their first entries.
    function void predict();
      int         n;
      int         pieces_of[LOAD_MAX];
      bit         sent     [LOAD_MAX];
      entry_vec_t piece;

      n = recs.size();
      valid = '0;
      raw_vec = '0;
      repeats = 0;
      raws = 0;
      for (int i = 0; i < n; i++) begin
        valid[i] = 1'b1;
        raw[i] = recs[i].error || recs[i].flag || !cfg.enable;
        raw_vec[i] = raw[i];
        raws += int'(raw[i]);
        repeated[i] = 1'b0;
        if (!raw[i]) begin
          for (int j = 0; j < i; j++) begin
            if (!raw[j] && (dcolumn_of(
                    recs[j]
                ) == dcolumn_of(
                    recs[i]
                )) && (recs[j].grow == recs[i].grow))
              repeated[i] = 1'b1;
          end
        end
        repeats += int'(repeated[i]);
        parent[i] = i;
      end

      for (int i = 0; i < n; i++) begin
        for (int j = i + 1; j < n; j++) begin
          if (!raw[i] && !raw[j] && !repeated[i] && !repeated[j] && adjacent(
                  recs[i], recs[j]
              ) && close_in_time(
                  recs[i], recs[j]
              )) begin
            int ri;
            int rj;
            ri = find(i);
            rj = find(j);
            if (ri != rj) parent[rj] = ri;
          end
        end
      end

      largest_cluster = 0;
      for (int i = 0; i < n; i++) begin
        member[i] = '0;
        frame[i] = '0;
        frame[i][i] = 1'b1;
        for (int j = 0; j < n; j++) begin
          if (find(j) == find(i)) member[i][j] = 1'b1;
          if (j > i && adjacent(recs[i], recs[j])) frame[i][j] = 1'b1;
        end
        if ($countones(member[i]) > largest_cluster) largest_cluster = $countones(member[i]);
        pieces_of[i] = 0;
        sent[i] = 1'b0;
      end

      items.delete();
      pieces = 0;
      for (int f = 0; f < n; f++) begin
        if (sent[f]) continue;
        piece = '0;
        if (raw[f]) begin
          piece[f] = 1'b1;
        end else begin
          for (int j = f; j < n; j++) begin
            if (!sent[j] && member[f][j] && adjacent(recs[f], recs[j])) piece[j] = 1'b1;
          end
          pieces++;
          pieces_of[find(f)]++;
        end
        for (int j = f; j < n; j++) begin
          if (piece[j]) begin
            walk_item_t item;
            sent[j]       = 1'b1;
            item.rec      = recs[j];
            item.raw      = raw[f];
            item.reason   = !raw[f] ? RAW_NONE : (!cfg.enable ? RAW_DISABLED : RAW_ERROR);
            item.first    = (j == f);
            item.last     = ((piece >> (j + 1)) == '0);
            item.load_end = 1'b0;
            items.push_back(item);
          end
        end
      end
      items[items.size()-1].load_end = 1'b1;

      split_clusters = 0;
      for (int i = 0; i < n; i++) split_clusters += int'(pieces_of[i] > 1);
    endfunction

    function int find(int i);
      while (parent[i] != i) i = parent[i];
      return i;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic int pick_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Groups crowd into a few rows and columns around a base, with bases
  // drawn often at the matrix edges and at sector boundaries.
  function automatic cf_load make_load(int index, int count);
    cf_load ld;
    int     base_d;
    int     base_g;
    int     span_d;
    int     span_g;
    int     base_fine;
    int     spread_fine;
    int     choice;

    ld = new(index);

    choice = pick_range(0, 99);
    if (choice < 10) ld.cfg.enable = 1'b0;
    else ld.cfg.enable = 1'b1;
    choice = pick_range(0, 99);
    if (choice < 40) ld.cfg.time_win = fine_t'(TIME_WIN_MAX);
    else if (choice < 55) ld.cfg.time_win = '0;
    else if (choice < 80) ld.cfg.time_win = fine_t'(pick_range(1, 40));
    else ld.cfg.time_win = fine_t'(pick_range(41, TIME_WIN_MAX - 1));
    ld.scramble_cfg = (pick_range(0, 3) == 0);
    ld.by_close = (count < LOAD_MAX);

    choice = pick_range(0, 9);
    case (choice)
      0: base_d = pick_range(0, 1);
      1: base_d = pick_range(NUM_DCOLUMNS - 3, NUM_DCOLUMNS - 2);
      2: base_d = DCOL_SPAN * pick_range(1, 3) - 2;
      default: base_d = pick_range(0, NUM_DCOLUMNS - 2);
    endcase
    choice = pick_range(0, 9);
    case (choice)
      0: base_g = 0;
      1: base_g = NUM_GROWS - 3;
      default: base_g = pick_range(0, NUM_GROWS - 3);
    endcase
    span_d = pick_range(1, 6);
    span_g = pick_range(1, 6);
    base_fine = pick_range(0, 191);
    spread_fine = (pick_range(0, 1) == 0) ? 8 : 60;

    for (int k = 0; k < count; k++) begin
      record_t record;
      int      d;
      int      g;
      int      fine;
      d = base_d + pick_range(0, span_d - 1);
      g = base_g + pick_range(0, span_g - 1);
      if (d > NUM_DCOLUMNS - 1) d = NUM_DCOLUMNS - 1;
      if (g > NUM_GROWS - 1) g = NUM_GROWS - 1;
      choice = pick_range(0, 19);
      if (choice == 0) fine = pick_range(192, 255);
      else if (choice < 4) fine = pick_range(0, 191);
      else fine = base_fine + pick_range(-spread_fine, spread_fine);
      if (fine < 0) fine = 0;
      if (fine > 255) fine = 255;
      record.sector  = 2'(d / DCOL_SPAN);
      record.dcol    = 6'(d % DCOL_SPAN);
      record.grow    = 6'(g);
      record.pattern = 8'($urandom);
      record.fine    = fine_t'(fine);
      record.error   = (pick_range(0, 29) == 0);
      record.flag    = (pick_range(0, 29) == 0);
      ld.recs.push_back(record);
    end
    ld.predict();
    return ld;
  endfunction

  function automatic int pick_count();
    int choice;
    choice = pick_range(0, 99);
    if (choice < 25) return pick_range(1, 4);
    if (choice < 65) return pick_range(5, 16);
    if (choice < 88) return pick_range(17, LOAD_MAX - 1);
    return LOAD_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  logic                                         clk;
  logic                                         rst_n;

  logic                                         rec_valid;
  logic                                         rec_ready;
  record_t                                      rec;
  cf_cfg_t                                      rec_cfg;
  logic                                         rec_last;
  logic                                         load_close;

  logic                                         drain_valid;
  logic        [      BANK_W-1:0]               drain_bank;
  logic                                         next_valid;
  logic        [      BANK_W-1:0]               next_bank;
  logic                                         bank_release;
  record_t     [   NUM_BANKS-1:0][LOAD_MAX-1:0] bank_entry;
  entry_vec_t  [   NUM_BANKS-1:0]               bank_valid;
  entry_vec_t  [   NUM_BANKS-1:0]               bank_raw;
  logic        [   NUM_BANKS-1:0]               bank_disabled;
  entry_vec_t  [   NUM_BANKS-1:0][LOAD_MAX-1:0] bank_member;
  entry_vec_t  [   NUM_BANKS-1:0][LOAD_MAX-1:0] bank_frame;
  logic        [BANK_COUNT_W-1:0]               banks_busy;

  logic                                         walk_valid;
  logic                                         walk_ready;
  record_t                                      walk_rec;
  logic                                         walk_raw;
  raw_reason_e                                  walk_reason;
  logic                                         walk_first;
  logic                                         walk_last;
  logic                                         walk_end;
  logic                                         count_piece;

  dmp_cf_table u_table (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_rec_cfg    (rec_cfg),
      .i_rec_last   (rec_last),
      .i_close      (load_close),
      .o_drain_valid(drain_valid),
      .o_drain_bank (drain_bank),
      .o_next_valid (next_valid),
      .o_next_bank  (next_bank),
      .i_release    (bank_release),
      .o_entry      (bank_entry),
      .o_entry_valid(bank_valid),
      .o_entry_raw  (bank_raw),
      .o_disabled   (bank_disabled),
      .o_member     (bank_member),
      .o_frame      (bank_frame),
      .o_banks_busy (banks_busy)
  );

  dmp_cf_walk u_walk (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_drain_valid(drain_valid),
      .i_drain_bank (drain_bank),
      .i_next_valid (next_valid),
      .i_next_bank  (next_bank),
      .o_release    (bank_release),
      .i_entry      (bank_entry),
      .i_entry_valid(bank_valid),
      .i_entry_raw  (bank_raw),
      .i_disabled   (bank_disabled),
      .i_member     (bank_member),
      .i_frame      (bank_frame),
      .o_valid      (walk_valid),
      .i_ready      (walk_ready),
      .o_rec        (walk_rec),
      .o_raw        (walk_raw),
      .o_reason     (walk_reason),
      .o_first      (walk_first),
      .o_last       (walk_last),
      .o_end        (walk_end),
      .o_count_piece(count_piece)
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
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge and everything is sampled at the
  // rising edge, so a cycle number means the same to driver and monitor.
  cf_load loads                    [$];
  bit     finished = 1'b0;
  int     errors = 0;
  int     ready_percent = 100;
  int     ready_hold = 0;
  bit     presented = 1'b0;
  bit     drain_checked = 1'b0;
  int     last_handover = -1;

  // results
  int     loads_done = 0;
  int     records_done = 0;
  int     pieces_seen = 0;
  int     worst_close_latency = 0;
  int     worst_latency_closed = 0;
  int     worst_latency_cut = 0;
  int     steady_handovers = 0;
  int     full_cycles = 0;
  int     stalled_writes = 0;
  int     total_split_clusters = 0;
  int     total_repeats = 0;
  int     total_raws = 0;
  int     total_disabled_loads = 0;
  int     total_cut_loads = 0;
  int     total_window_zero = 0;
  int     total_window_all = 0;
  int     total_window_mid = 0;
  int     total_big_clusters = 0;
  int     resets = 0;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle_count, text);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1);
    end
  endfunction

  function automatic void check_drain_bank(cf_load ld, int bank);
    int n;
    n = ld.recs.size();
    if (bank_valid[bank] != ld.valid)
      fail($sformatf("load %0d: valid %h, expected %h", ld.index, bank_valid[bank], ld.valid));
    if ((bank_raw[bank] & ld.valid) != ld.raw_vec)
      fail($sformatf(
           "load %0d: raw %h, expected %h", ld.index, bank_raw[bank] & ld.valid, ld.raw_vec));
    if (bank_disabled[bank] != !ld.cfg.enable)
      fail($sformatf("load %0d: disabled %b", ld.index, bank_disabled[bank]));
    for (int i = 0; i < n; i++) begin
      if (bank_entry[bank][i] != ld.recs[i])
        fail($sformatf(
             "load %0d entry %0d: record %h, expected %h",
             ld.index,
             i,
             bank_entry[bank][i],
             ld.recs[i]
             ));
      if (bank_member[bank][i] != ld.member[i])
        fail($sformatf(
             "load %0d entry %0d: member %h, expected %h",
             ld.index,
             i,
             bank_member[bank][i],
             ld.member[i]
             ));
      if (bank_frame[bank][i] != ld.frame[i])
        fail($sformatf(
             "load %0d entry %0d: frame %h, expected %h",
             ld.index,
             i,
             bank_frame[bank][i],
             ld.frame[i]
             ));
    end
  endfunction

  // backpressure
  always @(negedge clk) begin
    if (ready_hold > 0) begin
      ready_hold--;
    end else if (ready_percent < 100 && pick_range(0, 199) == 0) begin
      // a long stall, so that all three banks fill
      walk_ready = 1'b0;
      ready_hold = pick_range(20, 120);
    end else begin
      walk_ready = (pick_range(0, 99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !finished) begin
      if (banks_busy == BANK_COUNT_W'(NUM_BANKS)) full_cycles++;
      if (rec_valid && !rec_ready) stalled_writes++;

      // bank contents, once per load when it is first drained
      if (drain_valid && !drain_checked) begin
        drain_checked = 1'b1;
        if (loads.size() == 0) fail("a bank drains with no load closed");
        else check_drain_bank(loads[0], int'(drain_bank));
      end

      if (bank_release !== (walk_valid && walk_ready && walk_end))
        fail($sformatf(
             "release %b with valid %b ready %b end %b",
             bank_release,
             walk_valid,
             walk_ready,
             walk_end
             ));
      if (count_piece !== (walk_valid && walk_ready && walk_first && !walk_raw))
        fail($sformatf("piece count %b", count_piece));

      if (walk_valid) begin
        if (loads.size() == 0 || loads[0].items.size() == 0) begin
          fail($sformatf("record %h offered with none expected", walk_rec));
        end else begin
          cf_load     ld;
          walk_item_t item;
          int         bound;
          ld = loads[0];

          // latency of the first record of a load
          if (!presented) begin
            presented = 1'b1;
            if (ld.close_cycle < 0) begin
              fail($sformatf("load %0d: first record offered before its close", ld.index));
            end else begin
              bound = ld.close_cycle + CLOSE_LATENCY;
              if (last_handover >= 0 && last_handover + 1 > bound) bound = last_handover + 1;
              if (cycle_count > bound)
                fail($sformatf(
                     "load %0d: first record in cycle %0d, closed %0d, previous load %0d",
                     ld.index,
                     cycle_count,
                     ld.close_cycle,
                     last_handover
                     ));
              if (cycle_count - ld.close_cycle > worst_close_latency && last_handover + 1 < cycle_count)
                worst_close_latency = cycle_count - ld.close_cycle;
              if (last_handover + 1 < cycle_count) begin
                if (ld.by_close && cycle_count - ld.close_cycle > worst_latency_closed)
                  worst_latency_closed = cycle_count - ld.close_cycle;
                if (!ld.by_close && cycle_count - ld.close_cycle > worst_latency_cut)
                  worst_latency_cut = cycle_count - ld.close_cycle;
              end
              if (last_handover >= 0 && cycle_count == last_handover + 1 &&
                  ld.close_cycle + CLOSE_LATENCY < cycle_count)
                steady_handovers++;
            end
          end

          if (walk_ready) begin
            item = ld.items.pop_front();
            if (walk_rec != item.rec || walk_raw != item.raw || walk_reason != item.reason ||
                walk_first != item.first || walk_last != item.last || walk_end != item.load_end)
              fail($sformatf(
                   "load %0d: seen %h raw %b %s first %b last %b end %b, expected %h raw %b %s first %b last %b end %b",
                   ld.index,
                   walk_rec,
                   walk_raw,
                   walk_reason.name(),
                   walk_first,
                   walk_last,
                   walk_end,
                   item.rec,
                   item.raw,
                   item.reason.name(),
                   item.first,
                   item.last,
                   item.load_end
                   ));
            records_done++;
            pieces_seen += int'(walk_first && !walk_raw);
            if (walk_end) begin
              last_handover = cycle_count;
              presented     = 1'b0;
              drain_checked = 1'b0;
              loads_done++;
              void'(loads.pop_front());
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic idle_inputs();
    rec_valid  = 1'b0;
    rec_last   = 1'b0;
    load_close = 1'b0;
    rec        = record_t'($urandom);
    rec_cfg    = cf_cfg_t'($urandom);
  endtask

  function automatic int pick_gap(int percent_zero);
    if (pick_range(0, 99) < percent_zero) return 0;
    return pick_range(1, 3);
  endfunction

  // Drives the first `limit` records of a load, and closes it when all of
  // them were driven. Starts and ends at a falling edge.
  task automatic drive_load(cf_load ld, int limit, int percent_zero);
    for (int k = 0; k < limit; k++) begin
      repeat (pick_gap(percent_zero)) @(negedge clk);
      rec_valid = 1'b1;
      rec       = ld.recs[k];
      rec_cfg   = (k == 0 || !ld.scramble_cfg) ? ld.cfg : cf_cfg_t'($urandom);
      rec_last  = (k == LOAD_MAX - 1);
      while (!rec_ready) @(negedge clk);
      if (rec_last) ld.close_cycle = cycle_count;
      @(negedge clk);
      idle_inputs();
    end
    if (limit == ld.recs.size() && ld.by_close) begin
      repeat (pick_gap(percent_zero)) @(negedge clk);
      load_close     = 1'b1;
      ld.close_cycle = cycle_count;
      @(negedge clk);
      load_close = 1'b0;
    end
  endtask

  function automatic void count_load(cf_load ld);
    total_split_clusters += ld.split_clusters;
    total_repeats += ld.repeats;
    total_raws += ld.raws;
    total_disabled_loads += int'(!ld.cfg.enable);
    total_cut_loads += int'(!ld.by_close);
    total_window_zero += int'(ld.cfg.time_win == '0);
    total_window_all += int'(ld.cfg.time_win == fine_t'(TIME_WIN_MAX));
    total_window_mid += int'(ld.cfg.time_win != '0 && ld.cfg.time_win != fine_t'(TIME_WIN_MAX));
    total_big_clusters += int'(ld.largest_cluster > PIECE_MAX);
  endfunction

  task automatic run_loads(int first, int count, int percent_zero);
    for (int l = first; l < first + count; l++) begin
      cf_load ld;
      ld = make_load(l, pick_count());
      count_load(ld);
      loads.push_back(ld);
      drive_load(ld, ld.recs.size(), percent_zero);
    end
  endtask

  task automatic wait_drained();
    while (loads.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // A reset in the middle of a load, with earlier loads still in the banks.
  task automatic reset_mid_load(int index);
    cf_load ld;
    ld = make_load(index, pick_range(2, LOAD_MAX));
    loads.push_back(ld);
    drive_load(ld, pick_range(1, ld.recs.size() - 1), 80);
    rst_n = 1'b0;
    idle_inputs();
    loads.delete();
    presented     = 1'b0;
    drain_checked = 1'b0;
    last_handover = -1;
    resets++;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int block;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    rst_n      = 1'b0;
    walk_ready = 1'b1;
    idle_inputs();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    block = NUM_LOADS / 8;

    // back to back, output always ready
    ready_percent = 100;
    run_loads(0, block, 95);
    wait_drained();

    // back to back against backpressure, so the banks fill
    ready_percent = 50;
    run_loads(block, block, 95);
    ready_percent = 90;
    run_loads(2 * block, block, 95);
    reset_mid_load(3 * block);

    // gaps between records and closes
    ready_percent = 100;
    run_loads(3 * block + 1, block, 50);
    ready_percent = 70;
    run_loads(4 * block, block, 70);
    reset_mid_load(5 * block);
    ready_percent = 100;
    run_loads(5 * block + 1, block, 100);
    ready_percent = 95;
    run_loads(6 * block, 2 * block, 90);
    wait_drained();

    if (banks_busy != '0 || walk_valid || drain_valid)
      fail($sformatf("not empty at the end: banks %0d, valid %b", banks_busy, walk_valid));

    // The stimulus must have reached the cases it is written for.
    if (full_cycles == 0) fail("the three banks were never busy at once");
    if (stalled_writes == 0) fail("no record waited for a bank");
    if (steady_handovers < 20)
      fail($sformatf("only %0d loads followed without a gap", steady_handovers));
    if (total_split_clusters < 50)
      fail($sformatf("only %0d clusters split into pieces", total_split_clusters));
    if (total_big_clusters == 0) fail("no cluster larger than a piece");
    if (total_repeats == 0 || total_raws == 0 || total_disabled_loads == 0 || total_cut_loads == 0)
      fail("repeated, raw, disabled or cut loads missing");
    if (total_window_zero == 0 || total_window_all == 0 || total_window_mid == 0)
      fail("a TIME_WIN class is missing");

    finished = 1'b1;
    $display("%0d loads, %0d records, %0d pieces, %0d split clusters, %0d repeats, %0d raw",
             loads_done, records_done, pieces_seen, total_split_clusters, total_repeats,
             total_raws);
    $display("%0d disabled loads, %0d cut at %0d records, windows 0/mid/191: %0d/%0d/%0d",
             total_disabled_loads, total_cut_loads, LOAD_MAX, total_window_zero, total_window_mid,
             total_window_all);
    $display("%0d cycles with all banks busy, %0d stalled writes, %0d resets", full_cycles,
             stalled_writes, resets);
    $display("worst close to first record %0d cycles, %0d loads right after the previous one",
             worst_close_latency, steady_handovers);
    $display("worst close to first record %0d cycles after a close, %0d after a 32nd record",
             worst_latency_closed, worst_latency_cut);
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
