// =============================================================================
// dmp_pkg.sv : shared types, widths and record formats
// =============================================================================

package dmp_pkg;

  // ---------------------------------------------------------------------------
  // Builds
  // ---------------------------------------------------------------------------
  typedef enum logic {
    BUILD_LARGE = 1'b0,
    BUILD_SMALL = 1'b1
  } build_e;

  localparam int MAX_SECTORS = 4;

  function automatic int build_sectors(build_e build);
    return (build == BUILD_SMALL) ? 1 : 4;
  endfunction

  function automatic int build_ring_depth(build_e build);
    return (build == BUILD_SMALL) ? 512 : 2048;
  endfunction

  function automatic int build_index_depth(build_e build);
    return (build == BUILD_SMALL) ? 192 : 640;
  endfunction

  function automatic int build_max_latency(build_e build);
    return (build == BUILD_SMALL) ? 128 : 512;
  endfunction

  function automatic int build_out_width(build_e build);
    return (build == BUILD_SMALL) ? 16 : 32;
  endfunction

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------
  localparam int BINS_PER_CYCLE = 16;
  localparam int CYCLES_PER_XING = 12;
  localparam int BINS_PER_XING = BINS_PER_CYCLE * CYCLES_PER_XING;

  localparam int BIN_W = 4;
  localparam int CYCLE_W = 4;
  localparam int FINE_W = 8;
  localparam int BCID_W = 12;
  localparam int SEQ_W = 16;
  localparam int SLOT_W = 10;
  localparam int TAG_W = 6;

  // Slot encoding. The large build packs five index entries per RAM word, so
  // its slot is kept as {word, sub} with sub counting 0 to 4. This avoids a
  // divide by five on every lookup. The small build counts 0 to 191.
  localparam int SLOT_SUB_W = 3;
  localparam int SLOTS_PER_WORD = 5;

  // raw cycle t of the samplers reaches the deskew input in cycle t + 4
  localparam int EXTRACT_LATENCY = 4;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BCID_W-1:0] bcid_t;

  // crossing identity
  typedef struct packed {
    seq_t  seq;
    slot_t slot;
    logic  wrap;
  } xing_t;

  // raw time of the current cycle
  typedef struct packed {
    xing_t                xing;
    bcid_t                bcid;
    logic [CYCLE_W-1:0]   cycle;
  } now_t;

  function automatic slot_t slot_first();
    return '0;
  endfunction

  // The index depth is a parameter of the units that hold crossings, so a
  // proof harness can pick a few slots. The large build's packed encoding
  // needs a depth that is a multiple of five.
  function automatic logic slot_is_last(build_e build, int depth, slot_t slot);
    if (build == BUILD_SMALL) return slot == slot_t'(depth - 1);
    return slot == slot_t'({7'(depth / SLOTS_PER_WORD - 1), 3'd4});
  endfunction

  function automatic logic slot_valid(build_e build, int depth, slot_t slot);
    if (build == BUILD_SMALL) return slot < slot_t'(depth);
    return (slot[SLOT_SUB_W-1:0] < SLOT_SUB_W'(SLOTS_PER_WORD)) &&
        (int'(slot[SLOT_W-1:SLOT_SUB_W]) < depth / SLOTS_PER_WORD);
  endfunction

  function automatic slot_t slot_next(build_e build, int depth, slot_t slot);
    if (slot_is_last(build, depth, slot)) return '0;
    if (build == BUILD_SMALL) return slot + slot_t'(1);
    if (slot[SLOT_SUB_W-1:0] == 3'd4) return {slot[SLOT_W-1:SLOT_SUB_W] + 7'd1, 3'd0};
    return slot + slot_t'(1);
  endfunction

  function automatic xing_t xing_next(build_e build, int depth, xing_t xing);
    xing_t result;
    result.seq  = xing.seq + seq_t'(1);
    result.slot = slot_next(build, depth, xing.slot);
    result.wrap = xing.wrap ^ slot_is_last(build, depth, xing.slot);
    return result;
  endfunction

  function automatic logic [TAG_W-1:0] xing_tag(xing_t xing);
    return {xing.wrap, xing.slot[TAG_W-2:0]};
  endfunction

  // a at or after b, on the 16-bit crossing sequence
  function automatic logic seq_ge(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return ~diff[SEQ_W-1];
  endfunction

  // seq_ge holds only for crossings less than 32,768 apart, and an output
  // stall can hold a crossing for longer. A held crossing therefore keeps a
  // sticky far bit, set while the top sequence bits of the live crossing are
  // 2 to 7 ahead of its own. It is then between 4,097 and 32,767 crossings
  // behind, far past the index depth, so it is evicted in every sector. The
  // lag grows by one a crossing, so the bit is set before seq_ge fails.
  localparam int FAR_SHIFT = 12;
  localparam int FAR_W = SEQ_W - FAR_SHIFT;

  typedef logic [FAR_W-1:0] far_tag_t;

  function automatic far_tag_t far_tag(seq_t seq);
    return far_tag_t'(seq >> FAR_SHIFT);
  endfunction

  function automatic logic seq_far(far_tag_t tag, seq_t live);
    far_tag_t lag;
    lag = far_tag(live) - tag;
    return !lag[FAR_W-1] && (lag[FAR_W-2:1] != '0);
  endfunction

  // ---------------------------------------------------------------------------
  // Line map
  // ---------------------------------------------------------------------------
  localparam int NUM_LINES = 24;
  localparam int NUM_DATA_LINES = 23;
  localparam int SAMP_W = 8;

  localparam int LINE_REF = 0;
  localparam int LINE_ADDR = 1;
  localparam int LINE_PAT = 13;
  localparam int LINE_PAR_A = 21;
  localparam int LINE_PAR_B = 22;
  localparam int LINE_FLAG = 23;

  localparam int GROUP_W = 12;
  localparam int PATTERN_W = 8;
  localparam int OFFSET_W = 6;

  typedef logic [NUM_LINES-1:0][SAMP_W-1:0] samp_t;
  typedef logic [NUM_LINES-1:0][OFFSET_W-1:0] offsets_t;

  // ---------------------------------------------------------------------------
  // Edge events
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic             multi;
    logic [BIN_W-1:0] bin;
  } edge_t;

  typedef edge_t [NUM_LINES-1:0] edges_t;

  // raw timestamp of a reference edge
  typedef struct packed {
    xing_t             xing;
    bcid_t             bcid;
    logic [FINE_W-1:0] fine;
  } stamp_t;

  // crossing-start marker, placed at bin 0 of cycle 0 of the crossing
  typedef struct packed {
    logic             valid;
    logic [BIN_W-1:0] bin;
    xing_t            xing;
  } marker_t;

  // distance of two events in bins, covering four cycles either side
  localparam int DIST_W = 7;

  // |T_other - T_center| for an event `offset` cycles from the center cycle
  function automatic logic [DIST_W-1:0] bin_distance(int offset, logic [BIN_W-1:0] center_bin,
                                                     logic [BIN_W-1:0] other_bin);
    logic signed [DIST_W:0] diff;
    diff = $signed((DIST_W + 1)'(offset * BINS_PER_CYCLE)) + $signed({4'b0, other_bin}) -
        $signed({4'b0, center_bin});
    return diff[DIST_W] ? DIST_W'(-diff) : DIST_W'(diff);
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer entry, 38 bits
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [GROUP_W-1:0]   group;
    logic [PATTERN_W-1:0] pattern;
    logic                 flag;
    logic [FINE_W-1:0]    fine;
    logic                 parity_err;
    logic                 merged;
    logic                 stuck;
    logic [TAG_W-1:0]     tag;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  // ---------------------------------------------------------------------------
  // Output words
  // ---------------------------------------------------------------------------
  localparam int WORD_W = 32;
  localparam int TRIG_ID_W = 8;
  localparam int WIN_IDX_W = 2;
  localparam int SECTOR_W = 2;

  typedef enum logic [1:0] {
    HDR_IDLE    = 2'd0,
    HDR_XING    = 2'd1,
    HDR_TRIGGER = 2'd2,
    HDR_TIMEOUT = 2'd3
  } hdr_type_e;

  typedef struct packed {
    logic [4:0] reserved;
    logic       drop;
    logic       trig_lost;
    logic       overflow;
  } hdr_flags_t;

  typedef struct packed {
    hdr_type_e              kind;
    bcid_t                  bcid;
    logic [TRIG_ID_W-1:0]   trig_id;
    logic [WIN_IDX_W-1:0]   win_idx;
    hdr_flags_t             flags;
  } header_t;

  typedef struct packed {
    logic [SECTOR_W-1:0]  sector;
    logic [GROUP_W-1:0]   group;
    logic [PATTERN_W-1:0] pattern;
    logic                 flag;
    logic [FINE_W-1:0]    fine;
    logic                 error;
  } record_t;

  // ---------------------------------------------------------------------------
  // Mode
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_OFF       = 2'd0,
    MODE_STREAM    = 2'd1,
    MODE_TRIGGERED = 2'd2
  } mode_e;

  // A MODE write takes effect from crossing c0 on. Older crossings keep cur.
  typedef struct packed {
    mode_e cur;
    mode_e nxt;
    seq_t  c0;
    logic  pending;
  } mode_bcast_t;

  function automatic mode_e mode_of(mode_bcast_t mode, seq_t seq);
    if (mode.pending && seq_ge(seq, mode.c0)) return mode.nxt;
    return mode.cur;
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer read side
  // ---------------------------------------------------------------------------
  localparam int COUNT_W = 4;
  localparam int READOUT_DEPTH = 16;

  typedef struct packed {
    xing_t xing;
    logic  keep;
  } read_req_t;

  typedef struct packed {
    xing_t              xing;
    logic [COUNT_W-1:0] count;
    logic               overflow;
    logic               evicted;
  } read_desc_t;

  // Lookups of the buffer index. An evict op frees the oldest live crossing,
  // at the index limit or by the triggered-mode rule.
  typedef enum logic [1:0] {
    OP_PREFETCH = 2'd0,
    OP_REQUEST  = 2'd1,
    OP_EVICT    = 2'd2,
    OP_ANSWER   = 2'd3
  } lookup_op_e;

  typedef struct packed {
    logic       valid;
    lookup_op_e kind;
    xing_t      xing;
    logic       keep;
    logic       chain;
    logic       stream;
  } lookup_op_t;

  // ---------------------------------------------------------------------------
  // Trigger jobs
  // ---------------------------------------------------------------------------
  localparam int TRIG_QUEUE_DEPTH = 16;

  typedef struct packed {
    xing_t                first;
    logic [WIN_IDX_W-1:0] last_idx;
    logic [TRIG_ID_W-1:0] id;
    bcid_t                bcid;
    logic                 timeout;
  } trig_job_t;

  // ---------------------------------------------------------------------------
  // Configuration and counters
  // ---------------------------------------------------------------------------
  localparam int STUCK_LIMIT_W = 16;
  localparam int LATENCY_W = 10;
  localparam int WINDOW_W = 3;
  localparam int ASM_WINDOW_W = 4;
  localparam int MERGE_DIST_W = 6;
  localparam int MIN_WIDTH_W = 4;
  localparam int INC_W = 5;
  localparam int COUNTER_W = 32;

  typedef struct packed {
    logic [MIN_WIDTH_W-1:0]   min_width;
    logic [STUCK_LIMIT_W-1:0] stuck_limit;
    logic [ASM_WINDOW_W-1:0]  asm_window;
    logic [ASM_WINDOW_W-1:0]  spread;
    logic [MERGE_DIST_W-1:0]  merge_dist;
    logic [LATENCY_W-1:0]     latency;
    logic [WINDOW_W-1:0]      window;
  } cfg_t;

  // counter steps of one sector in one cycle
  typedef struct packed {
    logic [INC_W-1:0] merged;
    logic [INC_W-1:0] parity;
    logic [INC_W-1:0] overflow;
    logic [INC_W-1:0] stuck;
    logic [INC_W-1:0] lost;
  } err_inc_t;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 20;
  localparam int APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // Injection and calibration
  // ---------------------------------------------------------------------------
  localparam int INJ_TIME_W = 16;
  localparam int INJ_COUNT_W = 16;
  localparam int CAL_PULSES_W = 8;
  localparam int SKIPS_W = 16;
  localparam int HIST_BIN_W = 7;
  localparam int HIST_BINS = 66;
  localparam int HIST_EARLY = 64;
  localparam int HIST_LATE = 65;
  localparam int HIST_CENTER = 31;
  localparam int HIST_COUNT_W = 8;
  localparam int HIST_WORD_W = 32;
  localparam int HIST_WORDS_PER_LINE = 17;
  localparam int LINE_W = 5;
  localparam int CAL_MIN_PERIOD = 256;

  function automatic int build_hist_words(build_e build);
    return build_sectors(build) * NUM_DATA_LINES * HIST_WORDS_PER_LINE;
  endfunction

  function automatic int build_hist_depth(build_e build);
    return (build == BUILD_SMALL) ? 512 : 2048;
  endfunction

  typedef struct packed {
    logic [INJ_TIME_W-1:0] period;
    logic [INJ_TIME_W-1:0] width;
  } inj_cfg_t;

  // INJ_CTRL and CAL_CTRL writes as they complete
  typedef struct packed {
    logic                   start;
    logic                   stop;
    logic [INJ_COUNT_W-1:0] count;
  } inj_ctrl_t;

  typedef struct packed {
    logic                    start;
    logic                    manual;
    logic [CAL_PULSES_W-1:0] pulses;
  } cal_ctrl_t;

  typedef struct packed {
    logic                   busy;
    logic                   done;
    logic [INJ_COUNT_W-1:0] sent;
  } inj_stat_t;

  typedef struct packed {
    logic               busy;
    logic               done;
    logic               refused;
    logic               range;
    logic               empty;
    logic [SKIPS_W-1:0] skips;
  } cal_stat_t;

  // CAL_HIST location
  typedef struct packed {
    logic [SECTOR_W-1:0]   sector;
    logic [LINE_W-1:0]     line;
    logic [HIST_BIN_W-1:0] bin;
  } hist_loc_t;

  // one booked word: the histogram bin of every data line
  typedef struct packed {
    logic [NUM_DATA_LINES-1:0]                 hit;
    logic [NUM_DATA_LINES-1:0][HIST_BIN_W-1:0] bin;
  } booking_t;

endpackage
