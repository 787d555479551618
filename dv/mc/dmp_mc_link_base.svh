// =============================================================================
// dmp_mc_link_base.svh : uplink frame and return word formats
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int          LINK_SEQ_VALUES     = 256;
localparam int          LINK_PAYLOAD_MAX    = 30;
localparam int          LINK_SLOTS          = 64;
localparam bit [3:0]    LINK_FRAME_MARKER   = 4'hA;

// return word types
localparam bit [1:0]    RET_TYPE_ACK        = 2'd0;
localparam bit [1:0]    RET_TYPE_NAK        = 2'd1;
localparam bit [1:0]    RET_TYPE_RESTART    = 2'd2;
localparam bit [1:0]    RET_TYPE_RESERVED   = 2'd3;

// link registers
localparam int unsigned LINK_ADDR_CTRL      = 'h00004;
localparam int unsigned LINK_ADDR_FRAME_MAX = 'h00014;
localparam int unsigned LINK_ADDR_FLUSH     = 'h00018;
localparam int unsigned LINK_ADDR_WINDOW    = 'h0001C;
localparam int unsigned LINK_ADDR_TIMEOUT   = 'h00020;
localparam int unsigned LINK_ADDR_LIMIT     = 'h00024;
localparam int unsigned LINK_ADDR_QUIET     = 'h00028;
localparam int unsigned LINK_ADDR_STATUS    = 'h0002C;
localparam int unsigned LINK_ADDR_COUNT     = 'h00080;

// reset values
localparam int          LINK_FRAME_MAX_RESET = 30;
localparam int          LINK_FLUSH_RESET     = 16;
localparam int          LINK_WINDOW_RESET    = 32;
localparam int          LINK_TIMEOUT_RESET   = 2000;
localparam int          LINK_LIMIT_RESET     = 8;
localparam int          LINK_QUIET_RESET     = 2048;

// CTRL with ENABLE and every chip
localparam int unsigned LINK_CTRL_RUN       = 'h0000_FF01;

// STATUS fields
localparam int unsigned LINK_STATUS_FAIL    = 'h1;
localparam int unsigned LINK_STATUS_UP      = 'h2;

// frame kinds at the sink
localparam int          FRAME_RESTART       = 0;
localparam int          FRAME_NEW           = 1;
localparam int          FRAME_REPLAY        = 2;
localparam int          FRAME_WRONG         = 3;

// link counters
localparam int          LINK_COUNTERS       = 7;
localparam int          LCNT_FRAMES         = 0;
localparam int          LCNT_REPLAYS        = 1;
localparam int          LCNT_NAKS           = 2;
localparam int          LCNT_TIMEOUTS       = 3;
localparam int          LCNT_BAD_RETURNS    = 4;
localparam int          LCNT_IGNORED        = 5;
localparam int          LCNT_TRIG_LOST      = 6;

function automatic string link_counter_name(int field);
  case (field)
    LCNT_FRAMES:      return "FRAMES";
    LCNT_REPLAYS:     return "REPLAYS";
    LCNT_NAKS:        return "NAKS";
    LCNT_TIMEOUTS:    return "TIMEOUTS";
    LCNT_BAD_RETURNS: return "BAD_RETURNS";
    LCNT_IGNORED:     return "IGNORED";
    LCNT_TRIG_LOST:   return "TRIG_LOST";
    default:          return "none";
  endcase
endfunction

// -----------------------------------------------------------------------------
// Sequence numbers
// -----------------------------------------------------------------------------
function automatic int seq_add(int seq, int step);
  return ((seq + step) % LINK_SEQ_VALUES + LINK_SEQ_VALUES) % LINK_SEQ_VALUES;
endfunction

// distance from a to b going forward, 0 to 255
function automatic int seq_distance(int from_seq, int to_seq);
  return ((to_seq - from_seq) % LINK_SEQ_VALUES + LINK_SEQ_VALUES) % LINK_SEQ_VALUES;
endfunction

// -----------------------------------------------------------------------------
// CRCs
// -----------------------------------------------------------------------------
// Written bit by bit from the datasheet's definitions, apart from the
// design's package, and checked against the catalogue check values.
function automatic bit [31:0] link_crc32_bits(bit [31:0] crc, bit [63:0] data, int bits);
  for (int i = bits - 1; i >= 0; i--) begin
    bit feedback;
    feedback = crc[31] ^ data[i];
    crc      = crc << 1;
    if (feedback) crc ^= 32'h04C1_1DB7;
  end
  return crc;
endfunction

