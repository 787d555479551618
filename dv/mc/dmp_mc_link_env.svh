// =============================================================================
// dmp_mc_link_env.svh : uplink sink, channel, DAQ receiver and link model
// =============================================================================

class dmp_mc_link extends dmp_mc_uplink_end;
  // Reads are checked this long after their cycle, once every step they may
  // count is known. STATUS is checked only this long after any step.
  localparam int     STEADY_CYCLES = 64;

  dmp_mc_link_rng      rng;
  dmp_mc_link_settings settings;
  dmp_mc_link_model    model;
  dmp_mc_link_channel  channel;
  dmp_mc_link_sink     sink;
  dmp_mc_link_receiver receiver;

  // inputs of the design for the cycle that begins
  bit                ready;
  dmp_mc_link_return ret_word;

  longint            cycle_out;
  longint            last_word_cycle;
  longint            reads_checked;
  longint            reads_unchecked;
  longint            counts_exact;
  longint            counts_bounded;

  // reads waiting until the cycles after them are known, STATUS and
  // counters apart
  longint            read_x[$];
  int unsigned       read_addr[$];
  int unsigned       read_data[$];
  longint            count_x[$];
  int unsigned       count_addr[$];
  int unsigned       count_data[$];
  int                failures;

  function new(longint seed);
    rng       = new(seed);
    settings  = new();
    model     = new(settings);
    channel   = new(rng);
    sink      = new(rng, settings, model, channel);
    receiver  = new(channel);
    delivered = receiver.delivered;
    if (!link_crc_self_check()) fail(0, "the testbench CRCs miss their check values");
  endfunction

  function void fail(longint cycle, string msg);
    failures++;
    if (failures <= 20) $display("ERROR link: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle
  // ---------------------------------------------------------------------------
  // Return words that come due in reset reach the port and are lost there.
  virtual function void drive(virtual dmp_mc_if vif, longint cycle, bit rst_n);
    ready         = sink.drive(cycle);
    ret_word      = channel.port(cycle);
    vif.up_ready  = ready;
    vif.ret_valid = ret_word != null;
    if (ret_word != null) begin
      vif.ret_data  = ret_word.word;
      vif.ret_error = ret_word.error;
    end else begin
      vif.ret_data  = 32'(rng.next());
      vif.ret_error = rng.next() >= 64'hC000_0000_0000_0000;
    end
  endfunction

  virtual function void sample(virtual dmp_mc_if vif, longint cycle, bit rst_n);
    if (!rst_n) begin
      model.reset();
      settings.reset();
      cycle_out = 0;
      read_x.delete();
      read_addr.delete();
      read_data.delete();
      count_x.delete();
      count_addr.delete();
      count_data.delete();
    end else begin
      cycle_out++;
    end
    sink.sample(cycle, rst_n, vif.up_valid, vif.up_data, vif.up_first, vif.up_last);
    if (rst_n) begin
      if (vif.up_valid === 1'b1 && ready) last_word_cycle = cycle;
      if (ret_word != null) model.return_word(cycle, ret_word.word, ret_word.error);
      model.tick(cycle);
    end
    receiver.step(cycle);
    while (read_x.size() > 0 && read_x[0] + STEADY_CYCLES <= cycle) begin
      check_read(read_x[0], read_addr[0], read_data[0]);
      void'(read_x.pop_front());
      void'(read_addr.pop_front());
      void'(read_data.pop_front());
    end
    while (count_x.size() > 0 && count_x[0] + STEADY_CYCLES <= cycle && output_moved(count_x[0])) begin
      check_count(count_x[0], count_addr[0], count_data[0]);
      void'(count_x.pop_front());
      void'(count_addr.pop_front());
      void'(count_data.pop_front());
    end
    while (restart_marks.size() < receiver.restart_marks.size())
      restart_marks.push_back(receiver.restart_marks[restart_marks.size()]);
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  virtual function void written(longint cycle, int unsigned addr, int unsigned data);
    settings.written(addr, data);
    model.written(cycle, addr, data);
  endfunction

  // A frame read by cycle x is offered before the output next stands empty
  // or offers a CRC word more than the read lead after x.
  function bit output_moved(longint x);
    longint busy_from;
    busy_from = sink.last_crc_offer > sink.last_low_cycle ? sink.last_crc_offer : sink.last_low_cycle;
    return busy_from > x + dmp_mc_link_model::OFFER_LEAD;
  endfunction

  // Counters are checked in every cycle against the steps each read may
  // count. STATUS is checked when the link has been still around the read,
  // and a read in the first cycles after reset is left out.
  virtual function void read_answered(longint x, int unsigned addr, int unsigned data);
    if (addr >= LINK_ADDR_COUNT && addr < LINK_ADDR_COUNT + 4 * (LINK_COUNTERS - 1)) begin
      count_x.push_back(x);
      count_addr.push_back(addr);
      count_data.push_back(data);
      return;
    end
    read_x.push_back(x);
    read_addr.push_back(addr);
    read_data.push_back(data);
  endfunction

  function void check_count(longint x, int unsigned addr, int unsigned data);
    int     field;
    longint sure;
    longint possible;
    field = (addr - LINK_ADDR_COUNT) / 4;
    model.history[field].bounds(x, null, sure, possible);
    if (sure == possible) counts_exact++;
    else counts_bounded++;
    if (longint'(data) < sure || longint'(data) > possible)
      fail(x, $sformatf("LINK_COUNT %s reads %0d, %0d to %0d counted by this read", link_counter_name(field), data,
                        sure, possible));
  endfunction

  function void check_read(longint x, int unsigned addr, int unsigned data);
    if (!model.steady(x, STEADY_CYCLES) || cycle_out < 2 * STEADY_CYCLES) begin
      reads_unchecked++;
      return;
    end
    reads_checked++;
    if (addr == LINK_ADDR_STATUS) begin
      if (model.status_wrong(data))
        fail(x, $sformatf("STATUS reads %08h, LINK_FAIL %0d..%0d and LINK_UP %0d..%0d expected", data,
                          model.fail_lo, model.fail_hi, model.up_lo, model.up_hi));
      if (int'(data[21:16]) != model.unacked() && sink.current == null && !sink.header_seen)
        fail(x, $sformatf("STATUS.UNACKED reads %0d, %0d frames sent and unacknowledged", data[21:16],
                          model.unacked()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Settings of the serializer
  // ---------------------------------------------------------------------------
  virtual function void hold_ready(longint from_cycle, longint cycles);
    sink.hold_low(from_cycle, cycles);
  endfunction

  virtual function void set_ready_pm(int ready_pm);
    sink.ready_pm = ready_pm;
  endfunction

  // ---------------------------------------------------------------------------
  // Channel
  // ---------------------------------------------------------------------------
  virtual function void inject_return(bit [31:0] word, bit error, longint due);
    channel.inject(word, error, due);
  endfunction

  virtual function bit set_channel(int frame_corrupt_ppm, int return_loss_ppm, int round_trip);
    channel.frame_corrupt_ppm = frame_corrupt_ppm;
    channel.return_drop_ppm   = return_loss_ppm;
    channel.forward_delay     = round_trip / 2;
    channel.return_delay      = round_trip - round_trip / 2;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // nothing on the wire, in the channel or unacknowledged
  virtual function bit quiet(longint cycle);
    return sink.current == null && !sink.header_seen && channel.quiet() && model.unacked() == 0 &&
           receiver.unacked_deliveries == 0 && cycle - last_word_cycle > 16;
  endfunction

  virtual function int errors();
    return failures + sink.errors + model.errors + receiver.errors;
  endfunction

  virtual function void report();
    sink.report("link");
    channel.report("link");
    receiver.report("link");
    model.report("link");
    $display("link: counter reads exact %0d, bounded %0d, STATUS reads checked %0d, left out while the link stepped %0d",
             counts_exact, counts_bounded, reads_checked, reads_unchecked);
    $display("cover: mc_link_nak_in_replay %0d mc_link_ack_in_replay %0d mc_link_timeout_rewind %0d",
             model.cover_nak_in_replay, model.cover_ack_in_replay, model.cover_timeout_rewind);
    $display("cover: mc_link_restart_repeat %0d mc_link_window_full %0d mc_link_link_fail %0d",
             model.cover_restart_repeat, model.cover_window_full, model.cover_link_fail);
    $display("cover: mc_link_return_ignored %0d mc_link_return_bad %0d mc_link_cut_frame %0d",
             model.cover_return_ignored, model.cover_return_bad, sink.cut_frames);
    $display("cover: mc_link_quiet_return %0d mc_link_restart_ack_up %0d mc_link_seq_wrap %0d",
             model.cover_quiet_return, model.cover_restart_ack_up, model.cover_seq_wrap);
  endfunction
endclass
