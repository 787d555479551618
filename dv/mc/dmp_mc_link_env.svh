// =============================================================================
// dmp_mc_link_env.svh : uplink sink, channel, DAQ receiver and link model
// =============================================================================

class dmp_mc_link;
  dmp_mc_link_rng               rng;
  dmp_mc_link_settings          settings;
  dmp_mc_link_model             model;
  dmp_mc_link_channel           channel;
  dmp_mc_link_sink              sink;
  dmp_mc_link_receiver          receiver;
  mailbox #(dmp_mc_pkg::word_t) delivered;

  // inputs of the design for the cycle that begins
  bit                ready;
  bit                ret_valid;
  bit [31:0]         ret_data;
  bit                ret_error;
  dmp_mc_link_return ret_word;

  longint            cycle_out;
  longint            last_word_cycle;
  int                errors;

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
    errors++;
    if (errors <= 20) $display("ERROR link: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle
  // ---------------------------------------------------------------------------
  // Return words that come due in reset reach the port and are lost there.
  function void drive(longint cycle, bit rst_n);
    ready     = sink.drive(cycle);
    ret_word  = channel.port(cycle);
    ret_valid = ret_word != null;
    if (ret_valid) begin
      ret_data  = ret_word.word;
      ret_error = ret_word.error;
    end else begin
      ret_data  = 32'(rng.next());
      ret_error = rng.next() >= 64'hC000_0000_0000_0000;
    end
  endfunction

  function void sample(longint cycle, bit rst_n, logic valid, logic [31:0] data, logic first,
                       logic last);
    if (!rst_n) begin
      model.reset();
      settings.reset();
      cycle_out = 0;
      sink.sample(cycle, rst_n, valid, data, first, last);
      receiver.step(cycle);
      return;
    end
    cycle_out++;
    sink.sample(cycle, rst_n, valid, data, first, last);
    if (valid === 1'b1 && ready) last_word_cycle = cycle;
    if (ret_word != null) model.return_word(cycle, ret_word.word, ret_word.error);
    model.tick(cycle);
    receiver.step(cycle);
  endfunction

  // a write answered without o_pslverr
  function void written(int unsigned addr, int unsigned data);
    settings.written(addr, data);
    model.written(addr, data);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // nothing on the wire, in the channel or unacknowledged
  function bit idle(longint cycle);
    return sink.current == null && channel.quiet() && model.unacked() == 0 &&
           receiver.unacked_deliveries == 0 && cycle - last_word_cycle > 16;
  endfunction

  function int error_count();
    return errors + sink.errors + model.errors + receiver.errors;
  endfunction

  function void report();
    sink.report("link");
    channel.report("link");
    receiver.report("link");
    model.report("link");
    $display("cover: mc_link_nak_in_replay %0d mc_link_ack_in_replay %0d mc_link_timeout_rewind %0d",
             model.cover_nak_in_replay, model.cover_ack_in_replay, model.cover_timeout_rewind);
    $display("cover: mc_link_restart_repeat %0d mc_link_window_full %0d mc_link_link_fail %0d",
             model.cover_restart_repeat, model.cover_window_full, model.cover_link_fail);
    $display("cover: mc_link_return_ignored %0d mc_link_return_bad %0d mc_link_cut_frame %0d",
             model.cover_return_ignored, model.cover_return_bad, sink.cut_frames);
  endfunction
endclass
