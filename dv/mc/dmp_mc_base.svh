// =============================================================================
// dmp_mc_base.svh : concentrator constants, word fields and random source
// =============================================================================

// -----------------------------------------------------------------------------
// Sizes and timing
// -----------------------------------------------------------------------------
localparam int          MC_CHIPS           = 8;
localparam int          MC_APB_WAITS       = 3;
localparam int          MC_TRIG_DEPTH      = 64;
localparam int          MC_DESC_DEPTH      = 16;
localparam int          MC_DESC_FRAGMENTS  = 15;
localparam int          MC_BUF_WORDS       = 256;
localparam int          MC_RECORDS_MAX     = 255;
localparam int          MC_CLOSE_LATENCY   = 2;
// A read whose access phase begins in cycle x counts a chip word's event of
// cycle x - MC_COUNT_WORD or earlier, a merge step's of x - MC_COUNT_MERGE
// and a trigger's of x - MC_COUNT_TRIGGER.
localparam int          MC_COUNT_WORD      = 2;
localparam int          MC_COUNT_MERGE     = 1;
localparam int          MC_COUNT_TRIGGER   = 0;
localparam int          MC_TIMEOUT_RESET   = 9600;
localparam int          MC_MIN_SPACING     = 4;
localparam int          MC_CYCLES_PER_BC   = 12;
localparam longint      MC_NEVER           = 64'sh3FFF_FFFF_FFFF_FFFF;
localparam real         MC_CLOCK_HZ        = 480.0e6;

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam int unsigned MC_ADDR_ID         = 'h00000;
localparam int unsigned MC_ADDR_CTRL       = 'h00004;
localparam int unsigned MC_ADDR_WINDOW     = 'h00008;
localparam int unsigned MC_ADDR_IDLE_CLOSE = 'h0000C;
localparam int unsigned MC_ADDR_TIMEOUT    = 'h00010;
localparam int unsigned MC_ADDR_FRAME_MAX  = 'h00014;
localparam int unsigned MC_ADDR_FLUSH      = 'h00018;
localparam int unsigned MC_ADDR_LINK_WIN   = 'h0001C;
localparam int unsigned MC_ADDR_REPLAY_TO  = 'h00020;
localparam int unsigned MC_ADDR_REPLAY_LIM = 'h00024;
localparam int unsigned MC_ADDR_QUIET      = 'h00028;
localparam int unsigned MC_ADDR_STATUS     = 'h0002C;
localparam int unsigned MC_ADDR_LINK_COUNT = 'h00080;
localparam int unsigned MC_ADDR_CHIP_COUNT = 'h00100;

localparam int unsigned MC_ID_VALUE        = 'h444D4443;
localparam int unsigned MC_CTRL_RESET      = 'h0000FF00;
localparam int unsigned MC_CTRL_MASK       = 'h0000FF01;

// register shadow index, in address order up to STATUS
localparam int          MC_REGS            = 12;

// chip counters
localparam int          MC_CHIP_COUNTERS   = 10;
localparam int          CNT_FRAGMENTS      = 0;
localparam int          CNT_STALE          = 1;
localparam int          CNT_MISSING        = 2;
localparam int          CNT_LATE           = 3;
localparam int          CNT_TRUNCATED      = 4;
localparam int          CNT_FORMAT         = 5;
localparam int          CNT_DECODE         = 6;
localparam int          CNT_RATE           = 7;
localparam int          CNT_RESYNC         = 8;
localparam int          CNT_PROTOCOL       = 9;
localparam longint      MC_CHIP_COUNT_MAX  = 65535;

// link counters, of which the trigger queue steps the last
localparam int          MC_LINK_COUNTERS   = 7;
localparam int          MC_LINK_TRIG_LOST  = 6;
localparam longint      MC_LINK_COUNT_MAX  = 64'hFFFF_FFFF;

// -----------------------------------------------------------------------------
// Word fields
// -----------------------------------------------------------------------------
localparam bit [1:0]    HDR_IDLE           = 2'd0;
localparam bit [1:0]    HDR_STREAM         = 2'd1;
localparam bit [1:0]    HDR_TRIGGER        = 2'd2;
localparam bit [1:0]    HDR_TIMEOUT        = 2'd3;

localparam bit [3:0]    MARK_EVENT         = 4'hE;
localparam bit [3:0]    MARK_CHIP          = 4'hC;

// block flag bits
localparam int          FLAG_STALE         = 0;
localparam int          FLAG_MISSING       = 1;
localparam int          FLAG_LATE          = 2;
localparam int          FLAG_LINK          = 3;
localparam int          FLAG_TRUNCATED     = 4;
localparam int          FLAG_BCID          = 5;
localparam int          FLAG_FORMAT        = 6;
localparam int          FLAG_CORRUPT       = 7;
localparam int          FLAG_CHIP_TIMEOUT  = 8;
localparam int          MC_FLAGS           = 9;

