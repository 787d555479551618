// =============================================================================
// tb_mc_link.sv : unit testbench of the framer and the link
// =============================================================================

module tb_mc_link;
  import dmp_mc_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int DRAIN_LIMIT = 300_000;
  localparam int SEQ_VALUES = 256;
  localparam int WORD_SPAN = 1 << 24;

  localparam logic [31:0] TB_CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [7:0] TB_CRC8_POLY = 8'h07;

  localparam logic [1:0] TYPE_ACK = 2'd0;
  localparam logic [1:0] TYPE_NAK = 2'd1;
  localparam logic [1:0] TYPE_RESTART = 2'd2;
  localparam logic [1:0] TYPE_RESERVED = 2'd3;

  class frame_c;
    word_t  words [$];
    int     epoch;
    bit     cut;
    longint sent;

    function bit restart();
      return words.size() > 0 && words[0][27];
    endfunction

    function int seq();
      return (words.size() > 0) ? int'(words[0][7:0]) : -1;
    endfunction
  endclass

  typedef struct {
    word_t  data;
    bit     error;
    longint due;
  } return_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                             clk;
  logic                             rst_n;
  link_cfg_t                        cfg;
  logic                             in_valid;
  logic                             in_ready;
  word_t                            in_data;
  logic                             row_write;
  logic         [REPLAY_ADDR_W-1:0] row_addr;
  row_t                             row_data;
  logic                             commit;
  logic         [  FRAME_LEN_W-1:0] commit_length;
  seq_t                             framer_seq;
  logic                             free;
  logic                             free_next;
  logic                             up_valid;
  logic                             up_ready;
  word_t                            up_data;
  logic                             up_first;
  logic                             up_last;
  logic                             ret_valid;
  word_t                            ret_data;
  logic                             ret_error;
  link_events_t                     events;
  link_status_t                     status;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  dmp_mc_framer u_framer (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_valid        (in_valid),
      .o_ready        (in_ready),
      .i_data         (in_data),
      .i_seq          (framer_seq),
      .i_free         (free),
      .i_free_next    (free_next),
      .o_row_write    (row_write),
      .o_row_addr     (row_addr),
      .o_row_data     (row_data),
      .o_commit       (commit),
      .o_commit_length(commit_length)
  );

  dmp_mc_link u_link (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_row_write    (row_write),
      .i_row_addr     (row_addr),
      .i_row_data     (row_data),
      .i_commit       (commit),
      .i_commit_length(commit_length),
      .o_seq          (framer_seq),
      .o_free         (free),
      .o_free_next    (free_next),
      .o_valid        (up_valid),
      .i_ready        (up_ready),
      .o_data         (up_data),
      .o_first        (up_first),
      .o_last         (up_last),
      .i_ret_valid    (ret_valid),
      .i_ret_data     (ret_data),
      .i_ret_error    (ret_error),
      .o_events       (events),
      .o_status       (status)
  );

  // ---------------------------------------------------------------------------
  // Own CRCs
  // ---------------------------------------------------------------------------
  logic [31:0] crc_table[256];

  function automatic void crc_table_fill();
    logic [31:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 32'(b) << 24;
      repeat (8) value = value[31] ? ((value << 1) ^ TB_CRC32_POLY) : (value << 1);
      crc_table[b] = value;
    end
  endfunction

  // bytes from the top of each word down
  function automatic logic [31:0] frame_crc(frame_c frame, int count);
    logic [31:0] crc;
    logic [ 7:0] data;
    crc = 32'hFFFF_FFFF;
    for (int w = 0; w < count; w++) begin
      for (int b = 3; b >= 0; b--) begin
        data = frame.words[w][8*b+:8];
        crc  = (crc << 8) ^ crc_table[crc[31:24]^data];
      end
    end
    return crc;
  endfunction

  function automatic logic [7:0] return_crc(logic [23:0] bits);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 23; i >= 0; i--)
    crc = (crc[7] ^ bits[i]) ? ((crc << 1) ^ TB_CRC8_POLY) : (crc << 1);
    return crc;
  endfunction

  function automatic word_t return_word(logic [1:0] kind, int seq);
    logic [23:0] bits;
    bits = {kind, 14'd0, 8'(seq)};
    return {bits, return_crc(bits)};
  endfunction

  function automatic int seq_add(int a, int b);
    return ((a + b) % SEQ_VALUES + SEQ_VALUES) % SEQ_VALUES;
  endfunction

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string   test_name;
  longint  cycle;
  int      errors;
  bit      finished;

  // channel and DAQ settings
  int      fwd_delay;
  int      ret_delay;
  int      ready_permille;
  int      fwd_drop_ppm;
  int      fwd_corrupt_ppm;
  int      ret_drop_ppm;
  int      ret_corrupt_ppm;
  int      ret_error_ppm;
  int      ack_interval;
  int      ack_delay;
  bit      fwd_drop_all;
  bit      ret_drop_all;
  bit      ret_hold;
  int      drop_restarts;
  int      drop_seq_first;
  int      drop_seq_last;
  int      drop_seq_budget;

  // source
  int      epoch;
  int      src_next;
  int      src_accepted;
  bit      src_on;
  int      src_permille;
  int      src_pause;
  int      src_pause_permille;
  int      src_limit;
  bit      pending_take;

  // uplink
  frame_c  cur_frame;
  bit      in_frame;
  bit      write_hist          [3];
  frame_c  sent_frames         [$];
  int      frames_sent;
  int      frames_cut;
  int      bubbles;

  // forward and return channels
  frame_c  fwd_q               [$];
  longint  fwd_due             [$];
  return_t ret_q               [$];
  return_t inject_q            [$];

  // receiver
  int      rx_expected;
  bit      rx_nak_hold;
  int      rx_pending;
  longint  rx_last_arrival;
  int      rx_delivered_frames;
  int      rx_behind;
  int      rx_ahead;
  int      rx_bad;
  int      rx_restarts;
  int      rx_acks;
  int      rx_naks;
  int      rx_restart_acks;

  // scoreboard
  int      sb_epoch;
  int      sb_next;
  longint  words_delivered;

  // link events since the last reset
  int      ev_frame;
  int      ev_replay;
  int      ev_nak;
  int      ev_timeout;
  int      ev_bad;
  int      ev_ignored;
  int      ev_fail;
  longint  up_cycle;
  int      max_unacked;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, msg);
  endfunction

  function automatic bit chance(int ppm);
    return $urandom_range(999_999) < ppm;
  endfunction

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  task automatic defaults();
    cfg                = '0;
    cfg.frame_max      = 5'd30;
    cfg.flush          = 8'd16;
    cfg.link_window    = 6'd32;
    cfg.replay_timeout = 16'd1500;
    cfg.replay_limit   = 8'd8;
    cfg.restart_quiet  = 16'd700;
    fwd_delay          = 150;
    ret_delay          = 150;
    ready_permille     = 667;
    fwd_drop_ppm       = 0;
    fwd_corrupt_ppm    = 0;
    ret_drop_ppm       = 0;
    ret_corrupt_ppm    = 0;
    ret_error_ppm      = 0;
    ack_interval       = 8;
    ack_delay          = 64;
    fwd_drop_all       = 1'b0;
    ret_drop_all       = 1'b0;
    ret_hold           = 1'b0;
    drop_restarts      = 0;
    drop_seq_first     = -1;
    drop_seq_last      = -1;
    drop_seq_budget    = 0;
    src_on             = 1'b0;
    src_permille       = 500;
    src_pause_permille = 2;
    src_limit          = -1;
  endtask

  task automatic heal();
    fwd_drop_ppm    = 0;
    fwd_corrupt_ppm = 0;
    ret_drop_ppm    = 0;
    ret_corrupt_ppm = 0;
    ret_error_ppm   = 0;
    fwd_drop_all    = 1'b0;
    ret_drop_all    = 1'b0;
    ret_hold        = 1'b0;
    drop_restarts   = 0;
    drop_seq_budget = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Source
  // ---------------------------------------------------------------------------
  function automatic word_t source_word(int index);
    return {8'(epoch), 24'(index)};
  endfunction

  task automatic drive_source();
    bit take;
    // the word taken at the last edge is gone
    if (pending_take) begin
      in_valid     = 1'b0;
      pending_take = 1'b0;
    end
    if (!rst_n) begin
      in_valid = 1'b0;
      return;
    end
    // a word offered is held until taken
    if (!in_valid) begin
      if (src_pause > 0) begin
        src_pause--;
      end else if (src_on && (src_limit < 0 || src_next < src_limit)) begin
        if ($urandom_range(999) < src_permille) begin
          in_valid = 1'b1;
          in_data  = source_word(src_next);
        end else if ($urandom_range(999) < src_pause_permille) begin
          src_pause = $urandom_range(int'(cfg.flush) + 8);
        end
      end
    end
    // taken at the coming edge
    take = in_valid && in_ready;
    if (take) begin
      src_next++;
      src_accepted++;
      pending_take = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Uplink port and forward channel
  // ---------------------------------------------------------------------------
  function automatic void check_frame(frame_c frame);
    int length;
    if (frame.cut) return;
    if (frame.words.size() < 2) begin
      fail($sformatf("frame of %0d words", frame.words.size()));
      return;
    end
    length = int'(frame.words[0][12:8]);
    if (frame.words[0][31:28] != 4'hA)
      fail($sformatf("header %08h without the marker", frame.words[0]));
    if (frame.words[0][26:13] != '0)
      fail($sformatf("header %08h with reserved bits", frame.words[0]));
    if (length + 2 != frame.words.size())
      fail($sformatf("SEQ %0d: LENGTH %0d with %0d words", frame.seq(), length, frame.words.size()
           ));
    if (frame_crc(frame, frame.words.size() - 1) != frame.words[frame.words.size()-1])
      fail($sformatf("SEQ %0d sent with a bad CRC", frame.seq()));
    if (frame.restart() && (length != 0 || frame.seq() != 0))
      fail($sformatf("RESTART frame with SEQ %0d and LENGTH %0d", frame.seq(), length));
    if (!frame.restart() && length == 0)
      fail($sformatf("data frame SEQ %0d without payload", frame.seq()));
  endfunction

  function automatic void forward(frame_c frame);
    int b;
    int w;
    frames_sent++;
    sent_frames.push_back(frame);
    if (sent_frames.size() > 4000) void'(sent_frames.pop_front());
    if (fwd_drop_all) return;
    if (frame.restart() && drop_restarts > 0) begin
      drop_restarts--;
      return;
    end
    if (!frame.restart() && drop_seq_budget > 0 && drop_seq_first >= 0 &&
        ((frame.seq() - drop_seq_first + SEQ_VALUES) % SEQ_VALUES) <=
        ((drop_seq_last - drop_seq_first + SEQ_VALUES) % SEQ_VALUES)) begin
      drop_seq_budget--;
      return;
    end
    if (chance(fwd_drop_ppm)) return;
    if (chance(fwd_corrupt_ppm)) begin
      w = $urandom_range(frame.words.size() - 1);
      b = $urandom_range(31);
      frame.words[w][b] = !frame.words[w][b];
    end
    fwd_q.push_back(frame);
    fwd_due.push_back(cycle + fwd_delay);
  endfunction

  task automatic drive_uplink();
    if (!rst_n) begin
      up_ready = 1'b0;
      return;
    end
    up_ready = ($urandom_range(999) < ready_permille);
    if (!(up_valid && up_ready)) return;
    if (up_first) begin
      if (cur_frame != null) fail("o_first inside a frame");
      cur_frame       = new();
      cur_frame.epoch = epoch;
      cur_frame.sent  = cycle;
    end
    if (cur_frame == null) begin
      fail($sformatf("word %08h outside a frame", up_data));
      return;
    end
    cur_frame.words.push_back(up_data);
    if (up_last) begin
      check_frame(cur_frame);
      forward(cur_frame);
      cur_frame = null;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Receiver at the DAQ, by the datasheet's rules
  // ---------------------------------------------------------------------------
  function automatic void answer(logic [1:0] kind, int seq);
    return_t entry;
    int      flip;
    case (kind)
      TYPE_ACK:     rx_acks++;
      TYPE_NAK:     rx_naks++;
      TYPE_RESTART: rx_restart_acks++;
      default:      ;
    endcase
    if (ret_drop_all || chance(ret_drop_ppm)) return;
    entry.data  = return_word(kind, seq);
    entry.error = 1'b0;
    entry.due   = cycle + ret_delay;
    if (chance(ret_corrupt_ppm)) begin
      flip = $urandom_range(31);
      entry.data[flip] = !entry.data[flip];
    end
    if (chance(ret_error_ppm)) entry.error = 1'b1;
    ret_q.push_back(entry);
  endfunction

  function automatic void acknowledge();
    answer(TYPE_ACK, seq_add(rx_expected, -1));
    rx_pending = 0;
  endfunction

  function automatic void discard();
    rx_bad++;
    if (rx_nak_hold) return;
    rx_nak_hold = 1'b1;
    answer(TYPE_NAK, rx_expected);
    rx_pending = 0;
  endfunction

  function automatic bit well_formed(frame_c frame);
    int n;
    n = frame.words.size();
    if (n < 2) return 1'b0;
    if (frame.words[0][31:28] != 4'hA) return 1'b0;
    if (int'(frame.words[0][12:8]) + 2 != n) return 1'b0;
    return frame_crc(frame, n - 1) == frame.words[n-1];
  endfunction

  function automatic void deliver(frame_c frame);
    word_t word;
    for (int i = 1; i < frame.words.size() - 1; i++) begin
      word = frame.words[i];
      if (sb_epoch < 0) begin
        fail($sformatf("word %08h delivered before any RESTART", word));
      end else if (int'(word[31:24]) != (sb_epoch % 256) || int'(word[23:0]) != sb_next) begin
        fail($sformatf("word %08h delivered, epoch %0d word %0d expected", word, sb_epoch, sb_next
             ));
        sb_next = int'(word[23:0]) + 1;
      end else begin
        sb_next++;
      end
      words_delivered++;
    end
  endfunction

  function automatic void frame_in(frame_c frame);
    int distance;
    rx_last_arrival = cycle;
    if (!well_formed(frame)) begin
      discard();
      return;
    end
    if (frame.restart()) begin
      rx_restarts++;
      answer(TYPE_RESTART, 0);
      rx_expected = 1;
      rx_nak_hold = 1'b0;
      rx_pending  = 0;
      if (sb_epoch == frame.epoch && sb_next != 0)
        fail($sformatf("RESTART of epoch %0d after %0d words delivered", frame.epoch, sb_next));
      sb_epoch = frame.epoch;
      sb_next  = 0;
      return;
    end
    distance = (rx_expected - frame.seq() + SEQ_VALUES) % SEQ_VALUES;
    if (distance == 0) begin
      if (frame.epoch != sb_epoch)
        fail($sformatf(
             "SEQ %0d of epoch %0d delivered in epoch %0d", frame.seq(), frame.epoch, sb_epoch));
      deliver(frame);
      rx_delivered_frames++;
      rx_expected = seq_add(rx_expected, 1);
      rx_nak_hold = 1'b0;
      rx_pending++;
      if (rx_pending >= ack_interval) acknowledge();
    end else if (distance <= SEQ_VALUES / 2) begin
      rx_behind++;
      acknowledge();
    end else begin
      rx_ahead++;
      discard();
    end
  endfunction

  task automatic run_forward();
    while (fwd_q.size() > 0 && fwd_due[0] <= cycle) begin
      frame_in(fwd_q.pop_front());
      void'(fwd_due.pop_front());
    end
    if (rx_pending > 0 && cycle - rx_last_arrival >= ack_delay) acknowledge();
  endtask

  // ---------------------------------------------------------------------------
  // Return port
  // ---------------------------------------------------------------------------
  task automatic drive_return();
    return_t entry;
    ret_valid = 1'b0;
    ret_error = 1'b0;
    if (inject_q.size() > 0) begin
      entry = inject_q.pop_front();
    end else if (!ret_hold && ret_q.size() > 0 && ret_q[0].due <= cycle) begin
      entry = ret_q.pop_front();
    end else begin
      return;
    end
    ret_valid = 1'b1;
    ret_data  = entry.data;
    ret_error = entry.error;
  endtask

  function automatic void inject(logic [1:0] kind, int seq, bit bad_crc = 1'b0, bit error = 1'b0);
    return_t entry;
    entry.data  = return_word(kind, seq);
    entry.error = error;
    entry.due   = cycle;
    if (bad_crc) entry.data[0] ^= 1'b1;
    inject_q.push_back(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks every cycle
  // ---------------------------------------------------------------------------
  task automatic checks();
    if (!rst_n) return;
    if (events.frame) ev_frame++;
    if (events.replay) ev_replay++;
    if (events.nak) ev_nak++;
    if (events.timeout) ev_timeout++;
    if (events.bad_return) ev_bad++;
    if (events.ignored) ev_ignored++;
    if (status.link_fail_set) ev_fail++;
    if (status.link_up && up_cycle < 0) up_cycle = cycle;
    if (int'(status.unacked) > max_unacked) max_unacked = int'(status.unacked);
    if (status.unacked > cfg.link_window)
      fail($sformatf("%0d frames unacknowledged, LINK_WINDOW %0d", status.unacked, cfg.link_window
           ));

    // inside a frame only a framer write two cycles earlier may leave a gap
    if (cur_frame != null && !up_valid) begin
      bubbles++;
      if (!write_hist[1]) fail("gap inside a frame without a framer write before it");
    end
    write_hist[1] = write_hist[0];
    write_hist[0] = row_write;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  // The cycle's work runs in one process, and the tests wait for it.
  event cycle_done;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      finish_test();
    end
    checks();
    drive_uplink();
    drive_source();
    run_forward();
    drive_return();
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic reset_counts();
    ev_frame    = 0;
    ev_replay   = 0;
    ev_nak      = 0;
    ev_timeout  = 0;
    ev_bad      = 0;
    ev_ignored  = 0;
    ev_fail     = 0;
    up_cycle    = -1;
    max_unacked = 0;
  endtask

  // The frame on the wire is cut, and the source starts a new epoch.
  task automatic dut_reset(int cycles = RESET_CYCLES);
    if (cur_frame != null) begin
      cur_frame.cut = 1'b1;
      frames_cut++;
      forward(cur_frame);
      cur_frame = null;
    end
    rst_n    = 1'b0;
    in_valid = 1'b0;
    run(cycles);
    epoch++;
    src_next     = 0;
    src_accepted = 0;
    src_pause    = 0;
    reset_counts();
    rst_n = 1'b1;
  endtask

  task automatic wait_up(int limit = 20_000);
    int start;
    start = int'(cycle);
    while (!status.link_up) begin
      if (int'(cycle) - start > limit) begin
        fail("link not up");
        return;
      end
      step();
    end
  endtask

  function automatic bit drained();
    return (sb_epoch == epoch) && (sb_next == src_accepted) && !in_valid &&
           (status.unacked == '0) && status.link_up && (fwd_q.size() == 0) &&
           (ret_q.size() == 0) && (cur_frame == null) && (u_framer.phase_r == 2'd0);
  endfunction

  // Every word taken in this epoch must reach the DAQ once the channel heals.
  task automatic drain();
    int start;
    src_on = 1'b0;
    heal();
    start = int'(cycle);
    while (!drained()) begin
      if (int'(cycle) - start > DRAIN_LIMIT) begin
        fail($sformatf(
             "not drained: %0d of %0d words delivered, %0d unacknowledged",
             sb_next,
             src_accepted,
             status.unacked
             ));
        return;
      end
      step();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Helpers of the directed tests
  // ---------------------------------------------------------------------------
  // next header on the port with this SEQ, restart excluded
  task automatic wait_header(int seq, int limit, output bit seen);
    int start;
    start = int'(cycle);
    seen  = 1'b0;
    while (!seen) begin
      if (int'(cycle) - start > limit) begin
        fail($sformatf("no header with SEQ %0d", seq));
        return;
      end
      step();
      if (up_valid && up_first && !up_data[27] && int'(up_data[7:0]) == seq) seen = 1'b1;
    end
  endtask

  function automatic int slots_used();
    return (int'(u_link.top_r) - int'(u_link.base_r) + SEQ_VALUES) % SEQ_VALUES;
  endfunction

  function automatic int base_seq();
    return int'(u_link.base_r);
  endfunction

  function automatic int hi_seq();
    return int'(u_link.hi_r);
  endfunction

  task automatic expect_count(string name, int seen, int low, int high);
    if (seen < low || seen > high)
      fail($sformatf("%s %0d, expected %0d to %0d", name, seen, low, high));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Healthy channel: every word delivered once and in order.
  task automatic test_basic();
    src_on = 1'b1;
    run(60_000);
    drain();
    expect_count("NAKs", ev_nak, 0, 0);
    expect_count("timeouts", ev_timeout, 0, 0);
  endtask

  // Errors on both channels, random settings, one run with resets.
  task automatic test_random(bit resets);
    cfg.frame_max      = 5'($urandom_range(1, 30));
    cfg.flush          = 8'($urandom_range(1, 40));
    cfg.link_window    = 6'($urandom_range(4, 63));
    cfg.replay_timeout = 16'($urandom_range(500, 2500));
    fwd_drop_ppm       = 5_000;
    fwd_corrupt_ppm    = 5_000;
    ret_drop_ppm       = 5_000;
    ret_corrupt_ppm    = 3_000;
    ret_error_ppm      = 2_000;
    ack_interval       = $urandom_range(1, 16);
    ack_delay          = $urandom_range(16, 400);
    ready_permille     = $urandom_range(300, 1000);
    src_permille       = $urandom_range(100, 1000);
    $display(
        "FRAME_MAX %0d FLUSH %0d LINK_WINDOW %0d REPLAY_TIMEOUT %0d ACK_INTERVAL %0d ACK_DELAY %0d",
        cfg.frame_max, cfg.flush, cfg.link_window, cfg.replay_timeout, ack_interval, ack_delay);
    src_on = 1'b1;
    for (int part = 0; part < 4; part++) begin
      run(40_000);
      if (resets && part < 3) begin
        run($urandom_range(200));
        dut_reset();
        wait_up();
        src_on = 1'b1;
      end
    end
    drain();
  endtask

  // A short burst, fewer frames than ACK_INTERVAL, and every return word
  // lost until a timeout: the frames sent again are delivered already and
  // must be released by the ACK for a frame behind the expected SEQ.
  task automatic test_duplicate_tail();
    wait_up();
    ack_interval = 8;
    ack_delay    = 64;
    ret_drop_all = 1'b1;
    src_limit    = 120;
    src_on       = 1'b1;
    while (ev_timeout == 0) step();
    ret_drop_all = 1'b0;
    run(4 * (fwd_delay + ret_delay));
    expect_count("frames behind answered", rx_behind, 1, 1000);
    expect_count("unacknowledged", int'(status.unacked), 0, 0);
    expect_count("LINK_FAIL", ev_fail, 0, 0);
    if (ev_replay == 0) fail("no frame sent again");
    drain();
  endtask

  // A RESTART sent again leaves a second acknowledgement in flight when the
  // sender is reset, and the new RESTART is lost. The stale acknowledgement
  // arrives in the quiet time and is ignored.
  task automatic test_stale_restart_ack();
    longint restart_answered;
    int     restarts_before;
    cfg.replay_timeout = 16'(fwd_delay + ret_delay - 100);
    cfg.restart_quiet  = 16'(2 * (fwd_delay + ret_delay) + 100);
    wait_up();
    if (ev_timeout == 0) fail("RESTART not sent again before its acknowledgement");
    // reset with the second acknowledgement on its way
    while (rx_restart_acks < 2) step();
    if (ret_q.size() == 0) fail("no second RESTART acknowledgement in flight");
    dut_reset();
    cfg.replay_timeout = 16'd1500;
    drop_restarts      = 1;
    restarts_before    = rx_restarts;
    src_on             = 1'b1;
    restart_answered   = -1;
    while (!status.link_up) begin
      step();
      if (rx_restarts > restarts_before && restart_answered < 0) restart_answered = cycle;
      if (cycle > 200_000) break;
    end
    expect_count("ignored return words", ev_ignored, 1, 10);
    if (restart_answered < 0 || up_cycle < restart_answered + ret_delay)
      fail($sformatf(
           "link up at %0d, before the answer to a new RESTART (%0d) could arrive",
           up_cycle,
           restart_answered
           ));
    expect_count("RESTART repeats", ev_timeout, 1, 1);
    run(20_000);
    drain();
  endtask

  // Reset with frames and return words of the old start in flight, three
  // times, at random points and in the middle of a frame.
  task automatic test_reset_in_flight();
    wait_up();
    src_on = 1'b1;
    for (int i = 0; i < 3; i++) begin
      run($urandom_range(3000, 9000));
      while (!(up_valid && !up_first && cur_frame != null && fwd_q.size() > 0 && ret_q.size() > 0))
      step();
      dut_reset();
      src_on = 1'b1;
      wait_up();
    end
    run(20_000);
    drain();
    if (frames_cut == 0) fail("no frame cut by a reset");
  endtask

  // The first RESTART frame is lost, and the repeat brings the link up.
  task automatic test_lost_restart();
    drop_restarts = 1;
    wait_up();
    expect_count("RESTART repeats (timeouts)", ev_timeout, 1, 1);
    expect_count("RESTART repeats (replays)", ev_replay, 1, 1);
    src_on = 1'b1;
    run(10_000);
    drain();
  endtask

  // Both RESTART frames are answered, and the second acknowledgement comes
  // once the link is up: ignored and counted.
  task automatic test_restart_ack_up();
    cfg.replay_timeout = 16'(fwd_delay + ret_delay - 100);
    wait_up();
    expect_count("ignored before the second acknowledgement", ev_ignored, 0, 0);
    run(2 * (fwd_delay + ret_delay));
    expect_count("second acknowledgement ignored", ev_ignored, 1, 1);
    cfg.replay_timeout = 16'd1500;
    src_on = 1'b1;
    run(10_000);
    drain();
  endtask

  // The DAQ holds an ACK for ACK_DELAY when the sender is reset. The quiet
  // time covers the round trip but not ACK_DELAY, so the delayed ACK comes
  // during the RESTART handshake and is ignored.
  task automatic test_pending_ack_at_reset();
    cfg.restart_quiet = 16'(fwd_delay + ret_delay + 100);
    ack_interval      = 64;
    ack_delay         = int'(cfg.restart_quiet) + 60;
    wait_up();
    src_on    = 1'b1;
    src_limit = 40;
    while (sb_next < src_limit) step();
    if (rx_pending == 0) fail("no ACK pending at the DAQ");
    dut_reset();
    src_on    = 1'b1;
    src_limit = -1;
    wait_up();
    expect_count("delayed ACK ignored", ev_ignored, 1, 1);
    run(10_000);
    drain();
  endtask

  // Over 600 frames at a window of 63 with losses around the SEQ wrap, so
  // that frames behind and ahead are told apart across 255 to 0.
  task automatic test_seq_wrap();
    cfg.link_window = 6'd63;
    cfg.frame_max   = 5'd2;
    src_permille    = 1000;
    ready_permille  = 1000;
    ack_interval    = 4;
    wait_up();
    src_on = 1'b1;
    for (int lap = 0; lap < 3; lap++) begin
      drop_seq_first  = 250;
      drop_seq_last   = 4;
      drop_seq_budget = 3;
      while (!(int'(u_link.hi_r) == 252)) step();
      ret_drop_ppm = 300_000;
      while (!(int'(u_link.hi_r) == 10)) step();
      ret_drop_ppm = 0;
    end
    drain();
    if (ev_nak == 0) fail("no NAK around the wrap");
  endtask

  // Window 63 and every slot in use. A replay of the oldest frame, a frame
  // of four rows, is released by an ACK while its later rows are still to be
  // read, and the framer waits for exactly that slot.
  task automatic test_slot_reread();
    bit seen;
    int oldest;
    cfg.link_window    = 6'd63;
    cfg.frame_max      = 5'd30;
    cfg.replay_timeout = 16'd3000;
    src_permille       = 1000;
    ready_permille     = 1000;
    wait_up();
    ret_drop_all = 1'b1;
    src_on       = 1'b1;
    while (!(slots_used() == 64 && status.unacked == 6'd63)) step();
    oldest = base_seq();
    wait_header(oldest, 20_000, seen);
    // the ACK acts two cycles after the port, with rows 1 to 3 still to read
    inject(TYPE_ACK, oldest);
    run(3);
    if (!u_link.rd_active_r || int'(u_link.rd_seq_r) != oldest)
      fail("frame sent again no longer read when the ACK acts");
    if (base_seq() != seq_add(oldest, 1)) fail("ACK did not release the frame being read");
    // the uplink stalls, so that a framer writing the slot would overtake
    // the reads and the frame would go out with a bad CRC
    ready_permille = 0;
    run(100);
    ready_permille = 1000;
    run(60);
    ret_drop_all = 1'b0;
    drain();
  endtask

  // Every slot in use with one-word frames, so the framer often takes a word
  // in the cycle it writes a header, on the free check of the next slot.
  task automatic test_buffer_full();
    cfg.link_window = 6'd63;
    src_permille    = 1000;
    wait_up();
    src_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      cfg.frame_max = 5'(1 + round % 3);
      ret_hold      = 1'b1;
      while (slots_used() != 64) step();
      run(500);
      ret_hold = 1'b0;
      run(3000);
    end
    drain();
  endtask

  // Frames framed while the uplink stalls go out back to back at one word a
  // cycle once it is ready, with the framer idle.
  task automatic test_rate();
    int     words;
    int     start;
    longint first_word;
    longint last_word;
    wait_up();
    ready_permille = 0;
    src_permille   = 1000;
    src_limit      = 600;
    src_on         = 1'b1;
    while (src_next < src_limit || u_framer.phase_r != 2'd0) step();
    run(50);
    words          = 0;
    first_word     = -1;
    last_word      = -1;
    ready_permille = 1000;
    start          = int'(cycle);
    while (up_valid || u_link.send_r != u_link.top_r || u_link.rd_active_r) begin
      step();
      if (up_valid) begin
        words++;
        if (first_word < 0) first_word = cycle;
        last_word = cycle;
      end
      if (int'(cycle) - start > 5000) break;
    end
    // 20 frames of 30 words and one header and CRC each, back to back
    expect_count("words sent", words, 640, 640);
    expect_count("cycles from the first word to the last", int'(last_word - first_word) + 1, 640,
                 640);
    expect_count("gaps inside frames", bubbles, 0, 0);
    drain();
  endtask

  // From the cycle in which a frame's last payload word is taken to the
  // cycle in which its header is offered, with the sender idle: 5 cycles at
  // FRAME_MAX, FLUSH + 5 when the frame closes by FLUSH.
  task automatic test_latency();
    longint taken;
    int     seen;
    ready_permille     = 1000;
    src_permille       = 1000;
    src_pause_permille = 0;
    wait_up();
    run(200);
    for (int close_by_flush = 0; close_by_flush < 2; close_by_flush++) begin
      for (int length = 1; length <= 8; length++) begin
        cfg.frame_max = close_by_flush ? 5'd30 : 5'(length);
        src_limit     = src_next + length;
        src_on        = 1'b1;
        taken         = -1;
        while (src_next < src_limit) begin
          step();
          if (pending_take && src_next == src_limit) taken = cycle;
        end
        src_on = 1'b0;
        seen   = -1;
        while (seen < 0 && cycle - taken < 1000) begin
          step();
          if (up_valid && up_first) seen = int'(cycle - taken);
        end
        expect_count($sformatf(
                     "latency of a frame of %0d words closed by %s",
                     length,
                     close_by_flush ? "FLUSH" : "FRAME_MAX"
                     ), seen, close_by_flush ? int'(cfg.flush) + 5 : 5,
                     close_by_flush ? int'(cfg.flush) + 5 : 5);
        run(300);
      end
    end
    drain();
  endtask

  // A timeout starts a replay, and an ACK for frames ahead of the send
  // pointer arrives in it: sending goes on after them.
  task automatic test_ack_in_replay();
    bit seen;
    int oldest;
    longint acted;
    cfg.replay_timeout = 16'd2000;
    ready_permille     = 1000;
    wait_up();
    ret_drop_all = 1'b1;
    src_limit    = 300;
    src_on       = 1'b1;
    while (ev_timeout == 0) step();
    oldest = base_seq();
    wait_header(seq_add(oldest, 1), 2000, seen);
    inject(TYPE_ACK, seq_add(oldest, 5));
    run(3);
    acted = cycle;
    if (base_seq() != seq_add(oldest, 6)) fail("ACK in a replay not taken");
    // one frame may be on the wire, then SEQ oldest + 6 follows
    while (int'(cycle) < acted + 80) begin
      step();
      if (up_valid && up_first && cycle > acted + 34) begin
        if (((int'(up_data[7:0]) - seq_add(oldest, 6) + SEQ_VALUES) % SEQ_VALUES) > 100)
          fail($sformatf("released frame %0d sent after the ACK", up_data[7:0]));
      end
    end
    ret_drop_all = 1'b0;
    drain();
  endtask

  // A NAK during a replay rewinds it again.
  task automatic test_nak_in_replay();
    bit seen;
    int oldest;
    cfg.replay_timeout = 16'd2000;
    ready_permille     = 1000;
    wait_up();
    ret_drop_all = 1'b1;
    src_limit    = 300;
    src_on       = 1'b1;
    while (ev_timeout == 0) step();
    oldest = base_seq();
    wait_header(seq_add(oldest, 4), 2000, seen);
    inject(TYPE_NAK, seq_add(oldest, 2));
    run(3);
    if (base_seq() != seq_add(oldest, 2)) fail("NAK in a replay not taken");
    wait_header(seq_add(oldest, 2), 200, seen);
    expect_count("NAKs", ev_nak, 1, 1);
    ret_drop_all = 1'b0;
    drain();
  endtask

  // Every row of the sender's table, with the counters of each.
  task automatic test_ack_cases();
    int base;
    int hi;
    int ignored;
    int bad;
    bit seen;
    cfg.replay_timeout = 16'd8000;
    wait_up();
    ret_drop_all = 1'b1;
    src_limit    = 600;
    src_on       = 1'b1;
    while (status.unacked < 6'd12) step();
    src_on = 1'b0;
    run(200);
    base    = base_seq();
    hi      = hi_seq();
    ignored = ev_ignored;
    bad     = ev_bad;

    // ACK among the unacknowledged frames
    inject(TYPE_ACK, seq_add(base, 2));
    run(4);
    if (base_seq() != seq_add(base, 3)) fail("ACK in range not taken");
    base = base_seq();

    // ACK of the frame before the oldest, and of the next to send: ignored
    inject(TYPE_ACK, seq_add(base, -1));
    inject(TYPE_ACK, hi);
    run(5);
    expect_count("ignored ACKs", ev_ignored - ignored, 2, 2);
    if (base_seq() != base) fail("ACK outside the range released frames");

    // NAK among the unacknowledged frames rewinds
    inject(TYPE_NAK, seq_add(base, 1));
    run(4);
    if (base_seq() != seq_add(base, 1) || int'(u_link.send_r) > seq_add(base, 1) + 1)
      fail("NAK in range not taken");
    wait_header(seq_add(base, 1), 500, seen);
    base = base_seq();

    // NAK of the next to send releases everything
    inject(TYPE_NAK, hi);
    run(4);
    expect_count("NAKs", ev_nak, 2, 2);
    if (status.unacked != 6'd0) fail("NAK of the next frame left frames unacknowledged");

    // NAK past the next, type 3, RESTART acknowledgement once up: ignored
    ignored = ev_ignored;
    inject(TYPE_NAK, seq_add(hi, 1));
    inject(TYPE_RESERVED, hi);
    inject(TYPE_RESTART, 0);
    run(5);
    expect_count("ignored words", ev_ignored - ignored, 3, 3);

    // bad CRC and i_ret_error: bad returns, nothing else
    ignored = ev_ignored;
    inject(TYPE_ACK, hi, 1'b1, 1'b0);
    inject(TYPE_ACK, hi, 1'b0, 1'b1);
    run(5);
    expect_count("bad returns", ev_bad - bad, 2, 2);
    expect_count("ignored words", ev_ignored - ignored, 0, 0);

    // timeout rewinds to the oldest
    src_on = 1'b1;
    src_limit = 700;
    run(300);
    expect_count("timeouts before", ev_timeout, 0, 0);
    run(int'(cfg.replay_timeout) + 200);
    expect_count("timeouts", ev_timeout, 1, 1);
    ret_drop_all = 1'b0;
    drain();
  endtask

  // Every return word lost: LINK_FAIL after REPLAY_LIMIT rewinds, retry
  // going on, and recovery once the channel heals.
  task automatic test_replay_limit();
    cfg.replay_timeout = 16'd600;
    cfg.replay_limit   = 8'd4;
    wait_up();
    ret_drop_all = 1'b1;
    src_limit    = 200;
    src_on       = 1'b1;
    while (ev_timeout < 3) step();
    expect_count("LINK_FAIL before the limit", ev_fail, 0, 0);
    while (ev_timeout < 6) step();
    expect_count("LINK_FAIL pulses", ev_fail, 3, 3);
    drain();
  endtask

  // A NAK that releases no frame counts as a rewind toward REPLAY_LIMIT, and
  // one that releases frames clears the count.
  task automatic test_nak_limit();
    int base;
    cfg.replay_timeout = 16'd8000;
    cfg.replay_limit   = 8'd2;
    wait_up();
    ret_drop_all = 1'b1;
    src_limit    = 600;
    src_on       = 1'b1;
    while (status.unacked < 6'd8) step();
    src_on = 1'b0;
    run(200);
    base = base_seq();

    // two NAKs of the oldest frame in a row
    inject(TYPE_NAK, base);
    run(4);
    expect_count("LINK_FAIL after one NAK that releases nothing", ev_fail, 0, 0);
    inject(TYPE_NAK, base);
    run(4);
    expect_count("LINK_FAIL after two NAKs that release nothing", ev_fail, 1, 1);

    // a release in between
    inject(TYPE_NAK, seq_add(base, 2));
    run(4);
    if (base_seq() != seq_add(base, 2)) fail("NAK in range not taken");
    inject(TYPE_NAK, seq_add(base, 2));
    run(4);
    expect_count("LINK_FAIL after a release and a NAK", ev_fail, 1, 1);
    expect_count("NAKs", ev_nak, 4, 4);
    expect_count("timeouts", ev_timeout, 0, 0);
    ret_drop_all = 1'b0;
    drain();
  endtask

  // A word offered in the first cycle after reset opens frame SEQ 1, whose
  // CRC is checked at the DAQ, at power-up and after a reset with traffic.
  task automatic offer_at_release();
    if (!in_ready) fail("framer not ready in the first cycle after reset");
    in_valid = 1'b1;
    in_data  = source_word(src_next);
    src_next++;
    src_accepted++;
    pending_take = 1'b1;
  endtask

  task automatic test_first_word();
    offer_at_release();
    src_on = 1'b1;
    wait_up();
    run(5000);
    dut_reset();
    offer_at_release();
    src_on = 1'b1;
    wait_up();
    run(5000);
    drain();
    expect_count("RESTART frames answered", rx_restarts, 2, 2);
  endtask

  // Windows of 1, 2 and 63 with slow acknowledgements.
  task automatic test_window();
    int windows[3] = '{1, 2, 63};
    cfg.frame_max      = 5'd4;
    cfg.replay_timeout = 16'd8000;
    src_permille       = 1000;
    ready_permille     = 1000;
    wait_up();
    src_on = 1'b1;
    foreach (windows[i]) begin
      cfg.link_window = 6'(windows[i]);
      ret_delay       = 1000;
      max_unacked     = 0;
      run(30_000);
      expect_count($sformatf("most unacknowledged at LINK_WINDOW %0d", windows[i]), max_unacked,
                   windows[i], windows[i]);
      src_on = 1'b0;
      while (status.unacked != '0) step();
      src_on = 1'b1;
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  task automatic finish_test();
    finished = 1'b1;
    $display(
        "%s: %0d words delivered, %0d frames sent (%0d cut), receiver %0d delivered, %0d behind, %0d ahead, %0d bad, %0d RESTART",
        test_name, words_delivered, frames_sent, frames_cut, rx_delivered_frames, rx_behind,
        rx_ahead, rx_bad, rx_restarts);
    $display(
        "%s: DAQ sent %0d ACK, %0d NAK, %0d RESTART acknowledgements; link events frames %0d replays %0d NAK %0d timeouts %0d bad %0d ignored %0d fail %0d; gaps %0d",
        test_name, rx_acks, rx_naks, rx_restart_acks, ev_frame, ev_replay, ev_nak, ev_timeout,
        ev_bad, ev_ignored, ev_fail, bubbles);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
    crc_table_fill();

    errors              = 0;
    finished            = 1'b0;
    cycle               = 0;
    epoch               = 0;
    src_next            = 0;
    src_accepted        = 0;
    src_pause           = 0;
    pending_take        = 1'b0;
    cur_frame           = null;
    frames_sent         = 0;
    frames_cut          = 0;
    bubbles             = 0;
    write_hist          = '{default: 1'b0};
    rx_expected         = 1;
    rx_nak_hold         = 1'b0;
    rx_pending          = 0;
    rx_last_arrival     = 0;
    rx_delivered_frames = 0;
    rx_behind           = 0;
    rx_ahead            = 0;
    rx_bad              = 0;
    rx_restarts         = 0;
    rx_acks             = 0;
    rx_naks             = 0;
    rx_restart_acks     = 0;
    sb_epoch            = -1;
    sb_next             = 0;
    words_delivered     = 0;
    reset_counts();
    defaults();

    rst_n     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    up_ready  = 1'b0;
    ret_valid = 1'b0;
    ret_data  = '0;
    ret_error = 1'b0;
    run(RESET_CYCLES);
    rst_n = 1'b1;

    case (test_name)
      "basic":           test_basic();
      "random":          test_random(1'b0);
      "reset_random":    test_random(1'b1);
      "duplicate_tail":  test_duplicate_tail();
      "stale_restart":   test_stale_restart_ack();
      "reset_in_flight": test_reset_in_flight();
      "lost_restart":    test_lost_restart();
      "restart_ack_up":  test_restart_ack_up();
      "pending_ack":     test_pending_ack_at_reset();
      "seq_wrap":        test_seq_wrap();
      "slot_reread":     test_slot_reread();
      "buffer_full":     test_buffer_full();
      "rate":            test_rate();
      "latency":         test_latency();
      "ack_in_replay":   test_ack_in_replay();
      "nak_in_replay":   test_nak_in_replay();
      "ack_cases":       test_ack_cases();
      "replay_limit":    test_replay_limit();
      "window":          test_window();
      "nak_limit":       test_nak_limit();
      "first_word":      test_first_word();
      default:           fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
