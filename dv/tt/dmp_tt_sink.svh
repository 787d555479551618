// =============================================================================
// dmp_tt_sink.svh : record port ready and DAQ busy sources
// =============================================================================

class dmp_tt_sink;
  dmp_tt_rng rng;
  int        ready_pm = 900;
  longint    stall_from = -1;
  longint    stall_to   = -1;
  bit        ready;

  function new(dmp_tt_rng rng);
    this.rng = rng;
  endfunction

  function void stall(longint from_cycle, longint to_cycle);
    stall_from = from_cycle;
    stall_to   = to_cycle;
  endfunction

  function bit drive(longint cycle);
    if (cycle >= stall_from && cycle < stall_to) ready = 1'b0;
    else ready = rng.chance(ready_pm);
    return ready;
  endfunction
endclass

class dmp_tt_busy_source;
  dmp_tt_rng rng;
  // chance per cycle of a busy period starting, and its length
  int        start_ppm = 0;
  int        length_max = 200;
  longint    busy_until = -1;
  bit        forced[longint];
  bit        busy;
  longint    busy_cycles;

  function new(dmp_tt_rng rng);
    this.rng = rng;
  endfunction

  function void force_level(longint cycle, bit level);
    forced[cycle] = level;
  endfunction

  function bit drive(longint cycle);
    if (forced.exists(cycle)) begin
      busy = forced[cycle];
      forced.delete(cycle);
    end else begin
      if (busy_until < cycle && rng.chance_ppm(start_ppm)) busy_until = cycle + rng.range(1, length_max);
      busy = busy_until >= cycle;
    end
    if (busy) busy_cycles++;
    return busy;
  endfunction
endclass