function automatic bit [31:0] chip_header_word(bit [1:0] kind, int bcid, int trig_id, int win_idx,
                                               bit [7:0] flags = 8'h00);
  bit [31:0] word;
  word[31:30] = kind;
  word[29:18] = 12'(bcid);
  word[17:10] = 8'(trig_id);
  word[9:8]   = 2'(win_idx);
  word[7:0]   = flags;
  return word;
endfunction

function automatic bit [31:0] block_header(int chip, bit [8:0] flags, int bcid, int crossings);
  bit [31:0] word;
  word        = '0;
  word[31:28] = MARK_CHIP;
  word[27:25] = 3'(chip);
  word[24:16] = flags;
  word[15:4]  = 12'(bcid);
  word[3:1]   = 3'(crossings);
  return word;
endfunction

function automatic bit [31:0] event_header(int trig_id, bit trig_lost, bit [7:0] empty, int blocks);
  bit [31:0] word;
  word        = '0;
  word[31:28] = MARK_EVENT;
  word[27:20] = 8'(trig_id);
  word[19]    = trig_lost;
  word[18:11] = empty;
  word[3:0]   = 4'(blocks);
  return word;
endfunction

function automatic string flag_name(int flag);
  case (flag)
    FLAG_STALE:        return "STALE";
    FLAG_MISSING:      return "MISSING";
    FLAG_LATE:         return "LATE";
    FLAG_LINK:         return "LINK";
    FLAG_TRUNCATED:    return "TRUNCATED";
    FLAG_BCID:         return "BCID";
    FLAG_FORMAT:       return "FORMAT";
    FLAG_CORRUPT:      return "CORRUPT";
    FLAG_CHIP_TIMEOUT: return "CHIP_TIMEOUT";
    default:           return "?";
  endcase
endfunction

function automatic string flags_text(bit [8:0] flags);
  string text;
  text = "";
  for (int f = 0; f < MC_FLAGS; f++) begin
    if (flags[f]) text = {text, text == "" ? "" : "|", flag_name(f)};
  end
  return text == "" ? "none" : text;
endfunction

function automatic string chip_counter_name(int field);
  case (field)
    CNT_FRAGMENTS: return "FRAGMENTS";
    CNT_STALE:     return "STALE";
    CNT_MISSING:   return "MISSING";
    CNT_LATE:      return "LATE";
    CNT_TRUNCATED: return "TRUNCATED";
    CNT_FORMAT:    return "FORMAT";
    CNT_DECODE:    return "DECODE";
    CNT_RATE:      return "RATE";
    CNT_RESYNC:    return "RESYNC";
    CNT_PROTOCOL:  return "PROTOCOL";
    default:       return "none";
  endcase
endfunction

function automatic int unsigned chip_count_addr(int chip, int field);
  return MC_ADDR_CHIP_COUNT + 'h40 * chip + 4 * field;
endfunction

function automatic int unsigned link_count_addr(int field);
  return MC_ADDR_LINK_COUNT + 4 * field;
endfunction

function automatic string block_text(bit [31:0] word);
  return $sformatf("chip %0d flags %s BCID %0d crossings %0d (%08h)", word[27:25],
                   flags_text(word[24:16]), word[15:4], word[3:1], word);
endfunction

// window start of a block's first crossing header, BCID - WIN_IDX mod 4096
function automatic int window_start(bit [31:0] crossing_header);
  return (int'(crossing_header[29:18]) - int'(crossing_header[9:8]) + 4096) % 4096;
endfunction

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
// Own generator (xorshift64*), so both simulators draw the same stimulus.
class dmp_mc_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = 64'h9E3779B97F4A7C15 ^ (seed * 64'hBF58476D1CE4E5B9);
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545F4914F6CDD1D;
  endfunction

  // uniform in lo..hi
  function longint range(longint lo, longint hi);
    bit [63:0] span;
    span = 64'(hi - lo + 1);
    return lo + longint'((next() >> 1) % span);
  endfunction

  // uniform in (0, 1]
  function real unit();
    return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  function bit chance(int per_mille);
    return per_mille > 0 && range(0, 999) < per_mille;
  endfunction

  function bit chance_ppm(int rate);
    return rate > 0 && range(0, 999_999) < rate;
  endfunction

  // Poisson count of a given mean, by products of uniforms
  function int poisson(real mean);
    real limit;
    real product;
    int  count;
    limit   = $exp(-mean);
    product = unit();
    count   = 0;
    while (product > limit) begin
      product *= unit();
      count++;
    end
    return count;
  endfunction

  // exponential gap of a given mean, in whole cycles
  function longint exponential(real mean);
    return longint'(-mean * $ln(unit()));
  endfunction
endclass
