// =============================================================================
// dmp_chain_test.svh : chained environment and its tests
// =============================================================================

class dmp_chain_env;
  localparam int unsigned CF_ADDR_ID     = 'h00000;
  localparam int unsigned CF_ADDR_CTRL   = 'h00004;
  localparam int unsigned CF_ADDR_STATUS = 'h00008;
  localparam int unsigned CF_ADDR_COUNT  = 'h00010;
  localparam int unsigned CF_ID          = 32'h4443_4C46;
  localparam int unsigned CF_CTRL_RESET  = 32'h0000_BF01;
  localparam int          CF_COUNTERS    = 9;
  localparam longint      TARGET_RECORDS = 1_000_000;
  localparam longint      OUTPUT_IDLE    = 1000;
  localparam longint      OUTPUT_LIMIT   = 50000;

  dmp_env              env;
  virtual dmp_chain_if vif;
  virtual dmp_eoc_if   cf_bus;
  dmp_apb              cf_apb;
  dmp_rng              rng;
  dmp_chain_source     source;
  dmp_chain_check      check;
  dmp_chain_sink       sink;

  string               name;
  longint              records_wanted;
  int                  errors;
  int unsigned         cf_count [CF_COUNTERS];
  longint              stalls_at_read;
  longint              ready_in_first_reset_cycle;

  function new(dmp_env env, virtual dmp_chain_if vif, virtual dmp_eoc_if cf_bus, string name);
    int flag_pm;
    int ready_low_pm;

    this.env    = env;
    this.vif    = vif;
    this.cf_bus = cf_bus;
    this.name   = name;
    if (!$value$plusargs("records=%d", records_wanted)) records_wanted = TARGET_RECORDS;
    if (!$value$plusargs("flag_pm=%d", flag_pm)) flag_pm = 0;
    if (!$value$plusargs("ready_low_pm=%d", ready_low_pm)) ready_low_pm = 100;

    rng    = new(env.cfg.seed ^ 64'h0000_C1F0_0000_0001);
    cf_apb = new(env.cfg, rng);
    check  = new();
    sink   = new(rng, check, ready_low_pm);
    source = new(env, env.cfg.seed, flag_pm);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR chain: cycle %0d: %s", env.cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  function void drive();
    source.generate_words(env.cycle + 1);
    env.drive();
    cf_apb.drive(cf_bus, env.cycle, env.rst_n);
    sink.drive_ready(vif, env.rst_n);
  endfunction

  // The EOC's sink sees the cluster finder's o_ready in place of its own
  // random ready, so that its checks and scoreboard follow the link.
  function void sample();
    bit rst_n;
    bit link_valid;
    bit link_ready;

    rst_n      = env.rst_n;
    link_valid = (env.vif.valid === 1'b1);
    link_ready = (vif.link_ready === 1'b1);
    if (rst_n && $isunknown(vif.link_ready)) fail("o_ready of the cluster finder is unknown");
    if (!rst_n && !env.prev_rst_n && env.cycle > 0 && vif.link_ready !== 1'b0)
      fail("o_ready of the cluster finder is not low in reset");
    if (!rst_n && (env.prev_rst_n || env.cycle == 0) && vif.link_ready !== 1'b0) ready_in_first_reset_cycle++;
    env.sink.ready = rst_n && link_ready;
    env.sample();

    if (rst_n && link_valid && link_ready) check.link_word(env.cycle, env.vif.data, env.vif.ctrl);
    if (rst_n && link_valid && !link_ready) check.link_stall();

    void'(cf_apb.sample(cf_bus, env.cycle, rst_n));
    sink.sample(vif, env.cycle, rst_n, rst_n && env.release_cycle >= 0 && env.cycle > env.release_cycle,
                !rst_n && !env.prev_rst_n && env.cycle > 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster finder registers
  // ---------------------------------------------------------------------------
  task cf_read(int unsigned addr, output int unsigned data);
    dmp_apb_request request;
    request = cf_apb.post(1'b0, addr, 0);
    while (!request.done) env.wait_cycles(1);
    data = request.rdata;
    if (request.slverr) fail($sformatf("cluster finder read of %05h refused", addr));
  endtask

  task cf_bring_up();
    int unsigned value;
    cf_read(CF_ADDR_ID, value);
    if (value != CF_ID) fail($sformatf("cluster finder ID reads %08h", value));
    cf_read(CF_ADDR_CTRL, value);
    if (value != CF_CTRL_RESET) fail($sformatf("cluster finder CTRL reads %08h after reset", value));
  endtask

  // Every input word has left, so the counts are final, except STALLS, which
  // idle words can still step while the counters are read.
  task cf_read_counters();
    longint stalls_before;
    int unsigned status;
    stalls_before = check.stalls;
    for (int f = 0; f < CF_COUNTERS; f++) cf_read(CF_ADDR_COUNT + 4 * f, cf_count[f]);
    stalls_at_read = check.stalls;
    cf_read(CF_ADDR_STATUS, status);
    $display("chain: cluster finder counts %0d records, %0d headers, %0d clusters, %0d raw error, %0d raw disabled",
             cf_count[0], cf_count[1], cf_count[2], cf_count[3], cf_count[4]);
    $display("chain: cluster finder counts %0d raw fallback, %0d pieces, %0d loads cut, %0d stalls, STATUS %08h",
             cf_count[5], cf_count[6], cf_count[7], cf_count[8], status);

    expect_count(0, "RECORDS", check.records_in);
    expect_count(1, "HEADERS", check.headers_in);
    expect_count(2, "CLUSTERS", check.clusters_out);
    expect_count(3, "RAW_ERROR", check.raw_error_out);
    expect_count(4, "RAW_DISABLED", 0);
    expect_count(5, "RAW_FALLBACK", check.raw_fallback_out);
    expect_count(7, "LOADS_CUT", check.loads_cut);
    if (cf_count[8] < stalls_before || cf_count[8] > stalls_at_read)
      fail($sformatf("STALLS counts %0d, the link stalled %0d to %0d times", cf_count[8], stalls_before,
                     stalls_at_read));

    // a piece sends at least one word and holds at most nine records
    if (cf_count[6] > check.clusters_out + check.raw_fallback_out)
      fail($sformatf("PIECES counts %0d, more than the %0d words of pieces", cf_count[6],
                     check.clusters_out + check.raw_fallback_out));
    if (FRAME_GROUPS * longint'(cf_count[6]) < check.records_in - check.raw_in)
      fail($sformatf("PIECES counts %0d, too few for %0d records that are not raw", cf_count[6],
                     check.records_in - check.raw_in));
  endtask

  function void expect_count(int f, string label, longint expected);
    if (longint'(cf_count[f]) != expected)
      fail($sformatf("cluster finder %s counts %0d, %0d expected", label, cf_count[f], expected));
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task run();
    case (name)
      "chained": test_chained();
      default:   fail({"unknown test ", name});
    endcase
  endtask

  // Cluster traffic at the rated record rate until the EOC has been given
  // the records asked for (+records=N).
  task test_chained();
    longint start;

    env.wait_release();
    env.wait_cycles(4);
    env.check_id();
    cf_bring_up();
    env.load_offsets();
    env.set_mode(dmp_model_pkg::MODE_STREAM);
    env.wait_cycles(2 * CYCLES_PER_BC);

    start = env.cycle;
    source.start();
    while (source.words < records_wanted) env.wait_cycles(100);
    source.stop();
    $display("test: traffic from cycle %0d to %0d", start, env.cycle);
    env.drain();
    drain_output();
  endtask

  task drain_output();
    longint start;
    start = env.cycle;
    while (env.cycle - sink.last_word_cycle < OUTPUT_IDLE || check.link_headers.size() > 0) begin
      if (env.cycle - start > OUTPUT_LIMIT) begin
        fail($sformatf("cluster finder output not idle %0d cycles after the EOC's", OUTPUT_LIMIT));
        return;
      end
      env.wait_cycles(16);
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Returns the number of errors, scoreboard included.
  task finish_checks(output int total);
    int     sb_errors;
    longint overflow;
    longint lost;
    longint faults;
    real    ratio;
    real    rate;

    env.read_counters();
    cf_read_counters();
    check.final_compare(env.cycle);
    env.report();
    source.report();
    sb_errors = env.sb.final_check(env.cycle);

    // EOC losses, as its own stream target counts them
    overflow = 0;
    foreach (env.sb.dut_count[key])
      if (key % 8 == dmp_model_pkg::CNT_OVERFLOW) overflow += env.sb.dut_count[key];
    lost = env.matrix.total_words() - env.sb.records_matched;
    if (lost < 0) lost = 0;
    lost += overflow + check.lost_flags;

    // Positions are uniform, so the sectors share the rate. Their sum is held
    // to 3% because a short run leaves each sector a few percent of noise.
    rate = 0.0;
    for (int s = 0; s < 4; s++) rate += source.sector_rate(s);
    if (rate < 0.97 * 4 * dmp_chain_source::SECTOR_RATE || rate > 1.03 * 4 * dmp_chain_source::SECTOR_RATE)
      fail($sformatf("the four sectors ran at %0.1f M words/s, not within 3%% of the rated 320", rate / 1.0e6));

    // The datasheet gates o_valid, not o_ready, without a register, so a high
    // o_ready in the first cycle of a reset is reported and not failed.
    if (ready_in_first_reset_cycle > 0)
      $display("chain: note: o_ready of the cluster finder was high in the first cycle of %0d resets",
               ready_in_first_reset_cycle);
    if (sink.active_cycles > 0)
      $display("chain: output ready low in %0d of %0d cycles", sink.ready_low_cycles, sink.active_cycles);

    ratio = (check.records_in > 0) ? real'(check.data_words_out()) / check.records_in : 0.0;
    $display("chain: %0d records and %0d headers in, %0d crossings compared, %0d pixels",
             check.records_in, check.headers_in, check.crossings, check.pixels_in);
    $display("chain: out %0d cluster words, %0d raw records, %0d fallback records, %0d headers, %0d idle words",
             check.clusters_out, check.raw_error_out, check.raw_fallback_out, check.headers_out,
             check.idles_out);
    $display("chain: %0d pixel mismatches, %0d record faults, %0d header faults, %0d word faults",
             check.mismatches, check.record_faults, check.header_faults, check.word_faults);
    $display("chain: compression %0.4f data words per record (%0d words for %0d records)",
             ratio, check.data_words_out(), check.records_in);

    total  = sb_errors + env.env_errors() + errors + check.errors + sink.errors + cf_apb.errors;
    faults = check.mismatches + check.record_faults + check.header_faults + check.word_faults;
    if (records_wanted >= TARGET_RECORDS) begin
      bit met;
      met = lost == 0 && check.mismatches == 0 && total == 0 && check.records_in >= TARGET_RECORDS;
      $display("TARGET chained: %0d records, %0d lost by the EOC, %0d pixel mismatches (limit 0 over 10^6 records) %s",
               check.records_in, lost, check.mismatches, met ? "MET" : "MISSED");
      if (!met) begin
        if (check.records_in < TARGET_RECORDS)
          $display("ERROR test: the target needs 10^6 records, the EOC sent %0d", check.records_in);
        total++;
      end
    end else begin
      $display("test: chained: %0d records, %0d lost by the EOC, %0d pixel mismatches, %0d other faults",
               check.records_in, lost, check.mismatches, faults - check.mismatches);
      if (lost != 0 && total == 0) total++;
    end
  endtask
endclass
