// =============================================================================
// tb_tt_coinc.sv : unit testbench of the track trigger coincidence
// =============================================================================

module tb_tt_coinc;
  import dmp_tt_pkg::*;

  localparam int NUM_DUTS = 3;
  localparam int RESET_CYCLES = 4;
  localparam int MAX_ERRORS = 20;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int RANDOM_CROSSINGS = 1_500;
  localparam int NUM_ROADS = (ROAD_MAX + 1) * (ROAD_MAX + 1);

  // corners, edge middles and the ends of bin rows 7 and 8
  localparam int NUM_SPOTS = 10;
  localparam int SPOT_ROWS[NUM_SPOTS] = '{0, 0, 15, 15, 0, 15, 7, 8, 7, 8};
  localparam int SPOT_COLUMNS[NUM_SPOTS] = '{0, 31, 0, 31, 15, 16, 0, 31, 31, 0};

  // coincident bin counts around saturation
  localparam int NUM_SATURATION_COUNTS = 10;
  localparam int SATURATION_COUNTS[NUM_SATURATION_COUNTS] = '{
      1,
      2,
      128,
      254,
      255,
      256,
      257,
      300,
      511,
      512
  };

  typedef logic [NUM_PLANES_MAX-1:0] planes_t;

  typedef enum int {
    D_EMPTY,
    D_SPARSE,
    D_LIGHT,
    D_MEDIUM,
    D_HEAVY,
    D_DENSE,
    D_FULL,
    D_TRACKS,
    NUM_DENSITIES
  } density_e;

  typedef enum int {
    C_POSITIVE,
    C_NEGATIVE,
    C_SATURATED,
    C_COUNT_255,
    C_COUNT_256,
    C_FIRST_LOW_HALF,
    C_FIRST_HIGH_HALF,
    C_FIRST_CORNER,
    C_FIRST_EDGE,
    C_SOME_PLANES_OFF,
    C_BACK_TO_BACK,
    C_BC_RESET_CUT,
    C_BC_RESET_AT_RESULT,
    C_UNIT_RESET_CUT,
    NUM_COVER
  } cover_e;

  // Plane counts of the three units under test
  function automatic int planes_of(int dut);
    case (dut)
      0: return 2;
      1: return 3;
      default: return 6;
    endcase
  endfunction

  // ===========================================================================
  // Decisions and the reference model
  // ===========================================================================
  class decision;
    bit      active;
    bit      live;
    tt_dec_t dec;
    map_t    maps      [NUM_PLANES_MAX];
    bit      positive;
    int      total;
    int      count;
    int      first_bin;
    planes_t mask;
  endclass

  // ---------------------------------------------------------------------------
  // Reference model, datasheet section 6.3
  // ---------------------------------------------------------------------------
  class coinc_model;
    int   planes;
    map_t cache_map    [NUM_PLANES_MAX];
    map_t cache_dilated[NUM_PLANES_MAX];
    int   cache_road   [NUM_PLANES_MAX];

    function new(int count);
      planes = count;
      for (int p = 0; p < NUM_PLANES_MAX; p++) cache_road[p] = -1;
    endfunction

    // Each set bin sets every bin within the road, clipped at the matrix edge.
    static function map_t dilate(map_t map, int road_x, int road_y);
      map_t out;
      out = '0;
      for (int bin = 0; bin < NUM_BINS; bin++) begin
        int row;
        int column;
        if (!map[bin]) continue;
        row    = bin / BIN_COLUMNS;
        column = bin % BIN_COLUMNS;
        for (int r = row - road_y; r <= row + road_y; r++) begin
          for (int c = column - road_x; c <= column + road_x; c++) begin
            if (r >= 0 && r < BIN_ROWS && c >= 0 && c < BIN_COLUMNS) out[r*BIN_COLUMNS+c] = 1'b1;
          end
        end
      end
      return out;
    endfunction

    // One dilation kept per plane, reused while its map and road stay
    function map_t dilated_of(int plane, map_t map, int road_x, int road_y);
      int road;
      road = road_x * 16 + road_y;
      if (cache_road[plane] != road || cache_map[plane] != map) begin
        cache_map[plane]     = map;
        cache_road[plane]    = road;
        cache_dilated[plane] = dilate(map, road_x, road_y);
      end
      return cache_dilated[plane];
    endfunction

    function void predict(decision d);
      map_t dilated[NUM_PLANES_MAX];
      for (int p = 0; p < planes; p++) begin
        if (d.dec.plane_en[p])
          dilated[p] = dilated_of(p, d.maps[p], int'(d.dec.road_x), int'(d.dec.road_y));
        else dilated[p] = '0;
      end
      d.total     = 0;
      d.first_bin = -1;
      d.mask      = '0;
      for (int bin = 0; bin < NUM_BINS; bin++) begin
        int      agree;
        planes_t set;
        agree = 0;
        set   = '0;
        for (int p = 0; p < planes; p++) begin
          if (dilated[p][bin]) begin
            agree++;
            set[p] = 1'b1;
          end
        end
        if (agree >= int'(d.dec.min_planes)) begin
          d.total++;
          if (d.first_bin < 0) begin
            d.first_bin = bin;
            d.mask      = set;
          end
        end
      end
      d.positive = d.total > 0;
      d.count    = d.total > BIN_COUNT_MAX ? BIN_COUNT_MAX : d.total;
      if (d.first_bin < 0) d.first_bin = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Maps
  // ---------------------------------------------------------------------------
  class map_source;
    static function int pick(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction

    static function bit chance(int per_cent);
      return pick(0, 99) < per_cent;
    endfunction

    static function bin_row_t random_row(density_e density);
      case (density)
        D_EMPTY:  return '0;
        D_LIGHT:  return $urandom & $urandom & $urandom & $urandom;
        D_MEDIUM: return $urandom & $urandom;
        D_HEAVY:  return $urandom;
        D_DENSE:  return $urandom | $urandom;
        D_FULL:   return '1;
        default:  return '0;
      endcase
    endfunction

    static function map_t random_map(density_e density);
      map_t map;
      map = '0;
      if (density == D_SPARSE) begin
        repeat (pick(1, 12)) map[pick(0, NUM_BINS-1)] = 1'b1;
      end else begin
        for (int row = 0; row < BIN_ROWS; row++) begin
          map[row*BIN_COLUMNS+:BIN_COLUMNS] = random_row(density);
        end
      end
      return map;
    endfunction

    // Straight tracks seen by most planes, with a bin of jitter, over noise
    static function void track_maps(decision d);
      for (int p = 0; p < NUM_PLANES_MAX; p++) begin
        d.maps[p] = random_map(chance(50) ? D_SPARSE : D_EMPTY);
      end
      repeat (pick(
          1, 4
      )) begin
        int row;
        int column;
        int slope_row;
        int slope_column;
        row          = pick(0, BIN_ROWS - 1);
        column       = pick(0, BIN_COLUMNS - 1);
        slope_row    = pick(-1, 1);
        slope_column = pick(-1, 1);
        for (int p = 0; p < NUM_PLANES_MAX; p++) begin
          int r;
          int c;
          r = row + (p * slope_row) / 3 + (chance(30) ? pick(-1, 1) : 0);
          c = column + (p * slope_column) / 3 + (chance(30) ? pick(-1, 1) : 0);
          if (chance(90) && r >= 0 && r < BIN_ROWS && c >= 0 && c < BIN_COLUMNS)
            d.maps[p][r*BIN_COLUMNS+c] = 1'b1;
        end
      end
    endfunction

    // Most planes at one density, some at another
    static function void random_maps(decision d);
      density_e density;
      density = density_e'(pick(0, NUM_DENSITIES - 1));
      if (density == D_TRACKS) begin
        track_maps(d);
      end else begin
        for (int p = 0; p < NUM_PLANES_MAX; p++) begin
          d.maps[p] = random_map(chance(80) ? density : density_e'(pick(0, NUM_DENSITIES - 2)));
        end
      end
    endfunction
  endclass

  // ===========================================================================
  // Units under test
  // ===========================================================================
  logic                      clk;
  logic                      rst_n;
  tt_time_t                  time_base;
  tt_dec_t    [NUM_DUTS-1:0] dec;
  map_t                      windows   [NUM_DUTS][NUM_PLANES_MAX];
  tt_result_t [NUM_DUTS-1:0] result;

  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_dut
    localparam int PLANES = planes_of(dut);

    map_t [PLANES-1:0] window_in;

    always_comb begin
      for (int p = 0; p < PLANES; p++) window_in[p] = windows[dut][p];
    end

    dmp_tt_coinc #(
        .NUM_PLANES(PLANES)
    ) u_coinc (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_time   (time_base),
        .i_dec    (dec[dut]),
        .i_windows(window_in),
        .o_result (result[dut])
    );
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Test state
  // ===========================================================================
  string test_name;
  int errors = 0;
  int now = 0;
  bit finished = 1'b0;
  int reached[NUM_COVER];
  int results[NUM_DUTS];
  bit single_at[NUM_DUTS][NUM_BINS];
  bit combination[NUM_DUTS][NUM_ROADS][NUM_PLANES_MAX+1][1<<NUM_PLANES_MAX];
  bit cut_at_cycle[NUM_DUTS][CYCLES_PER_XING];
  bit unit_cut_at[NUM_DUTS][CYCLES_PER_XING];

  // time base of the present cycle
  int cycle = 0;
  int bcid = 0;
  int hold_left = 0;
  int crossings = 0;
  decision current[NUM_DUTS];
  bit last_positive[NUM_DUTS];

  // planned events, by crossing and cycle
  int bc_reset_xing[$];
  int bc_reset_cycle[$];
  bit bc_reset_drop[$];
  int unit_reset_xing[$];
  int unit_reset_cycle[$];
  int unit_reset_length[$];
  int reset_tail = 0;
  int bc_reset_rate = 0;
  int active_percent = 92;
  int random_from = -1;
  int random_active_percent = 92;
  int random_bc_reset_rate = 0;
  int random_unit_reset_rate = 0;
  int unit_reset_rate = 0;

  // directed decisions per unit, and sweep positions
  decision directed[NUM_DUTS][$];
  int sweep_index[NUM_DUTS];
  int sweep_passes[NUM_DUTS];
  decision sweep_source[NUM_DUTS];
  coinc_model models[NUM_DUTS];

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", now, text);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED");
      $fatal(1);
    end
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int per_cent);
    return pick(0, 99) < per_cent;
  endfunction

  function automatic int bin_of(int row, int column);
    return row * BIN_COLUMNS + column;
  endfunction

  // ===========================================================================
  // Decision making
  // ===========================================================================
  function automatic decision new_decision(int dut, bit active);
    decision d;
    int      planes;
    planes           = planes_of(dut);
    d                = new();
    d.active         = active;
    d.live           = active;
    d.dec.xing       = bcid_t'($urandom);
    d.dec.window_two = 1'($urandom);
    d.dec.trig_delay = TRIG_DELAY_W'($urandom);
    d.dec.start      = 1'b0;
    d.dec.active     = active;
    d.dec.road_x     = ROAD_W'(pick(0, ROAD_MAX));
    d.dec.road_y     = ROAD_W'(pick(0, ROAD_MAX));
    d.dec.min_planes = PLANE_COUNT_W'(pick(1, planes));
    d.dec.plane_en   = chance(60) ? '1 : planes_t'($urandom);
    for (int p = 0; p < NUM_PLANES_MAX; p++) d.maps[p] = '0;
    return d;
  endfunction

  function automatic decision random_decision(int dut);
    decision d;
    d = new_decision(dut, chance(active_percent));
    map_source::random_maps(d);
    return d;
  endfunction

  // Every road, MIN_PLANES and PLANE_EN in turn, with new maps whenever
  // PLANE_EN comes round and each pass drawn at other densities
  function automatic decision sweep_decision(int dut);
    decision d;
    int      planes;
    int      enables;
    int      step;
    planes  = planes_of(dut);
    enables = 1 << planes;
    step    = sweep_index[dut];
    d       = new_decision(dut, 1'b1);
    if (step % enables == 0) map_source::random_maps(sweep_source[dut]);
    d.maps         = sweep_source[dut].maps;
    d.dec.plane_en = planes_t'($urandom);
    for (int p = 0; p < planes; p++) d.dec.plane_en[p] = 1'((step % enables) >> p);
    d.dec.min_planes = PLANE_COUNT_W'(1 + (step / enables) % planes);
    d.dec.road_x     = ROAD_W'((step / (enables * planes)) / (ROAD_MAX + 1));
    d.dec.road_y     = ROAD_W'((step / (enables * planes)) % (ROAD_MAX + 1));
    sweep_index[dut]++;
    if (sweep_index[dut] == NUM_ROADS * planes * enables) begin
      sweep_index[dut] = 0;
      sweep_passes[dut]++;
    end
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed decisions
  // ---------------------------------------------------------------------------
  function automatic decision plain_decision(int dut, int road_x, int road_y, int min_planes);
    decision d;
    d                = new_decision(dut, 1'b1);
    d.dec.plane_en   = '1;
    d.dec.road_x     = ROAD_W'(road_x);
    d.dec.road_y     = ROAD_W'(road_y);
    d.dec.min_planes = PLANE_COUNT_W'(min_planes);
    return d;
  endfunction

  function automatic void add_directed(int dut);
    int planes;
    planes = planes_of(dut);

    // one coincident bin in every position, every plane on it
    for (int bin = 0; bin < NUM_BINS; bin++) begin
      decision d;
      d = plain_decision(dut, 0, 0, planes);
      for (int p = 0; p < planes; p++) d.maps[p][bin] = 1'b1;
      directed[dut].push_back(d);
    end

    // one coincident bin in every position from two planes a road apart
    for (int bin = 0; bin < NUM_BINS; bin++) begin
      decision d;
      int      row;
      int      column;
      int      road_x;
      int      road_y;
      row    = bin / BIN_COLUMNS;
      column = bin % BIN_COLUMNS;
      road_x = pick(0, ROAD_MAX);
      road_y = pick(0, ROAD_MAX);
      if (column < road_x || column + road_x >= BIN_COLUMNS) road_x = 0;
      if (row < road_y || row + road_y >= BIN_ROWS) road_y = 0;
      d = plain_decision(dut, road_x, road_y, 2);
      d.maps[0][bin_of(row-road_y, column-road_x)] = 1'b1;
      d.maps[1][bin_of(row+road_y, column+road_x)] = 1'b1;
      directed[dut].push_back(d);
    end

    // corners, edges and the slice boundary, with every road
    for (int road = 0; road < NUM_ROADS; road++) begin
      for (int s = 0; s < NUM_SPOTS; s++) begin
        decision d;
        d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), planes);
        for (int p = 0; p < planes; p++) d.maps[p][bin_of(SPOT_ROWS[s], SPOT_COLUMNS[s])] = 1'b1;
        directed[dut].push_back(d);
      end
      // whole edge rows and columns
      for (int line = 0; line < 4; line++) begin
        decision d;
        d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), planes);
        for (int p = 0; p < planes; p++) begin
          for (int i = 0; i < BIN_COLUMNS; i++) begin
            case (line)
              0: d.maps[p][bin_of(0, i)] = 1'b1;
              1: d.maps[p][bin_of(BIN_ROWS-1, i)] = 1'b1;
              2: if (i < BIN_ROWS) d.maps[p][bin_of(i, 0)] = 1'b1;
              default: if (i < BIN_ROWS) d.maps[p][bin_of(i, BIN_COLUMNS-1)] = 1'b1;
            endcase
          end
        end
        directed[dut].push_back(d);
      end
    end

    // no coincidence: empty maps, planes apart, planes disabled, too few planes
    for (int road = 0; road < NUM_ROADS; road++) begin
      decision d;
      d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), 1);
      directed[dut].push_back(d);
      d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), 2);
      for (int p = 0; p < planes; p++) begin
        for (int row = 0; row < BIN_ROWS; row++) d.maps[p][bin_of(row, 5*p+2)] = 1'b1;
      end
      directed[dut].push_back(d);
      d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), 1);
      d.dec.plane_en = '0;
      for (int p = 0; p < NUM_PLANES_MAX; p++) d.maps[p] = '1;
      directed[dut].push_back(d);
      d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), planes);
      d.dec.plane_en = planes_t'(1);
      for (int p = 0; p < NUM_PLANES_MAX; p++) d.maps[p] = '1;
      directed[dut].push_back(d);
    end

    // counts around saturation, the same bins in every plane
    for (int i = 0; i < NUM_SATURATION_COUNTS; i++) begin
      decision d;
      int      order[NUM_BINS];
      d = plain_decision(dut, 0, 0, planes);
      for (int bin = 0; bin < NUM_BINS; bin++) order[bin] = bin;
      for (int k = NUM_BINS - 1; k > 0; k--) begin
        int j;
        int swap;
        j        = pick(0, k);
        swap     = order[k];
        order[k] = order[j];
        order[j] = swap;
      end
      for (int k = 0; k < SATURATION_COUNTS[i]; k++) begin
        for (int p = 0; p < planes; p++) d.maps[p][order[k]] = 1'b1;
      end
      directed[dut].push_back(d);
    end
    for (int road = 0; road < NUM_ROADS; road++) begin
      decision d;
      d = plain_decision(dut, road / (ROAD_MAX + 1), road % (ROAD_MAX + 1), planes);
      for (int p = 0; p < planes; p++) d.maps[p] = map_source::random_map(D_HEAVY);
      directed[dut].push_back(d);
    end
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic void note(int dut, decision d);
    int      row;
    int      column;
    planes_t own;
    own = planes_t'((1 << planes_of(dut)) - 1);
    results[dut]++;
    if (d.positive) reached[C_POSITIVE]++;
    else reached[C_NEGATIVE]++;
    if (d.total > BIN_COUNT_MAX) reached[C_SATURATED]++;
    if (d.total == BIN_COUNT_MAX) reached[C_COUNT_255]++;
    if (d.total == BIN_COUNT_MAX + 1) reached[C_COUNT_256]++;
    if (d.positive) begin
      row    = d.first_bin / BIN_COLUMNS;
      column = d.first_bin % BIN_COLUMNS;
      if (row < BIN_ROWS / 2) reached[C_FIRST_LOW_HALF]++;
      else reached[C_FIRST_HIGH_HALF]++;
      if ((row == 0 || row == BIN_ROWS - 1) && (column == 0 || column == BIN_COLUMNS - 1))
        reached[C_FIRST_CORNER]++;
      else if (row == 0 || row == BIN_ROWS - 1 || column == 0 || column == BIN_COLUMNS - 1)
        reached[C_FIRST_EDGE]++;
      if ((d.dec.plane_en & own) != own) reached[C_SOME_PLANES_OFF]++;
      if (last_positive[dut]) reached[C_BACK_TO_BACK]++;
    end
    if (d.total == 1) single_at[dut][d.first_bin] = 1'b1;
    combination[dut][int'(d.dec.road_x)*(ROAD_MAX+1)+int'(d.dec.road_y)][d.dec.min_planes]
        [d.dec.plane_en&own] = 1'b1;
  endfunction

  // Outputs of the present cycle, before its inputs are driven
  function automatic void check_outputs(bit expect_none);
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      decision d;
      bit      expected;
      d        = current[dut];
      expected = !expect_none && cycle == RESULT_CYCLE && d != null && d.live;
      if (result[dut].valid !== expected) begin
        fail($sformatf(
             "unit %0d: valid %b in cycle %0d of crossing %0d, expected %b",
             dut,
             result[dut].valid,
             cycle,
             bcid,
             expected
             ));
        continue;
      end
      if (!expected) continue;
      if (result[dut].positive !== d.positive || result[dut].count !== BIN_COUNT_W'(d.count) ||
          result[dut].first_bin !== bin_t'(d.first_bin) || result[dut].mask !== d.mask) begin
        fail($sformatf(
             "unit %0d crossing %0d: positive %b count %0d first %0d mask %h, expected %b %0d %0d %h (road %0d/%0d, min %0d, planes %h)",
             dut,
             bcid,
             result[dut].positive,
             result[dut].count,
             result[dut].first_bin,
             result[dut].mask,
             d.positive,
             d.count,
             d.first_bin,
             d.mask,
             d.dec.road_x,
             d.dec.road_y,
             d.dec.min_planes,
             d.dec.plane_en
             ));
      end
      note(dut, d);
      last_positive[dut] = d.positive;
    end
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  function automatic decision next_decision(int dut);
    case (test_name)
      "sweep": return sweep_decision(dut);
      "positions": begin
        if (directed[dut].size() != 0) return directed[dut].pop_front();
        return new_decision(dut, 1'b0);
      end
      default: return random_decision(dut);
    endcase
  endfunction

  function automatic void start_crossing();
    crossings++;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      current[dut] = next_decision(dut);
      if (current[dut].active) models[dut].predict(current[dut]);
      else last_positive[dut] = 1'b0;
    end
  endfunction

  function automatic void drive(bit bc_reset, bit active_drop, bit in_reset);
    time_base.cycle    = cycle_t'(cycle);
    time_base.bcid     = bcid_t'(bcid);
    time_base.bc_reset = bc_reset;
    time_base.hold     = hold_left > 0;
    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      decision d;
      d = current[dut];
      if (in_reset || d == null) begin
        dec[dut] = '0;
        for (int p = 0; p < NUM_PLANES_MAX; p++) windows[dut][p] = map_source::random_map(D_HEAVY);
        continue;
      end
      dec[dut]        = d.dec;
      dec[dut].start  = d.active && cycle == 0;
      dec[dut].active = d.active && !active_drop;
      for (int p = 0; p < NUM_PLANES_MAX; p++) begin
        if (d.active && cycle >= MAP_READY_CYCLE) windows[dut][p] = d.maps[p];
        else windows[dut][p] = map_source::random_map(density_e'(pick(D_EMPTY, D_FULL)));
      end
    end
  endfunction

  task automatic run_crossings(int count);
    int stop;
    stop = crossings + count;
    while (crossings < stop || cycle != 0 || reset_tail != 0) begin
      bit bc_reset;
      bit active_drop;
      bit unit_reset;
      bit in_reset;
      int length;

      @(negedge clk);
      now++;

      // tail of a unit reset: the time base and decisions are in reset too
      in_reset = reset_tail > 0;
      check_outputs(in_reset);
      if (in_reset) begin
        rst_n = 1'b0;
        reset_tail--;
      end else if (cycle == 0 && crossings < stop) begin
        if (crossings == random_from) begin
          active_percent  = random_active_percent;
          bc_reset_rate   = random_bc_reset_rate;
          unit_reset_rate = random_unit_reset_rate;
        end
        start_crossing();
      end

      bc_reset    = 1'b0;
      active_drop = 1'b0;
      unit_reset  = 1'b0;
      length      = 0;
      if (!in_reset) begin
        if (bc_reset_xing.size() != 0 && bc_reset_xing[0] == crossings &&
            bc_reset_cycle[0] == cycle) begin
          bc_reset    = 1'b1;
          active_drop = bc_reset_drop[0];
          void'(bc_reset_xing.pop_front());
          void'(bc_reset_cycle.pop_front());
          void'(bc_reset_drop.pop_front());
        end else if (bc_reset_rate != 0 && pick(1, bc_reset_rate) == 1) begin
          bc_reset    = 1'b1;
          active_drop = chance(50);
        end
        if (!bc_reset && unit_reset_xing.size() != 0 && unit_reset_xing[0] == crossings &&
            unit_reset_cycle[0] == cycle) begin
          unit_reset = 1'b1;
          length     = unit_reset_length[0];
          void'(unit_reset_xing.pop_front());
          void'(unit_reset_cycle.pop_front());
          void'(unit_reset_length.pop_front());
        end else if (!bc_reset && unit_reset_rate != 0 && pick(1, unit_reset_rate) == 1) begin
          unit_reset = 1'b1;
          length     = pick(1, 5);
        end
      end

      drive(bc_reset, active_drop, in_reset);
      if (in_reset) continue;
      rst_n = !unit_reset;

      // The present cycle's registers still run in the first cycle of a
      // unit reset, so a result due in it is checked above.
      if (bc_reset || unit_reset) begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          if (current[dut] != null && current[dut].live && cycle != RESULT_CYCLE) begin
            if (bc_reset) begin
              reached[C_BC_RESET_CUT]++;
              cut_at_cycle[dut][cycle] = 1'b1;
            end else begin
              reached[C_UNIT_RESET_CUT]++;
              unit_cut_at[dut][cycle] = 1'b1;
            end
          end
          if (current[dut] != null && current[dut].live && cycle == RESULT_CYCLE) begin
            if (bc_reset) begin
              reached[C_BC_RESET_AT_RESULT]++;
              cut_at_cycle[dut][cycle] = 1'b1;
            end else begin
              unit_cut_at[dut][cycle] = 1'b1;
            end
          end
          current[dut]       = null;
          last_positive[dut] = 1'b0;
        end
        cycle = 0;
        bcid  = 0;
        if (bc_reset) hold_left = 3 * CYCLES_PER_XING;
        if (unit_reset) begin
          hold_left  = 0;
          reset_tail = length - 1;
        end
      end else begin
        if (hold_left > 0) hold_left--;
        cycle = (cycle + 1) % CYCLES_PER_XING;
        if (cycle == 0) bcid = (bcid + 1) % NUM_BCIDS;
      end
    end
  endtask

  initial begin
    #(2 * WATCHDOG_CYCLES);
    $error("watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $fatal(1);
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic require(cover_e point, string what);
    if (reached[point] == 0) fail($sformatf("not reached: %s", what));
  endtask

  // Resets in every cycle of a crossing, each after a few plain crossings
  task automatic plan_resets();
    int xing;
    xing = crossings + 2;
    for (int c = 0; c < CYCLES_PER_XING; c++) begin
      for (int drop = 0; drop < 2; drop++) begin
        bc_reset_xing.push_back(xing);
        bc_reset_cycle.push_back(c);
        bc_reset_drop.push_back(1'(drop));
        xing += 3;
      end
    end
    for (int c = 0; c < CYCLES_PER_XING; c++) begin
      unit_reset_xing.push_back(xing);
      unit_reset_cycle.push_back(c);
      unit_reset_length.push_back(1 + c % 3);
      xing += 3;
    end
  endtask

  initial begin
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    for (int dut = 0; dut < NUM_DUTS; dut++) begin
      sweep_index[dut]  = 0;
      sweep_passes[dut] = 0;
      sweep_source[dut] = new();
      results[dut]      = 0;
      models[dut]       = new(planes_of(dut));
    end

    // reset, with the units' registers at random values until it acts
    rst_n = 1'b0;
    for (int dut = 0; dut < NUM_DUTS; dut++) current[dut] = null;
    drive(1'b0, 1'b0, 1'b1);
    // The cycle loop releases the reset with cycle 0 of the first crossing.
    repeat (RESET_CYCLES - 1) @(negedge clk);

    // Every test runs one stretch of crossings. The random settings and
    // reset rates apply from crossing random_from on.
    case (test_name)
      "sweep": total = NUM_ROADS * planes_of(NUM_DUTS - 1) * (1 << planes_of(NUM_DUTS - 1));
      "positions": begin
        for (int dut = 0; dut < NUM_DUTS; dut++) add_directed(dut);
        total = directed[0].size();
        for (int dut = 1; dut < NUM_DUTS; dut++) begin
          if (directed[dut].size() > total) total = directed[dut].size();
        end
      end
      "reset": begin
        plan_resets();
        active_percent         = 100;
        random_from            = bc_reset_xing.size() * 3 + unit_reset_xing.size() * 3 + 10;
        random_bc_reset_rate   = 200;
        random_unit_reset_rate = 2000;
        total                  = random_from + RANDOM_CROSSINGS / 2;
      end
      default: begin
        random_from            = 0;
        random_bc_reset_rate   = 400;
        random_unit_reset_rate = 4000;
        total                  = RANDOM_CROSSINGS;
      end
    endcase
    run_crossings(total);

    case (test_name)
      "sweep": begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          int planes;
          planes = planes_of(dut);
          for (int road = 0; road < NUM_ROADS; road++) begin
            for (int m = 1; m <= planes; m++) begin
              for (int en = 0; en < (1 << planes); en++) begin
                if (!combination[dut][road][m][en])
                  fail($sformatf(
                       "unit %0d: road %0d, MIN_PLANES %0d, PLANE_EN %h not run", dut, road, m, en
                       ));
              end
            end
          end
        end
      end
      "positions": begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          for (int bin = 0; bin < NUM_BINS; bin++) begin
            if (!single_at[dut][bin])
              fail($sformatf("unit %0d: no single coincident bin at %0d", dut, bin));
          end
        end
        require(C_FIRST_CORNER, "first bin in a corner");
        require(C_FIRST_EDGE, "first bin on an edge");
        require(C_COUNT_255, "255 coincident bins");
        require(C_COUNT_256, "256 coincident bins");
      end
      "reset": begin
        for (int dut = 0; dut < NUM_DUTS; dut++) begin
          for (int c = 0; c < CYCLES_PER_XING; c++) begin
            if (!cut_at_cycle[dut][c])
              fail($sformatf("unit %0d: no bunch-crossing reset in cycle %0d", dut, c));
            if (!unit_cut_at[dut][c]) fail($sformatf("unit %0d: no reset in cycle %0d", dut, c));
          end
        end
        require(C_BC_RESET_CUT, "decision cut by a bunch-crossing reset");
        require(C_BC_RESET_AT_RESULT, "bunch-crossing reset in the result cycle");
        require(C_UNIT_RESET_CUT, "decision cut by a reset");
      end
      default: ;
    endcase

    require(C_POSITIVE, "positive decision");
    require(C_NEGATIVE, "negative decision");
    require(C_SATURATED, "count over 255");
    require(C_FIRST_LOW_HALF, "first bin in bin rows 0 to 7");
    require(C_FIRST_HIGH_HALF, "first bin in bin rows 8 to 15");
    if (test_name != "positions")
      require(C_SOME_PLANES_OFF, "positive decision with planes disabled");
    require(C_BACK_TO_BACK, "positive decisions in consecutive crossings");

    $display("%0d crossings, results per unit %0d/%0d/%0d", crossings, results[0], results[1],
             results[2]);
    if (test_name == "sweep") begin
      $display("whole sweeps per unit %0d/%0d/%0d", sweep_passes[0], sweep_passes[1],
               sweep_passes[2]);
    end
    begin
      string line;
      line = "";
      for (int k = 0; k < NUM_COVER; k++) line = {line, $sformatf(" %0d", reached[k])};
      $display("cover points:%s", line);
    end

    finished = 1'b1;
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
