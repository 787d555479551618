// =============================================================================
// dmp_mc_chain_monitor.svh : EOC link check and idle runs inside readouts
// =============================================================================

class dmp_mc_chain_monitor;
  localparam int RUN_BINS = 8;

  int        link;
  int        window;
  int        idle_close;

  // words between the EOC port and the chip port
  bit [32:0] in_flight[$];
  longint    words_in;
  longint    words_out;

  // triggers not yet read out, in order
  bit [7:0]  pending_id[$];
  longint    pending_cycle[$];
  longint    trigger_cycle;

  // readout at the chip port
  bit        in_readout;
  bit [7:0]  readout_id;
  int        last_win;
  longint    idle_pending;
  longint    readout_from;
  longint    readout_last;

  // figures
  longint    readouts;
  longint    partial_readouts;
  longint    lone_timeouts;
  longint    crossings;
  longint    records;
  longint    headers;
  longint    idles;
  longint    idles_inside;
  longint    runs_inside;
  longint    longest_run;
  longint    longest_run_cycle = -1;
  bit [7:0]  longest_run_id;
  longint    longest_last_crossing;
  longint    run_count[RUN_BINS];
  longint    longest_readout;
  longint    longest_delay;
  longint    unmatched_readouts;
  longint    stream_headers;
  longint    other_words;
  int        errors;
  bit        quiet;

  function new(int link, int window, int idle_close);
    this.link       = link;
    this.window     = window;
    this.idle_close = idle_close;
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (!quiet && errors <= 20) $display("ERROR link %0d: cycle %0d: %s", link, cycle, msg);
  endfunction

  function void trigger(longint cycle, bit [7:0] id);
    pending_id.push_back(id);
    pending_cycle.push_back(cycle);
  endfunction

  // Triggers the EOC lost are passed over. Returns -1 for an ID never sent.
  function longint trigger_of(bit [7:0] id);
    while (pending_id.size() > 0) begin
      longint cycle;
      bit [7:0] next;
      next  = pending_id.pop_front();
      cycle = pending_cycle.pop_front();
      if (next == id) return cycle;
    end
    unmatched_readouts++;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Both ends of the link
  // ---------------------------------------------------------------------------
  function void word_in(bit [31:0] data, bit ctrl);
    in_flight.push_back({ctrl, data});
    words_in++;
  endfunction

  function void word_out(longint cycle, logic valid, logic [31:0] data, logic ctrl, logic error, logic locked);
    bit [32:0] sent;

    if (error !== 1'b0 || locked !== 1'b1)
      fail(cycle, $sformatf("chip port with error %b and locked %b", error, locked));
    if ($isunknown(valid)) fail(cycle, "chip port valid is unknown");
    if (valid !== 1'b1) return;
    if ($isunknown({ctrl, data})) begin
      fail(cycle, "chip port word is unknown");
      return;
    end

    words_out++;
    if (in_flight.size() == 0) begin
      fail(cycle, $sformatf("word %08h/%0b at the chip port was never sent by the EOC", data, ctrl));
      return;
    end
    sent = in_flight.pop_front();
    if (sent != {ctrl, data})
      fail(cycle, $sformatf("word %08h/%0b at the chip port, the EOC sent %08h/%0b", data, ctrl, sent[31:0], sent[32]));
    measure(cycle, data, ctrl);
  endfunction

  function void reset();
    in_flight = {};
    close_readout(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Readouts
  // ---------------------------------------------------------------------------
  // A readout runs from a trigger's first type-2 header to its last record or
  // crossing header. Idle words count as inside only once a later word of
  // the same readout follows them.
  function void measure(longint cycle, bit [31:0] data, bit ctrl);
    if (ctrl && data == 32'h0) begin
      idles++;
      if (in_readout) idle_pending++;
      return;
    end
    if (!ctrl) begin
      records++;
      if (in_readout) end_run(cycle);
      else other_words++;
      readout_last = cycle;
      return;
    end

    headers++;
    case (data[31:30])
      2'd2: begin
        crossings++;
        if (in_readout && data[17:10] == readout_id && int'(data[9:8]) == last_win + 1) begin
          end_run(cycle);
        end else begin
          close_readout(cycle);
          in_readout    = 1'b1;
          readout_id    = data[17:10];
          readout_from  = cycle;
          trigger_cycle = trigger_of(readout_id);
          readouts++;
          if (data[9:8] != 0) other_words++;
        end
        last_win     = int'(data[9:8]);
        readout_last = cycle;
      end
      2'd3: begin
        if (in_readout && data[17:10] == readout_id) begin
          partial_readouts++;
          readout_last = cycle;
        end else begin
          close_readout(cycle);
          lone_timeouts++;
          in_readout    = 1'b1;
          readout_id    = data[17:10];
          readout_from  = cycle;
          readout_last  = cycle;
          trigger_cycle = trigger_of(readout_id);
        end
        close_readout(cycle);
      end
      default: begin
        stream_headers++;
        close_readout(cycle);
      end
    endcase
  endfunction

  function void end_run(longint cycle);
    int bin;
    if (idle_pending > 0) begin
      runs_inside++;
      idles_inside += idle_pending;
      bin = (idle_pending < RUN_BINS) ? int'(idle_pending) : RUN_BINS - 1;
      run_count[bin]++;
    end
    if (idle_pending > longest_run) begin
      longest_run       = idle_pending;
      longest_run_cycle = cycle;
      longest_run_id    = readout_id;
    end
    if (last_win == window - 1 && idle_pending > longest_last_crossing) longest_last_crossing = idle_pending;
    if (idle_pending >= idle_close)
      fail(cycle, $sformatf("%0d idle words inside the readout of trigger %0d, IDLE_CLOSE is %0d", idle_pending,
                            readout_id, idle_close));
    idle_pending = 0;
  endfunction

  // The idle words since the last record or header are left out.
  function void close_readout(longint cycle);
    if (in_readout && readout_last - readout_from > longest_readout) longest_readout = readout_last - readout_from;
    if (in_readout && trigger_cycle >= 0 && readout_last - trigger_cycle > longest_delay)
      longest_delay = readout_last - trigger_cycle;
    in_readout   = 1'b0;
    idle_pending = 0;
  endfunction

  // fragments the concentrator forms from this link
  function longint fragments();
    return readouts + lone_timeouts;
  endfunction

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  function void report();
    string runs;
    runs = "";
    for (int b = 1; b < RUN_BINS; b++) begin
      string length;
      length = (b == RUN_BINS - 1) ? $sformatf("%0d+", b) : $sformatf("%0d", b);
      if (b > 1) runs = {runs, ", "};
      runs = {runs, length, $sformatf(": %0d", run_count[b])};
    end
    $display("link %0d: %0d words (%0d records, %0d headers, %0d idle), %0d readouts, %0d ended by type 3, %0d lone type-3 headers",
             link, words_out, records, headers, idles, readouts, partial_readouts, lone_timeouts);
    $display("link %0d: %0.1f records a readout, longest readout %0d cycles, longest from a trigger to its last word %0d cycles",
             link, readouts > 0 ? real'(records) / readouts : 0.0, longest_readout, longest_delay);
    $display("link %0d: idle runs inside readouts by length %s, %0d idle words inside in all", link, runs, idles_inside);
    if (longest_run_cycle < 0)
      $display("link %0d: longest idle run inside a readout 0 words, no idle word inside a readout, IDLE_CLOSE %0d",
               link, idle_close);
    else
      $display("link %0d: longest idle run inside a readout %0d words (trigger %0d, cycle %0d), in a last crossing %0d, IDLE_CLOSE %0d",
               link, longest_run, longest_run_id, longest_run_cycle, longest_last_crossing, idle_close);
    if (stream_headers > 0 || other_words > 0 || unmatched_readouts > 0)
      $display("link %0d: %0d type-1 headers, %0d words outside a readout or out of order, %0d readouts of no trigger",
               link, stream_headers, other_words, unmatched_readouts);
  endfunction
endclass
