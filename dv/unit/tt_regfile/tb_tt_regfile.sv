// =============================================================================
// tb_tt_regfile.sv : unit testbench of the track trigger register file
// =============================================================================

module tb_tt_regfile;
  import dmp_tt_pkg::*;

  localparam int NUM_PLANES = 6;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_CYCLES = 3;
  localparam int HISTORY = 1 << 16;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;
  localparam logic [31:0] EDGES[6] = '{
      32'h0000_0000,
      32'h0000_001F,
      32'h0000_0020,
      32'h0000_01FF,
      32'hFFFF_FE00,
      32'hA5A5_A5A5
  };

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                                                      clk;
  logic                                                      rst_n;
  logic                                                      psel;
  logic                                                      penable;
  logic                                                      pwrite;
  logic          [     APB_ADDR_W-1:0]                       paddr;
  logic          [     APB_DATA_W-1:0]                       pwdata;
  logic          [     APB_DATA_W-1:0]                       prdata;
  logic                                                      pready;
  logic                                                      pslverr;
  tt_cfg_t                                                   cfg;
  tt_plane_cfg_t [     NUM_PLANES-1:0]                       plane_cfg;
  logic                                                      force_trig;
  logic                                                      bc_rst;
  logic                                                      id_clear;
  logic          [     NUM_PLANES-1:0][NUM_PLANE_COUNTS-1:0] plane_event;
  logic          [NUM_TRIG_COUNTS-1:0]                       trig_event;
  logic          [     NUM_PLANES-1:0]                       locked;
  logic                                                      hold;
  logic          [   FIFO_LEVEL_W-1:0]                       fifo_level;

  dmp_tt_regfile #(
      .NUM_PLANES(NUM_PLANES)
  ) u_regfile (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_cfg         (cfg),
      .o_plane_cfg   (plane_cfg),
      .o_force       (force_trig),
      .o_bc_rst      (bc_rst),
      .o_id_clear    (id_clear),
      .i_plane_count (plane_event),
      .i_trig_count  (trig_event),
      .i_plane_locked(locked),
      .i_hold        (hold),
      .i_fifo_level  (fifo_level)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Code woken by a rising edge still reads the number of the cycle that
  // ends there. Inputs change at the falling edge.
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    wait (cycle >= longint'(WATCHDOG_CYCLES));
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  int errors = 0;
  bit finished = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Settings by register, counters with the value held in every cycle, and
  // the status inputs of every cycle.
  int m_enable;
  int m_use_error;
  int m_plane_en;
  int m_min_planes;
  int m_road_x;
  int m_road_y;
  int m_window;
  int m_trig_delay;
  int m_deadtime;
  int m_ofs_col[NUM_PLANES];
  int m_ofs_row[NUM_PLANES];
  int m_ofs_bc[NUM_PLANES];

  longint m_trig[NUM_TRIG_COUNTS];
  longint m_plane[NUM_PLANES][NUM_PLANE_COUNTS];
  longint h_trig[HISTORY][NUM_TRIG_COUNTS];
  longint h_plane[HISTORY][NUM_PLANES][NUM_PLANE_COUNTS];
  int h_locked[HISTORY];
  int h_hold[HISTORY];
  int h_level[HISTORY];

  // clears and pulses of the next completion cycle
  longint clear_cycle;
  int clear_trig;
  int clear_plane;
  int clear_index;
  longint pulse_cycle;
  int pulse_kind;

  bit release_reset = 1'b0;
  bit next_announce = 1'b0;
  int next_kind;
  int next_plane;
  int next_index;
  logic [APB_DATA_W-1:0] next_wdata;
  int event_permille;
  int n_reads;
  int n_writes;
  int n_refused;
  int n_saturated;

  task automatic model_reset();
    tt_cfg_t reset_cfg;
    reset_cfg    = cfg_reset(NUM_PLANES);
    m_enable     = 0;
    m_use_error  = 0;
    m_plane_en   = (1 << NUM_PLANES) - 1;
    m_min_planes = NUM_PLANES;
    m_road_x     = 1;
    m_road_y     = 1;
    m_window     = 2;
    m_trig_delay = 40;
    m_deadtime   = 1;
    if ((reset_cfg.plane_en != 8'(m_plane_en)) || (reset_cfg.min_planes != 4'(m_min_planes)))
      fail("package reset settings");
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      m_ofs_col[plane] = 0;
      m_ofs_row[plane] = 0;
      m_ofs_bc[plane]  = 0;
      for (int f = 0; f < NUM_PLANE_COUNTS; f++) m_plane[plane][f] = 0;
    end
    for (int f = 0; f < NUM_TRIG_COUNTS; f++) m_trig[f] = 0;
    clear_cycle = -1;
    pulse_cycle = -1;
  endtask

  function automatic int sign_extend(int value, int width);
    return (value >= (1 << (width - 1))) ? value - (1 << width) : value;
  endfunction

  // settings and pulses of the current cycle against the model
  task automatic compare_outputs();
    if ((cfg.enable != 1'(m_enable)) || (cfg.use_error != 1'(m_use_error)) ||
        (cfg.plane_en != 8'(m_plane_en)) || (cfg.min_planes != 4'(m_min_planes)) ||
        (cfg.road_x != 2'(m_road_x)) || (cfg.road_y != 2'(m_road_y)) ||
        (cfg.window != 2'(m_window)) || (cfg.trig_delay != 7'(m_trig_delay)) ||
        (cfg.deadtime != 8'(m_deadtime)))
      fail($sformatf("settings %p", cfg));
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      if ((plane_cfg[plane].ofs_col != 10'(m_ofs_col[plane])) ||
          (plane_cfg[plane].ofs_row != 9'(m_ofs_row[plane])) ||
          (plane_cfg[plane].ofs_bc != 6'(m_ofs_bc[plane])))
        fail($sformatf("offsets of plane %0d", plane));
    end
    if (force_trig !== ((pulse_cycle == cycle) && (pulse_kind == 0))) fail("o_force");
    if (bc_rst !== ((pulse_cycle == cycle) && (pulse_kind == 1))) fail("o_bc_rst");
    if (id_clear !== ((pulse_cycle == cycle) && (pulse_kind == 2))) fail("o_id_clear");
  endtask

  // Record the cycle that ends, then step the counters into the next one.
  always @(posedge clk) begin
    int slot;
    slot = int'(cycle % HISTORY);
    if (!rst_n) begin
      model_reset();
    end else begin
      compare_outputs();
    end
    h_locked[slot] = int'(locked);
    h_hold[slot]   = int'(hold);
    h_level[slot]  = int'(fifo_level);
    for (int f = 0; f < NUM_TRIG_COUNTS; f++) h_trig[slot][f] = m_trig[f];
    for (int plane = 0; plane < NUM_PLANES; plane++)
    for (int f = 0; f < NUM_PLANE_COUNTS; f++) h_plane[slot][plane][f] = m_plane[plane][f];

    if (rst_n) begin
      for (int f = 0; f < NUM_TRIG_COUNTS; f++) begin
        if ((clear_cycle == cycle) && clear_trig && (clear_index == f)) m_trig[f] = 0;
        else if (trig_event[f] && (m_trig[f] != COUNT_MAX)) m_trig[f]++;
      end
      for (int plane = 0; plane < NUM_PLANES; plane++) begin
        for (int f = 0; f < NUM_PLANE_COUNTS; f++) begin
          if ((clear_cycle == cycle) && clear_plane && (clear_index == plane * 16 + f))
            m_plane[plane][f] = 0;
          else if (plane_event[plane][f] && (m_plane[plane][f] != COUNT_MAX)) m_plane[plane][f]++;
        end
      end
    end
  end

  // events and status of the cycle
  always @(negedge clk) begin
    locked      = NUM_PLANES'($urandom());
    hold        = 1'($urandom_range(1));
    fifo_level  = FIFO_LEVEL_W'($urandom_range(RECORD_FIFO_RECORDS));
    trig_event  = '0;
    plane_event = '0;
    for (int f = 0; f < NUM_TRIG_COUNTS; f++)
    trig_event[f] = ($urandom_range(999) < event_permille);
    for (int plane = 0; plane < NUM_PLANES; plane++)
    for (int f = 0; f < NUM_PLANE_COUNTS; f++)
    plane_event[plane][f] = ($urandom_range(999) < event_permille);
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  // Driven at the falling edge. Returns the first cycle of the access phase
  // and the answering cycle, and ends in the middle of the completion cycle.
  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output bit error, output longint first, output longint answer);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    @(negedge clk);
    if (release_reset) rst_n = 1'b1;
    release_reset = 1'b0;
    penable = 1'b1;
    first = cycle;
    do @(negedge clk); while (!pready);
    answer = cycle;
    if (next_announce) announce_write(answer);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    if (answer - first != 3) fail($sformatf("answered after %0d cycles", answer - first));
  endtask

  typedef enum int {
    R_NONE,
    R_ID,
    R_CTRL,
    R_COINC,
    R_TRIG_DELAY,
    R_DEADTIME,
    R_TRIG_FORCE,
    R_BC_RST,
    R_STATUS,
    R_TRIG_COUNT,
    R_OFS_COL,
    R_OFS_ROW,
    R_OFS_BC,
    R_PLANE_COUNT
  } reg_e;

  function automatic reg_e decode(logic [APB_ADDR_W-1:0] addr, output int plane, output int index);
    int offset;
    plane = 0;
    index = 0;
    if (addr[1:0] != 0) return R_NONE;
    case (addr)
      20'h00000: return R_ID;
      20'h00004: return R_CTRL;
      20'h00008: return R_COINC;
      20'h0000C: return R_TRIG_DELAY;
      20'h00010: return R_DEADTIME;
      20'h00014: return R_TRIG_FORCE;
      20'h00018: return R_BC_RST;
      20'h0001C: return R_STATUS;
      default:   ;
    endcase
    if ((addr >= 20'h00040) && (addr < 20'h00040 + 4 * NUM_TRIG_COUNTS)) begin
      index = int'(addr - 20'h00040) / 4;
      return R_TRIG_COUNT;
    end
    if ((addr >= 20'h00100) && (addr < 20'h00100 + 'h40 * NUM_PLANES)) begin
      plane  = int'(addr - 20'h00100) / 'h40;
      offset = int'(addr - 20'h00100) % 'h40;
      if (offset == 'h00) return R_OFS_COL;
      if (offset == 'h04) return R_OFS_ROW;
      if (offset == 'h08) return R_OFS_BC;
      if ((offset >= 'h10) && (offset < 'h10 + 4 * NUM_PLANE_COUNTS)) begin
        index = (offset - 'h10) / 4;
        return R_PLANE_COUNT;
      end
    end
    return R_NONE;
  endfunction

  function automatic bit refused(reg_e kind, logic [APB_DATA_W-1:0] wdata);
    int min_planes;
    int delay;
    min_planes = int'(wdata[3:0]);
    delay      = int'(wdata[6:0]);
    case (kind)
      R_COINC:
      return (min_planes < 1) || (min_planes > NUM_PLANES) || (wdata[9:8] == 3) ||
          (wdata[13:12] == 3) || (wdata[17:16] == 0) || (wdata[17:16] == 3);
      R_TRIG_DELAY: return (delay < 2) || (delay > 96);
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] expected_read(reg_e kind, int plane, int index,
                                                          longint first);
    int slot;
    slot = int'((first + 1) % HISTORY);
    case (kind)
      R_ID: return 32'h4454_5447;
      R_CTRL: return 32'(m_enable | (m_use_error << 1) | (m_plane_en << 8));
      R_COINC: return 32'(m_min_planes | (m_road_x << 8) | (m_road_y << 12) | (m_window << 16));
      R_TRIG_DELAY: return 32'(m_trig_delay);
      R_DEADTIME: return 32'(m_deadtime);
      R_STATUS:
      return 32'(h_locked[int'(first % HISTORY)] | (h_hold[int'(first % HISTORY)] << 8) |
                 (h_level[int'(first % HISTORY)] << 16));
      R_TRIG_COUNT: return 32'(h_trig[slot][index]);
      R_PLANE_COUNT: return 32'(h_plane[slot][plane][index]);
      R_OFS_COL: return 32'(sign_extend(m_ofs_col[plane], 10));
      R_OFS_ROW: return 32'(sign_extend(m_ofs_row[plane], 9));
      R_OFS_BC: return 32'(sign_extend(m_ofs_bc[plane], 6));
      default: return '0;
    endcase
  endfunction

  // Pulses and counter clears of a write act in its completion cycle.
  task automatic announce_write(longint answer);
    case (next_kind)
      R_CTRL: begin
        if (next_wdata[2]) begin
          pulse_cycle = answer;
          pulse_kind  = 2;
        end
      end
      R_TRIG_FORCE: begin
        pulse_cycle = answer;
        pulse_kind  = 0;
      end
      R_BC_RST: begin
        pulse_cycle = answer;
        pulse_kind  = 1;
      end
      R_TRIG_COUNT: begin
        clear_cycle = answer;
        clear_trig  = 1;
        clear_plane = 0;
        clear_index = next_index;
      end
      R_PLANE_COUNT: begin
        clear_cycle = answer;
        clear_trig  = 0;
        clear_plane = 1;
        clear_index = next_plane * 16 + next_index;
      end
      default: ;
    endcase
  endtask

  // the settings change at the end of the completion cycle
  task automatic apply_write(reg_e kind, int plane, int index, logic [APB_DATA_W-1:0] wdata);
    case (kind)
      R_CTRL: begin
        m_enable    = int'(wdata[0]);
        m_use_error = int'(wdata[1]);
        m_plane_en  = int'(wdata[15:8]) & ((1 << NUM_PLANES) - 1);
      end
      R_COINC: begin
        m_min_planes = int'(wdata[3:0]);
        m_road_x     = int'(wdata[9:8]);
        m_road_y     = int'(wdata[13:12]);
        m_window     = int'(wdata[17:16]);
      end
      R_TRIG_DELAY: m_trig_delay = int'(wdata[6:0]);
      R_DEADTIME: m_deadtime = int'(wdata[7:0]);
      R_OFS_COL: m_ofs_col[plane] = int'(wdata[9:0]);
      R_OFS_ROW: m_ofs_row[plane] = int'(wdata[8:0]);
      R_OFS_BC: m_ofs_bc[plane] = int'(wdata[5:0]);
      default: ;
    endcase
  endtask

  // One access checked against the model. A write lands on the model in the
  // middle of its completion cycle, after the checks of the answering cycle.
  task automatic check_access(bit write, logic [APB_ADDR_W-1:0] addr, logic [APB_DATA_W-1:0] wdata);
    logic   [APB_DATA_W-1:0] rdata;
    bit                      error;
    longint                  first;
    longint                  answer;
    reg_e                    kind;
    int                      plane;
    int                      index;
    bit                      refuse;

    kind          = decode(addr, plane, index);
    refuse        = (kind == R_NONE) || (write && refused(kind, wdata));
    next_announce = write && !refuse;
    next_kind     = kind;
    next_plane    = plane;
    next_index    = index;
    next_wdata    = wdata;
    access (write, addr, wdata, rdata, error, first, answer);
    if (error != refuse)
      fail($sformatf("%s %05h data %08h: pslverr %0b", write ? "write" : "read", addr, wdata, error
           ));
    if (write) begin
      n_writes++;
      if (!refuse && rst_n) apply_write(kind, plane, index, wdata);
    end else if (!refuse) begin
      logic [APB_DATA_W-1:0] expected;
      n_reads++;
      expected = expected_read(kind, plane, index, first);
      if (rdata !== expected)
        fail($sformatf("read %05h: %08h, expected %08h", addr, rdata, expected));
    end
    if (refuse) n_refused++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [APB_ADDR_W-1:0] random_addr();
    case ($urandom_range(
        9
    ))
      0: return APB_ADDR_W'($urandom_range(8) * 4);
      1, 2: return APB_ADDR_W'('h40 + 4 * $urandom_range(NUM_TRIG_COUNTS));
      3, 4, 5:
      return APB_ADDR_W'('h100 + 'h40 * $urandom_range(NUM_PLANES - 1) + 4 * $urandom_range(15));
      6: return APB_ADDR_W'('h100 + 'h40 * $urandom_range(NUM_PLANES_MAX) + 4 * $urandom_range(15));
      7: return APB_ADDR_W'($urandom_range(20'h3FF));
      8: return APB_ADDR_W'($urandom());
      default: return APB_ADDR_W'($urandom_range(7) * 4);
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] random_data();
    logic [APB_DATA_W-1:0] data;
    data = $urandom();
    if ($urandom_range(1)) begin
      data[3:0]   = 4'($urandom_range(NUM_PLANES, 1));
      data[9:8]   = 2'($urandom_range(2));
      data[13:12] = 2'($urandom_range(2));
      data[17:16] = 2'($urandom_range(2, 1));
    end
    if ($urandom_range(1)) data[6:0] = 7'($urandom_range(96, 2));
    return data;
  endfunction

  task automatic start();
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // reset values of every register
  task automatic test_reset_values();
    for (int addr = 0; addr < 'h400; addr += 4) check_access(1'b0, APB_ADDR_W'(addr), '0);
  endtask

  // every value of the checked fields, one field at a time
  task automatic test_fields();
    logic [APB_DATA_W-1:0] valid_coinc;
    valid_coinc = 32'h0002_1103;
    for (int value = 0; value < 16; value++) begin
      check_access(1'b1, ADDR_COINC, {valid_coinc[31:4], 4'(value)});
      check_access(1'b0, ADDR_COINC, '0);
    end
    for (int value = 0; value < 4; value++) begin
      check_access(1'b1, ADDR_COINC, valid_coinc | (value << 8) & 32'h0000_0300);
      check_access(1'b1, ADDR_COINC, (valid_coinc & ~32'h0000_3000) | (value << 12));
      check_access(1'b1, ADDR_COINC, (valid_coinc & ~32'h0003_0000) | (value << 16));
      check_access(1'b0, ADDR_COINC, '0);
    end
    for (int value = 0; value < 128; value++) begin
      check_access(1'b1, ADDR_TRIG_DELAY, 32'($urandom() & ~32'h7F) | 32'(value));
      check_access(1'b0, ADDR_TRIG_DELAY, '0);
    end
    for (int value = 0; value < 256; value += 5) begin
      check_access(1'b1, ADDR_CTRL, 32'(value << 8) | 32'($urandom_range(3)));
      check_access(1'b0, ADDR_CTRL, '0);
    end
    for (int plane = 0; plane < NUM_PLANES; plane++) begin
      foreach (EDGES[k]) begin
        for (int offset = 0; offset < 12; offset += 4) begin
          check_access(1'b1, APB_ADDR_W'('h100 + 'h40 * plane + offset), EDGES[k]);
          check_access(1'b0, APB_ADDR_W'('h100 + 'h40 * plane + offset), '0);
        end
      end
    end
  endtask

  task automatic test_random(int accesses);
    repeat (accesses) begin
      if ($urandom_range(2) == 0) check_access(1'b1, random_addr(), random_data());
      else check_access(1'b0, random_addr(), '0);
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  // Reset under accesses, each followed by an access whose setup phase
  // began in reset and whose access phase starts in the first cycle after it.
  task automatic test_resets(int rounds);
    logic   [APB_DATA_W-1:0] rdata;
    bit                      error;
    longint                  first;
    longint                  answer;
    repeat (rounds) begin
      test_random($urandom_range(8, 1));
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(3)) @(negedge clk);
      release_reset = 1'b1;
      if ($urandom_range(1)) begin
        check_access(1'b0, APB_ADDR_W'('h100 + 'h40 * $urandom_range(NUM_PLANES - 1
                     ) + 'h10 + 4 * $urandom_range(NUM_PLANE_COUNTS - 1)), '0);
      end else begin
        check_access(1'b1, ADDR_COINC, 32'h0002_2103);
        check_access(1'b0, ADDR_COINC, '0);
      end
    end
  endtask

  string test;
  int    seed;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    event_permille = 100;

    start();
    case (test)
      "random": begin
        test_reset_values();
        test_fields();
        test_random(6000);
      end
      "resets": test_resets(200);
      "busy": begin
        event_permille = 990;
        test_random(3000);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase

    if ((n_reads == 0) || (n_writes == 0) || (n_refused == 0)) fail("access kinds missing");

    finished = 1'b1;
    $display("reads %0d, writes %0d, refused %0d", n_reads, n_writes, n_refused);
    if (errors == 0) begin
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
