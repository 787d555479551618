// =============================================================================
// dmp_mc_uplink.svh : uplink end of the environment, and a plain DAQ end
// =============================================================================

// The environment drives the serializer and return ports through this class
// and reads the delivered payload words from its mailbox. restart_marks holds
// the count of words delivered before each RESTART frame.
virtual class dmp_mc_uplink_end;
  mailbox #(dmp_mc_pkg::word_t) delivered;
  longint                       restart_marks[$];

  // i_ready and the return port, for the cycle that begins
  pure virtual function void drive(virtual dmp_mc_if vif, longint cycle, bit rst_n);
  // the ports at the end of the cycle
  pure virtual function void sample(virtual dmp_mc_if vif, longint cycle, bit rst_n);
  // a register write answered without o_pslverr, in force from the next cycle
  pure virtual function void written(longint cycle, int unsigned addr, int unsigned data);
  // a read of STATUS or of LINK_COUNT[0] to [5]; x is the last cycle it counts
  pure virtual function void read_answered(longint x, int unsigned addr, int unsigned data);
  // serializer held low from a cycle on, for a number of cycles
  pure virtual function void hold_ready(longint from_cycle, longint cycles);
  pure virtual function void set_ready_pm(int ready_pm);
  // a return word of the test's own at the port in cycle due
  virtual function void inject_return(bit [31:0] word, bit error, longint due);
    $display("ERROR uplink: this DAQ end cannot place a return word");
  endfunction
  // frame corruption and return word loss in 1,000,000, and the round trip;
  // 0 where the end has no such channel
  virtual function bit set_channel(int frame_corrupt_ppm, int return_loss_ppm, int round_trip);
    return 1'b0;
  endfunction
  // nothing left in flight, every frame sent acknowledged
  pure virtual function bit quiet(longint cycle);
  pure virtual function int errors();
  pure virtual function void report();
endclass

// -----------------------------------------------------------------------------
// Plain DAQ end
// -----------------------------------------------------------------------------
// Delivers every complete data frame in SEQ order, acknowledges each frame
// and every RESTART frame after a fixed delay, and corrupts nothing.
class dmp_mc_daq_plain extends dmp_mc_uplink_end;
  dmp_mc_rng rng;
  int        ready_pm = 1000;
  int        delay    = 40;
  longint    low_from = -1;
  longint    low_until = -1;
  bit        ready;

  bit [31:0] words[$];
  bit        in_frame;
  int        expected = 1;
  longint    words_delivered;
  longint    frames_delivered;
  longint    frames_other;
  bit [31:0] returns[$];
  longint    return_due[$];
  bit [31:0] injected[$];
  bit        injected_error[$];
  longint    injected_due[$];
  longint    frames_acknowledged;
  int        failures;

  function new(dmp_mc_rng rng);
    this.rng  = rng;
    delivered = new();
  endfunction

  function bit [7:0] crc8(bit [23:0] data);
    bit [7:0] crc;
    crc = 8'h00;
    for (int i = 23; i >= 0; i--) begin
      bit feedback;
      feedback = crc[7] ^ data[i];
      crc      = crc << 1;
      if (feedback) crc ^= 8'h07;
    end
    return crc;
  endfunction

  function void answer(bit [1:0] kind, int seq, longint cycle);
    bit [31:0] word;
    word        = '0;
    word[31:30] = kind;
    word[15:8]  = 8'(seq);
    word[7:0]   = crc8(word[31:8]);
    returns.push_back(word);
    return_due.push_back(cycle + delay);
  endfunction

  virtual function void drive(virtual dmp_mc_if vif, longint cycle, bit rst_n);
    if (cycle >= low_from && cycle < low_until) ready = 1'b0;
    else ready = rng.range(0, 999) < ready_pm;
    vif.up_ready  = ready;
    vif.ret_valid = 1'b0;
    vif.ret_error = 1'b0;
    vif.ret_data  = 32'(rng.next());
    if (injected.size() > 0 && injected_due[0] <= cycle) begin
      vif.ret_valid = 1'b1;
      vif.ret_data  = injected.pop_front();
      vif.ret_error = injected_error.pop_front();
      void'(injected_due.pop_front());
    end else if (returns.size() > 0 && return_due[0] <= cycle) begin
      vif.ret_valid = 1'b1;
      vif.ret_data  = returns.pop_front();
      void'(return_due.pop_front());
    end
  endfunction

  virtual function void sample(virtual dmp_mc_if vif, longint cycle, bit rst_n);
    if (!rst_n) begin
      in_frame = 1'b0;
      words    = {};
      return;
    end
    if (vif.up_valid !== 1'b1 || !ready) return;
    if (vif.up_first === 1'b1) begin
      in_frame = 1'b1;
      words    = {};
    end
    if (!in_frame) return;
    words.push_back(vif.up_data);
    if (vif.up_last === 1'b1) begin
      in_frame = 1'b0;
      frame_in(cycle);
    end
  endfunction

  function void frame_in(longint cycle);
    int seq;
    if (words.size() < 2) return;
    seq = int'(words[0][7:0]);
    if (words[0][27]) begin
      restart_marks.push_back(words_delivered);
      expected = 1;
      answer(2'd2, 0, cycle);
      return;
    end
    if (seq != expected) begin
      frames_other++;
      answer(2'd0, (expected + 255) % 256, cycle);
      return;
    end
    for (int i = 1; i < words.size() - 1; i++) void'(delivered.try_put(words[i]));
    words_delivered += words.size() - 2;
    frames_delivered++;
    answer(2'd0, seq, cycle);
    expected = (expected + 1) % 256;
  endfunction

  virtual function void written(longint cycle, int unsigned addr, int unsigned data);
  endfunction

  virtual function void read_answered(longint x, int unsigned addr, int unsigned data);
  endfunction

  virtual function void hold_ready(longint from_cycle, longint cycles);
    low_from  = from_cycle;
    low_until = from_cycle + cycles;
  endfunction

  virtual function void set_ready_pm(int ready_pm);
    this.ready_pm = ready_pm;
  endfunction

  virtual function void inject_return(bit [31:0] word, bit error, longint due);
    injected.push_back(word);
    injected_error.push_back(error);
    injected_due.push_back(due);
  endfunction

  virtual function bit set_channel(int frame_corrupt_ppm, int return_loss_ppm, int round_trip);
    return frame_corrupt_ppm == 0 && return_loss_ppm == 0;
  endfunction

  virtual function bit quiet(longint cycle);
    return returns.size() == 0 && injected.size() == 0 && !in_frame;
  endfunction

  virtual function int errors();
    return failures;
  endfunction

  virtual function void report();
    $display("daq: frames delivered %0d, others %0d, words %0d, restarts %0d", frames_delivered, frames_other,
             words_delivered, restart_marks.size());
  endfunction
endclass
