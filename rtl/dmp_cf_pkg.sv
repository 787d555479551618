// =============================================================================
// dmp_cf_pkg.sv : cluster finder geometry, word formats and sizes
// =============================================================================

package dmp_cf_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // Sector s holds columns 128 s to 128 s + 127. The double column of a group
  // is D = 64 SECTOR + DCOL, and pattern bit b is the pixel at column
  // 2 D + b[2] and row 4 GROW + b[1:0].
  localparam int NUM_COLUMNS = 512;
  localparam int NUM_ROWS = 256;

  localparam int SECTOR_W = 2;
  localparam int DCOL_W = 6;
  localparam int GROW_W = 6;
  localparam int DCOLUMN_W = SECTOR_W + DCOL_W;
  localparam int COLUMN_W = 9;
  localparam int ROW_W = 8;
  localparam int PATTERN_W = 8;
  localparam int FINE_W = 8;
  localparam int MAP_W = 7;

  localparam int GROUP_COLUMNS = 2;
  localparam int GROUP_ROWS = 4;

  typedef logic [DCOLUMN_W-1:0] dcolumn_t;
  typedef logic [GROW_W-1:0] grow_t;
  typedef logic [FINE_W-1:0] fine_t;

  // ---------------------------------------------------------------------------
  // Input words
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 32;

  typedef logic [WORD_W-1:0] word_t;

  // record, i_ctrl = 0
  typedef struct packed {
    logic [SECTOR_W-1:0]  sector;
    logic [DCOL_W-1:0]    dcol;
    grow_t                grow;
    logic [PATTERN_W-1:0] pattern;
    logic                 flag;
    fine_t                fine;
    logic                 error;
  } record_t;

  typedef enum logic [1:0] {
    HDR_IDLE     = 2'd0,
    HDR_CROSSING = 2'd1,
    HDR_TRIGGER  = 2'd2,
    HDR_TIMEOUT  = 2'd3
  } header_type_e;

  // header or idle word, i_ctrl = 1
  typedef struct packed {
    header_type_e htype;
    logic [11:0]  bcid;
    logic [7:0]   trig_id;
    logic [1:0]   win_idx;
    logic [4:0]   reserved;
    logic         drop;
    logic         trig_lost;
    logic         overflow;
  } header_t;

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KIND_RECORD  = 2'd0,
    KIND_CONTROL = 2'd1,
    KIND_CLUSTER = 2'd2
  } kind_e;

  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [ROW_W-1:0]    row;
    fine_t               fine;
    logic [MAP_W-1:0]    map;
  } cluster_t;

  // MAP bit k is the pixel at (column + MAP_COLUMN_OFFSET[k], row + MAP_ROW_OFFSET[k])
  // of the anchor
  localparam int MAP_COLUMN_OFFSET[MAP_W] = '{1, -1, 0, 1, -1, 0, 1};
  localparam int MAP_ROW_OFFSET[MAP_W] = '{0, 1, 1, 1, 2, 2, 2};

  // why a record leaves unchanged
  typedef enum logic [1:0] {
    RAW_NONE     = 2'd0,
    RAW_ERROR    = 2'd1,
    RAW_DISABLED = 2'd2,
    RAW_FALLBACK = 2'd3
  } raw_reason_e;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int LOAD_MAX = 32;
  localparam int NUM_BANKS = 3;
  localparam int HDR_DEPTH = 16;
  localparam int ENCODE_DEPTH = 16;

  // A piece holds at most one record of each group of its 3 x 3 frame.
  localparam int PIECE_MAX = 9;
  localparam int FRAME_COLUMNS = 3 * GROUP_COLUMNS;
  localparam int FRAME_ROWS = 3 * GROUP_ROWS;

  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int BANK_COUNT_W = $clog2(NUM_BANKS + 1);
  localparam int HDR_LEVEL_W = $clog2(HDR_DEPTH + 1);

  // Header tags number the loads modulo 2 ** LOAD_SEQ_W. A load closed at the
  // input keeps a record in an input slot, a bank, an entry of the encoder's
  // record queue or the encoder's output register until its last word enters
  // the output buffer, and each of these holds records of one load. The
  // header queue holds no records. Tags are sized so that these loads span
  // less than half the range.
  localparam int LOADS_IN_FLIGHT = 2 + NUM_BANKS + ENCODE_DEPTH + 1;
  localparam int LOAD_SEQ_W = $clog2(LOADS_IN_FLIGHT + 1) + 1;

  typedef logic [LOAD_MAX-1:0] entry_vec_t;
  typedef logic [LOAD_SEQ_W-1:0] load_seq_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  localparam int TIME_WIN_MAX = 191;

  typedef struct packed {
    logic  enable;
    fine_t time_win;
  } cf_cfg_t;

  localparam cf_cfg_t CFG_RESET = '{enable: 1'b1, time_win: fine_t'(TIME_WIN_MAX)};

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 20;
  localparam int APB_DATA_W = 32;

  localparam logic [APB_DATA_W-1:0] CF_ID_VALUE = 32'h4443_4C46;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 20'h00000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 20'h00004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 20'h00008;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNT = 20'h00010;

  // CTRL fields
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_TIME_WIN_LSB = 8;

  // STATUS fields
  localparam int STATUS_LOAD_OPEN_BIT = 0;
  localparam int STATUS_BANKS_LSB = 4;
  localparam int STATUS_ENCODE_BUSY_BIT = 8;
  localparam int STATUS_HDR_LEVEL_LSB = 16;

  // event counters, COUNT[f] at ADDR_COUNT + 4 f
  typedef enum int {
    COUNT_RECORDS      = 0,
    COUNT_HEADERS      = 1,
    COUNT_CLUSTERS     = 2,
    COUNT_RAW_ERROR    = 3,
    COUNT_RAW_DISABLED = 4,
    COUNT_RAW_FALLBACK = 5,
    COUNT_PIECES       = 6,
    COUNT_LOADS_CUT    = 7,
    COUNT_STALLS       = 8
  } count_e;

  localparam int NUM_COUNTS = 9;
  localparam int COUNT_W = 32;

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  function automatic dcolumn_t record_dcolumn(record_t rec);
    return {rec.sector, rec.dcol};
  endfunction

  // raw whatever the configuration
  function automatic logic record_marked(record_t rec);
    return rec.error || rec.flag;
  endfunction

endpackage