function automatic bit [31:0] link_frame_crc(bit [31:0] words[$], int count);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < count; i++) crc = link_crc32_bits(crc, 64'(words[i]), 32);
  return crc;
endfunction

function automatic bit [7:0] link_crc8_bits(bit [7:0] crc, bit [31:0] data, int bits);
  for (int i = bits - 1; i >= 0; i--) begin
    bit feedback;
    feedback = crc[7] ^ data[i];
    crc      = crc << 1;
    if (feedback) crc ^= 8'h07;
  end
  return crc;
endfunction

function automatic bit [7:0] link_crc8(bit [23:0] data);
  return link_crc8_bits(8'h00, 32'(data), 24);
endfunction

// CRC-32/MPEG-2 and CRC-8/SMBUS of "123456789" are 0x0376E6E7 and 0xF4
function automatic bit link_crc_self_check();
  bit [31:0] crc32;
  bit [7:0]  crc8;
  byte       text[9];
  text  = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
  crc32 = 32'hFFFF_FFFF;
  crc8  = 8'h00;
  foreach (text[i]) begin
    crc32 = link_crc32_bits(crc32, 64'(text[i]), 8);
    crc8  = link_crc8_bits(crc8, 32'(text[i]), 8);
  end
  return crc32 == 32'h0376_E6E7 && crc8 == 8'hF4;
endfunction

// -----------------------------------------------------------------------------
// Return words
// -----------------------------------------------------------------------------
function automatic bit [31:0] make_return(bit [1:0] kind, int seq);
  bit [31:0] word;
  word        = '0;
  word[31:30] = kind;
  word[15:8]  = 8'(seq);
  word[7:0]   = link_crc8(word[31:8]);
  return word;
endfunction

function automatic bit return_crc_good(bit [31:0] word);
  return link_crc8(word[31:8]) == word[7:0];
endfunction

function automatic string return_text(bit [31:0] word);
  string name;
  case (word[31:30])
    RET_TYPE_ACK:     name = "ACK";
    RET_TYPE_NAK:     name = "NAK";
    RET_TYPE_RESTART: name = "RESTART-ACK";
    default:          name = "type-3";
  endcase
  if (!return_crc_good(word)) name = {"bad ", name};
  return $sformatf("%s(%0d)", name, word[15:8]);
endfunction

// -----------------------------------------------------------------------------
// Frames
// -----------------------------------------------------------------------------
// One frame as the sink saw it. A copy carried by the channel may have a
// flipped bit or be cut short by a reset; the original stays with the sink.
class dmp_mc_link_frame;
  bit [31:0]        words[$];
  bit               cut;
  longint           first_cycle;
  longint           last_cycle;

  // the sink's view
  int               epoch;
  longint           number;
  bit               replay;
  dmp_mc_link_frame original;

  function int seq();
    return int'(words[0][7:0]);
  endfunction

  function bit restart();
    return words[0][27];
  endfunction

  function int length();
    return int'(words[0][12:8]);
  endfunction

  function bit well_formed();
    return !cut && words.size() >= 2 && words[0][31:28] == LINK_FRAME_MARKER &&
           words[0][26:13] == 0 && words.size() == length() + 2;
  endfunction

  function bit crc_good();
    if (words.size() < 2) return 1'b0;
    return link_frame_crc(words, words.size() - 1) == words[words.size()-1];
  endfunction

  function dmp_mc_link_frame copy();
    dmp_mc_link_frame frame = new();
    frame.words       = words;
    frame.cut         = cut;
    frame.first_cycle = first_cycle;
    frame.last_cycle  = last_cycle;
    frame.epoch       = epoch;
    frame.number      = number;
    frame.replay      = replay;
    frame.original    = original == null ? this : original;
    return frame;
  endfunction

  function string text();
    if (words.size() == 0) return "empty frame";
    return $sformatf("frame %s SEQ %0d LENGTH %0d, %0d words%s (epoch %0d number %0d)",
                     restart() ? "RESTART" : "data", seq(), length(), words.size(),
                     cut ? " cut" : "", epoch, number);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
// xorshift64*, so that both simulators draw the same link errors
class dmp_mc_link_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = 64'hD1B5_4A32_D192_ED03 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function longint range(longint lo, longint hi);
    bit [63:0] span;
    span = 64'(hi - lo + 1);
    return lo + longint'((next() >> 1) % span);
  endfunction

  // true with a probability of rate in 1,000,000
  function bit chance_ppm(int rate);
    return rate > 0 && range(0, 999_999) < rate;
  endfunction
endclass
