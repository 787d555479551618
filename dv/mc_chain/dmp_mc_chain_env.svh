// =============================================================================
// dmp_mc_chain_env.svh : chained environment and its test
// =============================================================================

class dmp_mc_chain_env;
  localparam int     EOCS             = 2;
  localparam int     LATENCY          = 400;
  localparam int     WINDOW           = 3;
  localparam int     IDLE_CLOSE       = 16;
  localparam int     EVENT_TIMEOUT    = MC_TIMEOUT_RESET;
  localparam int     CYCLES_PER_BC    = 12;
  localparam int     BCID_MOD         = 4096;
  localparam real    SECTOR_RATE      = 70.0e6;
  localparam real    TRIGGER_GAP      = 480.0;
  localparam real    RECORDS_MEAN     = 7.0;
  localparam longint SETTLE_XINGS     = 410;
  localparam longint MARGIN_XINGS     = 1;
  localparam longint TRIGGERS_DEFAULT = 500;
  localparam longint DRAIN_LIMIT      = 100_000;

  dmp_env_pkg::dmp_env         eoc[EOCS];
  dmp_mc_env                   mc;
  dmp_mc_chain_monitor         links[EOCS];
  virtual dmp_mc_chain_if      vif;
  dmp_mc_rng                   rng;

  string                       name;
  longint                      triggers_wanted;
  bit                          window_traffic;
  longint                      traffic_from[$];
  longint                      traffic_to[$];
  longint                      triggers_sent;
  longint                      first_trigger = -1;
  longint                      last_trigger;
  int unsigned                 chip_count[EOCS][MC_CHIP_COUNTERS];
  int                          errors;

  function new(virtual dmp_eoc_if eoc0_vif, virtual dmp_eoc_if eoc1_vif, virtual dmp_mc_if mc_vif,
               virtual dmp_mc_chain_if vif, longint seed, string name);
    string traffic;

    this.vif  = vif;
    this.name = name;
    if (!$value$plusargs("triggers=%d", triggers_wanted)) triggers_wanted = TRIGGERS_DEFAULT;
    window_traffic = $value$plusargs("traffic=%s", traffic) && traffic == "windows";
    rng            = new(seed ^ 64'h4D43_4348_4149_4E00);

    foreach (eoc[k]) begin
      dmp_env_pkg::dmp_env_cfg      cfg;
      dmp_model_pkg::dmp_ref_model  model;
      dmp_model_pkg::dmp_scoreboard sb;
      cfg      = new(1'b0);
      cfg.seed = 2 * seed + k;
      cfg.rate = SECTOR_RATE;
      model    = new(1'b0);
      sb       = new(model);
      if (k == 0) eoc[k] = new(eoc0_vif, cfg, model, sb);
      else eoc[k] = new(eoc1_vif, cfg, model, sb);
      links[k] = new(k, WINDOW, IDLE_CLOSE);
    end

    // The chain hands every trigger to the chip sources itself, with the
    // EOCs' BCID, so the trigger source reaches none of them.
    mc             = new(mc_vif, seed);
    mc.drain_limit = DRAIN_LIMIT;
    foreach (mc.chips[c]) begin
      mc.trig.chips[c]         = null;
      mc.chips[c].active       = c >= EOCS;
      mc.chips[c].spacing      = 12;
      mc.chips[c].idle_fill    = 1'b1;
      mc.chips[c].records_mean = RECORDS_MEAN;
    end
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR chain: cycle %0d: %s", mc.cycle, msg);
  endfunction

  // BCID of the crossing of a cycle, as both EOCs count it
  function int bcid_at(longint cycle);
    return int'(((cycle - eoc[0].origin_cycle) / CYCLES_PER_BC) % BCID_MOD);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  // The concentrator's environment steps first, so that a trigger its source
  // sends reaches the EOCs and the chip sources in the same cycle.
  function void drive();
    bit [7:0] id;

    mc.drive();
    if (mc.rst_n && mc.trig.trig) begin
      id = mc.trig.id;
      foreach (eoc[k]) begin
        eoc[k].schedule_trigger(mc.cycle, id);
        links[k].trigger(mc.cycle, id);
      end
      for (int c = EOCS; c < MC_CHIPS; c++) mc.chips[c].trigger(mc.cycle, id, bcid_at(mc.cycle));
      triggers_sent++;
      if (first_trigger < 0) first_trigger = mc.cycle;
      last_trigger = mc.cycle;
    end
    if (window_traffic) gate_traffic(mc.cycle);

    foreach (eoc[k]) begin
      eoc[k].drive();
      if (eoc[k].cycle != mc.cycle) fail($sformatf("EOC %0d steps cycle %0d", k, eoc[k].cycle));
    end

    // chip ports 0 and 1 as the concentrator sees them, for its model
    for (int k = 0; k < EOCS; k++) begin
      mc.vif.chip_valid[k]  = vif.link_valid[k];
      mc.vif.chip_data[k]   = vif.link_data[k];
      mc.vif.chip_ctrl[k]   = vif.link_ctrl[k];
      mc.vif.chip_error[k]  = vif.link_error[k];
      mc.vif.chip_locked[k] = vif.link_locked[k];
    end
  endfunction

  // Each EOC's sink takes the link's ready in place of its own. A link is
  // reset with its EOC and loses the words on it.
  function void sample();
    if (mc.cycle < 0) return;
    foreach (eoc[k]) begin
      bit ready;
      bit rst_n;
      rst_n = eoc[k].rst_n;
      ready = vif.eoc_ready[k] === 1'b1;
      if (rst_n && $isunknown(vif.eoc_ready[k])) fail($sformatf("link %0d ready is unknown", k));
      eoc[k].sink.ready = rst_n && ready;
      eoc[k].sample();
      if (!rst_n) begin
        links[k].reset();
        continue;
      end
      if (eoc[k].vif.valid === 1'b1 && ready) links[k].word_in(eoc[k].vif.data, eoc[k].vif.ctrl);
      links[k].word_out(mc.cycle, vif.link_valid[k], vif.link_data[k], vif.link_ctrl[k], vif.link_error[k],
                        vif.link_locked[k]);
    end
    mc.sample();
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  // With +traffic=windows the matrices are hit only in the crossings that a
  // trigger reads, with a crossing of margin on either side. The matrix
  // places words up to 16 cycles ahead of the cycle it samples.
  function void gate_traffic(longint cycle);
    longint ahead;
    bit     on;
    ahead = cycle + 16;
    while (traffic_to.size() > 0 && traffic_to[0] <= ahead) begin
      void'(traffic_from.pop_front());
      void'(traffic_to.pop_front());
    end
    on = traffic_from.size() > 0 && traffic_from[0] <= ahead;
    foreach (eoc[k]) begin
      for (int s = 0; s < eoc[k].cfg.sectors; s++) begin
        if (on) eoc[k].matrix.start_traffic(s);
        else eoc[k].matrix.stop_traffic(s);
      end
    end
  endfunction

  // Poisson triggers at 1 MHz with counting IDs, drawn ahead so that the
  // crossings they read are known in time.
  function void schedule_triggers();
    longint origin;
    longint at;
    longint crossing;
    origin = eoc[0].origin_cycle;
    at     = origin + SETTLE_XINGS * CYCLES_PER_BC;
    for (longint i = 0; i < triggers_wanted; i++) begin
      at += 1 + rng.exponential(TRIGGER_GAP);
      mc.trig.at(at, 8'(i));
      crossing = (at - origin) / CYCLES_PER_BC;
      traffic_from.push_back(origin + (crossing - LATENCY - MARGIN_XINGS) * CYCLES_PER_BC);
      traffic_to.push_back(origin + (crossing - LATENCY + WINDOW + MARGIN_XINGS) * CYCLES_PER_BC);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  task bring_up();
    foreach (eoc[k]) eoc[k].wait_release();
    mc.wait_until(mc.reset_to + 16);
    mc.configure(WINDOW, EVENT_TIMEOUT, IDLE_CLOSE);
    mc.enable(8'hFF);
    mc.status_poll = 1'b1;

    foreach (eoc[k]) begin
      eoc[k].check_id();
      eoc[k].load_offsets();
      eoc[k].set_trg_cfg(LATENCY, WINDOW);
      eoc[k].set_mode(dmp_model_pkg::MODE_TRIGGERED);
    end
    bc_reset();
    if (!window_traffic) foreach (eoc[k]) eoc[k].matrix.start_all();
  endtask

  // Both BC_RST writes are set up in one cycle on idle buses, so they are
  // answered in one cycle and the EOCs count the same crossings.
  task bc_reset();
    dmp_env_pkg::dmp_apb_request request[EOCS];
    bit                          busy;
    do begin
      busy = 1'b0;
      foreach (eoc[k]) busy |= eoc[k].apb.busy();
      eoc[0].wait_cycles(1);
    end while (busy);
    eoc[0].wait_cycles(4);

    foreach (eoc[k]) request[k] = eoc[k].apb.post(1'b1, dmp_model_pkg::ADDR_BC_RST, 1);
    foreach (eoc[k]) eoc[k].wait_done(request[k]);
    foreach (eoc[k]) if (request[k].slverr) fail($sformatf("BC_RST write to EOC %0d refused", k));
    if (request[0].done_cycle != request[1].done_cycle || eoc[0].origin_cycle != eoc[1].origin_cycle)
      fail($sformatf("BC_RST answered in cycles %0d and %0d", request[0].done_cycle, request[1].done_cycle));
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  task run();
    case (name)
      "chained": test_chained();
      default:   fail({"unknown test ", name});
    endcase
  endtask

  // The idle-run count against a hand-worked stream: runs of 3 and 2 inside
  // trigger 5, 20 idle words after it, and a run of 16 inside trigger 6.
  function void monitor_check();
    dmp_mc_chain_monitor probe;
    bit [32:0]           words[$];
    probe       = new(9, WINDOW, IDLE_CLOSE);
    probe.quiet = 1'b1;
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 100, 5, 0)});
    words.push_back({1'b0, 32'h1111_0001});
    repeat (3) words.push_back({1'b1, 32'h0});
    words.push_back({1'b0, 32'h1111_0002});
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 101, 5, 1)});
    repeat (2) words.push_back({1'b1, 32'h0});
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 102, 5, 2)});
    words.push_back({1'b0, 32'h1111_0003});
    repeat (20) words.push_back({1'b1, 32'h0});
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 200, 6, 0)});
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 201, 6, 1)});
    words.push_back({1'b1, chip_header_word(HDR_TRIGGER, 202, 6, 2)});
    repeat (IDLE_CLOSE) words.push_back({1'b1, 32'h0});
    words.push_back({1'b0, 32'h2222_0001});
    foreach (words[i]) begin
      probe.word_in(words[i][31:0], words[i][32]);
      probe.word_out(12 * i, 1'b1, words[i][31:0], words[i][32], 1'b0, 1'b1);
    end
    if (probe.readouts != 2 || probe.runs_inside != 3 || probe.idles_inside != 5 + IDLE_CLOSE ||
        probe.longest_run != IDLE_CLOSE || probe.longest_last_crossing != IDLE_CLOSE || probe.errors != 1)
      fail($sformatf("the idle-run count gives %0d readouts, %0d runs, %0d idle words, longest %0d, %0d errors",
                     probe.readouts, probe.runs_inside, probe.idles_inside, probe.longest_run, probe.errors));
  endfunction

  task test_chained();
    monitor_check();
    bring_up();
    schedule_triggers();
    $display("test: %0d triggers from cycle %0d, %s", triggers_wanted, eoc[0].origin_cycle +
             SETTLE_XINGS * CYCLES_PER_BC, window_traffic ? "traffic in the crossings read" : "traffic throughout");
    while (mc.trig.busy()) mc.wait_cycles(256);
    $display("test: last trigger sent in cycle %0d", last_trigger);
    drain();
  endtask

  // The EOCs' drain waits 2,000 cycles without a record or header, which
  // covers the link delay and IDLE_CLOSE idle words.
  task drain();
    foreach (eoc[k]) eoc[k].drain();
    $display("test: EOC outputs idle from cycle %0d", mc.cycle);
    mc.drain();
    $display("test: concentrator drained in cycle %0d", mc.cycle);
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task read_chip_counts();
    bit slverr;
    foreach (chip_count[k, f]) begin
      mc.read(chip_count_addr(k, f), chip_count[k][f], slverr);
      if (slverr) fail($sformatf("read of CHIP_COUNT[%0d][%0d] refused", k, f));
    end
  endtask

  // Returns the number of errors, scoreboards included.
  task finish_checks(output int total);
    int eoc_errors[EOCS];

    foreach (eoc[k]) eoc[k].read_counters();
    mc.check_registers();
    read_chip_counts();
    mc.sb.final_check(mc.cycle);

    $display("chain: concentrator");
    mc.report();
    foreach (eoc[k]) begin
      $display("chain: EOC %0d", k);
      eoc[k].report();
      eoc_errors[k] = eoc[k].sb.final_check(eoc[k].cycle);
    end
    foreach (links[k]) links[k].report();
    chain_checks();

    total = errors + mc.sb.errors + mc.env_errors();
    foreach (eoc[k]) total += eoc_errors[k] + eoc[k].env_errors();
    foreach (links[k]) total += links[k].errors;
  endtask

  // What the chain adds to the two environments' own checks
  function void chain_checks();
    longint longest;
    real    span_us;
    string  verdict;

    if (triggers_sent != triggers_wanted)
      fail($sformatf("%0d triggers sent, %0d wanted", triggers_sent, triggers_wanted));
    foreach (eoc[k])
      if (eoc[k].triggers_sent != triggers_sent)
        fail($sformatf("EOC %0d took %0d triggers, the concentrator %0d", k, eoc[k].triggers_sent, triggers_sent));
    if (mc.model.accepted != triggers_sent || mc.sb.events_checked != triggers_sent)
      fail($sformatf("%0d triggers sent, %0d accepted by the concentrator, %0d events checked", triggers_sent,
                     mc.model.accepted, mc.sb.events_checked));

    // the trigger queue's level, from STATUS.TRIG_LEVEL, must stay below full
    if (mc.level_reads == 0 || mc.level_highest >= MC_TRIG_DEPTH)
      fail($sformatf("trigger queue highest level %0d of %0d over %0d STATUS reads", mc.level_highest, MC_TRIG_DEPTH,
                     mc.level_reads));

    // every chip counts one crossing after the same BC reset
    if (mc.sb.flags_seen[FLAG_BCID] != 0)
      fail($sformatf("%0d blocks flagged BCID", mc.sb.flags_seen[FLAG_BCID]));

    // chip ports 0 and 1 carry the EOC's own format only
    foreach (links[k]) begin
      int fields[5] = '{CNT_FORMAT, CNT_DECODE, CNT_RATE, CNT_RESYNC, CNT_PROTOCOL};
      $display("chain: chip %0d counts %0d fragments, %0d stale, %0d missing, %0d late, %0d truncated", k,
               chip_count[k][CNT_FRAGMENTS], chip_count[k][CNT_STALE], chip_count[k][CNT_MISSING],
               chip_count[k][CNT_LATE], chip_count[k][CNT_TRUNCATED]);
      foreach (fields[i])
        if (chip_count[k][fields[i]] != 0)
          fail($sformatf("CHIP_COUNT[%0d] %s reads %0d for an EOC link", k, chip_counter_name(fields[i]),
                         chip_count[k][fields[i]]));
      if (longint'(chip_count[k][CNT_FRAGMENTS]) != links[k].fragments())
        fail($sformatf("CHIP_COUNT[%0d] FRAGMENTS reads %0d, the EOC sent %0d readouts and lone type-3 headers", k,
                       chip_count[k][CNT_FRAGMENTS], links[k].fragments()));
      if (links[k].readouts == 0) fail($sformatf("no readout crossed link %0d", k));
      if (links[k].stream_headers != 0 || links[k].other_words != 0 || links[k].unmatched_readouts != 0)
        fail($sformatf("link %0d carried words outside the triggered format", k));
    end

    longest = links[0].longest_run > links[1].longest_run ? links[0].longest_run : links[1].longest_run;
    span_us = real'(last_trigger - first_trigger) / 480.0;
    foreach (links[k])
      $display("chain: link %0d carried %0.1f M words/s of records and headers over the triggers", k,
               span_us > 0.0 ? real'(links[k].records + links[k].headers) / span_us : 0.0);
    $display("chain: %0d triggers over %0.1f us, %0d events, %0d blocks, %0d records checked at the DAQ end",
             triggers_sent, span_us, mc.sb.events_checked, mc.sb.blocks_checked, mc.sb.records_checked);
    if (longest < IDLE_CLOSE) verdict = "below";
    else verdict = "REACHED";
    $display("chain: longest idle run inside a readout %0d words (link 0 %0d, link 1 %0d), IDLE_CLOSE %0d %s",
             longest, links[0].longest_run, links[1].longest_run, IDLE_CLOSE, verdict);
  endfunction
endclass
