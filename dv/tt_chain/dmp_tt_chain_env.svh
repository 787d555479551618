// =============================================================================
// dmp_tt_chain_env.svh : chained environment and its test
// =============================================================================

class dmp_tt_chain_track;
  longint start_cycle;
  int     bcid;
  int     column;
  int     row;
  int     group;
  int     pattern;
  int     trigger = -1;
endclass

// One readout of the EOC under test: the records under each window header
class dmp_tt_chain_readout;
  int     id;
  longint cycle;
  bit     timeout;
  int     last_bcid;
  int     bcids[$];
  int     groups[$];
  int     patterns[$];
endclass

class dmp_tt_chain_env;
  localparam int     EOCS          = 2;
  localparam int     TRIG_DELAY    = 40;
  localparam int     WINDOW        = 2;
  localparam int     DUT_WINDOW    = 2;
  localparam int     TRACKS        = 200;
  localparam int     DUT_COLUMNS   = 128;
  localparam longint DRAIN_XINGS   = 200;
  localparam real    NOISE_RATE    = 2.0e6;

  dmp_env_pkg::dmp_env        eoc[EOCS];
  dmp_env_pkg::dmp_env        dut;
  dmp_tt_env                  tt;
  virtual dmp_tt_chain_if     vif;
  dmp_tt_rng                  rng;

  longint                     tracks_wanted;
  real                        noise_rate;
  dmp_tt_chain_track          tracks[$];
  dmp_tt_chain_readout        readouts[$];
  dmp_tt_chain_readout        current;
  bit                         have_high;
  bit [15:0]                  high_half;
  bit                         high_ctrl;
  longint                     triggers_out;
  longint                     readouts_checked;
  longint                     hits_found;
  longint                     link_words[EOCS];
  int                         errors;

  function new(virtual dmp_eoc_if plane0_vif, virtual dmp_eoc_if plane1_vif, virtual dmp_eoc_if dut_vif,
               virtual dmp_tt_if tt_vif, virtual dmp_tt_chain_if vif, longint seed);
    this.vif = vif;
    if (!$value$plusargs("tracks=%d", tracks_wanted)) tracks_wanted = TRACKS;
    if (!$value$plusargs("noise_rate=%f", noise_rate)) noise_rate = NOISE_RATE;
    rng = new(seed ^ 64'h5454_4348_4149_4E00);

    for (int k = 0; k <= EOCS; k++) begin
      dmp_env_pkg::dmp_env_cfg      cfg;
      dmp_model_pkg::dmp_ref_model  model;
      dmp_model_pkg::dmp_scoreboard sb;
      cfg      = new(k == EOCS);
      cfg.seed = 3 * seed + k;
      cfg.rate = noise_rate;
      model    = new(k == EOCS);
      sb       = new(model);
      case (k)
        0:       eoc[0] = new(plane0_vif, cfg, model, sb);
        1:       eoc[1] = new(plane1_vif, cfg, model, sb);
        default: dut = new(dut_vif, cfg, model, sb);
      endcase
    end

    // every block leaves reset in the same cycle
    tt = new(tt_vif, seed);
    tt.schedule_reset(0, 16);
    foreach (eoc[k]) eoc[k].schedule_reset(0, 16);
    dut.schedule_reset(0, 16);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR chain: cycle %0d: %s", tt.cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  // The track trigger's o_trig is registered, so its value is known at the
  // falling edge and reaches the EOC under test in the same cycle.
  function void drive();
    tt.drive();
    for (int k = 0; k < EOCS; k++) begin
      tt.tele.planes[k].flush();
      tt.vif.plane_valid[k]  = vif.link_valid[k];
      tt.vif.plane_data[k]   = vif.link_data[k];
      tt.vif.plane_ctrl[k]   = vif.link_ctrl[k];
      tt.vif.plane_error[k]  = vif.link_error[k];
      tt.vif.plane_locked[k] = vif.link_locked[k];
    end
    if (tt.rst_n && tt.vif.trig === 1'b1) begin
      dut.schedule_trigger(tt.cycle, tt.vif.trig_id);
      triggers_out++;
    end
    foreach (eoc[k]) begin
      eoc[k].drive();
      if (eoc[k].cycle != tt.cycle) fail($sformatf("EOC %0d steps cycle %0d", k, eoc[k].cycle));
    end
    dut.drive();
  endfunction

  function void sample();
    if (tt.cycle < 0) return;
    foreach (eoc[k]) begin
      bit ready;
      ready             = vif.eoc_ready[k] === 1'b1;
      eoc[k].sink.ready = eoc[k].rst_n && ready;
      eoc[k].sample();
      if (eoc[k].rst_n && vif.link_valid[k] === 1'b1) link_words[k]++;
    end
    dut.sample();
    if (dut.rst_n && dut.vif.valid === 1'b1 && dut.sink.ready) beat(dut.vif.data[15:0], dut.vif.ctrl, dut.vif.first);
    tt.sample();
  endfunction

  // Readouts of the EOC under test, two beats a word
  function void beat(bit [15:0] data, bit ctrl, bit first);
    bit [31:0] word;
    if (first) begin
      have_high = 1'b1;
      high_half = data;
      high_ctrl = ctrl;
      return;
    end
    if (!have_high) return;
    have_high = 1'b0;
    word      = {high_half, data};
    if (high_ctrl) begin
      if (word == 0) return;
      if (word[31:30] == 2'd2 && word[9:8] == 0 || word[31:30] == 2'd3) begin
        current         = new();
        current.id      = int'(word[17:10]);
        current.cycle   = tt.cycle;
        current.timeout = word[31:30] == 2'd3;
        readouts.push_back(current);
      end
      if (current != null && word[31:30] == 2'd2) current.last_bcid = int'(word[29:18]);
    end else if (current != null && !current.timeout) begin
      // a record belongs to the last window header
      current.bcids.push_back(current.last_bcid);
      current.groups.push_back(int'(word[29:18]));
      current.patterns.push_back(int'(word[17:10]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------
  task bring_up();
    longint at;
    foreach (eoc[k]) eoc[k].wait_release();
    dut.wait_release();
    tt.wait_until(tt.reset_to + 2);

    foreach (eoc[k]) begin
      eoc[k].check_id();
      eoc[k].load_offsets();
      eoc[k].set_mode(dmp_model_pkg::MODE_STREAM);
    end
    dut.check_id();
    dut.load_offsets();
    dut.set_trg_cfg(TRIG_DELAY + 1, DUT_WINDOW);
    dut.set_mode(dmp_model_pkg::MODE_TRIGGERED);

    tt.write_ok(TT_ADDR_TRIG_DELAY, TRIG_DELAY);
    tt.write_ok(TT_ADDR_DEADTIME, 1);
    tt.set_coinc(TT_PLANES, 1, 1, WINDOW);
    tt.set_ctrl(1'b1);
    tt.model.keep_triggers = 1'b1;
    tt.tele.cfg.idle_pm    = 20;
    tt.tele.cfg.jitter     = 12;

    // one bunch-crossing reset for every block, in one cycle
    at = tt.cycle + 40;
    foreach (eoc[k]) eoc[k].schedule_bc(at);
    dut.schedule_bc(at);
    tt.bc_reset_at(at);
    tt.wait_until(at + 1);
    tt.wait_crossings(2 * TRIG_DELAY + WINDOW + 4);
    foreach (eoc[k]) if (eoc[k].origin_cycle != at + 1) fail($sformatf("EOC %0d counts from %0d", k,
                                                                       eoc[k].origin_cycle));
    if (dut.origin_cycle != at + 1) fail($sformatf("the EOC under test counts from %0d", dut.origin_cycle));

    // random words in every EOC sector, which reach planes 0 and 1 and the
    // readouts of the device under test
    if (noise_rate > 0.0) begin
      foreach (eoc[k]) eoc[k].matrix.start_all();
      dut.matrix.start_all();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tracks
  // ---------------------------------------------------------------------------
  // A straight track through every plane and the device under test, at the
  // same pixel, in the crossing four ahead. The EOCs' words are placed at a
  // random fine time inside that crossing.
  function void track();
    dmp_tt_chain_track t = new();
    longint            crossing;
    int                fine;
    int                dcol;
    t.column      = int'(rng.range(4, DUT_COLUMNS - 5));
    t.row         = int'(rng.range(4, 251));
    t.start_cycle = tt.cycle + 1 - tt.model.phase + 4 * TT_XING_CYCLES;
    t.bcid        = tt_bcid(tt.model.bcid + 4);
    dcol          = t.column / 2;
    t.group       = (dcol % 64) * 64 + t.row / 4;
    t.pattern     = 1 << tt_pattern_bit(t.column, t.row);
    fine          = int'(rng.range(20, 170));

    for (int k = 0; k <= EOCS; k++) begin
      dmp_env_pkg::dmp_env e;
      e        = k < EOCS ? eoc[k] : dut;
      crossing = (t.start_cycle - e.origin_cycle) / TT_XING_CYCLES;
      e.matrix.add_word(dcol / 64, dmp_env_pkg::bin_time_ps(e.crossing_bin(crossing, fine)) -
                        e.matrix.skew_ps[dcol / 64][dmp_env_pkg::LINE_REF], t.group, t.pattern, 1'b0);
    end
    for (int p = EOCS; p < TT_PLANES; p++)
      void'(tt.tele.add_hit(p, tt.model.total_xings + 4, t.bcid, t.column, t.row));
    tracks.push_back(t);
  endfunction

  task run(string name);
    if (name != "chained") begin
      fail({"unknown test ", name});
      return;
    end
    bring_up();
    for (int i = 0; i < tracks_wanted; i++) begin
      track();
      tt.wait_crossings(int'(rng.range(4, 12)));
    end
    tt.wait_crossings(DRAIN_XINGS);
    foreach (eoc[k]) eoc[k].drain();
    dut.drain();
    tt.drain();
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task finish_checks(output int total);
    int eoc_errors[EOCS + 1];
    foreach (eoc[k]) eoc[k].read_counters();
    dut.read_counters();
    tt.check_registers();
    foreach (eoc[k]) begin
      $display("chain: EOC plane %0d", k);
      eoc[k].report();
      eoc_errors[k] = eoc[k].sb.final_check(eoc[k].cycle);
    end
    $display("chain: EOC under test");
    dut.report();
    eoc_errors[EOCS] = dut.sb.final_check(dut.cycle);
    $display("chain: track trigger");
    tt.report();
    chain_checks();

    total = errors + tt.env_errors();
    foreach (eoc[k]) total += eoc_errors[k] + eoc[k].env_errors();
    total += eoc_errors[EOCS] + dut.env_errors();
  endtask

  // Every trigger has a readout, and the readout of a track's trigger holds
  // the device's hit under the header of the track's crossing.
  function void chain_checks();
    int     next;
    longint triggered;
    if (readouts.size() != tt.model.triggers.size())
      fail($sformatf("%0d triggers, %0d readouts of the EOC under test", tt.model.triggers.size(),
                     readouts.size()));
    foreach (tt.model.triggers[i]) begin
      dmp_tt_trigger       trig;
      dmp_tt_chain_readout r;
      trig = tt.model.triggers[i];
      if (i >= readouts.size()) break;
      r = readouts[i];
      readouts_checked++;
      if (r.timeout || r.id != trig.id) begin
        fail($sformatf("trigger %0d (ID %0d, crossing %0d) read out as %s with ID %0d", i, trig.id, trig.xing,
                       r.timeout ? "a timeout" : "a readout", r.id));
        continue;
      end
      foreach (tracks[t]) begin
        longint lag;
        bit     found;
        lag = trig.out_cycle - tracks[t].start_cycle;
        if (lag != TRIG_DELAY * TT_XING_CYCLES && lag != (TRIG_DELAY + 1) * TT_XING_CYCLES) continue;
        tracks[t].trigger = i;
        found             = 1'b0;
        foreach (r.groups[j]) begin
          if (r.bcids[j] == tracks[t].bcid && r.groups[j] == tracks[t].group &&
              (r.patterns[j] & tracks[t].pattern) != 0)
            found = 1'b1;
        end
        if (found) hits_found++;
        else fail($sformatf("readout of trigger ID %0d (crossing %0d) lacks the hit of the track in crossing %0d",
                            trig.id, trig.xing, tracks[t].bcid));
      end
    end
    triggered = 0;
    foreach (tracks[t]) if (tracks[t].trigger >= 0) triggered++;
    foreach (link_words[k])
      $display("chain: link %0d carried %0d words to the track trigger", k, link_words[k]);
    $display("chain: %0d tracks, %0d triggered, %0d triggers, %0d readouts checked, %0d hits found in them",
             tracks.size(), triggered, tt.model.triggers.size(), readouts_checked, hits_found);
    $display("chain: random EOC words at %0.1f M words/s per sector: planes %0d and %0d, device under test %0d",
             noise_rate / 1.0e6, eoc[0].matrix.total_words(), eoc[1].matrix.total_words(), dut.matrix.total_words());
    if (triggered != tracks.size()) fail($sformatf("%0d of %0d tracks without a trigger", tracks.size() - triggered,
                                                   tracks.size()));
  endfunction
endclass
