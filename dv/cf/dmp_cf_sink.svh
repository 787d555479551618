// =============================================================================
// dmp_cf_sink.svh : output link model with backpressure and stream checks
// =============================================================================

class dmp_cf_sink;
  dmp_cf_rng        rng;
  dmp_cf_scoreboard sb;

  // backpressure
  int        ready_low_pm = 100;
  longint    stall_from   = -1;
  longint    stall_until  = -1;
  bit        ready;

  // cycle before
  bit        prev_checked;
  bit        prev_valid;
  bit        prev_ready;
  bit [31:0] prev_data;
  bit [1:0]  prev_kind;

  // statistics
  longint    idles;
  longint    words;
  longint    ready_cycles;
  longint    last_word_cycle;
  longint    hold_run;
  longint    longest_hold;
  int        errors;

  function new(dmp_cf_rng rng, dmp_cf_scoreboard sb);
    this.rng = rng;
    this.sb  = sb;
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR sink: cycle %0d: %s", cycle, msg);
  endfunction

  function void stall(longint from_cycle, longint cycles);
    stall_from  = from_cycle;
    stall_until = from_cycle + cycles;
  endfunction

  function void drive(virtual dmp_cf_if vif, longint cycle);
    if (cycle >= stall_from && cycle < stall_until) ready = 1'b0;
    else ready = !(ready_low_pm > 0 && rng.chance(ready_low_pm));
    vif.out_ready = ready;
  endfunction

  // cycle_out: cycles out of reset including this one, 0 in reset
  function void sample(virtual dmp_cf_if vif, longint cycle, longint cycle_out);
    if (cycle_out == 0) begin
      if (vif.out_valid !== 1'b0) fail(cycle, "o_valid is not low in reset");
      prev_checked = 1'b0;
      return;
    end
    if (cycle_out == 1 && vif.out_valid !== 1'b0) fail(cycle, "o_valid is not low in the first cycle after reset");
    if (cycle_out >= 2 && vif.out_valid !== 1'b1) fail(cycle, "o_valid is not high");
    if (vif.out_valid === 1'b1 && ($isunknown(vif.out_data) || $isunknown(vif.out_kind)))
      fail(cycle, "output word is unknown");

    // hold rule
    if (prev_checked && prev_valid && !prev_ready) begin
      if (vif.out_data !== prev_data || vif.out_kind !== prev_kind)
        fail(cycle, $sformatf("output changed while not accepted: %s -> %s", word_text(prev_data, prev_kind),
                              word_text(vif.out_data, vif.out_kind)));
      hold_run++;
      if (hold_run > longest_hold) longest_hold = hold_run;
    end else begin
      hold_run = 0;
    end

    if (vif.out_valid === 1'b1 && ready) begin
      ready_cycles++;
      if (vif.out_kind === KIND_CONTROL && vif.out_data === 32'h0) begin
        idles++;
      end else begin
        words++;
        last_word_cycle = cycle;
        sb.word_out(cycle, vif.out_data, vif.out_kind);
      end
    end

    prev_checked = 1'b1;
    prev_valid   = (vif.out_valid === 1'b1);
    prev_ready   = ready;
    prev_data    = vif.out_data;
    prev_kind    = vif.out_kind;
  endfunction
endclass
