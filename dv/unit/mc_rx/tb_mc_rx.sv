// =============================================================================
// tb_mc_rx.sv : unit testbench of the chip receiver and chip buffer
// =============================================================================

module tb_mc_rx;
  import dmp_mc_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int LATENCY_MAX = 4;
  localparam int RATE_GAP = 4;
  localparam int QUEUE_FRAGMENTS = 15;
  localparam int DRAIN_LIMIT = 20_000;

  typedef enum int {
    MODE_RESYNC,
    MODE_PROTOCOL,
    MODE_RUN
  } mode_e;

  typedef enum int {
    MERGE_STALL,
    MERGE_READ,
    MERGE_DRAIN
  } merge_e;

  class entry_c;
    bit     drop;
    int     trig;
    int     length;
    word_t  words[$];
    longint close_cycle;
  endclass

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                clk;
  logic                rst_n;
  logic                chip_valid;
  word_t               chip_data;
  logic                chip_ctrl;
  logic                chip_error;
  logic                chip_locked;
  logic                enable;
  logic [2:0]          window;
  logic [7:0]          idle_close;
  logic                flush;
  logic                buf_write;
  buf_addr_t           buf_write_addr;
  word_t               buf_write_data;
  logic [BUF_ADDR_W:0] buf_limit;
  logic [BUF_ADDR_W:0] buf_read_ptr;
  logic                desc_valid;
  descriptor_t         desc;
  logic                desc_pop;
  logic                down;
  rx_events_t          events;
  logic                read;
  logic                read_ready;
  logic                read_valid;
  word_t               read_data;
  logic                skip;
  buf_len_t            skip_length;

  dmp_mc_rx u_rx (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_valid         (chip_valid),
    .i_data          (chip_data),
    .i_ctrl          (chip_ctrl),
    .i_error         (chip_error),
    .i_locked        (chip_locked),
    .i_enable        (enable),
    .i_window        (window),
    .i_idle_close    (idle_close),
    .i_flush         (flush),
    .i_id_map        ('1),
    .o_buf_write     (buf_write),
    .o_buf_write_addr(buf_write_addr),
    .o_buf_write_data(buf_write_data),
    .o_buf_limit     (buf_limit),
    .i_buf_read_ptr  (buf_read_ptr),
    .o_desc_valid    (desc_valid),
    .o_desc          (desc),
    .i_desc_pop      (desc_pop),
    .o_down          (down),
    .o_events        (events)
  );

  dmp_mc_chip_buffer u_buffer (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_flush      (flush),
    .i_write      (buf_write),
    .i_write_addr (buf_write_addr),
    .i_write_data (buf_write_data),
    .i_limit      (buf_limit),
    .o_read_ptr   (buf_read_ptr),
    .i_read       (read),
    .o_read_ready (read_ready),
    .o_read_valid (read_valid),
    .o_read_data  (read_data),
    .i_skip       (skip),
    .i_skip_length(skip_length)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  int errors = 0;

  // ---------------------------------------------------------------------------
  // Word formats
  // ---------------------------------------------------------------------------
  function automatic word_t header_word(int htype, int bcid, int trig, int win, int flags = 0);
    return {2'(htype), 12'(bcid), 8'(trig), 2'(win), 8'(flags)};
  endfunction

  function automatic word_t with_count(word_t header, int count);
    return {header[31:18], 8'(count), header[9:0]};
  endfunction

  function automatic word_t reserved_word(int first_win, chip_flags_t flags, int bcid,
                                          int crossings);
    stored_header_t stored;
    stored           = '0;
    stored.first_win = 2'(first_win);
    stored.flags     = flags;
    stored.bcid      = 12'(bcid);
    stored.crossings = 3'(crossings);
    return word_t'(stored);
  endfunction

  function automatic word_t random_record();
    word_t record;
    record = $urandom;
    return record;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The model takes the port as the receiver does, one cycle at a time, and
  // keeps the descriptor queue and the buffer level as the datasheet gives
  // them. Merge pops and reads of a cycle are taken before its chip word.
  mode_e       m_mode;
  longint      m_last_pass;
  int          m_idle_run;
  bit          m_open;
  bit          m_dropped;
  int          m_trig;
  int          m_window;
  int          m_last_win;
  bit          m_complete;
  int          m_first_win;
  int          m_first_bcid;
  int          m_crossings;
  chip_flags_t m_flags;
  int          m_records;
  int          m_xing_index;
  word_t       m_words      [$];
  int          m_used;
  entry_c      m_queue      [$];
  entry_c      m_pending;
  int          m_count      [string];
  int          m_dut_count  [string];
  longint      m_push_cycles[$];
  longint      dut_push_cycles[$];
  int          latency_max = 0;
  int          latency_checked = 0;
  int          m_pushes;
  int          dut_pushes;
  logic [1:0]  lock_history;
  int          down_checked = 0;
  int          down_after_close = 0;
  bit          down_before = 1'b0;
  longint      m_link_close_cycle = -100;

  string       EVENT_NAMES  [7] = '{
      "protocol", "resync", "rate", "decode", "format", "truncated", "fragment"
  };

  function automatic void model_reset();
    m_mode      = MODE_RESYNC;
    m_last_pass = -100;
    m_idle_run  = 0;
    m_open      = 1'b0;
    m_dropped   = 1'b0;
    m_used      = 0;
    m_words.delete();
    m_queue.delete();
    m_pending = null;
    m_push_cycles.delete();
    dut_push_cycles.delete();
    m_pushes   = 0;
    dut_pushes = 0;
  endfunction

  function automatic void count_event(string name);
    m_count[name] = m_count[name] + 1;
  endfunction

  function automatic void model_push(entry_c entry);
    entry.close_cycle = cycle;
    m_push_cycles.push_back(cycle);
    m_pushes++;
    if (entry.drop && m_queue.size() >= 2 && m_queue[$].drop) begin
      m_queue[$].trig = entry.trig;
      return;
    end
    if (!entry.drop && m_queue.size() >= QUEUE_FRAGMENTS) begin
      $error("model: fragment %0d pushed on a queue of %0d", entry.trig, m_queue.size());
      errors++;
    end
    if (m_queue.size() >= DESC_DEPTH) begin
      $error("model: entry pushed on a full queue");
      errors++;
    end
    m_queue.push_back(entry);
  endfunction

  function automatic void model_drop_open();
    m_used    = m_used - m_words.size();
    m_dropped = 1'b1;
    m_words.delete();
  endfunction

  function automatic void model_close(bit link, bit timeout);
    entry_c entry;
    entry      = new();
    entry.trig = m_trig;
    entry.drop = m_dropped;
    if (link) begin
      m_flags.link       = 1'b1;
      m_link_close_cycle = cycle;
    end
    if (timeout) m_flags.chip_timeout = 1'b1;
    if (m_flags.format) count_event("format");
    if (m_dropped || m_flags.truncated) count_event("truncated");
    if (m_dropped) begin
      entry.length = 0;
    end else begin
      m_words[m_xing_index] = with_count(m_words[m_xing_index], m_records);
      m_words[0] = reserved_word(m_first_win, m_flags, m_first_bcid, m_crossings);
      entry.words = m_words;
      entry.length = m_words.size();
      count_event("fragment");
    end
    model_push(entry);
    m_open    = 1'b0;
    m_dropped = 1'b0;
    m_words.delete();
  endfunction

  function automatic void model_open(word_t header, int window_now);
    bit stored;
    int win;
    win          = int'(header[9:8]);
    stored       = (m_used <= BUF_DEPTH - 2) && (m_queue.size() < QUEUE_FRAGMENTS);
    m_open       = 1'b1;
    m_dropped    = !stored;
    m_trig       = int'(header[17:10]);
    m_window     = window_now;
    m_last_win   = win;
    m_complete   = (win == window_now - 1);
    m_first_win  = win;
    m_first_bcid = int'(header[29:18]);
    m_crossings  = 1;
    m_flags      = '0;
    m_flags.format = (win != 0);
    m_records    = 0;
    m_words.delete();
    if (stored) begin
      m_words.push_back('0);
      m_words.push_back(header);
      m_xing_index = 1;
      m_used       = m_used + 2;
    end
  endfunction

  function automatic void model_timeout_fragment(word_t header);
    entry_c      entry;
    chip_flags_t flags;
    entry      = new();
    entry.trig = int'(header[17:10]);
    if (m_used <= BUF_DEPTH - 1 && m_queue.size() < QUEUE_FRAGMENTS) begin
      flags              = '0;
      flags.chip_timeout = 1'b1;
      entry.drop         = 1'b0;
      entry.words.push_back(reserved_word(0, flags, int'(header[29:18]), 0));
      entry.length = 1;
      m_used       = m_used + 1;
      count_event("fragment");
    end else begin
      entry.drop   = 1'b1;
      entry.length = 0;
      count_event("truncated");
    end
    m_pending = entry;
  endfunction

  function automatic void model_port(bit valid, word_t data, bit ctrl, bit error, bit locked,
                                     bit chip_enable, int window_now, int idle_limit);
    int htype;
    int trig;
    int win;

    if (!chip_enable) begin
      if (m_open && !m_dropped) m_used = m_used - m_words.size();
      m_open    = 1'b0;
      m_dropped = 1'b0;
      m_words.delete();
      m_mode = MODE_RESYNC;
      return;
    end
    if (!locked) begin
      if (m_open) model_close(1'b1, 1'b0);
      m_mode = MODE_RESYNC;
      return;
    end
    if (!valid) return;

    if (cycle - m_last_pass < longint'(RATE_GAP)) begin
      count_event("rate");
      return;
    end
    m_last_pass = cycle;

    if (error) begin
      count_event("decode");
      m_idle_run = 0;
      if (m_open) m_flags.corrupt = 1'b1;
      return;
    end

    htype = ctrl ? int'(data[31:30]) : -1;
    trig  = int'(data[17:10]);
    win   = int'(data[9:8]);

    if (htype == 0) begin
      if (m_mode == MODE_RUN && m_open && m_complete && m_idle_run + 1 >= idle_limit) begin
        model_close(1'b0, 1'b0);
      end
      if (m_idle_run < 255) m_idle_run++;
      return;
    end
    m_idle_run = 0;

    if (m_mode != MODE_RUN && htype != 2 && htype != 3) begin
      count_event(m_mode == MODE_RESYNC ? "resync" : "protocol");
      return;
    end
    m_mode = MODE_RUN;

    case (htype)
      -1: begin
        if (!m_open) count_event("protocol");
        else if (!m_dropped) begin
          if (m_records == RECORD_COUNT_MAX) m_flags.truncated = 1'b1;
          else if (m_used < BUF_DEPTH) begin
            m_words.push_back(data);
            m_used++;
            m_records++;
          end else begin
            model_drop_open();
          end
        end
      end
      1: begin
        if (m_open) model_close(1'b0, 1'b0);
        m_mode = MODE_PROTOCOL;
        count_event("protocol");
      end
      2: begin
        if (m_open && trig == m_trig && win == m_last_win + 1 && win < m_window) begin
          m_last_win = win;
          if (win == m_window - 1) m_complete = 1'b1;
          if (!m_dropped) begin
            if (m_used < BUF_DEPTH) begin
              m_words[m_xing_index] = with_count(m_words[m_xing_index], m_records);
              m_words.push_back(data);
              m_xing_index = m_words.size() - 1;
              m_used++;
              m_crossings++;
            end else begin
              model_drop_open();
            end
          end
          m_records = 0;
        end else begin
          if (m_open) model_close(1'b0, 1'b0);
          model_open(data, window_now);
        end
      end
      3: begin
        if (m_open && trig == m_trig) begin
          model_close(1'b0, 1'b1);
        end else begin
          if (m_open) model_close(1'b0, 1'b0);
          model_timeout_fragment(data);
        end
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Model clock
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    // The receiver's lock register resets low, so the port counts as unlocked
    // in the cycle before the first one after reset.
    if (!rst_n) lock_history <= 2'b10;
    if (rst_n) begin
      // Link down as the merge sees it: never while a fragment closed at the
      // port in an earlier cycle is still on its way to the queue, and at the
      // latest after two cycles of lock low.
      if (down) begin
        down_checked++;
        if (dut_pushes < m_pushes + int'(m_pending != null)) begin
          $error("chip down before the fragment it closed is queued");
          errors++;
        end
        if (lock_history[0]) begin
          $error("chip down with the lock high in the cycle before");
          errors++;
        end
        if (!down_before && cycle - m_link_close_cycle <= 3) down_after_close++;
      end else if (lock_history == 2'b00) begin
        $error("chip not down two cycles after the lock fell");
        errors++;
      end
      lock_history <= {lock_history[0], chip_locked};
      down_before = down;

      if (desc_pop) begin
        if (m_queue.size() == 0) begin
          $error("pop with an empty model queue");
          errors++;
        end else begin
          void'(m_queue.pop_front());
        end
      end
      if (read && read_ready) m_used--;
      if (skip) m_used = m_used - int'(skip_length);

      if (flush) begin
        model_reset();
      end else if (m_pending != null) begin
        model_push(m_pending);
        m_push_cycles[$] = m_push_cycles[$] - 1;
        m_pending = null;
      end

      model_port(chip_valid, chip_data, chip_ctrl, chip_error, chip_locked, enable, int'(window),
                 int'(idle_close));

      if (u_rx.q_push && !flush) begin
        dut_push_cycles.push_back(cycle);
        dut_pushes++;
      end
      foreach (EVENT_NAMES[index]) begin
        if (events[6-index]) m_dut_count[EVENT_NAMES[index]]++;
      end
    end
  end

  // A descriptor pushed in cycle X is seen from X + 1. Each is matched with
  // the model's entry of the same rank.
  always @(posedge clk) begin
    if (rst_n) begin
      while (dut_push_cycles.size() > 0 && m_push_cycles.size() > 0) begin
        int latency;
        latency = int'(dut_push_cycles.pop_front() + 1 - m_push_cycles.pop_front());
        latency_checked++;
        if (latency > latency_max) latency_max = latency;
        if (latency > LATENCY_MAX || latency < 1) begin
          $error("descriptor seen %0d cycles after its closing word", latency);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // Chip source
  // ===========================================================================
  int gap = RATE_GAP;

  task automatic quiet(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      chip_valid <= 1'b0;
    end
  endtask

  // one word, then idle cycles up to the gap
  task automatic send(word_t data, bit ctrl, bit error = 1'b0, int spacing = -1);
    int wait_cycles;
    wait_cycles = (spacing < 0) ? gap : spacing;
    @(posedge clk);
    chip_valid <= 1'b1;
    chip_data  <= data;
    chip_ctrl  <= ctrl;
    chip_error <= error;
    if (wait_cycles > 1) quiet(wait_cycles - 1);
  endtask

  task automatic send_header(int htype, int bcid, int trig, int win, int flags = 0);
    send(header_word(htype, bcid, trig, win, flags), 1'b1);
  endtask

  task automatic send_records(int count);
    repeat (count) send(random_record(), 1'b0);
  endtask

  task automatic send_idles(int count);
    repeat (count) send('0, 1'b1);
  endtask

  // complete fragment of WINDOW crossings, closed by idle words
  task automatic send_fragment(int trig, int crossings, int records, bit close_idle = 1'b1);
    int bcid;
    bcid = $urandom_range(0, 4095);
    for (int xing = 0; xing < crossings; xing++) begin
      send_header(2, bcid + xing, trig, xing, $urandom_range(0, 7));
      send_records(records);
    end
    if (close_idle) send_idles(int'(idle_close));
  endtask

  // ===========================================================================
  // Merge
  // ===========================================================================
  merge_e merge_mode = MERGE_STALL;
  bit     merge_busy = 1'b0;
  word_t  got_words[$];

  always @(posedge clk) begin
    if (rst_n && read_valid) got_words.push_back(read_data);
  end

  task automatic merge_entry(bit allow_skip);
    entry_c expect_entry;
    int     left;
    expect_entry = m_queue[0];
    if (desc.drop !== expect_entry.drop || int'(desc.trig_id) != expect_entry.trig ||
        int'(desc.length) != expect_entry.length) begin
      $error("descriptor drop %0d id %0d length %0d, expected drop %0d id %0d length %0d",
             desc.drop, desc.trig_id, desc.length, expect_entry.drop, expect_entry.trig,
             expect_entry.length);
      errors++;
    end
    desc_pop <= 1'b1;
    if (!expect_entry.drop && allow_skip && $urandom_range(0, 3) == 0) begin
      skip        <= 1'b1;
      skip_length <= desc.length;
      @(posedge clk);
      desc_pop <= 1'b0;
      skip     <= 1'b0;
      return;
    end
    @(posedge clk);
    desc_pop <= 1'b0;
    if (expect_entry.drop) return;

    got_words.delete();
    left = expect_entry.length;
    while (left > 0) begin
      read <= ($urandom_range(0, 7) != 0);
      @(posedge clk);
      if (read && read_ready) left--;
    end
    read <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    if (got_words.size() != expect_entry.words.size()) begin
      $error("fragment %0d: %0d words read, expected %0d", expect_entry.trig, got_words.size(),
             expect_entry.words.size());
      errors++;
    end else begin
      foreach (got_words[index]) begin
        if (got_words[index] !== expect_entry.words[index]) begin
          $error("fragment %0d word %0d: %h, expected %h", expect_entry.trig, index,
                 got_words[index], expect_entry.words[index]);
          errors++;
        end
      end
    end
  endtask

  initial begin
    desc_pop    = 1'b0;
    read        = 1'b0;
    skip        = 1'b0;
    skip_length = '0;
    forever begin
      @(posedge clk);
      if (rst_n && !flush && desc_valid && merge_mode != MERGE_STALL) begin
        if (m_queue.size() == 0) begin
          $error("descriptor %0d seen with no model entry", desc.trig_id);
          errors++;
        end else begin
          merge_busy = 1'b1;
          merge_entry(merge_mode != MERGE_STALL);
          merge_busy = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check_counts(string where);
    foreach (EVENT_NAMES[index]) begin
      string name;
      name = EVENT_NAMES[index];
      if (m_count[name] != m_dut_count[name]) begin
        $error("%s: %s count %0d, expected %0d", where, name, m_dut_count[name], m_count[name]);
        errors++;
      end
    end
  endtask

  // Empties the queue through the merge and checks the counts.
  task automatic drain(string where);
    merge_e mode_before;
    int     waited;
    mode_before = merge_mode;
    quiet(8);
    merge_mode = MERGE_DRAIN;
    waited     = 0;
    while ((m_queue.size() != 0 || m_pending != null || desc_valid || merge_busy) &&
           waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    quiet(8);
    merge_mode = mode_before;
    if (m_queue.size() != 0 || desc_valid) begin
      $error("%s: queue not drained, model %0d entries, descriptor valid %0d", where,
             m_queue.size(), desc_valid);
      errors++;
    end
    check_counts(where);
  endtask

  // checks the model's entry at a rank against the datasheet's expectation
  task automatic expect_entry(string where, int rank, bit drop, int trig, int length,
                              chip_flags_t flags = '0, int crossings = -1);
    stored_header_t stored;
    if (rank >= m_queue.size()) begin
      $error("%s: no entry %0d", where, rank);
      errors++;
      return;
    end
    if (m_queue[rank].drop != drop || m_queue[rank].trig != trig ||
        m_queue[rank].length != length) begin
      $error("%s: entry %0d drop %0d id %0d length %0d, expected drop %0d id %0d length %0d",
             where, rank, m_queue[rank].drop, m_queue[rank].trig, m_queue[rank].length, drop,
             trig, length);
      errors++;
      return;
    end
    if (drop) return;
    stored = stored_header_t'(m_queue[rank].words[0]);
    if (stored.flags != flags || (crossings >= 0 && int'(stored.crossings) != crossings)) begin
      $error("%s: entry %0d flags %b crossings %0d, expected %b %0d", where, rank, stored.flags,
             stored.crossings, flags, crossings);
      errors++;
    end
  endtask

  task automatic expect_queue_size(string where, int size);
    if (m_queue.size() != size) begin
      $error("%s: %0d entries, expected %0d", where, m_queue.size(), size);
      errors++;
    end
  endtask

  task automatic expect_count(string where, string name, int count);
    if (m_count[name] != count) begin
      $error("%s: %s count %0d, expected %0d", where, name, m_count[name], count);
      errors++;
    end
  endtask

  function automatic chip_flags_t flag_set(bit timeout = 0, bit corrupt = 0, bit format = 0,
                                           bit truncated = 0, bit link = 0);
    chip_flags_t flags;
    flags              = '0;
    flags.chip_timeout = timeout;
    flags.corrupt      = corrupt;
    flags.format       = format;
    flags.truncated    = truncated;
    flags.link         = link;
    return flags;
  endfunction

  // clears the model's counts so that a case can check its own
  task automatic clear_counts();
    quiet(4);
    foreach (EVENT_NAMES[index]) begin
      m_count[EVENT_NAMES[index]]     = 0;
      m_dut_count[EVENT_NAMES[index]] = 0;
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  task automatic test_headers();
    merge_mode = MERGE_STALL;
    window     <= 3'd3;
    idle_close <= 8'd6;
    quiet(4);

    // resync until the first type-2 header
    clear_counts();
    send_records(3);
    send_header(1, 5, 0, 0);
    send_idles(2);
    expect_count("resync", "resync", 4);

    // opens, continues, closes after IDLE_CLOSE
    send_header(2, 100, 1, 0);
    send_records(2);
    send_header(2, 101, 1, 1);
    send_header(2, 102, 1, 2);
    send_records(1);
    send_idles(6);
    expect_entry("complete", 0, 0, 1, 7, '0, 3);

    // type 3 with the open fragment's ID ends it
    send_header(2, 200, 2, 0);
    send_records(3);
    send_header(3, 300, 2, 0);
    expect_entry("type-3 same ID", 1, 0, 2, 5, flag_set(.timeout(1)), 1);

    // type 3 with another ID closes the fragment, then forms its own
    send_header(2, 210, 3, 0);
    send_records(1);
    send_header(3, 310, 9, 0);
    quiet(2);
    expect_entry("type-3 other ID, first", 2, 0, 3, 3, '0, 1);
    expect_entry("type-3 other ID, second", 3, 0, 9, 1, flag_set(.timeout(1)), 0);

    // type 3 with no fragment open
    send_header(3, 320, 10, 0);
    quiet(2);
    expect_entry("type-3 alone", 4, 0, 10, 1, flag_set(.timeout(1)), 0);

    // type 2 with another ID
    send_header(2, 400, 11, 0);
    send_records(2);
    send_header(2, 410, 12, 0);
    expect_entry("other ID", 5, 0, 11, 4, '0, 1);

    // WIN_IDX out of sequence, then WIN_IDX 0 with the same ID
    send_header(2, 412, 12, 2);
    expect_entry("out of sequence", 6, 0, 12, 2, '0, 1);
    send_records(1);
    send_header(2, 413, 12, 0);
    expect_entry("FORMAT", 7, 0, 12, 3, flag_set(.format(1)), 1);

    // next WIN_IDX but at WINDOW
    send_header(2, 414, 12, 1);
    send_header(2, 415, 12, 2);
    send_header(2, 416, 12, 3);
    expect_entry("past WINDOW", 8, 0, 12, 4, '0, 3);

    // type 1 closes and starts a protocol error
    clear_counts();
    send_header(1, 500, 0, 0);
    expect_entry("type 1", 9, 0, 12, 2, flag_set(.format(1)), 1);
    send_records(2);
    send_header(1, 501, 0, 0);
    send_idles(1);
    expect_count("type 1", "protocol", 4);

    // a record with no fragment open
    send_header(3, 600, 14, 0);
    send_records(1);
    expect_count("stray record", "protocol", 5);
    expect_queue_size("headers", 11);

    drain("headers");
  endtask

  task automatic test_idle_close();
    merge_mode = MERGE_STALL;
    window     <= 3'd2;
    idle_close <= 8'd5;
    quiet(4);
    send_header(2, 10, 20, 0);

    // idle words before the last window header close nothing
    send_idles(12);
    send_header(2, 11, 20, 1);

    // one idle word under the limit, then a record
    send_idles(4);
    send_records(1);
    expect_queue_size("under the limit", 0);

    // at the limit
    send_idles(4);
    expect_queue_size("one short", 0);
    send_idles(1);
    expect_entry("at the limit", 0, 0, 20, 4, '0, 2);

    // IDLE_CLOSE of 1 and of 255
    idle_close <= 8'd1;
    window     <= 3'd1;
    send_header(2, 30, 21, 0);
    send_idles(1);
    expect_entry("limit 1", 1, 0, 21, 2, '0, 1);
    idle_close <= 8'd255;
    send_header(2, 31, 22, 0);
    send_idles(254);
    send_records(1);
    send_idles(254);
    expect_queue_size("limit 255", 2);
    send_idles(1);
    expect_entry("limit 255", 2, 0, 22, 3, '0, 1);
    drain("idle close");
  endtask

  task automatic test_cap();
    // A crossing of 255 records and its two words exceed the buffer, so the
    // cap meets a full buffer first and the fragment is dropped whole.
    merge_mode = MERGE_STALL;
    window     <= 3'd1;
    idle_close <= 8'd8;
    clear_counts();
    send_header(2, 40, 30, 0);
    send_records(300);
    send_idles(8);
    expect_entry("cap", 0, 1, 30, 0);
    expect_count("cap", "truncated", 1);
    drain("cap");

    // 254 records fill the buffer exactly
    send_header(2, 41, 31, 0);
    send_records(254);
    send_idles(8);
    expect_entry("full crossing", 0, 0, 31, 256, '0, 1);
    drain("full crossing");
  endtask

  task automatic test_buffer_full();
    merge_mode = MERGE_STALL;
    window     <= 3'd2;
    idle_close <= 8'd4;
    quiet(4);

    // mid-crossing: three fragments of 62 words, the fourth meets the end
    for (int trig = 40; trig < 43; trig++) send_fragment(trig, 2, 29);
    send_fragment(43, 2, 40);
    expect_entry("mid-crossing", 3, 1, 43, 0);

    // later fragments extend the drop entry
    send_fragment(44, 2, 40);
    send_fragment(45, 2, 40);
    expect_entry("drop extended", 3, 1, 45, 0);
    expect_queue_size("drop extended", 4);
    drain("buffer full mid-crossing");

    // at a header: the buffer ends with the first crossing's last record
    for (int trig = 50; trig < 53; trig++) send_fragment(trig, 2, 29);
    send_header(2, 60, 53, 0);
    send_records(71);
    send_header(2, 61, 53, 1);
    send_records(1);
    send_idles(4);
    expect_entry("at a header", 3, 1, 53, 0);

    // at an opening header, then at a type-3 header
    send_header(2, 62, 54, 0);
    send_records(70);
    send_header(2, 63, 55, 0);
    send_header(3, 64, 56, 0);
    send_header(2, 65, 57, 0);
    send_header(3, 66, 58, 0);
    quiet(2);
    expect_entry("closed at full", 4, 0, 54, 72, '0, 1);
    expect_entry("at an opening header", 5, 1, 55, 0);
    expect_entry("type 3 in the last word", 6, 0, 56, 1, flag_set(.timeout(1)), 0);
    expect_entry("at a type-3 header", 7, 1, 58, 0);
    expect_queue_size("full buffer", 8);
    drain("buffer full at a header");

    // a fragment behind a drop entry at the head does not extend it
    window <= 3'd1;
    send_fragment(59, 1, 250);
    send_header(2, 72, 57, 0);
    send_records(10);
    send_idles(4);
    expect_queue_size("drop at the head", 2);
    merge_mode = MERGE_READ;
    wait (m_queue.size() == 1);
    merge_mode = MERGE_STALL;
    send_header(2, 73, 58, 0);
    send_records(300);
    send_idles(4);
    expect_queue_size("drop behind the head", 2);
    drain("drop behind a drop head");
  endtask

  task automatic test_queue_full();
    merge_mode = MERGE_STALL;
    window     <= 3'd1;
    idle_close <= 8'd3;
    quiet(4);
    clear_counts();
    for (int trig = 0; trig < 15; trig++) send_fragment(70 + trig, 1, 1);
    expect_queue_size("fifteen", 15);

    // the sixteenth entry is a drop entry, extended by later drops
    send_fragment(85, 1, 1);
    send_header(3, 5, 86, 0);
    send_fragment(87, 1, 2);
    expect_queue_size("sixteen", 16);
    expect_entry("sixteen", 15, 1, 87, 0);
    expect_count("queue full", "truncated", 3);

    // one pop makes room for a drop only, a second for a fragment
    merge_mode = MERGE_READ;
    wait (m_queue.size() == 15);
    merge_mode = MERGE_STALL;
    send_fragment(88, 1, 1);
    expect_entry("one pop", 14, 1, 88, 0);
    merge_mode = MERGE_READ;
    wait (m_queue.size() == 13);
    merge_mode = MERGE_STALL;
    send_fragment(89, 1, 1);
    expect_entry("two pops", 13, 0, 89, 3, '0, 1);
    drain("queue full");
  endtask

  task automatic test_errors();
    merge_mode = MERGE_READ;
    window     <= 3'd2;
    idle_close <= 8'd4;
    quiet(4);
    clear_counts();

    // decode errors in a fragment and in resync
    send_header(2, 80, 90, 0);
    send_records(2);
    send(random_record(), 1'b0, 1'b1);
    send_header(2, 81, 90, 1);
    send(header_word(2, 0, 0, 0), 1'b1, 1'b1);
    send_idles(4);
    expect_count("decode", "decode", 2);

    // rate: a word one to three cycles after the last is dropped
    send(header_word(2, 82, 91, 0), 1'b1, 1'b0, 1);
    send(random_record(), 1'b0, 1'b0, 2);
    send(random_record(), 1'b0, 1'b1, 1);
    send(random_record(), 1'b0, 1'b0, 4);
    send(random_record(), 1'b0, 1'b0, 4);
    send_header(2, 83, 91, 1);
    send_idles(4);
    expect_count("rate", "rate", 2);

    // loss of lock closes the fragment, and resync follows
    send_header(2, 84, 92, 0);
    send_records(3);
    @(posedge clk);
    chip_locked <= 1'b0;
    send_records(2);
    @(posedge clk);
    chip_locked <= 1'b1;
    quiet(3);
    send_records(2);
    send_header(1, 0, 0, 0);
    send_idles(3);
    send_header(2, 85, 93, 0);
    send_header(2, 86, 93, 1);
    send_idles(4);
    expect_count("lock", "resync", 3);

    // lock lost in the cycle after a closing header
    send_header(2, 87, 94, 0);
    send(header_word(2, 88, 95, 0), 1'b1, 1'b0, 1);
    @(posedge clk);
    chip_valid  <= 1'b0;
    chip_locked <= 1'b0;
    quiet(3);
    chip_locked <= 1'b1;
    quiet(4);

    // disabled: the open fragment leaves no trace
    send_header(2, 89, 96, 0);
    send_records(4);
    enable <= 1'b0;
    send_records(2);
    enable <= 1'b1;
    send_records(1);
    send_header(2, 90, 97, 0);
    send_idles(1);
    send_header(2, 91, 97, 1);
    send_idles(4);
    drain("errors");
  endtask

  task automatic test_flush();
    merge_mode = MERGE_STALL;
    window     <= 3'd1;
    idle_close <= 8'd4;
    quiet(4);
    for (int trig = 0; trig < 4; trig++) send_fragment(100 + trig, 1, 20);
    send_header(2, 5, 104, 0);
    send_records(3);
    enable <= 1'b0;
    quiet(3);
    flush <= 1'b1;
    quiet(1);
    flush <= 1'b0;
    quiet(2);
    enable <= 1'b1;
    quiet(2);
    if (desc_valid) begin
      $error("flush: descriptor queue not empty");
      errors++;
    end
    send_records(2);
    send_fragment(110, 1, 5);
    send_fragment(111, 1, 5);
    drain("flush");
  endtask

  // ===========================================================================
  // Random runs
  // ===========================================================================
  int next_trig = 0;

  task automatic random_word_gap();
    gap = ($urandom_range(0, 19) == 0) ? $urandom_range(1, 3) : $urandom_range(4, 9);
  endtask

  task automatic random_fragment();
    int crossings;
    int trig;
    int bcid;
    int kind;
    trig      = next_trig;
    next_trig = (next_trig + 1) % 256;
    crossings = int'(window);
    bcid      = $urandom_range(0, 4095);
    kind      = $urandom_range(0, 99);

    if (kind < 5) begin
      random_word_gap();
      send_header(3, bcid, trig, 0);
      return;
    end
    for (int xing = 0; xing < crossings; xing++) begin
      int records;
      int win;
      win = xing;
      if (kind >= 5 && kind < 9 && xing == crossings - 1) win = (xing + 2) % 4;
      random_word_gap();
      send_header(2, bcid + xing, trig, win, $urandom_range(0, 255));
      records = ($urandom_range(0, 9) == 0) ? $urandom_range(20, 90) : $urandom_range(0, 6);
      for (int record = 0; record < records; record++) begin
        random_word_gap();
        send(random_record(), 1'b0, $urandom_range(0, 199) == 0);
        if ($urandom_range(0, 49) == 0) begin
          random_word_gap();
          send_idles($urandom_range(1, int'(idle_close) - 1));
        end
      end
      if (kind >= 9 && kind < 13 && xing == 0) begin
        random_word_gap();
        send_header(3, bcid, trig, 0);
        return;
      end
      if (kind >= 13 && kind < 16) begin
        @(posedge clk);
        chip_locked <= 1'b0;
        quiet($urandom_range(1, 6));
        chip_locked <= 1'b1;
        if ($urandom_range(0, 1) == 0) send_records($urandom_range(1, 3));
        return;
      end
      if (kind >= 16 && kind < 18) begin
        random_word_gap();
        send_header(1, bcid, 0, 0);
        send_records($urandom_range(0, 3));
        return;
      end
      if (kind == 18) begin
        enable <= 1'b0;
        quiet($urandom_range(1, 6));
        enable <= 1'b1;
        return;
      end
    end
    gap = RATE_GAP;
    if ($urandom_range(0, 3) != 0) send_idles(int'(idle_close) + $urandom_range(0, 3));
    if ($urandom_range(0, 19) == 0) send_records($urandom_range(1, 2));
  endtask

  task automatic test_random(int phases);
    for (int phase = 0; phase < phases; phase++) begin
      int fragments;
      window     <= 3'($urandom_range(1, 4));
      idle_close <= 8'($urandom_range(2, 12));
      case ($urandom_range(0, 2))
        0: merge_mode = MERGE_STALL;
        default: merge_mode = MERGE_READ;
      endcase
      quiet(2);
      fragments = $urandom_range(5, 40);
      repeat (fragments) random_fragment();
      gap = RATE_GAP;
      drain($sformatf("random phase %0d", phase));
      if ($urandom_range(0, 9) == 0) begin
        enable <= 1'b0;
        quiet(3);
        flush <= 1'b1;
        quiet(1);
        flush <= 1'b0;
        enable <= 1'b1;
        quiet(3);
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  bit finished = 1'b0;

  initial begin
    int    seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    void'($urandom(seed));
    $display("test %s seed %0d", test, seed);

    rst_n       = 1'b0;
    chip_valid  = 1'b0;
    chip_data   = '0;
    chip_ctrl   = 1'b0;
    chip_error  = 1'b0;
    chip_locked = 1'b1;
    enable      = 1'b1;
    window      = 3'd3;
    idle_close  = 8'd16;
    flush       = 1'b0;
    model_reset();
    clear_counts();
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    case (test)
      "headers": test_headers();
      "limits": begin
        test_idle_close();
        test_cap();
        test_buffer_full();
        test_queue_full();
      end
      "errors": begin
        test_errors();
        test_flush();
      end
      "random": test_random(40);
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    drain("end");

    finished = 1'b1;
    $display("descriptor latency: %0d descriptors, at most %0d cycles", latency_checked,
             latency_max);
    $display("link down: %0d cycles checked, %0d right after a fragment closed by the loss",
             down_checked, down_after_close);
    if (errors == 0) begin
      $display("fragments %0d, drops and truncations %0d, protocol %0d, resync %0d",
               m_count["fragment"], m_count["truncated"], m_count["protocol"], m_count["resync"]);
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // A simulator that stops at the first $error still reports the verdict.
  final begin
    if (!finished) $display("TEST FAILED");
  end

endmodule
