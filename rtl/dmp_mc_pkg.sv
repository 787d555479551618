// =============================================================================
// dmp_mc_pkg.sv : concentrator word formats, flags and sizes
// =============================================================================

package dmp_mc_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int NUM_CHIPS_MAX = 8;
  localparam int CHIP_W = 3;

  localparam int WORD_W = 32;
  localparam int ID_W = 8;
  localparam int BCID_W = 12;
  localparam int WIN_IDX_W = 2;
  localparam int WINDOW_MAX = 4;
  localparam int XING_COUNT_W = 3;
  localparam int RECORD_COUNT_W = 8;
  localparam int RECORD_COUNT_MAX = 255;

  localparam int DESC_DEPTH = 16;
  localparam int DESC_LEVEL_W = 5;
  localparam int DESC_FRAGMENT_MAX = DESC_DEPTH - 1;

  localparam int BUF_DEPTH = 256;
  localparam int BUF_ADDR_W = 8;
  localparam int BUF_LEN_W = 9;

  localparam int TRIG_DEPTH = 64;
  localparam int TRIG_LEVEL_W = 7;
  localparam int NUM_IDS = 256;

  localparam int SEQ_W = 8;
  localparam int NUM_SEQ = 256;
  localparam int SLOTS = 64;
  localparam int SLOT_W = 6;
  localparam int SLOT_WORDS = 32;
  localparam int ROW_WORDS = 8;
  localparam int ROW_W = ROW_WORDS * WORD_W;
  localparam int ROWS_PER_SLOT = SLOT_WORDS / ROW_WORDS;
  localparam int REPLAY_DEPTH = SLOTS * ROWS_PER_SLOT;
  localparam int REPLAY_ADDR_W = 8;
  localparam int FRAME_PAYLOAD_MAX = 30;
  localparam int FRAME_LEN_W = 5;
  localparam int WINDOW_W = 6;

  localparam int EVENT_TIMEOUT_W = 15;
  localparam int STAMP_W = 16;
  localparam int CHIP_COUNTER_W = 16;
  localparam int LINK_COUNTER_W = 32;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [ID_W-1:0] trig_id_t;
  typedef logic [BCID_W-1:0] bcid_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [BUF_LEN_W-1:0] buf_len_t;
  typedef logic [ROW_W-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Chip words, the EOC large build's output format
  // ---------------------------------------------------------------------------
  // record, ctrl = 0
  typedef struct packed {
    logic [1:0]  sector;
    logic [11:0] group;
    logic [7:0]  pattern;
    logic        flag;
    logic [7:0]  fine;
    logic        error;
  } chip_record_t;

  typedef enum logic [1:0] {
    HDR_IDLE    = 2'd0,
    HDR_STREAM  = 2'd1,
    HDR_TRIGGER = 2'd2,
    HDR_TIMEOUT = 2'd3
  } header_type_e;

  // header or idle word, ctrl = 1; a stored crossing header carries the
  // crossing's record count in the trig_id field
  typedef struct packed {
    header_type_e         htype;
    bcid_t                bcid;
    trig_id_t             trig_id;
    logic [WIN_IDX_W-1:0] win_idx;
    logic [4:0]           reserved;
    logic                 drop;
    logic                 trig_lost;
    logic                 overflow;
  } chip_header_word_t;

  // ---------------------------------------------------------------------------
  // Chip block flags
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic chip_timeout;
    logic corrupt;
    logic format;
    logic bcid;
    logic truncated;
    logic link;
    logic late;
    logic missing;
    logic stale;
  } chip_flags_t;

  // ---------------------------------------------------------------------------
  // Payload words
  // ---------------------------------------------------------------------------
  localparam logic [3:0] EVENT_MARKER = 4'hE;
  localparam logic [3:0] CHIP_MARKER = 4'hC;

  typedef struct packed {
    logic [3:0]               marker;
    trig_id_t                 trig_id;
    logic                     trig_lost;
    logic [NUM_CHIPS_MAX-1:0] empty;
    logic [6:0]               reserved;
    logic [3:0]               blocks;
  } event_header_t;

  typedef struct packed {
    logic [3:0]              marker;
    logic [CHIP_W-1:0]       chip;
    chip_flags_t             flags;
    bcid_t                   bcid;
    logic [XING_COUNT_W-1:0] crossings;
    logic                    reserved;
  } chip_header_t;

  // reserved first word of a stored fragment, rewritten by the merge into
  // the chip header; first_win gives the window start BCID - WIN_IDX
  typedef struct packed {
    logic [WIN_IDX_W-1:0]    first_win;
    logic [1:0]              reserved_marker;
    logic [CHIP_W-1:0]       reserved_chip;
    chip_flags_t             flags;
    bcid_t                   bcid;
    logic [XING_COUNT_W-1:0] crossings;
    logic                    reserved;
  } stored_header_t;

  // ---------------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------------
  // A drop entry stands for the fragments dropped whole since the entry
  // before it, up to and including the one with trig_id.
  typedef struct packed {
    logic     drop;
    trig_id_t trig_id;
    buf_len_t length;
  } descriptor_t;

  // ---------------------------------------------------------------------------
  // Uplink frames and return words
  // ---------------------------------------------------------------------------
  localparam logic [3:0] FRAME_MARKER = 4'hA;

  typedef struct packed {
    logic [3:0]             marker;
    logic                   restart;
    logic [13:0]            reserved_high;
    logic [FRAME_LEN_W-1:0] length;
    seq_t                   seq;
  } frame_header_t;

  typedef enum logic [1:0] {
    RET_ACK         = 2'd0,
    RET_NAK         = 2'd1,
    RET_RESTART_ACK = 2'd2,
    RET_RESERVED    = 2'd3
  } return_type_e;

  typedef struct packed {
    return_type_e rtype;
    logic [13:0]  reserved;
    seq_t         seq;
    logic [7:0]   crc;
  } return_word_t;

  localparam logic [31:0] CRC32_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [7:0] CRC8_POLY = 8'h07;
  localparam logic [7:0] CRC8_INIT = 8'h00;

  // CRC-32 of one word, most significant bit first, no reflection
  function automatic logic [31:0] crc32_word(logic [31:0] crc, word_t data);
    logic [31:0] next;
    next = crc;
    for (int bit_index = WORD_W - 1; bit_index >= 0; bit_index--) begin
      if (next[31] ^ data[bit_index]) next = {next[30:0], 1'b0} ^ CRC32_POLY;
      else next = {next[30:0], 1'b0};
    end
    return next;
  endfunction

  // CRC-8 of the upper 24 bits of a return word, most significant bit first
  function automatic logic [7:0] crc8_return(logic [23:0] data);
    logic [7:0] next;
    next = CRC8_INIT;
    for (int bit_index = 23; bit_index >= 0; bit_index--) begin
      if (next[7] ^ data[bit_index]) next = {next[6:0], 1'b0} ^ CRC8_POLY;
      else next = {next[6:0], 1'b0};
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Settings from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       enable;
    logic [NUM_CHIPS_MAX-1:0]   chip_en;
    logic [2:0]                 window;
    logic [7:0]                 idle_close;
    logic [EVENT_TIMEOUT_W-1:0] event_timeout;
  } intake_cfg_t;

  typedef struct packed {
    logic [FRAME_LEN_W-1:0] frame_max;
    logic [7:0]             flush;
    logic [WINDOW_W-1:0]    link_window;
    logic [15:0]            replay_timeout;
    logic [7:0]             replay_limit;
    logic [15:0]            restart_quiet;
  } link_cfg_t;

  // ---------------------------------------------------------------------------
  // Counter events, one pulse a cycle each
  // ---------------------------------------------------------------------------
  localparam int CHIP_COUNTERS = 10;

  typedef struct packed {
    logic protocol;
    logic resync;
    logic rate;
    logic decode;
    logic format;
    logic truncated;
    logic late;
    logic missing;
    logic stale;
    logic fragment;
  } chip_events_t;

  // receiver share of the chip events; the merge adds stale, missing and late
  typedef struct packed {
    logic protocol;
    logic resync;
    logic rate;
    logic decode;
    logic format;
    logic truncated;
    logic fragment;
  } rx_events_t;

  typedef struct packed {
    logic stale;
    logic missing;
    logic late;
  } merge_events_t;

  // link counters in register order; lost triggers come from the trigger
  // queue and are the seventh
  localparam int LINK_COUNTERS = 7;

  typedef struct packed {
    logic ignored;
    logic bad_return;
    logic timeout;
    logic nak;
    logic replay;
    logic frame;
  } link_events_t;

  typedef struct packed {
    logic                link_fail_set;
    logic                link_up;
    logic [WINDOW_W-1:0] unacked;
  } link_status_t;

endpackage
