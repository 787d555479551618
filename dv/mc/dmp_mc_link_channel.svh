// =============================================================================
// dmp_mc_link_channel.svh : uplink and return link with delay and errors
// =============================================================================

class dmp_mc_link_return;
  bit [31:0] word;
  bit        error;
  longint    due;
endclass

class dmp_mc_link_channel;
  dmp_mc_link_rng rng;

  // delays in cycles, a frame from its last word
  int     forward_delay = 500;
  int     return_delay  = 500;

  // random errors, in 1,000,000
  int     frame_corrupt_ppm;
  int     frame_drop_ppm;
  int     return_drop_ppm;
  int     return_corrupt_ppm;
  int     return_error_ppm;

  // directed errors, each taken by the first frame or word it fits
  int     drop_seqs[$];
  int     corrupt_seqs[$];
  int     drop_replayed_seqs[$];
  int     corrupt_replayed_seqs[$];
  int     drop_restarts;
  int     corrupt_restarts;
  int     drop_return_types[$];
  bit     return_held;
  bit     return_cut;

  // in flight
  dmp_mc_link_frame  frames[$];
  longint            frame_due[$];
  dmp_mc_link_return returns[$];
  dmp_mc_link_return injected[$];

  // statistics
  longint frames_sent;
  longint frames_dropped;
  longint frames_corrupted;
  longint returns_sent;
  longint returns_dropped;
  longint returns_corrupted;
  longint returns_delivered;
  longint longest_return_queue;

  function new(dmp_mc_link_rng rng);
    this.rng = rng;
  endfunction

  // ---------------------------------------------------------------------------
  // Uplink
  // ---------------------------------------------------------------------------
  function bit take_seq(ref int seqs[$], input int seq);
    foreach (seqs[i]) begin
      if (seqs[i] == seq) begin
        seqs.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void send_frame(dmp_mc_link_frame frame, longint cycle);
    bit drop;
    bit corrupt;
    frames_sent++;
    if (frame.words.size() == 0) return;
    if (frame.restart() && !frame.cut) begin
      drop = drop_restarts > 0;
      if (drop) drop_restarts--;
      corrupt = !drop && corrupt_restarts > 0;
      if (corrupt) corrupt_restarts--;
    end else if (!frame.cut) begin
      drop    = take_seq(drop_seqs, frame.seq()) || (frame.replay && take_seq(drop_replayed_seqs, frame.seq()));
      corrupt = !drop && (take_seq(corrupt_seqs, frame.seq()) ||
                          (frame.replay && take_seq(corrupt_replayed_seqs, frame.seq())));
    end
    if (!drop && rng.chance_ppm(frame_drop_ppm)) drop = 1'b1;
    if (!drop && !corrupt && rng.chance_ppm(frame_corrupt_ppm)) corrupt = 1'b1;
    if (frame.cut) corrupt = 1'b0;
    if (drop) begin
      frames_dropped++;
      return;
    end
    if (corrupt) begin
      flip_bit(frame);
      frames_corrupted++;
    end
    frames.push_back(frame);
    frame_due.push_back(cycle + forward_delay);
  endfunction

  // one bit of a payload or the CRC word; a frame without payload loses a CRC bit
  function void flip_bit(dmp_mc_link_frame frame);
    int index;
    int bit_index;
    index     = int'(rng.range(1, frame.words.size() - 1));
    bit_index = int'(rng.range(0, 31));
    frame.words[index][bit_index] = !frame.words[index][bit_index];
  endfunction

  // frames that reach the DAQ in this cycle, in order
  function dmp_mc_link_frame arrived(longint cycle);
    if (frames.size() == 0 || frame_due[0] > cycle) return null;
    void'(frame_due.pop_front());
    return frames.pop_front();
  endfunction

  // ---------------------------------------------------------------------------
  // Return link
  // ---------------------------------------------------------------------------
  function void send_return(bit [31:0] word, longint cycle);
    dmp_mc_link_return item;
    returns_sent++;
    foreach (drop_return_types[i]) begin
      if (drop_return_types[i] == word[31:30]) begin
        drop_return_types.delete(i);
        returns_dropped++;
        return;
      end
    end
    if (return_cut || rng.chance_ppm(return_drop_ppm)) begin
      returns_dropped++;
      return;
    end
    item      = new();
    item.word = word;
    item.due  = cycle + return_delay;
    if (rng.chance_ppm(return_corrupt_ppm)) begin
      int bit_index;
      bit_index = int'(rng.range(0, 31));
      item.word[bit_index] = !item.word[bit_index];
      returns_corrupted++;
    end else if (rng.chance_ppm(return_error_ppm)) begin
      item.error = 1'b1;
      returns_corrupted++;
    end
    returns.push_back(item);
    if (returns.size() > longest_return_queue) longest_return_queue = returns.size();
  endfunction

  // a word of the test's own, at the port in cycle due or the first free one
  function void inject(bit [31:0] word, bit error, longint due);
    dmp_mc_link_return item = new();
    item.word  = word;
    item.error = error;
    item.due   = due;
    injected.push_back(item);
  endfunction

  // the word at i_ret in this cycle; injected words go first
  function dmp_mc_link_return port(longint cycle);
    if (injected.size() > 0 && injected[0].due <= cycle) begin
      returns_delivered++;
      return injected.pop_front();
    end
    if (return_held || returns.size() == 0 || returns[0].due > cycle) return null;
    returns_delivered++;
    return returns.pop_front();
  endfunction

  function bit quiet();
    return frames.size() == 0 && returns.size() == 0 && injected.size() == 0;
  endfunction

  function void report(string name);
    $display("%s channel: frames %0d (dropped %0d, corrupted %0d), return words %0d (dropped %0d, corrupted %0d, delivered %0d), longest return queue %0d",
             name, frames_sent, frames_dropped, frames_corrupted, returns_sent, returns_dropped,
             returns_corrupted, returns_delivered, longest_return_queue);
  endfunction
endclass
