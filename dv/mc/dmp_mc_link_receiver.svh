// =============================================================================
// dmp_mc_link_receiver.svh : DAQ end of the uplink
// =============================================================================

class dmp_mc_link_receiver;
  dmp_mc_link_channel            channel;
  mailbox #(dmp_mc_pkg::word_t)  delivered;

  int     ack_interval = 8;
  int     ack_delay    = 64;
  // a DAQ end that keeps its pending ACK over a RESTART, against the rule
  bit     keep_ack_at_restart;

  // state of the DAQ end
  int     expected = 1;
  bit     nak_armed = 1'b1;
  int     unacked_deliveries;
  longint last_arrival;

  // own checks: frames of one reset in order, each once
  int     expected_epoch;
  longint expected_number = 1;
  longint words_delivered;
  longint restart_marks[$];
  bit     delivered_once[longint];

  // statistics
  longint frames_in;
  longint frames_bad;
  longint frames_cut;
  longint frames_ahead;
  longint frames_behind;
  int     farthest_behind;
  int     farthest_ahead;
  longint frames_delivered;
  longint restarts;
  longint acks;
  longint acks_behind;
  longint naks;
  longint restart_acks;
  longint delay_acks;
  int     errors;

  function new(dmp_mc_link_channel channel);
    this.channel = channel;
    delivered    = new();
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR link receiver: cycle %0d: %s", cycle, msg);
  endfunction

  function void answer(bit [1:0] kind, int seq, longint cycle);
    channel.send_return(make_return(kind, seq), cycle);
    case (kind)
      RET_TYPE_ACK: acks++;
      RET_TYPE_NAK: naks++;
      default:      restart_acks++;
    endcase
  endfunction

  // A NAK releases the frames before it at the sender, so it stands for an
  // acknowledgement of the deliveries before it.
  function void acknowledge(bit [1:0] kind, longint cycle);
    answer(kind, kind == RET_TYPE_NAK ? expected : seq_add(expected, -1), cycle);
    unacked_deliveries = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Per cycle
  // ---------------------------------------------------------------------------
  function void step(longint cycle);
    dmp_mc_link_frame frame;
    frame = channel.arrived(cycle);
    while (frame != null) begin
      frame_in(frame, cycle);
      frame = channel.arrived(cycle);
    end
    if (unacked_deliveries > 0 && cycle - last_arrival >= ack_delay) begin
      delay_acks++;
      acknowledge(RET_TYPE_ACK, cycle);
    end
  endfunction

  function void frame_in(dmp_mc_link_frame frame, longint cycle);
    int distance;
    frames_in++;
    last_arrival = cycle;
    if (frame.cut) frames_cut++;

    // corrupted, cut short or malformed
    if (!frame.well_formed() || !frame.crc_good()) begin
      frames_bad++;
      discard(cycle);
      return;
    end

    if (frame.restart()) begin
      restarts++;
      answer(RET_TYPE_RESTART, 0, cycle);
      expected           = 1;
      nak_armed          = 1'b1;
      if (!keep_ack_at_restart) unacked_deliveries = 0;
      expected_epoch     = frame.epoch;
      expected_number    = 1;
      restart_marks.push_back(words_delivered);
      return;
    end

    // behind means up to 128 frames back
    distance = seq_distance(frame.seq(), expected);
    if (distance == 0) begin
      deliver(frame, cycle);
    end else if (distance <= LINK_SEQ_VALUES / 2) begin
      frames_behind++;
      if (distance > farthest_behind) farthest_behind = distance;
      acks_behind++;
      acknowledge(RET_TYPE_ACK, cycle);
    end else begin
      frames_ahead++;
      if (LINK_SEQ_VALUES - distance > farthest_ahead) farthest_ahead = LINK_SEQ_VALUES - distance;
      discard(cycle);
    end
  endfunction

  function void discard(longint cycle);
    if (!nak_armed) return;
    nak_armed = 1'b0;
    acknowledge(RET_TYPE_NAK, cycle);
  endfunction

  function void deliver(dmp_mc_link_frame frame, longint cycle);
    longint key;

    // own checks
    key = longint'(frame.epoch) * (longint'(1) << 32) + frame.number;
    if (frame.number <= 0) begin
      fail(cycle, $sformatf("%s delivered, which the sink did not see as a data frame", frame.text()));
    end else begin
      if (delivered_once.exists(key)) fail(cycle, $sformatf("%s delivered twice", frame.text()));
      if (frame.epoch != expected_epoch || frame.number != expected_number)
        fail(cycle, $sformatf("%s delivered, epoch %0d number %0d expected", frame.text(),
                              expected_epoch, expected_number));
      delivered_once[key] = 1'b1;
    end
    if (frame.original != null && frame.words != frame.original.words)
      fail(cycle, $sformatf("%s delivered with other words than the sink saw", frame.text()));
    expected_epoch  = frame.epoch;
    expected_number = frame.number + 1;

    for (int i = 1; i < frame.words.size() - 1; i++) void'(delivered.try_put(frame.words[i]));
    words_delivered += frame.words.size() - 2;
    frames_delivered++;
    expected  = seq_add(expected, 1);
    nak_armed = 1'b1;
    unacked_deliveries++;
    if (unacked_deliveries >= ack_interval) acknowledge(RET_TYPE_ACK, cycle);
  endfunction

  function void report(string name);
    $display("%s receiver: frames %0d (delivered %0d, behind %0d, ahead %0d, bad %0d, cut %0d, RESTART %0d), words %0d",
             name, frames_in, frames_delivered, frames_behind, frames_ahead, frames_bad, frames_cut,
             restarts, words_delivered);
    $display("%s receiver: farthest behind %0d, farthest ahead %0d", name, farthest_behind, farthest_ahead);
    $display("%s receiver: ACK %0d (for frames behind %0d, after ACK_DELAY %0d), NAK %0d, RESTART acknowledgements %0d",
             name, acks, acks_behind, delay_acks, naks, restart_acks);
  endfunction
endclass
