// =============================================================================
// dmp_mc_env.svh : environment, per-cycle stepping and common test tasks
// =============================================================================

class dmp_mc_env;
  virtual dmp_mc_if     vif;
  dmp_mc_rng            rng;
  dmp_mc_model          model;
  dmp_mc_scoreboard     sb;
  dmp_mc_chip_source    chips[MC_CHIPS];
  dmp_mc_trigger_source trig;
  dmp_mc_apb            apb;
  dmp_mc_uplink_end     uplink;
  dmp_mc_uplink_monitor monitor;
  longint               seed;

  longint cycle = -1;

  // reset control
  longint reset_from = 0;
  longint reset_to   = 8;
  bit     rst_n;
  longint cycle_out;
  longint resets;

  // register shadow in address order up to STATUS, and settings in force
  int unsigned regs[MC_REGS];
  dmp_mc_cfg_t cfg_next;
  bit          cfg_due;
  longint      cfg_writes;

  // i_chip_locked of the last cycles, for STATUS.LOCKED
  bit [7:0]    locked_history[4];

  // Chip counter reads and clears wait, in order, until every merge step of
  // the chip that they may count is known to the model.
  bit          count_clear[$];
  int          count_chip[$];
  int          count_field[$];
  longint      count_x[$];
  int unsigned count_data[$];
  bit          count_strict[$];

  // register reads
  longint      reads_exact;
  longint      reads_bounded;
  longint      reads_cut;
  longint      level_reads;
  int          level_highest;
  longint      level_highest_cycle;
  longint      status_second_cycles;
  bit          strict_counters;

  // STATUS read whenever the APB is free, whose TRIG_LEVEL tells the model
  // how many events were built; with count_poll every other read is a
  // TRUNCATED count, chip by chip, which settles fragments that may have
  // met a full buffer
  bit          status_poll;
  bit          count_poll = 1'b1;
  int          poll_turn;

  longint      drain_limit = 400000;
  int          errors;

  function new(virtual dmp_mc_if vif, longint seed);
    this.vif  = vif;
    this.seed = seed;
    rng       = new(seed);
    model     = new();
    sb        = new(model);
    apb       = new(rng);
    trig      = new(rng, model);
    monitor   = new(model);
    for (int c = 0; c < MC_CHIPS; c++) begin
      chips[c]      = new(c, rng);
      trig.chips[c] = chips[c];
    end
    uplink = make_uplink();
    reset_registers();
  endfunction

  // The DAQ end and its channel, or with +daq=plain an ideal link that
  // acknowledges every frame.
  function dmp_mc_uplink_end make_uplink();
    dmp_mc_daq_plain plain;
    dmp_mc_link      link;
    string           daq;
    if ($value$plusargs("daq=%s", daq) && daq == "plain") begin
      plain = new(rng);
      return plain;
    end
    link = new(seed);
    return link;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR env: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  function void reset_registers();
    regs[MC_ADDR_ID / 4]         = MC_ID_VALUE;
    regs[MC_ADDR_CTRL / 4]       = MC_CTRL_RESET;
    regs[MC_ADDR_WINDOW / 4]     = 3;
    regs[MC_ADDR_IDLE_CLOSE / 4] = 16;
    regs[MC_ADDR_TIMEOUT / 4]    = MC_TIMEOUT_RESET;
    regs[MC_ADDR_FRAME_MAX / 4]  = 30;
    regs[MC_ADDR_FLUSH / 4]      = 16;
    regs[MC_ADDR_LINK_WIN / 4]   = 32;
    regs[MC_ADDR_REPLAY_TO / 4]  = LINK_TIMEOUT_RESET;
    regs[MC_ADDR_REPLAY_LIM / 4] = 8;
    regs[MC_ADDR_QUIET / 4]      = LINK_QUIET_RESET;
    regs[MC_ADDR_STATUS / 4]     = 0;
    cfg_next = cfg_of_regs();
    cfg_due  = 1'b0;
  endfunction

  function dmp_mc_cfg_t cfg_of_regs();
    dmp_mc_cfg_t cfg;
    cfg.enable        = regs[MC_ADDR_CTRL / 4][0];
    cfg.chip_en       = regs[MC_ADDR_CTRL / 4][15:8];
    cfg.window        = int'(regs[MC_ADDR_WINDOW / 4]);
    cfg.idle_close    = int'(regs[MC_ADDR_IDLE_CLOSE / 4]);
    cfg.event_timeout = int'(regs[MC_ADDR_TIMEOUT / 4]);
    return cfg;
  endfunction

  static function int unsigned reg_mask(int unsigned addr);
    case (addr)
      MC_ADDR_CTRL:       return MC_CTRL_MASK;
      MC_ADDR_WINDOW:     return 'h7;
      MC_ADDR_IDLE_CLOSE: return 'hFF;
      MC_ADDR_TIMEOUT:    return 'h7FFF;
      MC_ADDR_FRAME_MAX:  return 'h1F;
      MC_ADDR_FLUSH:      return 'hFF;
      MC_ADDR_LINK_WIN:   return 'h3F;
      MC_ADDR_REPLAY_TO:  return 'hFFFF;
      MC_ADDR_REPLAY_LIM: return 'hFF;
      MC_ADDR_QUIET:      return 'hFFFF;
      default:            return 0;
    endcase
  endfunction

  // o_pslverr expected: unmapped, misaligned, or a refused field value
  static function bit refused(bit write, int unsigned addr, int unsigned data);
    int unsigned field;
    if (addr[1:0] != 0) return 1'b1;
    if (addr <= MC_ADDR_STATUS) begin
      if (!write) return 1'b0;
      field = data & reg_mask(addr);
      case (addr)
        MC_ADDR_WINDOW:    return field < 1 || field > 4;
        MC_ADDR_FRAME_MAX: return field < 1 || field > 30;
        MC_ADDR_IDLE_CLOSE, MC_ADDR_TIMEOUT, MC_ADDR_FLUSH, MC_ADDR_LINK_WIN, MC_ADDR_REPLAY_TO,
        MC_ADDR_REPLAY_LIM, MC_ADDR_QUIET:
          return field == 0;
        default: return 1'b0;
      endcase
    end
    if (addr >= MC_ADDR_LINK_COUNT && addr < link_count_addr(MC_LINK_COUNTERS)) return 1'b0;
    if (addr >= MC_ADDR_CHIP_COUNT && addr < chip_count_addr(MC_CHIPS, 0))
      return (addr - MC_ADDR_CHIP_COUNT) % 'h40 >= 4 * MC_CHIP_COUNTERS;
    return 1'b1;
  endfunction

  function void register_answered(dmp_mc_apb_request request);
    bit          expect_error;
    int unsigned addr;
    addr         = request.addr;
    expect_error = refused(request.write, addr, request.wdata);
    if (request.slverr != expect_error)
      fail($sformatf("%s of %05h (data %08h) answered with o_pslverr %0b", request.write ? "write" : "read", addr,
                     request.wdata, request.slverr));
    if (expect_error) return;
    if (!request.write) read_answered(request);
    else write_answered(request);
  endfunction

  function void write_answered(dmp_mc_apb_request request);
    int unsigned addr;
    addr = request.addr;
    if (addr >= MC_ADDR_CHIP_COUNT) begin
      count_later(1'b1, (addr - MC_ADDR_CHIP_COUNT) / 'h40, ((addr - MC_ADDR_CHIP_COUNT) % 'h40) / 4, cycle, 0);
      return;
    end
    if (addr == link_count_addr(MC_LINK_TRIG_LOST)) begin
      model.trig_lost_count.clear(cycle, model);
      return;
    end
    if (addr >= MC_ADDR_LINK_COUNT || addr == MC_ADDR_STATUS) begin
      uplink.written(cycle, addr, request.wdata);
      return;
    end
    if (addr == MC_ADDR_ID) return;
    regs[addr / 4] = request.wdata & reg_mask(addr);
    if (addr >= MC_ADDR_FRAME_MAX) uplink.written(cycle, addr, request.wdata);
    cfg_next = cfg_of_regs();
    cfg_due  = 1'b1;
    cfg_writes++;
  endfunction

  function void read_answered(dmp_mc_apb_request request);
    int unsigned addr;
    int unsigned data;
    longint      x;
    addr = request.addr;
    data = request.rdata;
    x    = cycle - MC_APB_WAITS;
    if ($isunknown(vif.prdata)) fail($sformatf("read of %05h returns unknown bits", addr));
    if (addr < MC_ADDR_STATUS) begin
      if (data != regs[addr / 4])
        fail($sformatf("register %05h reads %08h, %08h in force", addr, data, regs[addr / 4]));
    end else if (addr == MC_ADDR_STATUS) begin
      status_read(x, data);
    end else if (addr >= MC_ADDR_CHIP_COUNT) begin
      int c;
      int f;
      c = (addr - MC_ADDR_CHIP_COUNT) / 'h40;
      f = ((addr - MC_ADDR_CHIP_COUNT) % 'h40) / 4;
      count_later(1'b0, c, f, x, data);
    end else if (addr == link_count_addr(MC_LINK_TRIG_LOST)) begin
      count_read("LINK_COUNT[6] TRIG_LOST", x, data, -1, 0);
    end else begin
      uplink.read_answered(x, addr, data);
    end
  endfunction

  function void count_later(bit clear, int c, int f, longint x, int unsigned data);
    count_clear.push_back(clear);
    count_chip.push_back(c);
    count_field.push_back(f);
    count_x.push_back(x);
    count_data.push_back(data);
    count_strict.push_back(strict_counters);
  endfunction

  function void count_settle();
    while (count_x.size() > 0 && model.counts_known(count_chip[0], count_x[0] + 1)) begin
      if (count_clear[0]) begin
        model.chip_count_clear(count_chip[0], count_field[0], count_x[0]);
      end else begin
        bit strict;
        strict          = strict_counters;
        strict_counters = count_strict[0];
        count_read($sformatf("CHIP_COUNT[%0d] %s", count_chip[0], chip_counter_name(count_field[0])),
                   count_x[0], count_data[0], count_chip[0], count_field[0]);
        strict_counters = strict;
      end
      void'(count_clear.pop_front());
      void'(count_chip.pop_front());
      void'(count_field.pop_front());
      void'(count_x.pop_front());
      void'(count_data.pop_front());
      void'(count_strict.pop_front());
    end
  endfunction

  function void count_read(string name, longint x, int unsigned data, int c, int f);
    longint sure;
    longint possible;
    if (c < 0) begin
      model.trig_lost_count.bounds(x, model, sure, possible);
    end else begin
      model.chip_count_seen(c, f, x, longint'(data));
      model.settle_by_count(c, f, x, longint'(data));
      model.chip_count_bounds(c, f, x, sure, possible);
    end
    if (sure == possible) reads_exact++;
    else reads_bounded++;
    if ((strict_counters && sure != possible) || longint'(data) < sure || longint'(data) > possible)
      fail($sformatf("%s reads %0d after cycle %0d, model %0d to %0d", name, data, x, sure, possible));
  endfunction

  function void status_read(longint x, int unsigned data);
    bit [7:0] locked_a;
    bit [7:0] locked_b;
    level_reads++;
    if ((data & 32'h00C0_80FC) != 0) fail($sformatf("STATUS reads %08h, reserved bits set", data));
    model.level_read(x, int'(data[14:8]));
    if (int'(data[14:8]) > level_highest) begin
      level_highest       = int'(data[14:8]);
      level_highest_cycle = x + 1;
    end
    if (model.deferred && model.deferred_cycle == x + 1) model.deferred_level(int'(data[14:8]));
    locked_a = locked_history[x % 4];
    locked_b = locked_history[(x + 1) % 4];
    if (((data[31:24] ^ locked_a) & (data[31:24] ^ locked_b)) != 0)
      fail($sformatf("STATUS.LOCKED reads %02h, i_chip_locked %02h and %02h", data[31:24], locked_a, locked_b));
    uplink.read_answered(x, MC_ADDR_STATUS, data);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  // Inputs of a cycle are driven at the falling edge inside it and outputs
  // are read at the rising edge that ends it.
  function void drive();
    bit status_second;
    cycle++;
    rst_n     = !(cycle >= reset_from && cycle < reset_to);
    vif.rst_n = rst_n;
    if (status_poll && rst_n && !apb.busy()) begin
      poll_turn++;
      if (count_poll && poll_turn % 2 == 0)
        void'(apb.post(1'b0, chip_count_addr((poll_turn / 2) % MC_CHIPS, CNT_TRUNCATED), 0));
      else void'(apb.post(1'b0, MC_ADDR_STATUS, 0));
    end
    apb.drive(vif, cycle, rst_n);
    status_second = apb.access_cycle_of(cycle) == 2 && !apb.current.write && apb.current.addr == MC_ADDR_STATUS;
    if (status_second) status_second_cycles++;
    trig.drive(vif, cycle, rst_n, status_second);
    foreach (chips[c]) chips[c].drive(vif, cycle);
    uplink.drive(vif, cycle, rst_n);
  endfunction

  function void sample();
    dmp_mc_apb_request answered;

    if (!rst_n) begin
      if (cycle_out > 0 || cycle == 0) begin
        resets++;
        count_settle();
        reads_cut += count_x.size();
        count_clear.delete();
        count_chip.delete();
        count_field.delete();
        count_x.delete();
        count_data.delete();
        count_strict.delete();
        model.reset(cycle);
        reset_registers();
      end
      cycle_out = 0;
      void'(apb.sample(vif, cycle, rst_n));
      monitor.sample(cycle, 1'b0, vif.up_valid, vif.up_ready, vif.up_data, vif.up_first, vif.up_last);
      uplink.sample(vif, cycle, rst_n);
      if (vif.up_valid !== 1'b0) fail("o_valid high in reset");
      return;
    end
    cycle_out++;
    locked_history[cycle % 4] = vif.chip_locked;

    model.step(cycle, vif.chip_valid, vif.chip_data, vif.chip_ctrl, vif.chip_error, vif.chip_locked,
               trig.trig, trig.id, trig.sync_cycle);
    monitor.sample(cycle, 1'b1, vif.up_valid, vif.up_ready, vif.up_data, vif.up_first, vif.up_last);
    uplink.sample(vif, cycle, rst_n);

    answered = apb.sample(vif, cycle, rst_n);
    if (answered != null) register_answered(answered);
    count_settle();
    sb.step(cycle, uplink);

    if (cfg_due) begin
      model.set_cfg(cfg_next, cycle + 1);
      cfg_due = 1'b0;
    end
  endfunction

  function void schedule_reset(longint from_cycle, longint cycles);
    reset_from = from_cycle;
    reset_to   = from_cycle + cycles;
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

  task wait_chips();
    bit busy;
    do begin
      busy = trig.busy();
      foreach (chips[c]) busy |= chips[c].busy();
      if (busy) wait_cycles(16);
    end while (busy);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task wait_done(dmp_mc_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(int unsigned addr, int unsigned data, output bit slverr);
    dmp_mc_apb_request request;
    request = apb.post(1'b1, addr, data);
    wait_done(request);
    slverr = request.slverr;
  endtask

  task read(int unsigned addr, output int unsigned data, output bit slverr);
    dmp_mc_apb_request request;
    request = apb.post(1'b0, addr, 0);
    wait_done(request);
    data   = request.rdata;
    slverr = request.slverr;
  endtask

  task write_ok(int unsigned addr, int unsigned data);
    bit slverr;
    write(addr, data, slverr);
  endtask

  task read_check(int unsigned addr, int unsigned expected, string name);
    int unsigned value;
    bit          slverr;
    read(addr, value, slverr);
    if (value !== expected) fail($sformatf("%s reads %08h, %08h expected", name, value, expected));
  endtask

  // writes the intake settings and the chips' own to match
  task configure(int window = 3, int timeout = MC_TIMEOUT_RESET, int idle_close = 16);
    write_ok(MC_ADDR_WINDOW, window);
    write_ok(MC_ADDR_TIMEOUT, timeout);
    write_ok(MC_ADDR_IDLE_CLOSE, idle_close);
    foreach (chips[c]) begin
      chips[c].window        = window;
      chips[c].event_timeout = timeout;
    end
  endtask

  task enable(bit [7:0] chip_en = 8'hFF);
    write_ok(MC_ADDR_CTRL, {16'h0, chip_en, 8'h01});
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task drain();
    longint start;
    trig.stop();
    wait_chips();
    start = cycle;
    while (!(sb.all_compared() && !model.deferred && !apb.busy() && uplink.quiet(cycle) &&
             cycle - start >= 64)) begin
      if (cycle - start > drain_limit) begin
        fail($sformatf("%0d of %0d accepted triggers have their event %0d cycles after the chips stopped",
                       sb.next_serial, model.events.size(), drain_limit));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // Every counter and register, the block at rest.
  task check_registers();
    int unsigned value;
    bit          slverr;
    strict_counters = 1'b1;
    for (int c = 0; c < MC_CHIPS; c++) begin
      for (int f = 0; f < MC_CHIP_COUNTERS; f++) read(chip_count_addr(c, f), value, slverr);
    end
    for (int f = 0; f < MC_LINK_COUNTERS; f++) read(link_count_addr(f), value, slverr);
    read(MC_ADDR_STATUS, value, slverr);
    if (value[14:8] != 0) fail($sformatf("STATUS.TRIG_LEVEL reads %0d at rest", value[14:8]));
    for (int unsigned addr = MC_ADDR_ID; addr < MC_ADDR_STATUS; addr += 4) read(addr, value, slverr);
    strict_counters = 1'b0;
  endtask

  function longint events_checked();
    return sb.events_checked;
  endfunction

  function int event_errors();
    return sb.errors + model.errors;
  endfunction

  function int env_errors();
    return errors + apb.errors + model.errors + uplink.errors();
  endfunction

  function void report();
    longint records;
    longint lost;
    longint lates;
    records = 0;
    lost    = 0;
    lates   = 0;
    foreach (chips[c]) begin
      records += chips[c].sent_records;
      lost    += chips[c].lost;
      lates   += chips[c].lates;
    end
    $display("env: cycles %0d, resets %0d, triggers sent %0d, accepted %0d, lost here %0d (queue full %0d, ID queued %0d), ignored %0d",
             cycle, resets, trig.sent, model.accepted, model.lost_full + model.lost_duplicate, model.lost_full,
             model.lost_duplicate, model.ignored_triggers);
    $display("env: chip records sent %0d, triggers lost at chips %0d, late readouts %0d, trigger waits %0d, synced %0d",
             records, lost, lates, trig.waits, trig.synced);
    $display("env: events checked %0d, blocks %0d (empty %0d), records %0d, cut by reset %0d, dropped by reset %0d",
             sb.events_checked, sb.blocks_checked, sb.empty_blocks, sb.records_checked, sb.events_cut,
             sb.events_dropped_by_reset);
    $display("env: undecided: decisions %0d, receiver %0d, drop entries %0d, resolved by the design %0d, by later bounds %0d, worlds %0d",
             model.undecided_decisions, model.undecided_receiver, model.undecided_drop_entry,
             sb.undecided_resolved, model.claims_refuted, model.worlds_total());
    $display("env: fragments that may have met a full buffer %0d, settled by counter reads %0d, at the merge %0d",
             model.maybe_fragments, model.maybe_read, model.maybe_split);
    $display("env: counter reads exact %0d, bounded %0d, left unchecked by a reset %0d, STATUS reads %0d, APB reads %0d writes %0d refused %0d",
             reads_exact, reads_bounded, reads_cut, level_reads, apb.reads, apb.writes, apb.refused);
    level_report();
    monitor_report();
    uplink.report();
    cover_report();
  endfunction

  // highest STATUS.TRIG_LEVEL read, with the EVENT_TIMEOUT in force
  function void level_report();
    $display("env: trigger queue highest level %0d of %0d in %0d STATUS.TRIG_LEVEL reads (cycle %0d), EVENT_TIMEOUT %0d cycles",
             level_highest, MC_TRIG_DEPTH, level_reads, level_highest_cycle, model.cfg.event_timeout);
  endfunction

  function void monitor_report();
    $display("env: uplink frames new %0d, others %0d, payload words %0d", monitor.new_frames, monitor.other_frames,
             monitor.payload_words);
  endfunction

  // cover lines are name and count pairs, as the coverage summary reads them
  function void cover_report();
    $display("cover: mc_id_stale %0d mc_id_drop_discard %0d mc_id_match %0d mc_id_missing %0d",
             sb.stale_discards, sb.drop_discards, sb.outcome_seen[OUT_MATCH], sb.outcome_seen[OUT_MISSING]);
    $display("cover: mc_id_drop_leaves %0d mc_id_drop_stays %0d mc_id_link %0d mc_id_late %0d mc_id_wait %0d",
             sb.trunc_leaves, sb.trunc_stays, sb.outcome_seen[OUT_LINK], sb.outcome_seen[OUT_LATE], sb.waits);
    $display("cover: mc_flag_stale %0d mc_flag_missing %0d mc_flag_late %0d mc_flag_link %0d mc_flag_truncated %0d",
             sb.flags_seen[FLAG_STALE], sb.flags_seen[FLAG_MISSING], sb.flags_seen[FLAG_LATE],
             sb.flags_seen[FLAG_LINK], sb.flags_seen[FLAG_TRUNCATED]);
    $display("cover: mc_flag_bcid %0d mc_flag_format %0d mc_flag_corrupt %0d mc_flag_chip_timeout %0d mc_trig_lost %0d",
             sb.flags_seen[FLAG_BCID], sb.flags_seen[FLAG_FORMAT], sb.flags_seen[FLAG_CORRUPT],
             sb.flags_seen[FLAG_CHIP_TIMEOUT], sb.trig_lost_events);
    $display("cover: mc_buffer_full %0d mc_desc_queue_full %0d mc_trig_queue_full %0d mc_trig_duplicate %0d",
             model.cover_buffer_full, model.cover_queue_full, model.cover_trigger_full,
             model.cover_trigger_duplicate);
    $display("cover: mc_drop_entry_renamed %0d mc_records_over_255 %0d mc_timeout_ends_fragment %0d mc_idle_close %0d",
             model.cover_drop_update, model.cover_over_255, model.cover_timeout_end, model.cover_idle_close);
    $display("cover: mc_lock_close %0d mc_chip_flush %0d mc_resets %0d mc_undecided_resolved %0d",
             model.cover_lock_close, model.cover_flush, resets, sb.undecided_resolved);
    $display("cover: mc_lock_wait %0d mc_lock_block %0d mc_maybe_drop %0d", model.cover_lock_wait, sb.lock_blocks,
             model.maybe_fragments);
  endfunction
endclass
