// =============================================================================
// dmp_env.svh : environment, per-cycle stepping and common test tasks
// =============================================================================

typedef struct {
  longint    cycle;
  bit [7:0]  id;
} dmp_trigger_t;

class dmp_env;
  virtual dmp_eoc_if vif;
  dmp_env_cfg        cfg;
  dmp_rng            rng;
  dmp_ref_model      model;
  dmp_scoreboard     sb;
  dmp_matrix         matrix;
  dmp_sink           sink;
  dmp_apb            apb;

  longint cycle = -1;

  // reset control
  longint reset_from = 0;
  longint reset_to   = 16;
  bit     rst_n;
  bit     prev_rst_n;
  longint release_cycle = -1;
  longint resets;
  longint reset_after_first_beat = 0;  // length of a reset to place after the next first beat

  // crossings
  longint origin_cycle;                // cycle 0 of the crossing counted from
  longint last_bc_cycle = -1;
  longint bc_resets;
  longint bc_pulses[$];
  longint bc_and_write;

  // triggers
  dmp_trigger_t triggers[$];
  longint       triggers_sent;

  // injection
  bit     prev_inj;
  longint inj_pulses;

  int     errors;

  function new(virtual dmp_eoc_if vif, dmp_env_cfg cfg, dmp_ref_model model, dmp_scoreboard sb);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
    this.sb    = sb;
    rng        = new(cfg.seed);
    matrix     = new(cfg, rng, model);
    sink       = new(cfg, rng, sb);
    apb        = new(cfg, rng);
  endfunction

  function void fail(string msg);
    errors++;
    $display("ERROR env: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  // Inputs for a cycle are driven at the falling edge inside it and outputs
  // are read at the rising edge that ends it, so no input races the design.
  function void drive();
    cycle++;

    // reset
    prev_rst_n = rst_n;
    rst_n      = !(cycle >= reset_from && cycle < reset_to);
    if (cycle == 0 || (prev_rst_n && !rst_n)) begin
      if (!rst_n) begin
        model.reset_asserted(cycle);
        resets++;
      end
    end
    if (!prev_rst_n && rst_n && cycle > 0) begin
      model.reset_released(cycle);
      release_cycle = cycle;
      origin_cycle  = cycle;
    end
    vif.rst_n = rst_n;

    // samplers
    matrix.drive_samples(vif, cycle);

    // triggers
    vif.trig    = 1'b0;
    vif.trig_id = '0;
    while (triggers.size() > 0 && triggers[0].cycle < cycle) void'(triggers.pop_front());
    if (triggers.size() > 0 && triggers[0].cycle == cycle) begin
      vif.trig    = 1'b1;
      vif.trig_id = triggers[0].id;
      if (rst_n) begin
        model.trigger(cycle, triggers[0].id);
        triggers_sent++;
      end
      void'(triggers.pop_front());
    end

    // bunch-crossing reset pulses
    vif.bc_rst = 1'b0;
    while (bc_pulses.size() > 0 && bc_pulses[0] < cycle) void'(bc_pulses.pop_front());
    if (bc_pulses.size() > 0 && bc_pulses[0] == cycle) begin
      vif.bc_rst = 1'b1;
      if (rst_n) report_bc(cycle);
      void'(bc_pulses.pop_front());
    end

    apb.drive(vif, cycle, rst_n);
    sink.drive_ready(vif, cycle, rst_n);
  endfunction

  function void sample();
    dmp_apb_request done;

    if (cycle < 0) return;

    if (apb.sample(vif, cycle, rst_n)) begin
      done = apb.current;
      if (done.write && !done.slverr) begin
        model.reg_write(cycle, done.addr, done.wdata);
        if (done.addr == ADDR_BC_RST) begin
          if (cycle == last_bc_cycle) bc_and_write++;
          report_bc(cycle);
        end
      end
    end

    sink.sample(vif, cycle, rst_n, rst_n && release_cycle >= 0 && cycle > release_cycle,
                !rst_n && !prev_rst_n && cycle > 0);
    if (reset_after_first_beat > 0 && rst_n && vif.valid === 1'b1 && sink.ready &&
        (cfg.small_build ? (sink.have_high && !sink.high_ctrl) : (vif.ctrl === 1'b0))) begin
      schedule_reset(cycle + 1, reset_after_first_beat);
      reset_after_first_beat = 0;
    end

    if (rst_n && vif.inj === 1'b1 && !prev_inj) begin
      inj_pulses++;
      matrix.injection(cycle);
    end
    prev_inj = rst_n && (vif.inj === 1'b1);
  endfunction

  function void report_bc(longint at);
    if (at == last_bc_cycle) return;
    model.bc_reset(at);
    last_bc_cycle = at;
    origin_cycle  = at + 1;
    bc_resets++;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduling
  // ---------------------------------------------------------------------------
  function void schedule_reset(longint from_cycle, longint cycles);
    reset_from = from_cycle;
    reset_to   = from_cycle + cycles;
  endfunction

  function void schedule_trigger(longint at, bit [7:0] id);
    dmp_trigger_t trigger;
    int           pos;
    trigger.cycle = at;
    trigger.id    = id;
    pos = triggers.size();
    while (pos > 0 && triggers[pos-1].cycle > at) pos--;
    triggers.insert(pos, trigger);
  endfunction

  function void schedule_bc(longint at);
    int pos;
    pos = bc_pulses.size();
    while (pos > 0 && bc_pulses[pos-1] > at) pos--;
    bc_pulses.insert(pos, at);
  endfunction

  // first tb bin of crossing c (counted from the last crossing reset) at fine f
  function longint crossing_bin(longint c, int fine);
    return origin_cycle * BINS_PER_CYCLE + c * BINS_PER_BC + fine;
  endfunction

  // next crossing index whose start is at least `ahead` cycles away
  function longint crossing_ahead(longint ahead);
    longint c;
    c = (cycle + ahead - origin_cycle + CYCLES_PER_BC - 1) / CYCLES_PER_BC;
    return (c < 0) ? 0 : c;
  endfunction

  // ---------------------------------------------------------------------------
  // Waiting
  // ---------------------------------------------------------------------------
  // A task resumes after the outputs of a cycle have been read and before the
  // inputs of the next one are driven.
  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
    #1;
  endtask

  task wait_until(longint at);
    while (cycle < at) wait_cycles(1);
  endtask

  task wait_release();
    while (!(rst_n && release_cycle >= 0 && cycle >= release_cycle)) wait_cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task wait_done(dmp_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(int unsigned addr, int unsigned data, output bit slverr);
    dmp_apb_request request;
    request = apb.post(1'b1, addr, data);
    wait_done(request);
    slverr = request.slverr;
  endtask

  task read(int unsigned addr, output int unsigned data, output bit slverr);
    dmp_apb_request request;
    request = apb.post(1'b0, addr, 0);
    wait_done(request);
    data   = request.rdata;
    slverr = request.slverr;
  endtask

  task write_ok(int unsigned addr, int unsigned data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) fail($sformatf("write of %08h to %05h refused", data, addr));
  endtask

  task read_ok(int unsigned addr, output int unsigned data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) fail($sformatf("read of %05h refused", addr));
  endtask

  task load_offsets();
    for (int s = 0; s < cfg.sectors; s++)
      for (int l = 0; l < NUM_LINES; l++)
        write_ok(cal_ofs_addr(s, l), matrix.offset_for(s, l));
    // offsets act from the next crossing start
    wait_cycles(2 * CYCLES_PER_BC);
  endtask

  // A MODE write while a change is pending is refused, so wait for PENDING.
  task set_mode(int unsigned mode);
    int unsigned value;
    int          polls = 0;
    read_ok(ADDR_MODE, value);
    while ((value & MODE_PENDING) != 0) begin
      polls++;
      if (polls > 2000) begin
        fail("MODE.PENDING stays set");
        return;
      end
      wait_cycles(4);
      read_ok(ADDR_MODE, value);
    end
    write_ok(ADDR_MODE, mode);
  endtask

  task set_trg_cfg(int latency, int window);
    write_ok(ADDR_TRG_CFG, (window << 16) | latency);
  endtask

  task check_id();
    int unsigned value;
    read_ok(ADDR_ID, value);
    if (value != 32'h44454F43) fail($sformatf("ID reads %08h", value));
    read_ok(ADDR_BUILD, value);
    if (value[0] != cfg.small_build || int'(value[7:4]) != cfg.sectors ||
        value[15:8] != (cfg.small_build ? 16 : 32) || value[31:16] != (cfg.small_build ? 512 : 2048))
      fail($sformatf("BUILD reads %08h", value));
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task drain();
    longint start;
    matrix.stop_all();
    sink.ready_low_pm = cfg.ready_low_pm;
    start = cycle;
    while (!(matrix.idle() && !apb.busy() && cycle - start >= cfg.drain_idle &&
             cycle - sink.last_word_cycle >= cfg.drain_idle)) begin
      if (cycle - start > cfg.drain_limit) begin
        fail($sformatf("output not idle %0d cycles after traffic stopped", cfg.drain_limit));
        return;
      end
      wait_cycles(16);
    end
  endtask

  task read_counters();
    int unsigned value;
    for (int s = 0; s < cfg.sectors; s++) begin
      for (int f = 0; f < NUM_COUNTERS; f++) begin
        read_ok(err_cnt_addr(s, f), value);
        sb.dut_counter(s, f, value);
      end
    end
  endtask

  function int env_errors();
    return errors + matrix.errors + sink.errors + apb.errors;
  endfunction

  function void report();
    $display("env: words sent %0d, pulses %0d, output words %0d (records %0d, headers %0d, idles %0d)",
             matrix.total_words(), matrix.pulses_sent, sink.words, sink.records, sink.headers, sink.idles);
    $display("cover: record_error %0d fine_0 %0d fine_191 %0d fine_160_190 %0d longest_hold %0d",
             sink.record_errors, sink.fine_first, sink.fine_last, sink.fine_late, sink.longest_hold);
    $display("cover: resets %0d split_word_reset %0d bc_resets %0d bc_with_write %0d triggers %0d",
             resets, sink.split_by_reset, bc_resets, bc_and_write, triggers_sent);
    $display("cover: apb_writes %0d apb_reads %0d apb_refused %0d apb_wait_cycles %0d inj_pulses %0d",
             apb.writes, apb.reads, apb.refused, apb.waits_seen, inj_pulses);
    $display("cover: trigger_headers %0d timeout_headers %0d", sink.trigger_headers, sink.timeout_headers);
  endfunction
endclass
