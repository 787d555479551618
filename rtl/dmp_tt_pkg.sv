// =============================================================================
// dmp_tt_pkg.sv : track trigger geometry, formats, schedule and sizes
// =============================================================================

package dmp_tt_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_PLANES_MAX = 8;
  localparam int PLANE_COUNT_W = 4;

  localparam int WORD_W = 32;
  localparam int ID_W = 8;
  localparam int BCID_W = 12;
  localparam int NUM_BCIDS = 4096;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  localparam int CYCLES_PER_XING = 12;
  localparam int CYCLE_W = 4;
  localparam int LAST_CYCLE = CYCLES_PER_XING - 1;

  typedef logic [BCID_W-1:0] bcid_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // A record of sector s, DCOL d, GROW g covers columns 2 D and 2 D + 1
  // (D = 64 s + d) and rows 4 g to 4 g + 3. Pattern bit b is the pixel at
  // column 2 D + b[2] and row 4 g + b[1:0].
  localparam int NUM_COLUMNS = 512;
  localparam int NUM_ROWS = 256;
  localparam int COLUMN_W = 9;
  localparam int ROW_W = 8;

  // Pixel positions after the plane offsets, signed, before the range check
  localparam int SHIFTED_COLUMN_W = 11;
  localparam int SHIFTED_ROW_W = 10;

  localparam int OFS_COL_W = 10;
  localparam int OFS_ROW_W = 9;
  localparam int OFS_BC_W = 6;

  typedef logic signed [OFS_COL_W-1:0] ofs_col_t;
  typedef logic signed [OFS_ROW_W-1:0] ofs_row_t;
  typedef logic signed [OFS_BC_W-1:0] ofs_bc_t;

  // ---------------------------------------------------------------------------
  // Bins and maps
  // ---------------------------------------------------------------------------
  // Bins of 16 x 16 pixels, bin index = 32 bin row + bin column, so that the
  // map's bit order is row-major.
  localparam int BIN_PIXELS_LOG2 = 4;
  localparam int BIN_COLUMNS = NUM_COLUMNS >> BIN_PIXELS_LOG2;
  localparam int BIN_ROWS = NUM_ROWS >> BIN_PIXELS_LOG2;
  localparam int NUM_BINS = BIN_COLUMNS * BIN_ROWS;
  localparam int BIN_COLUMN_W = 5;
  localparam int BIN_ROW_W = 4;
  localparam int BIN_W = BIN_ROW_W + BIN_COLUMN_W;
  localparam int BIN_COUNT_W = 8;
  localparam int BIN_COUNT_MAX = 255;

  typedef logic [NUM_BINS-1:0] map_t;
  typedef logic [BIN_COLUMNS-1:0] bin_row_t;
  typedef logic [BIN_W-1:0] bin_t;

  localparam int ROAD_MAX = 2;
  localparam int ROAD_W = 2;

  // ---------------------------------------------------------------------------
  // Map ring
  // ---------------------------------------------------------------------------
  // 128 slots of two 256-bit rows on one 256 x 256 macro. Row 0 of a slot
  // holds bin rows 0 to 7, row 1 bin rows 8 to 15. Slot = BCID mod 128.
  localparam int RING_SLOTS = 128;
  localparam int SLOT_W = 7;
  localparam int ROWS_PER_SLOT = 2;
  localparam int RING_DEPTH = RING_SLOTS * ROWS_PER_SLOT;
  localparam int RING_ADDR_W = 8;
  localparam int RING_ROW_W = NUM_BINS / ROWS_PER_SLOT;
  localparam int SPAN_AHEAD = 16;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [RING_ROW_W-1:0] ring_row_t;

  // ---------------------------------------------------------------------------
  // Schedule within a crossing
  // ---------------------------------------------------------------------------
  // A receiver acts on a word RX_LATENCY cycles after it is at the port. A
  // decision starts in cycle 0, reads the ring in cycles 0 to 3 (X row 0,
  // X + 1 row 0, X row 1, X + 1 row 1), hands complete window maps to the
  // coincidence from cycle MAP_READY_CYCLE, and has its result in cycle
  // LAST_CYCLE, where the issue checks are made. Closes write in cycles
  // WRITE_FIRST_CYCLE to LAST_CYCLE.
  localparam int RX_LATENCY = 3;
  localparam int READ_LAST_CYCLE = 3;
  localparam int WRITE_FIRST_CYCLE = 4;
  localparam int MAP_READY_CYCLE = 5;
  localparam int RESULT_CYCLE = LAST_CYCLE;
  localparam int SNAPSHOT_WRITE_MAX = 6;

  // ---------------------------------------------------------------------------
  // Settings ranges
  // ---------------------------------------------------------------------------
  localparam int TRIG_DELAY_W = 7;
  localparam int TRIG_DELAY_MIN = 2;
  localparam int TRIG_DELAY_MAX = 96;
  localparam int DEADTIME_W = 8;
  localparam int WINDOW_W = 2;
  localparam int WINDOW_MAX = 2;

  localparam int TRIG_DELAY_RESET = 40;
  localparam int DEADTIME_RESET = 1;
  localparam int WINDOW_RESET = 2;
  localparam int ROAD_RESET = 1;

  // ---------------------------------------------------------------------------
  // Plane words, the EOC large build's stream format
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [1:0] sector;
    logic [5:0] dcol;
    logic [5:0] grow;
    logic [7:0] pattern;
    logic       flag;
    logic [7:0] fine;
    logic       error;
  } plane_record_t;

  typedef enum logic [1:0] {
    HDR_IDLE    = 2'd0,
    HDR_STREAM  = 2'd1,
    HDR_TRIGGER = 2'd2,
    HDR_TIMEOUT = 2'd3
  } header_type_e;

  typedef struct packed {
    header_type_e kind;
    bcid_t        bcid;
    logic [7:0]   trig_id;
    logic [1:0]   win_idx;
    logic [4:0]   reserved;
    logic         drop;
    logic         trig_lost;
    logic         overflow;
  } plane_header_t;

  // ---------------------------------------------------------------------------
  // Trigger record, two words
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       first;
    logic       forced;
    logic       lost;
    logic       reserved_hi;
    logic [7:0] trig_id;
    bcid_t      bcid;
    logic [7:0] reserved_lo;
  } record_head_t;

  typedef struct packed {
    logic                      first;
    logic [NUM_PLANES_MAX-1:0] mask;
    logic [BIN_COUNT_W-1:0]    count;
    logic [5:0]                reserved;
    bin_t                      first_bin;
  } record_tail_t;

  localparam int RECORD_FIFO_RECORDS = 16;
  localparam int RECORD_WORDS = 2;
  localparam int FIFO_LEVEL_W = 5;

  // ---------------------------------------------------------------------------
  // Time base and decision bundles, from the issue unit to the other units
  // ---------------------------------------------------------------------------
  // cycle and bcid are those of the current cycle. bc_reset is high in the
  // cycle a bunch-crossing reset acts, hold while words are discarded after
  // one.
  typedef struct packed {
    cycle_t cycle;
    bcid_t  bcid;
    logic   bc_reset;
    logic   hold;
  } tt_time_t;

  // Captured in cycle 11 and held for the whole next crossing. start is high
  // in cycle 0 of a crossing whose decision runs, active through cycle 11
  // of it. A bunch-crossing reset clears active.
  typedef struct packed {
    logic                      start;
    logic                      active;
    bcid_t                     xing;
    logic                      window_two;
    logic [NUM_PLANES_MAX-1:0] plane_en;
    logic [ROAD_W-1:0]         road_x;
    logic [ROAD_W-1:0]         road_y;
    logic [PLANE_COUNT_W-1:0]  min_planes;
    logic [TRIG_DELAY_W-1:0]   trig_delay;
  } tt_dec_t;

  // Coincidence result, valid in cycle 11 of the decision's crossing
  typedef struct packed {
    logic                      valid;
    logic                      positive;
    logic [BIN_COUNT_W-1:0]    count;
    bin_t                      first_bin;
    logic [NUM_PLANES_MAX-1:0] mask;
  } tt_result_t;

  // ---------------------------------------------------------------------------
  // Receiver to map unit
  // ---------------------------------------------------------------------------
  // The open map and the snapshot of the last close that still waits for its
  // ring write, each with its crossing and a valid bit.
  typedef struct packed {
    logic  open_valid;
    bcid_t open_xing;
    map_t  open_map;
    logic  snap_valid;
    bcid_t snap_xing;
    map_t  snap_map;
  } tt_maps_t;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ofs_col_t ofs_col;
    ofs_row_t ofs_row;
    ofs_bc_t  ofs_bc;
  } tt_plane_cfg_t;

  typedef struct packed {
    logic                      enable;
    logic [NUM_PLANES_MAX-1:0] plane_en;
    logic                      use_error;
    logic [PLANE_COUNT_W-1:0]  min_planes;
    logic [ROAD_W-1:0]         road_x;
    logic [ROAD_W-1:0]         road_y;
    logic [WINDOW_W-1:0]       window;
    logic [TRIG_DELAY_W-1:0]   trig_delay;
    logic [DEADTIME_W-1:0]     deadtime;
  } tt_cfg_t;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int COUNTER_W = 32;

  typedef enum int {
    PC_HEADERS      = 0,
    PC_RECORDS      = 1,
    PC_LATE_RECORDS = 2,
    PC_LATE_MAPS    = 3,
    PC_SPAN_MAPS    = 4,
    PC_PROTOCOL     = 5,
    PC_DECODE       = 6,
    PC_RATE         = 7,
    PC_RESYNC       = 8,
    PC_FLAGGED      = 9
  } plane_count_e;
  localparam int NUM_PLANE_COUNTS = 10;

  typedef enum int {
    TC_POSITIVE     = 0,
    TC_ISSUED       = 1,
    TC_FORCED       = 2,
    TC_VETOED       = 3,
    TC_SUPPRESSED   = 4,
    TC_RECORDS_LOST = 5
  } trig_count_e;
  localparam int NUM_TRIG_COUNTS = 6;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 20;
  localparam int APB_DATA_W = 32;

  localparam logic [APB_DATA_W-1:0] TT_ID_VALUE = 32'h4454_5447;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 20'h00000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 20'h00004;
  localparam logic [APB_ADDR_W-1:0] ADDR_COINC = 20'h00008;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_DELAY = 20'h0000C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DEADTIME = 20'h00010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_FORCE = 20'h00014;
  localparam logic [APB_ADDR_W-1:0] ADDR_BC_RST = 20'h00018;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 20'h0001C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRIG_COUNT = 20'h00040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PLANE = 20'h00100;
  localparam int PLANE_STRIDE = 'h40;
  localparam int PLANE_OFS_COL = 'h00;
  localparam int PLANE_OFS_ROW = 'h04;
  localparam int PLANE_OFS_BC = 'h08;
  localparam int PLANE_COUNT = 'h10;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  // Slot of a crossing in the ring
  function automatic slot_t xing_slot(bcid_t xing);
    return xing[SLOT_W-1:0];
  endfunction

  // Settings after reset, for a block of num_planes planes
  function automatic tt_cfg_t cfg_reset(int num_planes);
    tt_cfg_t cfg;
    cfg.enable     = 1'b0;
    cfg.plane_en   = NUM_PLANES_MAX'((1 << num_planes) - 1);
    cfg.use_error  = 1'b0;
    cfg.min_planes = PLANE_COUNT_W'(num_planes);
    cfg.road_x     = ROAD_W'(ROAD_RESET);
    cfg.road_y     = ROAD_W'(ROAD_RESET);
    cfg.window     = WINDOW_W'(WINDOW_RESET);
    cfg.trig_delay = TRIG_DELAY_W'(TRIG_DELAY_RESET);
    cfg.deadtime   = DEADTIME_W'(DEADTIME_RESET);
    return cfg;
  endfunction

  // Bin index of a bin row and column
  function automatic bin_t bin_index(logic [BIN_ROW_W-1:0] row, logic [BIN_COLUMN_W-1:0] column);
    return {row, column};
  endfunction

endpackage
