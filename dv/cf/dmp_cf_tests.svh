// =============================================================================
// dmp_cf_tests.svh : cluster finder top-level tests and targets
// =============================================================================

class dmp_cf_tests;
  localparam real COMPRESSION_LIMIT = 0.85;
  localparam real DRAIN_LIMIT       = 0.75;
  localparam longint RATED_RECORDS  = 1_000_000;

  dmp_cf_env env;
  dmp_cf_rng rng;
  longint    records_limit;
  int        target_misses;
  int        bcid;
  longint    random_records = 60000;
  longint    target_records = RATED_RECORDS;
  longint    drain_records  = 200000;

  function new(dmp_cf_env env, longint seed);
    this.env = env;
    rng      = new(seed ^ 64'h5A5A_1234);
    void'($value$plusargs("records=%d", random_records));
    target_records = random_records > RATED_RECORDS ? random_records : RATED_RECORDS;
    if ($value$plusargs("target_records=%d", target_records)) ;
    if ($value$plusargs("drain_records=%d", drain_records)) ;
  endfunction

  function bit known(string name);
    case (name)
      "random", "idle_inside", "loads", "headers", "repeats", "boundaries", "long", "fallback",
      "ctrl", "registers", "reset", "counter_reads", "rated_ctrl", "target_rated", "target_drain":
        return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task run(string name);
    model_check();
    env.wait_cycles(12);
    case (name)
      "random":       random_test();
      "idle_inside":  idle_inside_test();
      "loads":        loads_test();
      "headers":      headers_test();
      "repeats":      repeats_test();
      "boundaries":   boundaries_test();
      "long":         long_test();
      "fallback":     fallback_test();
      "ctrl":         ctrl_test();
      "registers":    registers_test();
      "reset":        reset_test();
      "counter_reads": counter_reads_test();
      "rated_ctrl":   rated_ctrl_test();
      "target_rated": target_rated_test();
      "target_drain": target_drain_test();
      default: ;
    endcase
    end_test();
  endtask

  // ---------------------------------------------------------------------------
  // Model against the examples of the datasheet
  // ---------------------------------------------------------------------------
  function void model_check();
    dmp_cf_model model;
    bit [31:0]   seen[$];
    model = new();
    model.word_in(make_record(10, 5, 8'h03, 50), 1'b0, CF_CTRL_RESET);
    model.word_in(make_record(11, 5, 8'h01, 90), 1'b0, CF_CTRL_RESET);
    model.word_in(32'h0, 1'b1, CF_CTRL_RESET);
    model.word_in(make_record(10, 5, 8'h09, 50), 1'b0, CF_CTRL_RESET);
    model.word_in(make_record(30, 5, 8'h81, 50), 1'b0, CF_CTRL_RESET);
    model.word_in(32'h0, 1'b1, CF_CTRL_RESET);
    foreach (model.expected[i]) seen.push_back(model.expected[i].data);
    if (seen.size() != 4 || seen[0] != 32'h0A0A_1904 || seen[1] != 32'h0B0A_1900 ||
        seen[2] != make_record(10, 5, 8'h09, 50) || seen[3] != make_record(30, 5, 8'h81, 50) ||
        model.expected[2].kind != KIND_RECORD || model.expected[2].counter != CNT_RAW_FALLBACK)
      env.fail("the model does not give the examples of the datasheet");
  endfunction

  // ---------------------------------------------------------------------------
  // Building blocks
  // ---------------------------------------------------------------------------
  function void header();
    env.source.push(make_header(TYPE_CROSSING, bcid % 4096), 1'b1);
    bcid++;
  endfunction

  function void record(int d, int grow, int pattern, int fine, bit flag = 1'b0, bit error = 1'b0);
    env.source.push_record(make_record(d, grow, pattern, fine, flag, error));
  endfunction

  function void add_pixel(ref dmp_cf_pixel_t pixels[$], input int column, input int row);
    dmp_cf_pixel_t pixel;
    pixel.column = column;
    pixel.row    = row;
    pixels.push_back(pixel);
  endfunction

  // records of the groups the pixels touch, FINE from fine in steps of fine_step
  function void pixels_to_records(dmp_cf_pixel_t pixels[$], int fine, int fine_step = 0);
    dmp_cf_group_t groups[$];
    dmp_cf_traffic::groups(pixels, groups);
    foreach (groups[g]) begin
      record(int'(groups[g].sector) * 64 + int'(groups[g].dcol), int'(groups[g].grow),
             int'(groups[g].pattern), (fine + g * fine_step) % (CF_FINE_MAX + 1));
    end
  endfunction

  // random particles of the traffic model in one load
  function void particles(dmp_cf_traffic traffic, int count);
    for (int i = 0; i < count; i++) begin
      dmp_cf_pixel_t pixels[$];
      traffic.particle(pixels);
      pixels_to_records(pixels, int'(rng.range(0, CF_FINE_MAX)), int'(rng.range(0, 60)));
    end
  endfunction

  // post a random register access at a random time
  function void random_access(int ctrl_pm, int clear_pm);
    longint start;
    start = env.cycle + rng.range(1, 600);
    if (rng.chance(ctrl_pm)) begin
      int unsigned value;
      value = int'(rng.next());
      case (rng.range(0, 5))
        0:       value[15:8] = 8'd191;
        1:       value[15:8] = 8'(rng.range(0, 8));
        2:       value[15:8] = 8'(rng.range(192, 255));
        default: value[15:8] = 8'(rng.range(0, 191));
      endcase
      value[0] = rng.chance(800);
      void'(env.apb.post(1'b1, CF_ADDR_CTRL, value, start));
    end else if (rng.chance(clear_pm)) begin
      // PIECES and LOADS_CUT step inside the block, so they are cleared only when quiet
      int field;
      field = int'(rng.range(0, 6));
      if (field >= CNT_PIECES) field = CNT_STALLS;
      void'(env.apb.post(1'b1, count_addr(field), int'(rng.next()), start));
    end else begin
      case (rng.range(0, 3))
        0: void'(env.apb.post(1'b0, CF_ADDR_ID, 0, start));
        1: void'(env.apb.post(1'b0, CF_ADDR_STATUS, 0, start));
        2: void'(env.apb.post(1'b0, count_addr(int'(rng.range(0, 8))), 0, start));
        default: void'(env.apb.post(1'b1, 'h0000C + 4 * int'(rng.range(0, 3)) * 16, int'(rng.next()), start));
      endcase
    end
  endfunction

  // Runs a stream until its budget is sent, with register traffic alongside.
  task run_stream(dmp_cf_stream stream, longint records, int ctrl_pm, int clear_pm, int stall_pm = 0);
    stream.start(env.cycle);
    env.source.stream        = stream;
    env.source.record_budget = records;
    while (env.source.busy()) begin
      if (!env.apb.busy() && (ctrl_pm > 0 || clear_pm > 0)) random_access(ctrl_pm, clear_pm);
      if (stall_pm > 0 && env.cycle >= env.sink.stall_until && rng.chance(stall_pm))
        env.sink.stall(env.cycle + 1, rng.range(20, 600));
      env.wait_cycles(16);
    end
    env.source.stream = null;
  endtask

  function dmp_cf_stream new_stream();
    dmp_cf_stream stream;
    stream = new(rng, int'(rng.range(1, 1 << 30)));
    return stream;
  endfunction

  function void offer_policy(int gap_pm, int idle_pm, int idle_fill_pm, int idle_bits_pm);
    env.source.gap_pm       = gap_pm;
    env.source.idle_pm      = idle_pm;
    env.source.idle_fill_pm = idle_fill_pm;
    env.source.idle_bits_pm = idle_bits_pm;
  endfunction

  // ---------------------------------------------------------------------------
  // Random streams
  // ---------------------------------------------------------------------------
  task random_test();
    dmp_cf_stream stream;
    longint       share;
    share = random_records / 4;

    // rated crossings with all header types and flags
    stream                     = new_stream();
    stream.cycles_per_crossing = CF_CYCLES_PER_BC;
    stream.trigger_pm          = 150;
    stream.flag_pm             = 40;
    stream.timeout_pm          = 40;
    stream.empty_pm            = 40;
    stream.burst_pm            = 10;
    stream.random_pm           = 200;
    stream.error_pm            = 30;
    offer_policy(30, 10, 1000, 200);
    env.sink.ready_low_pm      = 100;
    run_stream(stream, share, 300, 300);

    // unpaced, with output stalls
    stream                     = new_stream();
    stream.trigger_pm          = 300;
    stream.flag_pm             = 60;
    stream.timeout_pm          = 60;
    stream.empty_pm            = 60;
    stream.burst_pm            = 30;
    stream.random_pm           = 300;
    stream.error_pm            = 50;
    offer_policy(100, 30, 200, 300);
    env.sink.ready_low_pm      = 300;
    run_stream(stream, share, 400, 300, 30);

    // dense crossings, narrow windows and ENABLE changes
    stream                      = new_stream();
    stream.cycles_per_crossing  = 10;
    stream.records_per_crossing = 12.0;
    stream.random_pm            = 500;
    stream.error_pm             = 20;
    stream.burst_pm             = 20;
    offer_policy(10, 20, 500, 100);
    env.sink.ready_low_pm       = 200;
    run_stream(stream, share, 900, 100);

    // idle between every pair of words now and then
    stream                      = new_stream();
    stream.records_per_crossing = 20.0;
    stream.random_pm            = 300;
    stream.error_pm             = 40;
    stream.timeout_pm           = 100;
    offer_policy(200, 150, 300, 500);
    env.sink.ready_low_pm       = 50;
    run_stream(stream, share, 300, 300, 10);

    env.source.push_idle();
    env.drain();
    records_limit = 1;
  endtask

  task idle_inside_test();
    dmp_cf_stream stream;
    dmp_cf_traffic traffic;
    traffic = new(int'(rng.range(1, 1000)));

    // a single idle at every place of a small load
    for (int at = 0; at <= 6; at++) begin
      header();
      for (int i = 0; i < 6; i++) begin
        if (i == at) env.source.push_idle();
        record(100 + i / 2, 20 + i % 2, 8'h33, 10 * i);
      end
      if (at == 6) env.source.push_idle();
    end

    // idle words with low bits set, and two idles in a row
    header();
    record(10, 10, 8'h01, 5);
    env.source.push(32'h3FFF_FFFF, 1'b1);
    record(10, 11, 8'h01, 6);
    env.source.push_idle();
    env.source.push(32'h0000_0001, 1'b1);
    record(11, 11, 8'h10, 7);
    header();
    env.wait_source();

    // crossings of the traffic model with idles scattered inside
    stream                     = new_stream();
    stream.cycles_per_crossing = CF_CYCLES_PER_BC;
    offer_policy(50, 250, 800, 300);
    run_stream(stream, 20000, 0, 0);
    env.source.push_idle();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Loads over 32 records
  // ---------------------------------------------------------------------------
  task loads_test();
    dmp_cf_traffic traffic;
    int            sizes[$] = '{31, 32, 33, 100, 64, 1, 63, 96};
    traffic = new(int'(rng.range(1, 1000)));
    env.sink.ready_low_pm = 200;

    foreach (sizes[k]) begin
      for (int pass = 0; pass < 4; pass++) begin
        int count;
        int grow;
        header();
        count = 0;
        // dense clusters in a small area, so pieces cross the cut
        grow = int'(rng.range(0, 56));
        while (count < sizes[k]) begin
          int d;
          d = int'(rng.range(0, 250));
          case (pass)
            0: record(d % 16 + 40, grow + int'(rng.range(0, 6)), int'(rng.range(1, 255)), int'(rng.range(0, 191)));
            1: record(count % 12 + 120, grow + count / 12 % 4, 8'hFF, count);
            2: record(d, int'(rng.range(0, 63)), int'(rng.range(1, 255)), int'(rng.range(0, 191)),
                      rng.chance(100), rng.chance(100));
            default: record(count / 4 + 60, grow + count % 4, 8'h99, 100);
          endcase
          count++;
        end
        // the closing word: header, idle, or a load cut at 32 left to the next header
        if (pass == 1) env.source.push_idle();
        if (pass == 2) begin
          env.source.push_idle();
          env.source.push_idle();
        end
      end
    end
    header();
    header();

    // traffic model particles in long segments
    for (int i = 0; i < 40; i++) begin
      header();
      particles(traffic, int'(rng.range(10, 70)));
    end
    header();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Headers against a stalled output
  // ---------------------------------------------------------------------------
  task headers_test();
    dmp_cf_stream stream;
    int unsigned  status;
    bit           slverr;
    longint       words_before;

    // bare headers while the output holds its word: 1 in the output buffer's
    // spare register, 16 queued and 2 at the input
    env.sink.ready_low_pm = 0;
    env.wait_cycles(20);
    env.sink.stall(env.cycle + 1, 1 << 30);
    env.wait_cycles(2);
    words_before = env.in_words;
    for (int i = 0; i < 30; i++) begin
      case (i % 3)
        0: env.source.push(make_header(TYPE_TRIGGER, i, i, i % 4, 3'b000), 1'b1);
        1: env.source.push(make_header(TYPE_TIMEOUT, i, i, 0, 3'b010), 1'b1);
        default: env.source.push(make_header(TYPE_CROSSING, i, 0, 0, 3'b101), 1'b1);
      endcase
    end
    env.wait_cycles(100);
    if (env.in_words - words_before != CF_OUTPUT_SPARE + CF_HEADER_DEPTH + CF_INPUT_DEPTH)
      env.fail($sformatf("%0d headers taken against a stalled output, %0d expected", env.in_words - words_before,
                         CF_OUTPUT_SPARE + CF_HEADER_DEPTH + CF_INPUT_DEPTH));
    if (env.vif.in_ready !== 1'b0) env.fail("o_ready high with the header queue full");
    env.read(CF_ADDR_STATUS, status, slverr);
    if (status != (CF_HEADER_DEPTH << 16))
      env.fail($sformatf("STATUS reads %08h with the header queue full, %08h expected", status, CF_HEADER_DEPTH << 16));
    env.sink.stall_until = -1;
    env.drain();

    // a load, then a burst of headers, against a stalled output
    for (int pass = 0; pass < 6; pass++) begin
      env.drain();
      env.sink.stall(env.cycle + 1, 1 << 30);
      header();
      for (int i = 0; i < 5 + 5 * pass; i++) record(30 + i, 40, 8'h0F, i);
      for (int i = 0; i < 24; i++) env.source.push(make_header(TYPE_TIMEOUT, i, i, 0, 3'(i)), 1'b1);
      env.wait_cycles(200);
      env.read(CF_ADDR_STATUS, status, slverr);
      if (status[20:16] != CF_HEADER_DEPTH)
        env.fail($sformatf("STATUS.HDR_LEVEL reads %0d behind a stalled load, %0d expected", status[20:16],
                           CF_HEADER_DEPTH));
      if (status[8] != 1'b1)
        env.fail($sformatf("STATUS reads %08h, ENCODE_BUSY low with words held by a stalled output", status));
      env.sink.stall_until = -1;
      env.wait_source();
    end

    // a closing header that waits at the input still closes its load
    env.drain();
    env.sink.stall(env.cycle + 1, 1 << 30);
    for (int i = 0; i < CF_HEADER_DEPTH - 1; i++) env.source.push(make_header(TYPE_TRIGGER, i, 7, 0, 3'b000), 1'b1);
    for (int i = 0; i < 5; i++) record(90 + i, 12, 8'h21, i);
    header();
    for (int i = 0; i < 5; i++) record(120, 12 + i, 8'h12, i);
    header();
    env.wait_cycles(200);
    env.read(CF_ADDR_STATUS, status, slverr);
    if (status[0] != 1'b0 || status[20:16] != CF_HEADER_DEPTH)
      env.fail($sformatf("STATUS reads %08h with the closing header waiting at the input", status));
    env.sink.stall_until = -1;
    env.drain();

    // header bursts and empty windows against long stalls
    stream                     = new_stream();
    stream.cycles_per_crossing = CF_CYCLES_PER_BC;
    stream.trigger_pm          = 500;
    stream.timeout_pm          = 200;
    stream.empty_pm            = 300;
    stream.burst_pm            = 150;
    stream.flag_pm             = 100;
    offer_policy(0, 0, 500, 0);
    env.sink.ready_low_pm = 100;
    run_stream(stream, 10000, 0, 0, 60);
    env.source.push_idle();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Repeated groups
  // ---------------------------------------------------------------------------
  task repeats_test();
    // the same group again, hit pixels overlapping or not
    header();
    record(50, 20, 8'h01, 10);
    record(50, 20, 8'h01, 11);
    record(50, 20, 8'h03, 12);
    record(51, 20, 8'h01, 13);
    record(50, 21, 8'h01, 14);
    record(51, 20, 8'h10, 15);

    // raw entries first, so the later entry of the group is the first one that links
    header();
    record(80, 30, 8'h01, 10, 1'b1, 1'b0);
    record(80, 30, 8'h02, 11, 1'b0, 1'b1);
    record(80, 30, 8'h04, 12);
    record(81, 30, 8'h01, 13);
    record(80, 30, 8'h08, 14);

    // five times one group amid a cluster
    header();
    for (int i = 0; i < 5; i++) begin
      record(200, 60, 8'h11 << (i % 4), 20 * i);
      record(199 + i % 3, 59 + i % 2, 8'h80 >> i, 20 * i + 3);
    end

    // random repeats
    for (int k = 0; k < 200; k++) begin
      int d;
      int grow;
      header();
      d    = int'(rng.range(0, 255));
      grow = int'(rng.range(0, 63));
      for (int i = 0; i < int'(rng.range(2, 32)); i++) begin
        int near_d;
        int near_grow;
        near_d = d + int'(rng.range(0, 2)) - 1;
        near_grow = grow + int'(rng.range(0, 2)) - 1;
        if (near_d < 0 || near_d > 255) near_d = d;
        if (near_grow < 0 || near_grow > 63) near_grow = grow;
        record(near_d, near_grow, int'(rng.range(0, 255)), int'(rng.range(0, 191)), rng.chance(50), rng.chance(50));
      end
    end
    header();
    env.sink.ready_low_pm = 150;
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Sector boundaries and matrix edges
  // ---------------------------------------------------------------------------
  task boundaries_test();
    int shapes[4][4][2] = '{'{'{0, 0}, '{1, 0}, '{-1, -1}, '{-1, -1}},
                            '{'{0, 0}, '{1, 0}, '{0, 1}, '{1, 1}},
                            '{'{0, 0}, '{0, 1}, '{1, 1}, '{-1, -1}},
                            '{'{1, 0}, '{0, 1}, '{1, 1}, '{-1, -1}}};
    int columns[$] = '{127, 126, 255, 254, 383, 382, 0, 510, 1, 509};
    int rows[$]    = '{0, 254, 3, 4, 127, 128, 1, 252};

    env.sink.ready_low_pm = 150;

    // every shape at every boundary column and edge row
    foreach (columns[c]) begin
      foreach (rows[r]) begin
        header();
        for (int s = 0; s < 4; s++) begin
          dmp_cf_pixel_t pixels[$];
          foreach (shapes[s][p]) begin
            if (shapes[s][p][0] >= 0) add_pixel(pixels, columns[c] + shapes[s][p][0], rows[r] + shapes[s][p][1]);
          end
          pixels_to_records(pixels, 40 * s, 7);
        end
      end
    end

    // lines across a sector boundary, both orders of their records
    for (int s = 1; s < 4; s++) begin
      dmp_cf_pixel_t pixels[$];
      header();
      for (int c = 124; c < 132; c++) add_pixel(pixels, 128 * s - 128 + c, 77);
      pixels_to_records(pixels, 90);
      header();
      record(64 * s, 19, 8'h11, 5);
      record(64 * s - 1, 19, 8'h88, 6);
      record(64 * s - 1, 20, 8'h80, 6);
      record(64 * s, 18, 8'h08, 7);
    end

    // no wrap between D 0 and 255, nor GROW 0 and 63
    header();
    record(0, 10, 8'h01, 1);
    record(255, 10, 8'h80, 2);
    record(0, 0, 8'h01, 3);
    record(0, 63, 8'h08, 4);
    record(255, 63, 8'h88, 5);
    record(255, 0, 8'h11, 6);

    // the four corner pixels and their neighbours
    header();
    record(0, 0, 8'h13, 7);
    record(0, 63, 8'h8C, 8);
    record(255, 0, 8'h31, 9);
    record(255, 63, 8'hC8, 10);
    record(1, 0, 8'h01, 11);
    record(254, 63, 8'h88, 12);

    // random particles near every edge
    for (int k = 0; k < 300; k++) begin
      dmp_cf_pixel_t pixels[$];
      int            column;
      int            row;
      header();
      for (int i = 0; i < int'(rng.range(1, 8)); i++) begin
        pixels = {};
        column = int'(rng.range(0, 3));
        row    = int'(rng.range(0, 252));
        case (rng.range(0, 5))
          0: column = 508 + int'(rng.range(0, 2));
          1: column = 128 * int'(rng.range(1, 3)) - 2 + int'(rng.range(0, 2));
          2: begin
            column = int'(rng.range(0, 509));
            row    = int'(rng.range(0, 1)) == 0 ? 0 : 253 + int'(rng.range(0, 1));
          end
          3: column = 2 * int'(rng.range(60, 68)) + int'(rng.range(0, 1));
          default: ;
        endcase
        for (int p = 0; p < 4; p++) add_pixel(pixels, column + int'(rng.range(0, 2)), row + int'(rng.range(0, 2)));
        pixels_to_records(pixels, int'(rng.range(0, 191)), int'(rng.range(0, 40)));
      end
    end
    header();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Clusters longer than the frame
  // ---------------------------------------------------------------------------
  task long_test();
    env.sink.ready_low_pm = 150;

    // lines of 5 to 12 groups along D, along GROW and on the diagonal
    for (int length = 5; length <= 12; length++) begin
      header();
      for (int i = 0; i < length; i++) record(20 + i, 30, 8'h11, i);
      header();
      for (int i = 0; i < length; i++) record(100, 10 + i, 8'h0F, 3 * i);
      header();
      for (int i = 0; i < length; i++) record(150 + i, 10 + i, 8'h81, 100 - i);
      header();
      for (int i = length - 1; i >= 0; i--) record(60 + i, 50, 8'hF0, 50);
    end

    // a zigzag chain, a ring, and a filled block of groups
    header();
    for (int i = 0; i < 10; i++) record(200 + i, 40 + (i % 2), 8'h18, i);
    header();
    for (int i = 0; i < 4; i++) record(10 + i, 2, 8'hFF, 0);
    for (int i = 1; i < 4; i++) record(13, 2 + i, 8'hFF, 0);
    for (int i = 1; i < 4; i++) record(13 - i, 5, 8'hFF, 0);
    for (int i = 1; i < 3; i++) record(10, 5 - i, 8'hFF, 0);
    header();
    for (int i = 0; i < 30; i++) record(120 + i % 6, 20 + i / 6, int'(rng.range(1, 255)), int'(rng.range(0, 191)));

    // long random chains, mixed record order
    for (int k = 0; k < 200; k++) begin
      int d;
      int grow;
      header();
      d    = int'(rng.range(10, 240));
      grow = int'(rng.range(5, 58));
      for (int i = 0; i < int'(rng.range(5, 32)); i++) begin
        record(d, grow, int'(rng.range(1, 255)), int'(rng.range(0, 191)));
        case (rng.range(0, 3))
          0: d = d < 255 ? d + 1 : d - 1;
          1: grow = grow < 63 ? grow + 1 : grow - 1;
          2: begin
            d    = d > 0 ? d - 1 : d + 1;
            grow = grow > 0 ? grow - 1 : grow + 1;
          end
          default: d = d > 0 ? d - 1 : d + 1;
        endcase
      end
    end
    header();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Pieces that fall back to records
  // ---------------------------------------------------------------------------
  task fallback_test();
    // back-to-back single records, apart so each is its own piece
    header();
    for (int i = 0; i < 32; i++) record(8 * i, 4 * (i % 16), i % 2 != 0 ? 8'h81 : 8'h09, i);
    header();
    for (int i = 0; i < 40; i++) begin
      record(3 * i, 7, i % 2 != 0 ? 8'h09 : 8'h81, 2 * i);
      env.source.push_idle();
    end
    header();
    for (int i = 0; i < 20; i++) begin
      record(6 * i, 60, 8'h09, i);
      header();
    end

    // the example of the datasheet, then two records needing three words
    record(10, 5, 8'h03, 50);
    record(11, 5, 8'h01, 90);
    header();
    record(40, 9, 8'h09, 1);
    record(40, 10, 8'h09, 2);
    header();
    record(41, 9, 8'h0F, 1);
    record(42, 9, 8'h0F, 3);
    record(43, 9, 8'h0F, 5);
    header();

    // pieces without hit pixels, alone and beside hit groups
    record(70, 7, 8'h00, 5);
    record(71, 7, 8'h00, 6);
    record(90, 7, 8'h00, 5);
    record(91, 7, 8'h01, 6);
    record(91, 7, 8'h00, 7);
    env.source.push_idle();
    record(30, 30, 8'h00, 9);
    header();

    // every pattern of one record, alone and beside a neighbour
    for (int pattern = 0; pattern < 256; pattern++) begin
      record(2 * (pattern % 64) + 100, pattern % 60, pattern, pattern % 192);
      if (pattern % 3 == 0) record(2 * (pattern % 64) + 101, pattern % 60, 8'h0F, 0);
      if (pattern % 16 == 0) header();
    end
    header();

    // random pieces of dense patterns
    for (int k = 0; k < 300; k++) begin
      int d;
      int grow;
      d    = int'(rng.range(1, 254));
      grow = int'(rng.range(1, 62));
      for (int i = 0; i < int'(rng.range(1, 6)); i++)
        record(d + int'(rng.range(0, 2)) - 1, grow + int'(rng.range(0, 2)) - 1, int'(rng.range(0, 255)), i);
      if (rng.chance(500)) header();
      else env.source.push_idle();
    end
    header();
    env.sink.ready_low_pm = 100;
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // CTRL writes against load openings
  // ---------------------------------------------------------------------------
  // Each round answers a CTRL write in cycle a and offers the records of a
  // load from cycle a + offset, or a long load across a. Output backpressure
  // makes some records wait, so the rounds cover both exact alignments and
  // loads whose first record waits past the write.
  task ctrl_test();
    dmp_cf_traffic traffic;
    int unsigned   values[4] = '{'h0000_BF01, 'h0000_0501, 'h0000_BF00, 'h0000_0001};
    traffic = new(int'(rng.range(1, 1000)));
    offer_policy(0, 0, 0, 0);

    for (int round = 0; round < 160; round++) begin
      longint setup;
      longint answer;
      int     offset;
      int     count;
      env.sink.ready_low_pm = round % 4 == 3 ? 0 : 100 + 100 * (round % 3);
      if (round % 8 == 7) env.sink.stall(env.cycle + 2, rng.range(5, 60));

      // a closed segment ahead of the write
      env.source.push_idle();
      env.wait_source();
      env.wait_cycles(int'(rng.range(0, 3)));

      setup  = env.cycle + 4;
      answer = setup + CF_APB_WAITS + 1;
      void'(env.apb.post(1'b1, CF_ADDR_CTRL, values[round % 4] | (int'(rng.next()) & 'hFFFF_00FE), setup));
      offset = int'(rng.range(-2, 2));
      count  = int'(rng.range(2, 12));
      if (round % 5 == 4) begin
        // a load open across the answer
        for (int i = 0; i < 16; i++) begin
          dmp_cf_pixel_t pixels[$];
          traffic.particle(pixels);
          pixels_to_records(pixels, int'(rng.range(0, 191)), 60);
        end
        env.wait_until(answer - 6);
      end else begin
        env.wait_until(answer + offset - 1);
      end
      // pairs of groups 70 bins apart, so TIME_WIN and ENABLE both change the words
      for (int i = 0; i < count; i++) begin
        dmp_cf_pixel_t pixels[$];
        pixels = {};
        add_pixel(pixels, 2 * (20 + 3 * i) + 1, 100 + 8 * (i % 2));
        add_pixel(pixels, 2 * (20 + 3 * i) + 2, 100 + 8 * (i % 2));
        add_pixel(pixels, 2 * (20 + 3 * i) + 2, 101 + 8 * (i % 2));
        pixels_to_records(pixels, 10 + 40 * (i % 3), 70);
      end
      if (rng.chance(500)) header();
      env.wait_cycles(20);
    end
    env.source.push_idle();
    env.drain();

    if (env.opened_at_answer < 5 || env.opened_after_answer < 5 || env.writes_in_load < 5)
      env.fail($sformatf("CTRL alignment not reached: %0d loads opened in the answer cycle, %0d in the cycle after, %0d writes inside a load",
                         env.opened_at_answer, env.opened_after_answer, env.writes_in_load));
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Registers after reset
  // ---------------------------------------------------------------------------
  task registers_test();
    int unsigned unmapped[$] = '{'h0000C, 'h00034, 'h00038, 'h0003C, 'h00040, 'h00100, 'h00800, 'h10000, 'hFFFFC};
    bit          slverr;

    env.read_check(CF_ADDR_ID, CF_ID, "ID");
    env.read_check(CF_ADDR_CTRL, CF_CTRL_RESET, "CTRL");
    env.read_check(CF_ADDR_STATUS, 0, "STATUS");
    for (int f = 0; f < CF_NUM_COUNTERS; f++) env.read_check(count_addr(f), 0, counter_name(f));

    // refused TIME_WIN values leave CTRL as it was
    env.write(CF_ADDR_CTRL, 'h0000_C001, slverr);
    env.write(CF_ADDR_CTRL, 'h0000_FF00, slverr);
    env.read_check(CF_ADDR_CTRL, CF_CTRL_RESET, "CTRL after refused writes");
    env.write_ok(CF_ADDR_CTRL, 'hFFFF_40FE);
    env.read_check(CF_ADDR_CTRL, 'h0000_4000, "CTRL");
    env.write_ok(CF_ADDR_CTRL, 'h0000_0001);
    env.read_check(CF_ADDR_CTRL, 'h0000_0001, "CTRL");
    env.write_ok(CF_ADDR_CTRL, 'h0000_BF01);
    env.read_check(CF_ADDR_CTRL, CF_CTRL_RESET, "CTRL");

    // read-only registers ignore writes
    env.write_ok(CF_ADDR_ID, 'h1234_5678);
    env.write_ok(CF_ADDR_STATUS, 'hFFFF_FFFF);
    env.read_check(CF_ADDR_ID, CF_ID, "ID after a write");
    env.read_check(CF_ADDR_STATUS, 0, "STATUS after a write");

    // unmapped addresses
    foreach (unmapped[i]) begin
      int unsigned value;
      env.write(unmapped[i], 'hFFFF_FFFF, slverr);
      env.read(unmapped[i], value, slverr);
    end
    env.read_check(CF_ADDR_CTRL, CF_CTRL_RESET, "CTRL after unmapped writes");

    // counters count and any write clears
    header();
    for (int i = 0; i < 40; i++) record(i, 3, 8'h09, i, i == 5, i == 7);
    header();
    env.wait_source();
    env.drain();
    env.check_registers();
    for (int f = 0; f < CF_NUM_COUNTERS; f++) begin
      env.write_ok(count_addr(f), f % 2 != 0 ? 'hFFFF_FFFF : 0);
      env.read_check(count_addr(f), 0, {counter_name(f), " after a write"});
    end
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic
  // ---------------------------------------------------------------------------
  task reset_test();
    dmp_cf_stream stream;
    longint       first_cycle_transfers;
    longint       reads_in_reset;
    longint       writes_across_reset;
    longint       full_queue_resets;
    int unsigned  status;
    bit           slverr;

    for (int round = 0; round < 8; round++) begin
      longint            at;
      int                length;
      dmp_cf_apb_request request;

      // traffic, then a reset with words and accesses in flight
      stream                     = new_stream();
      stream.cycles_per_crossing = round % 2 != 0 ? 0 : CF_CYCLES_PER_BC;
      stream.burst_pm            = 50;
      stream.error_pm            = 30;
      stream.random_pm           = 100;
      offer_policy(20, 20, 500, 100);
      env.sink.ready_low_pm = 100 + 50 * round;
      stream.start(env.cycle);
      env.source.stream        = stream;
      env.source.record_budget = 1 << 30;
      env.write_ok(CF_ADDR_CTRL, 'h0000_2001);
      env.wait_cycles(int'(rng.range(200, 2000)));
      if (round % 3 == 0) void'(env.apb.post(1'b1, CF_ADDR_CTRL, 'h0000_1001, env.cycle + 1));

      at     = env.cycle + 3;
      length = int'(rng.range(1, 6));
      env.schedule_reset(at, length);

      // a full header queue and a stalled output when the reset comes
      if (round % 4 == 2) begin
        env.sink.stall(env.cycle + 1, 400);
        for (int i = 0; i < 24; i++) env.source.push_next(make_header(TYPE_TIMEOUT, i, i, 0, 3'b100), 1'b1);
        at = env.cycle + 300;
        env.schedule_reset(at, length);
        env.wait_until(at - 20);
        env.read(CF_ADDR_STATUS, status, slverr);
        if (status[20:16] == CF_HEADER_DEPTH) full_queue_resets++;
      end

      // an access whose setup lies in the last reset cycle or the first one after
      request = env.apb.post(1'b0, CF_ADDR_CTRL, 0, at + length - (round % 2));
      request.in_reset_ok = 1'b1;
      env.wait_until(at + length);
      if (env.vif.in_valid === 1'b1 && env.vif.in_ready === 1'b1) first_cycle_transfers++;
      env.wait_done(request);
      if (request.setup_cycle < at + length) reads_in_reset++;
      // a write whose access spans the reset is answered after it and takes effect
      if (request.rdata != env.ctrl_now)
        env.fail($sformatf("CTRL reads %08h after reset, %08h expected", request.rdata, env.ctrl_now));
      if (env.ctrl_now != CF_CTRL_RESET) writes_across_reset++;

      env.wait_cycles(int'(rng.range(100, 1000)));
      env.source.stream = null;
      env.source.flush();
      env.source.push_idle();
      env.drain();
      env.check_registers();
    end
    $display("cover: cf_word_first_cycle_after_reset %0d cf_access_set_up_in_reset %0d cf_write_across_reset %0d cf_reset_header_queue_full %0d",
             first_cycle_transfers, reads_in_reset, writes_across_reset, full_queue_resets);
    if (full_queue_resets == 0) env.fail("no reset came with a full header queue");
    if (first_cycle_transfers == 0) env.fail("no input word was taken in the first cycle after a reset");
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Counter reads under traffic
  // ---------------------------------------------------------------------------
  // Every read is checked against the count after its first access cycle.
  task counter_reads_test();
    dmp_cf_stream stream;
    int           fields[6] = '{CNT_RECORDS, CNT_HEADERS, CNT_CLUSTERS, CNT_RAW_ERROR, CNT_RAW_FALLBACK, CNT_STALLS};

    env.strict_counter_reads = 1'b1;
    stream                     = new_stream();
    stream.cycles_per_crossing = 9;
    stream.error_pm            = 100;
    stream.random_pm           = 300;
    offer_policy(20, 0, 500, 0);
    env.sink.ready_low_pm = 200;
    stream.start(env.cycle);
    env.source.stream        = stream;
    env.source.record_budget = 20000;
    while (env.source.busy()) begin
      int unsigned value;
      bit          slverr;
      env.read(count_addr(fields[int'(rng.range(0, 5))]), value, slverr);
    end
    env.source.stream = null;
    env.source.push_idle();
    env.drain();
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Rated stream with CTRL changes
  // ---------------------------------------------------------------------------
  // The stream of the rated target under backpressure and output stalls, with
  // CTRL written after each quarter of the records: a narrow window, then
  // clustering off, then the reset value. +records sets the length.
  task rated_ctrl_test();
    dmp_cf_stream stream;
    int unsigned  values[3] = '{'h0000_4001, 'h0000_BF00, CF_CTRL_RESET};
    longint       share;

    stream                     = new_stream();
    stream.cycles_per_crossing = CF_CYCLES_PER_BC;
    offer_policy(0, 0, 1000, 0);
    env.sink.ready_low_pm = 100;
    share                 = random_records / 4;
    stream.start(env.cycle);
    env.source.stream        = stream;
    env.source.record_budget = random_records;
    for (int quarter = 0; quarter < 4; quarter++) begin
      while (env.source.busy() && stream.records < (quarter + 1) * share) begin
        if (env.cycle >= env.sink.stall_until && rng.chance(20))
          env.sink.stall(env.cycle + 1, rng.range(20, 300));
        env.wait_cycles(16);
      end
      if (quarter < 3) env.write_ok(CF_ADDR_CTRL, values[quarter]);
    end
    env.wait_source();
    env.source.stream = null;
    env.source.push_idle();
    env.drain();

    if (env.ctrl_writes != 3) env.fail($sformatf("%0d CTRL writes taken, 3 expected", env.ctrl_writes));
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------
  task target_rated_test();
    dmp_cf_stream stream;
    real          ratio;
    longint       data_words;
    bit           met;
    string        verdict;

    stream                     = new_stream();
    stream.cycles_per_crossing = CF_CYCLES_PER_BC;
    offer_policy(0, 0, 1000, 0);
    env.sink.ready_low_pm = 100;
    run_stream(stream, target_records, 0, 0);
    env.source.push_idle();
    env.drain();

    data_words = env.sb.out_records + env.sb.out_clusters;
    ratio      = real'(data_words) / real'(env.sb.in_records);
    $display("target: %0d records in %0d crossings, %0d particles, %0d split across crossings",
             stream.records, stream.crossings, stream.particles, stream.split_particles);
    met     = ratio <= COMPRESSION_LIMIT && env.sb.in_records >= RATED_RECORDS;
    verdict = met ? "MET" : "MISSED";
    $display("TARGET Compression: %.4f data words per record over %0d records (limit %.2f) %s", ratio,
             env.sb.in_records, COMPRESSION_LIMIT, verdict);
    if (!met) target_misses++;
    records_limit = RATED_RECORDS;
  endtask

  task target_drain_test();
    dmp_cf_stream stream;
    real          per_cycle;
    longint       span;
    string        verdict;

    stream = new_stream();
    offer_policy(0, 0, 0, 0);
    env.sink.ready_low_pm = 100;
    run_stream(stream, drain_records, 0, 0);
    env.source.push_idle();
    env.drain();

    span      = env.last_in_cycle - env.first_in_cycle + 1;
    per_cycle = real'(env.in_words) / real'(span);
    $display("target: %0d non-idle words accepted in %0d cycles, %0d records in %0d crossings", env.in_words,
             span, stream.records, stream.crossings);
    verdict = per_cycle >= DRAIN_LIMIT ? "MET" : "MISSED";
    $display("TARGET Drain rate: %.1f M words/s, %.4f words per cycle (limit 360 M words/s) %s",
             per_cycle * CF_CLOCK_HZ / 1.0e6, per_cycle, verdict);
    if (per_cycle < DRAIN_LIMIT) target_misses++;

    // loads of 12 and 4 records in turn, the case that needs the third bank
    begin
      dmp_cf_traffic traffic;
      longint        words_before;
      longint        start;
      traffic      = new(int'(rng.range(1, 1000)));
      words_before = env.in_words;
      start        = env.cycle + 1;
      for (int k = 0; k < 2000; k++) begin
        for (int size = 12; size >= 4; size -= 8) begin
          int count;
          header();
          count = 0;
          while (count < size) begin
            dmp_cf_pixel_t pixels[$];
            dmp_cf_group_t groups[$];
            traffic.particle(pixels);
            dmp_cf_traffic::groups(pixels, groups);
            foreach (groups[g]) begin
              if (count < size)
                record(int'(groups[g].sector) * 64 + int'(groups[g].dcol), int'(groups[g].grow),
                       int'(groups[g].pattern), int'(rng.range(0, 191)));
              count++;
            end
          end
        end
      end
      env.source.push_idle();
      env.drain();
      per_cycle = real'(env.in_words - words_before) / real'(env.last_in_cycle - start + 1);
      $display("target: loads of 12 and 4 records in turn, %.1f M words/s, %.4f words per cycle",
               per_cycle * CF_CLOCK_HZ / 1.0e6, per_cycle);
    end
    records_limit = 1;
  endtask

  // ---------------------------------------------------------------------------
  // End of every test
  // ---------------------------------------------------------------------------
  task end_test();
    env.check_registers();
    env.report();
    void'(env.sb.final_check(env.cycle));
    target_misses += env.lossless_target(records_limit);
  endtask
endclass
