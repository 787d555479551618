// =============================================================================
// dmp_env_sink.svh : serializer model with backpressure and stream checks
// =============================================================================

class dmp_sink;
  dmp_env_cfg    cfg;
  dmp_rng        rng;
  dmp_scoreboard sb;

  // backpressure
  int     ready_low_pm;
  longint stall_from  = -1;
  longint stall_until = -1;
  bit     ready;

  // state of the cycle before
  bit        prev_active;
  bit        prev_valid;
  bit        prev_ready;
  bit [31:0] prev_data;
  bit        prev_ctrl;
  bit        prev_first;

  // beat pairing, small build
  bit        have_high;
  bit [15:0] high_half;
  bit        high_ctrl;

  // statistics and cover points
  longint last_word_cycle = 0;
  longint words;
  longint records;
  longint headers;
  longint idles;
  longint record_errors;
  longint fine_first;
  longint fine_last;
  longint fine_late;
  longint hold_run;
  longint longest_hold;
  longint split_by_reset;
  longint trigger_headers;
  longint timeout_headers;
  longint overflow_headers;
  int     errors;
  bit     trace;

  // first accepted header of a watched type and trigger ID
  bit        watch_on;
  bit [1:0]  watch_type = 2'd2;
  bit [7:0]  watch_id;
  longint    watch_seen = -1;

  function new(dmp_env_cfg cfg, dmp_rng rng, dmp_scoreboard sb);
    this.cfg          = cfg;
    this.rng          = rng;
    this.sb           = sb;
    this.ready_low_pm = cfg.ready_low_pm;
    this.trace        = $test$plusargs("trace");
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR sink: cycle %0d: %s", cycle, msg);
  endfunction

  function void stall(longint from_cycle, longint cycles);
    stall_from  = from_cycle;
    stall_until = from_cycle + cycles;
    sb.add_stall(from_cycle, cycles);
  endfunction

  // ---------------------------------------------------------------------------
  // Ready
  // ---------------------------------------------------------------------------
  function void drive_ready(virtual dmp_eoc_if vif, longint cycle, bit rst_n);
    if (!rst_n) ready = 1'b0;
    else if (cycle >= stall_from && cycle < stall_until) ready = 1'b0;
    else ready = !rng.chance(ready_low_pm);
    vif.ready = ready;
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------
  function void reset_seen();
    if (have_high) split_by_reset++;
    have_high   = 1'b0;
    prev_active = 1'b0;
    prev_valid  = 1'b0;
  endfunction

  // cycle: the cycle whose outputs are being sampled. valid_due: o_valid
  // must be high in this cycle. valid_low: o_valid must be low.
  function void sample(virtual dmp_eoc_if vif, longint cycle, bit rst_n, bit valid_due, bit valid_low);
    bit [31:0] data;

    if (valid_low && vif.valid !== 1'b0) fail(cycle, "o_valid is not low in reset");
    if (!rst_n) begin
      reset_seen();
      return;
    end

    if ($isunknown(vif.valid)) fail(cycle, "o_valid is unknown");
    if (valid_due && vif.valid !== 1'b1) fail(cycle, "o_valid is low out of reset");
    data = cfg.small_build ? {16'h0, vif.data[15:0]} : vif.data;
    if (vif.valid === 1'b1) begin
      if ($isunknown(data) || $isunknown(vif.ctrl) || $isunknown(vif.first))
        fail(cycle, "output word is unknown");
      if (!cfg.small_build && vif.first !== 1'b1) fail(cycle, "o_first is low in the large build");
    end

    // hold rule
    if (prev_active && prev_valid && !prev_ready) begin
      if (vif.valid !== 1'b1) fail(cycle, "o_valid dropped while not accepted");
      else if (data !== prev_data || vif.ctrl !== prev_ctrl || vif.first !== prev_first)
        fail(cycle, $sformatf("output changed while not accepted: %08h/%0b/%0b -> %08h/%0b/%0b",
                              prev_data, prev_ctrl, prev_first, data, vif.ctrl, vif.first));
      hold_run++;
      if (hold_run > longest_hold) longest_hold = hold_run;
    end else begin
      hold_run = 0;
    end

    if (vif.valid === 1'b1 && ready) beat(cycle, data, vif.ctrl, vif.first);

    prev_active = 1'b1;
    prev_valid  = (vif.valid === 1'b1);
    prev_ready  = ready;
    prev_data   = data;
    prev_ctrl   = vif.ctrl;
    prev_first  = vif.first;
  endfunction

  function void beat(longint cycle, bit [31:0] data, bit ctrl, bit first);
    if (!cfg.small_build) begin
      word(cycle, data, ctrl);
      return;
    end
    if (first) begin
      if (have_high) fail(cycle, "first beat without the second beat of the word before");
      have_high = 1'b1;
      high_half = data[15:0];
      high_ctrl = ctrl;
    end else begin
      if (!have_high) begin
        fail(cycle, "second beat without a first beat");
        return;
      end
      if (ctrl != high_ctrl) fail(cycle, "o_ctrl differs between the beats of a word");
      have_high = 1'b0;
      word(cycle, {high_half, data[15:0]}, high_ctrl);
    end
  endfunction

  function void word(longint cycle, bit [31:0] data, bit ctrl);
    int fine;

    if (ctrl && data == 0) begin
      idles++;
      return;
    end
    words++;
    last_word_cycle = cycle;
    if (trace) $display("trace: cycle %0d %s", cycle, decode_word(data, ctrl));
    if (ctrl) begin
      headers++;
      if (data[31:30] == 2'd2) trigger_headers++;
      if (data[31:30] == 2'd3) timeout_headers++;
      if (data[0]) overflow_headers++;
      if (watch_on && watch_seen < 0 && data[31:30] == watch_type && data[17:10] == watch_id) watch_seen = cycle;
    end else begin
      records++;
      fine = data[8:1];
      if (data[0]) record_errors++;
      if (fine == 0) fine_first++;
      if (fine == BINS_PER_BC - 1) fine_last++;
      if (fine >= 160 && fine < BINS_PER_BC - 1) fine_late++;
    end
    sb.dut_word(cycle, data, ctrl);
  endfunction
endclass
