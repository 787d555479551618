// =============================================================================
// dmp_cf_env.svh : environment, per-cycle stepping and common test tasks
// =============================================================================

class dmp_cf_env;
  virtual dmp_cf_if  vif;
  dmp_cf_rng         rng;
  dmp_cf_model       model;
  dmp_cf_scoreboard  sb;
  dmp_cf_source      source;
  dmp_cf_sink        sink;
  dmp_cf_apb         apb;

  longint cycle = -1;

  // reset control
  longint reset_from = 0;
  longint reset_to   = 8;
  bit     rst_n;
  longint cycle_out;
  longint resets;
  longint resets_in_load;

  // CTRL in force, and a write answered in this cycle
  bit [31:0] ctrl_now = CF_CTRL_RESET;
  bit [31:0] ctrl_next;
  bit        ctrl_due;
  longint    ctrl_writes;
  longint    ctrl_applied_cycle = -1;

  // loads against CTRL writes
  longint    load_open_cycle;
  bit        load_counted;
  longint    opened_at_answer;
  longint    opened_after_answer;
  longint    writes_in_load;

  // input port
  bit        ready_at_drive;
  longint    in_words;
  longint    first_in_cycle = -1;
  longint    last_in_cycle;
  longint    last_transfer_cycle = -1;
  bit [31:0] last_transfer_data;
  bit        last_transfer_ctrl;
  bit [31:0] last_transfer_ctrl_value;
  longint    stall_cycles;

  // register reads under traffic
  longint    count_first[CF_NUM_COUNTERS];
  longint    count_second[CF_NUM_COUNTERS];
  bit        strict_counter_reads;
  longint    counter_reads_checked;
  longint    counter_reads_unchecked;
  longint    clears_with_step;
  int        cleared_field = -1;

  longint    drain_limit = 200000;
  int        errors;

  function new(virtual dmp_cf_if vif, longint seed);
    this.vif = vif;
    rng      = new(seed);
    model    = new();
    sb       = new(model);
    source   = new(rng);
    sink     = new(rng, sb);
    apb      = new(rng);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR env: cycle %0d: %s", cycle, msg);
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

    // o_ready is read before the inputs change, to show it does not follow them
    ready_at_drive = vif.in_ready;
    source.drive(vif, cycle);
    sink.drive(vif, cycle);
    apb.drive(vif, cycle, rst_n);
  endfunction

  function void sample();
    dmp_cf_apb_request answered;

    if (!rst_n) begin
      if (cycle_out > 0 || cycle == 0) begin
        resets++;
        if (model.load_open()) resets_in_load++;
        sb.reset();
      end
      cycle_out = 0;
      ctrl_now  = CF_CTRL_RESET;
      ctrl_due  = 1'b0;
      if (vif.in_ready !== 1'b0) fail("o_ready high in reset");
      void'(apb.sample(vif, cycle, rst_n));
      sink.sample(vif, cycle, cycle_out);
      return;
    end
    cycle_out++;

    // register answers, before the counter steps of this cycle
    answered = apb.sample(vif, cycle, rst_n);
    if (answered != null) register_answered(answered);

    // input port
    // the first cycle after reset is left out, because o_ready follows i_rst_n
    if (cycle_out > 1 && vif.in_ready !== ready_at_drive) fail("o_ready changed with the inputs of its cycle");
    if ($isunknown(vif.in_ready)) fail("o_ready is unknown");
    if (vif.in_valid && vif.in_ready === 1'b1) begin
      if (!vif.in_ctrl) loads_against_writes();
      sb.word_in(cycle, vif.in_data, vif.in_ctrl, ctrl_now);
      source.transferred();
      last_transfer_cycle      = cycle;
      last_transfer_data       = vif.in_data;
      last_transfer_ctrl       = vif.in_ctrl;
      last_transfer_ctrl_value = ctrl_now;
      if (!(vif.in_ctrl && vif.in_data[31:30] == TYPE_IDLE)) begin
        in_words++;
        if (first_in_cycle < 0) first_in_cycle = cycle;
        last_in_cycle = cycle;
      end
    end else if (vif.in_valid) begin
      model.step(CNT_STALLS);
      stall_cycles++;
    end

    sink.sample(vif, cycle, cycle_out);

    // A counter read leaves out the events of the last two access cycles. A
    // step in the second cycle makes the two readings of that rule differ,
    // so such reads are checked only in the strict test.
    if (apb.state == dmp_cf_apb::APB_ACCESS && apb.access_cycles == 1) count_first = model.count;
    if (apb.state == dmp_cf_apb::APB_ACCESS && apb.access_cycles == 2) count_second = model.count;
    if (cleared_field >= 0 && model.count[cleared_field] > 0) clears_with_step++;
    cleared_field = -1;

    if (ctrl_due) begin
      ctrl_now           = ctrl_next;
      ctrl_due           = 1'b0;
      ctrl_applied_cycle = cycle;
    end
  endfunction

  function void loads_against_writes();
    if (!model.load_open()) begin
      load_open_cycle = cycle;
      load_counted    = 1'b0;
      if (ctrl_due) opened_at_answer++;
      if (ctrl_applied_cycle == cycle - 1 && ctrl_applied_cycle >= 0) opened_after_answer++;
    end else if (!load_counted && ctrl_applied_cycle >= load_open_cycle) begin
      writes_in_load++;
      load_counted = 1'b1;
    end
  endfunction

  function bit refused(bit write, int unsigned addr, int unsigned wdata);
    if (addr == CF_ADDR_ID || addr == CF_ADDR_STATUS) return 1'b0;
    if (addr == CF_ADDR_CTRL) return write && wdata[15:8] > CF_FINE_MAX;
    if (addr >= CF_ADDR_COUNT && addr < count_addr(CF_NUM_COUNTERS) && addr % 4 == 0) return 1'b0;
    return 1'b1;
  endfunction

  function void register_answered(dmp_cf_apb_request request);
    bit expect_error;
    expect_error = refused(request.write, request.addr, request.wdata);
    if (request.slverr != expect_error)
      fail($sformatf("%s of %05h (data %08h) answered with o_pslverr %0b", request.write ? "write" : "read",
                     request.addr, request.wdata, request.slverr));
    if (!request.write && !expect_error) read_answered(request);
    if (!request.write || expect_error) return;
    if (request.addr == CF_ADDR_CTRL) begin
      ctrl_next = request.wdata & CF_CTRL_MASK;
      ctrl_due  = 1'b1;
      ctrl_writes++;
    end else if (request.addr >= CF_ADDR_COUNT && request.addr < count_addr(CF_NUM_COUNTERS)) begin
      cleared_field = (request.addr - CF_ADDR_COUNT) / 4;
      model.clear(cleared_field);
    end
  endfunction

  // PIECES and LOADS_CUT step inside the block, so they are checked only when quiet
  function void read_answered(dmp_cf_apb_request request);
    int field;
    if ($isunknown(vif.prdata)) fail($sformatf("read of %05h returns unknown bits", request.addr));
    case (request.addr)
      CF_ADDR_ID:
        if (request.rdata != CF_ID) fail($sformatf("ID reads %08h", request.rdata));
      CF_ADDR_CTRL:
        if (request.rdata != ctrl_now) fail($sformatf("CTRL reads %08h, %08h in force", request.rdata, ctrl_now));
      CF_ADDR_STATUS: begin
        if ((request.rdata & ~32'h001F_0131) != 0 || request.rdata[5:4] > 3 ||
            request.rdata[20:16] > CF_HEADER_DEPTH)
          fail($sformatf("STATUS reads %08h", request.rdata));
      end
      default: begin
        field = (request.addr - CF_ADDR_COUNT) / 4;
        if (field == CNT_PIECES || field == CNT_LOADS_CUT) begin
        end else if (strict_counter_reads || count_first[field] == count_second[field]) begin
          counter_reads_checked++;
          if (longint'(request.rdata) != count_first[field])
            fail($sformatf("COUNT[%0d] %s set up in cycle %0d reads %0d, %0d with the events up to access cycle 1 (%0d with cycle 2)",
                           field, counter_name(field), request.setup_cycle, request.rdata, count_first[field],
                           count_second[field]));
        end else begin
          counter_reads_unchecked++;
        end
      end
    endcase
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

  task wait_source();
    while (source.busy()) wait_cycles(1);
  endtask

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task wait_done(dmp_cf_apb_request request);
    while (!request.done) wait_cycles(1);
  endtask

  task write(int unsigned addr, int unsigned data, output bit slverr);
    dmp_cf_apb_request request;
    request = apb.post(1'b1, addr, data);
    wait_done(request);
    slverr = request.slverr;
  endtask

  task read(int unsigned addr, output int unsigned data, output bit slverr);
    dmp_cf_apb_request request;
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

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  // The source must have ended on a header or an idle word, so that every
  // load is closed.
  task drain();
    longint start;
    wait_source();
    sink.stall_until = -1;
    start = cycle;
    while (!(model.expected.size() == 0 && !apb.busy() && cycle - sink.last_word_cycle >= 64 &&
             cycle - start >= 64)) begin
      if (cycle - start > drain_limit) begin
        fail($sformatf("%0d expected words not sent %0d cycles after the input stopped",
                       model.expected.size(), drain_limit));
        return;
      end
      wait_cycles(8);
    end
  endtask

  task check_registers();
    int unsigned value;
    bit          slverr;
    read_check(CF_ADDR_STATUS, 0, "STATUS");
    read_check(CF_ADDR_CTRL, ctrl_now, "CTRL");
    for (int f = 0; f < CF_NUM_COUNTERS; f++) begin
      read(count_addr(f), value, slverr);
      if (longint'(value) != model.count[f])
        fail($sformatf("COUNT[%0d] %s reads %0d, %0d expected", f, counter_name(f), value, model.count[f]));
    end
  endtask

  function int env_errors();
    return errors + sink.errors + apb.errors;
  endfunction

  function void report();
    $display("env: cycles %0d, input words %0d (records %0d, headers %0d, idles %0d), stall cycles %0d",
             cycle, sb.in_records + sb.in_headers + sb.in_idles, sb.in_records, sb.in_headers, sb.in_idles,
             stall_cycles);
    $display("env: output words %0d (records %0d, clusters %0d, headers %0d), idles %0d, longest hold %0d",
             sink.words, sb.out_records, sb.out_clusters, sb.out_headers, sink.idles, sink.longest_hold);
    $display("env: loads %0d, fallbacks %0d, repeated entries %0d, split clusters %0d, longest piece %0d",
             model.loads, model.pieces_fallen_back, model.repeated_entries, model.split_clusters,
             model.longest_piece);
    // cover lines are name and count pairs, as the coverage summary reads them
    $display("cover: cf_open_at_ctrl_answer %0d cf_open_after_ctrl_answer %0d cf_ctrl_write_in_load %0d",
             opened_at_answer, opened_after_answer, writes_in_load);
    $display("cover: cf_counter_reads_checked %0d cf_counter_reads_unchecked %0d cf_clear_with_step %0d",
             counter_reads_checked, counter_reads_unchecked, clears_with_step);
    $display("cover: cf_fallback_piece %0d cf_repeated_group %0d cf_frame_overflow %0d cf_reset_in_load %0d",
             model.pieces_fallen_back, model.repeated_entries, model.split_clusters, resets_in_load);
    $display("env: spans checked %0d, dropped by reset %0d, resets %0d, CTRL writes %0d, APB reads %0d writes %0d refused %0d",
             sb.spans_checked, sb.spans_dropped, resets, ctrl_writes, apb.reads, apb.writes, apb.refused);
  endfunction

  function int lossless_target(longint records_limit);
    bit    met;
    string verdict;
    met     = sb.lossless_errors == 0 && sb.records_checked >= records_limit && sb.errors == 0;
    verdict = met ? "MET" : "MISSED";
    $display("TARGET Lossless: %0d errors over %0d records in %0d spans (limit 0 errors, %0d records) %s",
             sb.errors, sb.records_checked, sb.spans_checked, records_limit,
             verdict);
    return met ? 0 : 1;
  endfunction
endclass
