// =============================================================================
// dmp_tt_env.svh : environment, per-cycle stepping and common test tasks
// =============================================================================

class dmp_tt_env;
  virtual dmp_tt_if  vif;
  dmp_tt_rng         rng;
  dmp_tt_model       model;
  dmp_tt_telescope   tele;
  dmp_tt_sink        sink;
  dmp_tt_busy_source busy;
  dmp_tt_apb         apb;
  longint            seed;

  longint cycle = -1;

  // reset control
  longint reset_from = 0;
  longint reset_to   = 8;
  bit     rst_n;
  longint cycle_out;
  longint resets;

  // bunch-crossing resets driven on i_bc_rst
  bit     bc_pulse[longint];
  bit     bc_now;
  longint bc_pulses;

  // register shadow
  int unsigned ctrl_reg;
  int unsigned coinc_reg;
  int unsigned delay_reg;
  int unsigned deadtime_reg;
  int unsigned ofs_col_reg[TT_PLANES];
  int unsigned ofs_row_reg[TT_PLANES];
  int unsigned ofs_bc_reg[TT_PLANES];

  // read in flight, with the values of its first access cycle
  bit          read_open;
  longint      read_expect;
  bit          hold_first;
  bit [7:0]    locked_first;
  int          level_first;

  // record port
  bit          prev_valid;
  bit          prev_ready;
  bit [31:0]   prev_data;
  longint      words_checked;
  longint      records_checked;
  longint      triggers_checked;
  longint      reads_checked;
  longint      level_highest;

  // STATUS and counter reads whenever the APB is free
  bit          poll;
  bit          trace;
  int          poll_turn;

  int          errors;
  int          output_errors;
  int          level_errors;

  function new(virtual dmp_tt_if vif, longint seed);
    this.vif  = vif;
    this.seed = seed;
    rng       = new(seed);
    model     = new(TT_PLANES);
    tele      = new(rng);
    sink      = new(rng);
    busy      = new(rng);
    apb       = new(rng);
    trace     = $test$plusargs("trace");
    reset_registers();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR env: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  function void reset_registers();
    ctrl_reg     = ((1 << TT_PLANES) - 1) << 8;
    coinc_reg    = coinc_value(TT_PLANES, 1, 1, 2);
    delay_reg    = 40;
    deadtime_reg = 1;
    foreach (ofs_col_reg[p]) begin
      ofs_col_reg[p] = 0;
      ofs_row_reg[p] = 0;
      ofs_bc_reg[p]  = 0;
    end
  endfunction

  static function int sign_extend(int unsigned value, int width);
    int v;
    v = int'(value & ((1 << width) - 1));
    if (v >= (1 << (width - 1))) v -= 1 << width;
    return v;
  endfunction

  // o_pslverr expected: unmapped, misaligned, or a refused field value
  static function bit refused(bit write, int unsigned addr, int unsigned data);
    int unsigned field;
    int unsigned plane;
    int unsigned offset;
    if (addr[1:0] != 0) return 1'b1;
    if (addr <= TT_ADDR_STATUS) begin
      if (!write) return 1'b0;
      case (addr)
        TT_ADDR_COINC: begin
          if (data[3:0] < 1 || data[3:0] > TT_PLANES) return 1'b1;
          if (data[9:8] == 3 || data[13:12] == 3) return 1'b1;
          return data[17:16] != 1 && data[17:16] != 2;
        end
        TT_ADDR_TRIG_DELAY: begin
          field = data & 'h7F;
          return field < 2 || field > 96;
        end
        default: return 1'b0;
      endcase
    end
    if (addr >= TT_ADDR_TRIG_COUNT && addr < trig_count_addr(TT_TRIG_COUNTERS)) return 1'b0;
    if (addr >= TT_ADDR_PLANE && addr < plane_addr(TT_PLANES, 0)) begin
      plane  = (addr - TT_ADDR_PLANE) / TT_PLANE_STRIDE;
      offset = (addr - TT_ADDR_PLANE) % TT_PLANE_STRIDE;
      if (offset <= TT_PLANE_OFS_BC) return 1'b0;
      return offset < TT_PLANE_COUNT || offset >= TT_PLANE_COUNT + 4 * TT_PLANE_COUNTERS;
    end
    return 1'b1;
  endfunction

  function void apply_cfg();
    model.cfg.enable     = ctrl_reg[0];
    model.cfg.use_error  = ctrl_reg[1];
    model.cfg.plane_en   = 8'(ctrl_reg >> 8);
    model.cfg.min_planes = int'(coinc_reg[3:0]);
    model.cfg.road_x     = int'(coinc_reg[9:8]);
    model.cfg.road_y     = int'(coinc_reg[13:12]);
    model.cfg.window     = int'(coinc_reg[17:16]);
    model.cfg.trig_delay = int'(delay_reg);
    model.cfg.deadtime   = int'(deadtime_reg);
    for (int p = 0; p < TT_PLANES; p++) begin
      model.cfg.ofs_col[p] = sign_extend(ofs_col_reg[p], 10);
      model.cfg.ofs_row[p] = sign_extend(ofs_row_reg[p], 9);
      model.cfg.ofs_bc[p]  = sign_extend(ofs_bc_reg[p], 6);
    end
  endfunction

  // a write answered in this cycle, after the model's step of it
  function void write_answered(int unsigned addr, int unsigned data);
    case (addr)
      TT_ADDR_CTRL: begin
        ctrl_reg = data & ('h3 | (((1 << TT_PLANES) - 1) << 8));
        if (data[2]) model.clear_id();
      end
      TT_ADDR_COINC:      coinc_reg = data & 'h3330F;
      TT_ADDR_TRIG_DELAY: delay_reg = data & 'h7F;
      TT_ADDR_DEADTIME:   deadtime_reg = data & 'hFF;
      TT_ADDR_TRIG_FORCE: model.write_force();
      default: begin
        if (addr >= TT_ADDR_TRIG_COUNT && addr < TT_ADDR_PLANE) begin
          model.clear_trig_count((addr - TT_ADDR_TRIG_COUNT) / 4);
        end else if (addr >= TT_ADDR_PLANE) begin
          int p;
          int offset;
          p      = (addr - TT_ADDR_PLANE) / TT_PLANE_STRIDE;
          offset = (addr - TT_ADDR_PLANE) % TT_PLANE_STRIDE;
          case (offset)
            TT_PLANE_OFS_COL: ofs_col_reg[p] = data & 'h3FF;
            TT_PLANE_OFS_ROW: ofs_row_reg[p] = data & 'h1FF;
            TT_PLANE_OFS_BC:  ofs_bc_reg[p] = data & 'h3F;
            default:          model.clear_plane_count(p, (offset - TT_PLANE_COUNT) / 4);
          endcase
        end
      end
    endcase
    apply_cfg();
  endfunction

  // value a read returns, from the state after its first access cycle
  function longint read_value(int unsigned addr);
    case (addr)
      TT_ADDR_ID:         return TT_ID_VALUE;
      TT_ADDR_CTRL:       return ctrl_reg;
      TT_ADDR_COINC:      return coinc_reg;
      TT_ADDR_TRIG_DELAY: return delay_reg;
      TT_ADDR_DEADTIME:   return deadtime_reg;
      TT_ADDR_TRIG_FORCE: return 0;
      TT_ADDR_BC_RST:     return 0;
      TT_ADDR_STATUS:     return -1;
      default: begin
        if (addr >= TT_ADDR_TRIG_COUNT && addr < TT_ADDR_PLANE)
          return model.trig_count((addr - TT_ADDR_TRIG_COUNT) / 4);
        begin
          int p;
          int offset;
          p      = (addr - TT_ADDR_PLANE) / TT_PLANE_STRIDE;
          offset = (addr - TT_ADDR_PLANE) % TT_PLANE_STRIDE;
          case (offset)
            TT_PLANE_OFS_COL: return 32'(sign_extend(ofs_col_reg[p], 10));
            TT_PLANE_OFS_ROW: return 32'(sign_extend(ofs_row_reg[p], 9));
            TT_PLANE_OFS_BC:  return 32'(sign_extend(ofs_bc_reg[p], 6));
            default:          return model.plane_count(p, (offset - TT_PLANE_COUNT) / 4);
          endcase
        end
      end
    endcase
  endfunction

  function string reg_name(int unsigned addr);
    int p;
    int offset;
    case (addr)
      TT_ADDR_ID:         return "ID";
      TT_ADDR_CTRL:       return "CTRL";
      TT_ADDR_COINC:      return "COINC";
      TT_ADDR_TRIG_DELAY: return "TRIG_DELAY";
      TT_ADDR_DEADTIME:   return "DEADTIME";
      TT_ADDR_TRIG_FORCE: return "TRIG_FORCE";
      TT_ADDR_BC_RST:     return "BC_RST";
      TT_ADDR_STATUS:     return "STATUS";
      default: ;
    endcase
    if (addr < TT_ADDR_PLANE) return $sformatf("TRIG_COUNT %s", trig_counter_name((addr - TT_ADDR_TRIG_COUNT) / 4));
    p      = (addr - TT_ADDR_PLANE) / TT_PLANE_STRIDE;
    offset = (addr - TT_ADDR_PLANE) % TT_PLANE_STRIDE;
    case (offset)
      TT_PLANE_OFS_COL: return $sformatf("OFS_COL[%0d]", p);
      TT_PLANE_OFS_ROW: return $sformatf("OFS_ROW[%0d]", p);
      TT_PLANE_OFS_BC:  return $sformatf("OFS_BC[%0d]", p);
      default: return $sformatf("PLANE_COUNT[%0d] %s", p, plane_counter_name((offset - TT_PLANE_COUNT) / 4));
    endcase
  endfunction

  function void register_answered(dmp_tt_apb_request request);
    bit expect_error;
    expect_error = refused(request.write, request.addr, request.wdata);
    if (request.slverr != expect_error)
      fail($sformatf("%s of %05h (data %08h) answered with o_pslverr %0b", request.write ? "write" : "read",
                     request.addr, request.wdata, request.slverr));
    if (request.write) begin
      if (!expect_error) write_answered(request.addr, request.wdata);
      return;
    end
    if (expect_error) return;
    reads_checked++;
    if ($isunknown(vif.prdata)) begin
      fail($sformatf("read of %05h returns unknown bits", request.addr));
      return;
    end
    if (!read_open) begin
      fail($sformatf("read of %05h answered without a first access cycle", request.addr));
      return;
    end
    read_open = 1'b0;
    if (request.addr == TT_ADDR_STATUS) begin
      status_check(request.rdata);
      return;
    end
    if (longint'(request.rdata) != (read_expect & 64'hFFFF_FFFF))
      fail($sformatf("%s reads %0d (%08h), model %0d (%08h)", reg_name(request.addr), request.rdata, request.rdata,
                     read_expect, 32'(read_expect)));
  endfunction

  function void status_check(int unsigned data);
    bit [7:0] locked;
    locked = data[7:0];
    if ((data & 32'hFFE0_FE00) != 0) fail($sformatf("STATUS reads %08h, reserved bits set", data));
    if (locked != locked_first) fail($sformatf("STATUS.LOCKED reads %02h, port %02h", locked, locked_first));
    if (data[8] != hold_first) fail($sformatf("STATUS.HOLD reads %0b, hold %0b in the first access cycle", data[8],
                                              hold_first));
    // counted apart, so that a steady level fault leaves room for the others
    if (int'(data[20:16]) != level_first) begin
      level_errors++;
      if (level_errors <= 5) $display("ERROR env: cycle %0d: STATUS.FIFO_LEVEL reads %0d, model %0d", cycle,
                                      data[20:16], level_first);
    end
    if (int'(data[20:16]) > level_highest) level_highest = data[20:16];
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle stepping
  // ---------------------------------------------------------------------------
  // Inputs of a cycle are driven at the falling edge inside it and outputs
  // are read at the rising edge that ends it.
  function void drive();
    cycle++;
    rst_n     = !(cycle >= reset_from && cycle < reset_to);
    vif.rst_n = rst_n;
    if (poll && rst_n && !apb.busy()) poll_read();
    apb.drive(vif, cycle, rst_n);
    if (rst_n && model.phase == 0) tele.crossing(model.total_xings, model.bcid, cycle, model.cfg.trig_delay);
    for (int p = 0; p < TT_PLANES; p++) begin
      bit        valid;
      bit [31:0] data;
      bit        ctrl;
      bit        error;
      bit        locked;
      tele.planes[p].drive(cycle, valid, data, ctrl, error, locked);
      vif.plane_valid[p]  = valid;
      vif.plane_data[p]   = data;
      vif.plane_ctrl[p]   = ctrl;
      vif.plane_error[p]  = error;
      vif.plane_locked[p] = locked;
    end
    bc_now     = bc_pulse.exists(cycle);
    if (bc_now) bc_pulse.delete(cycle);
    vif.bc_rst = bc_now;
    vif.busy   = busy.drive(cycle);
    vif.rec_ready = sink.drive(cycle);
  endfunction

  function void poll_read();
    poll_turn++;
    case (poll_turn % 4)
      0: void'(apb.post(1'b0, TT_ADDR_STATUS, 0));
      1: void'(apb.post(1'b0, trig_count_addr(poll_turn / 4 % TT_TRIG_COUNTERS), 0));
      default:
        void'(apb.post(1'b0, plane_count_addr(poll_turn / 4 % TT_PLANES, poll_turn / 8 % TT_PLANE_COUNTERS), 0));
    endcase
  endfunction

  function void sample();
    dmp_tt_apb_request answered;
    bit                bc_reset;
    bit                hold_now;
    int                level_start;

    if (!rst_n) begin
      if (cycle_out > 0 || cycle == 0) resets++;
      model.reset(cycle + 1);
      reset_registers();
      cycle_out  = 0;
      read_open  = 1'b0;
      prev_valid = 1'b0;
      void'(apb.sample(vif, cycle, rst_n));
      if (vif.trig !== 1'b0) fail("o_trig high in reset");
      if (vif.rec_valid !== 1'b0) fail("o_valid high in reset");
      return;
    end
    cycle_out++;

    answered = apb.sample(vif, cycle, rst_n);
    bc_reset = bc_now || (answered != null && answered.write && !answered.slverr && answered.addr == TT_ADDR_BC_RST);
    hold_now    = model.hold || bc_reset;
    level_start = model.fifo_level();
    model.step(cycle, bc_reset, vif.busy);

    trigger_check();
    record_check();
    if (answered != null) register_answered(answered);
    if (trace && answered != null)
      $display("trace: cycle %0d phase %0d: %s %s %08h%s", cycle, (model.phase + 11) % 12,
               answered.write ? "write" : "read", reg_name(answered.addr),
               answered.write ? answered.wdata : answered.rdata, answered.slverr ? " refused" : "");
    if (trace && (vif.trig === 1'b1 || model.expect_trig))
      $display("trace: cycle %0d: o_trig %0b ID %0d, model %0b ID %0d", cycle, vif.trig, vif.trig_id,
               model.expect_trig, model.expect_id);
    if (trace && bc_reset) $display("trace: cycle %0d: bunch-crossing reset", cycle);

    // values of a read's first access cycle, FIFO_LEVEL from its start
    if (apb.state == dmp_tt_apb::APB_ACCESS && apb.access_cycles == 1 && !apb.current.write &&
        !refused(1'b0, apb.current.addr, 0)) begin
      read_open    = 1'b1;
      read_expect  = read_value(apb.current.addr);
      hold_first   = hold_now;
      locked_first = 8'(vif.plane_locked);
      level_first  = level_start;
    end

    for (int p = 0; p < TT_PLANES; p++)
      model.capture(p, vif.plane_valid[p], vif.plane_data[p], vif.plane_ctrl[p], vif.plane_error[p],
                    vif.plane_locked[p]);
  endfunction

  function void trigger_check();
    if ($isunknown(vif.trig)) begin
      fail("o_trig unknown");
      return;
    end
    if (vif.trig != model.expect_trig) begin
      output_errors++;
      fail($sformatf("o_trig %0b, model %0b (crossing %0d cycle %0d)", vif.trig, model.expect_trig, model.bcid,
                     model.phase));
      return;
    end
    if (vif.trig) begin
      triggers_checked++;
      if (vif.trig_id !== 8'(model.expect_id)) begin
        output_errors++;
        fail($sformatf("o_trig_id %0d, model %0d", vif.trig_id, model.expect_id));
      end
    end
  endfunction

  function void record_check();
    bit [31:0] expected;
    bit [31:0] mask;
    if ($isunknown(vif.rec_valid)) begin
      fail("o_valid unknown");
      return;
    end
    if (prev_valid && !prev_ready) begin
      if (!vif.rec_valid) fail("o_valid dropped while i_ready was low");
      else if (vif.rec_data !== prev_data) fail($sformatf("o_data changed from %08h to %08h while i_ready was low",
                                                          prev_data, vif.rec_data));
    end
    prev_valid = vif.rec_valid;
    prev_ready = vif.rec_ready;
    prev_data  = vif.rec_data;
    if (!vif.rec_valid) return;
    if (model.fifo_words.size() == 0) begin
      output_errors++;
      fail($sformatf("o_valid with no record in the model, o_data %08h", vif.rec_data));
      return;
    end
    expected = model.fifo_words[0];
    mask     = model.fifo_masks[0];
    if (((vif.rec_data ^ expected) & mask) != 0 || $isunknown(vif.rec_data)) begin
      output_errors++;
      fail($sformatf("record word %08h, model %08h (%s)", vif.rec_data, expected, record_text(expected)));
    end
    if (trace) $display("trace: cycle %0d: o_valid, o_data %08h, i_ready %0b", cycle, vif.rec_data, vif.rec_ready);
    if (!vif.rec_ready) return;
    void'(model.fifo_words.pop_front());
    void'(model.fifo_masks.pop_front());
    model.word_out();
    words_checked++;
    if (!expected[31]) records_checked++;
  endfunction

  static function string record_text(bit [31:0] word);
    if (word[31])
      return $sformatf("head: forced %0b lost %0b ID %0d BCID %0d", word[30], word[29], word[27:20], word[19:8]);
    return $sformatf("tail: mask %02h count %0d first bin %0d", word[30:23], word[22:15], word[8:0]);
  endfunction

  function void schedule_reset(longint from_cycle, longint cycles);
    reset_from = from_cycle;
    reset_to   = from_cycle + cycles;
  endfunction

  function void bc_reset_at(longint at);
    bc_pulse[at] = 1'b1;
    bc_pulses++;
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

  task wait_crossings(int n);
    wait_cycles(n * TT_XING_CYCLES);
  endtask

  // waits until the cycle about to be driven is the given phase
  task wait_phase(int phase);
    while (model.phase != phase) wait_cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task wait_done(dmp_tt_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(int unsigned addr, int unsigned data, output bit slverr);
    dmp_tt_apb_request request;
    request = apb.post(1'b1, addr, data);
    wait_done(request);
    slverr = request.slverr;
  endtask

  task read(int unsigned addr, output int unsigned data, output bit slverr);
    dmp_tt_apb_request request;
    request = apb.post(1'b0, addr, 0);
    wait_done(request);
    data   = request.rdata;
    slverr = request.slverr;
  endtask

  task write_ok(int unsigned addr, int unsigned data);
    bit slverr;
    write(addr, data, slverr);
  endtask

  // write answered in the given cycle exactly, the APB idle before
  task write_at(int unsigned addr, int unsigned data, longint answer_cycle);
    dmp_tt_apb_request request;
    bit                polling;
    polling = poll;
    poll    = 1'b0;
    while (apb.busy()) wait_cycles(1);
    request = apb.post(1'b1, addr, data, answer_cycle - TT_APB_WAITS - 1);
    wait_done(request);
    poll = polling;
    if (request.done_cycle != answer_cycle)
      fail($sformatf("write of %05h answered in cycle %0d, not %0d", addr, request.done_cycle, answer_cycle));
  endtask

  task set_coinc(int min_planes, int road_x, int road_y, int window);
    write_ok(TT_ADDR_COINC, coinc_value(min_planes, road_x, road_y, window));
  endtask

  task set_ctrl(bit enable, bit [7:0] plane_en = 8'h3F, bit use_error = 1'b0);
    write_ok(TT_ADDR_CTRL, {16'h0, plane_en, 6'h0, use_error, enable});
  endtask

  // plane offsets that undo the telescope's misalignment
  task align_planes();
    for (int p = 0; p < TT_PLANES; p++) begin
      write_ok(plane_addr(p, TT_PLANE_OFS_COL), 32'(tele.shift_col[p]));
      write_ok(plane_addr(p, TT_PLANE_OFS_ROW), 32'(tele.shift_row[p]));
      write_ok(plane_addr(p, TT_PLANE_OFS_BC), 32'(tele.planes[p].ofs_bc));
    end
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // Stops the beam, lets every word act and every decision run, and drains
  // the record port.
  task drain();
    longint start;
    tele.running = 1'b0;
    start        = cycle;
    while (tele.busy()) begin
      wait_crossings(1);
      if (cycle - start > 2_000_000) begin
        fail("plane streams not drained");
        break;
      end
    end
    wait_crossings(2 * (model.cfg.trig_delay + 4));
    busy.start_ppm = 0;
    sink.ready_pm  = 1000;
    sink.stall(-1, -1);
    start = cycle;
    while (model.fifo_words.size() > 0 || apb.busy()) begin
      wait_cycles(8);
      if (cycle - start > 100_000) begin
        fail($sformatf("%0d record words not delivered", model.fifo_words.size()));
        break;
      end
    end
    poll = 1'b0;
    while (apb.busy()) wait_cycles(1);
  endtask

  // every counter and register, the block at rest
  task check_registers();
    int unsigned value;
    bit          slverr;
    for (int p = 0; p < TT_PLANES; p++) begin
      for (int f = 0; f < TT_PLANE_COUNTERS; f++) read(plane_count_addr(p, f), value, slverr);
    end
    for (int f = 0; f < TT_TRIG_COUNTERS; f++) read(trig_count_addr(f), value, slverr);
    read(TT_ADDR_STATUS, value, slverr);
    if (value[20:16] != 0) fail($sformatf("STATUS.FIFO_LEVEL reads %0d at rest", value[20:16]));
    for (int unsigned addr = TT_ADDR_ID; addr <= TT_ADDR_STATUS; addr += 4) read(addr, value, slverr);
  endtask

  function int env_errors();
    return errors + level_errors + apb.errors + model.errors;
  endfunction

  function void report();
    longint headers;
    longint records;
    longint idle;
    longint junk;
    longint decode;
    longint locks;
    longint protocol;
    longint late;
    longint span;
    headers  = 0;
    records  = 0;
    idle     = 0;
    junk     = 0;
    decode   = 0;
    locks    = 0;
    protocol = 0;
    late     = 0;
    span     = 0;
    foreach (tele.planes[p]) begin
      headers  += tele.planes[p].sent_headers;
      records  += tele.planes[p].sent_records;
      idle     += tele.planes[p].sent_idle;
      junk     += tele.planes[p].sent_junk;
      decode   += tele.planes[p].decode_errors;
      locks    += tele.planes[p].lock_losses;
      protocol += tele.planes[p].protocol_headers;
      late     += tele.planes[p].late_spikes;
      span     += tele.planes[p].span_headers;
    end
    $display("env: cycles %0d, crossings %0d, resets %0d, bunch-crossing resets %0d, tracks %0d, noise hits %0d",
             cycle, model.total_xings, resets, model.bc_resets, tele.tracks_made, tele.noise_hits);
    $display("env: plane words: headers %0d, records %0d, idle %0d, junk inside the spacing %0d, decode errors %0d",
             headers, records, idle, junk, decode);
    $display("env: lock losses %0d, protocol headers %0d, late crossings %0d, out-of-span headers %0d", locks,
             protocol, late, span);
    $display("env: triggers %0d checked, record words %0d, records %0d, register reads %0d, APB writes %0d refused %0d",
             triggers_checked, words_checked, records_checked, reads_checked, apb.writes, apb.refused);
    $display("env: trigger counters now: POSITIVE %0d ISSUED %0d FORCED %0d VETOED %0d SUPPRESSED %0d RECORDS_LOST %0d",
             model.trig_counts[TC_POSITIVE], model.trig_counts[TC_ISSUED], model.trig_counts[TC_FORCED],
             model.trig_counts[TC_VETOED], model.trig_counts[TC_SUPPRESSED], model.trig_counts[TC_RECORDS_LOST]);
    $display("env: forced records without a decision %0d, highest FIFO level read %0d, busy cycles %0d",
             model.forced_undecided, level_highest, busy.busy_cycles);
    $display("env: decisions of crossings inside a hold after TRIG_DELAY was raised %0d", model.decisions_in_hold);
    $display("env: errors: outputs %0d, FIFO_LEVEL %0d, other %0d, APB %0d, model %0d", output_errors,
             level_errors, errors - output_errors, apb.errors, model.errors);
    cover_report();
  endfunction

  // cover lines are name and count pairs, as the coverage summary reads them
  function void cover_report();
    $display("cover: tt_port_worst %0d tt_close_spacing %0d tt_fifo_full %0d tt_busy_veto %0d tt_suppressed %0d",
             model.cover_port_worst, model.cover_close_spacing, model.cover_fifo_full, model.cover_busy_veto,
             model.cover_suppressed);
    $display("cover: tt_forced %0d tt_retire_decision %0d tt_retire_time %0d tt_late_map %0d tt_span_map %0d",
             model.cover_forced, model.cover_retire_decision, model.cover_retire_time, model.cover_late_map,
             model.cover_span_map);
    $display("cover: tt_hold %0d tt_bcid_wrap %0d tt_count_saturation %0d tt_open_at_decision %0d",
             model.cover_hold, model.cover_bcid_wrap, model.cover_count_saturation, model.cover_open_at_decision);
  endfunction
endclass
