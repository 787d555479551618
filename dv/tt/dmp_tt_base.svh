// =============================================================================
// dmp_tt_base.svh : track trigger testbench constants and random source
// =============================================================================

// -----------------------------------------------------------------------------
// Sizes and timing
// -----------------------------------------------------------------------------
localparam int          TT_PLANES          = 6;
localparam int          TT_APB_WAITS       = 3;
localparam int          TT_XING_CYCLES     = 12;
localparam int          TT_ACTION_DELAY    = 3;
localparam int          TT_MIN_SPACING     = 4;
localparam int          TT_BCIDS           = 4096;
localparam int          TT_SLOTS           = 128;
localparam int          TT_SPAN_AHEAD      = 16;
localparam int          TT_RETIRE_BEHIND   = 97;
localparam int          TT_BINS            = 512;
localparam int          TT_BIN_COLUMNS     = 32;
localparam int          TT_BIN_ROWS        = 16;
localparam int          TT_COLUMNS         = 512;
localparam int          TT_ROWS            = 256;
localparam int          TT_FIFO_RECORDS    = 16;
localparam int          TT_COUNT_SATURATE  = 255;
localparam longint      TT_NEVER           = 64'sh3FFF_FFFF_FFFF_FFFF;
localparam real         TT_XING_SECONDS    = 25.0e-9;

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam int unsigned TT_ADDR_ID         = 'h00000;
localparam int unsigned TT_ADDR_CTRL       = 'h00004;
localparam int unsigned TT_ADDR_COINC      = 'h00008;
localparam int unsigned TT_ADDR_TRIG_DELAY = 'h0000C;
localparam int unsigned TT_ADDR_DEADTIME   = 'h00010;
localparam int unsigned TT_ADDR_TRIG_FORCE = 'h00014;
localparam int unsigned TT_ADDR_BC_RST     = 'h00018;
localparam int unsigned TT_ADDR_STATUS     = 'h0001C;
localparam int unsigned TT_ADDR_TRIG_COUNT = 'h00040;
localparam int unsigned TT_ADDR_PLANE      = 'h00100;
localparam int unsigned TT_PLANE_STRIDE    = 'h40;
localparam int unsigned TT_PLANE_OFS_COL   = 'h00;
localparam int unsigned TT_PLANE_OFS_ROW   = 'h04;
localparam int unsigned TT_PLANE_OFS_BC    = 'h08;
localparam int unsigned TT_PLANE_COUNT     = 'h10;

localparam int unsigned TT_ID_VALUE        = 'h44545447;

// trigger counters
localparam int          TT_TRIG_COUNTERS   = 6;
localparam int          TC_POSITIVE        = 0;
localparam int          TC_ISSUED          = 1;
localparam int          TC_FORCED          = 2;
localparam int          TC_VETOED          = 3;
localparam int          TC_SUPPRESSED      = 4;
localparam int          TC_RECORDS_LOST    = 5;

// plane counters
localparam int          TT_PLANE_COUNTERS  = 10;
localparam int          PC_HEADERS         = 0;
localparam int          PC_RECORDS         = 1;
localparam int          PC_LATE_RECORDS    = 2;
localparam int          PC_LATE_MAPS       = 3;
localparam int          PC_SPAN_MAPS       = 4;
localparam int          PC_PROTOCOL        = 5;
localparam int          PC_DECODE          = 6;
localparam int          PC_RATE            = 7;
localparam int          PC_RESYNC          = 8;
localparam int          PC_FLAGGED         = 9;

// -----------------------------------------------------------------------------
// Word fields
// -----------------------------------------------------------------------------
localparam bit [1:0]    HDR_IDLE           = 2'd0;
localparam bit [1:0]    HDR_STREAM         = 2'd1;
localparam bit [1:0]    HDR_TRIGGER        = 2'd2;
localparam bit [1:0]    HDR_TIMEOUT        = 2'd3;

typedef bit [TT_BINS-1:0] tt_map_t;

// settings in force, as the registers hold them
typedef struct {
  bit       enable;
  bit       use_error;
  bit [7:0] plane_en;
  int       min_planes;
  int       road_x;
  int       road_y;
  int       window;
  int       trig_delay;
  int       deadtime;
  int       ofs_col[TT_PLANES];
  int       ofs_row[TT_PLANES];
  int       ofs_bc[TT_PLANES];
} tt_cfg_t;

function automatic bit [31:0] tt_header_word(bit [1:0] kind, int bcid, bit drop = 1'b0, bit overflow = 1'b0,
                                             bit trig_lost = 1'b0);
  bit [31:0] word;
  word        = '0;
  word[31:30] = kind;
  word[29:18] = 12'(bcid);
  word[2]     = drop;
  word[1]     = trig_lost;
  word[0]     = overflow;
  return word;
endfunction

// record of the pixels of one group: column pair 2 D and 2 D + 1, rows 4 g to 4 g + 3
function automatic bit [31:0] tt_record_word(int dcol_pair, int grow, bit [7:0] pattern, bit error = 1'b0,
                                             bit flag = 1'b0, bit [7:0] fine = 8'h00);
  bit [31:0] word;
  word        = '0;
  word[31:30] = 2'(dcol_pair / 64);
  word[29:24] = 6'(dcol_pair % 64);
  word[23:18] = 6'(grow);
  word[17:10] = pattern;
  word[9]     = flag;
  word[8:1]   = fine;
  word[0]     = error;
  return word;
endfunction

// pattern bit of a pixel inside its group
function automatic int tt_pattern_bit(int column, int row);
  return (column % 2) * 4 + row % 4;
endfunction

function automatic int tt_bin_of(int column, int row);
  return (row / 16) * TT_BIN_COLUMNS + column / 16;
endfunction

// signed difference of two BCIDs, -2048 to 2047
function automatic int tt_bcid_diff(int a, int b);
  int d;
  d = ((a - b) % TT_BCIDS + TT_BCIDS) % TT_BCIDS;
  return d >= TT_BCIDS / 2 ? d - TT_BCIDS : d;
endfunction

function automatic int tt_bcid(longint value);
  return int'(((value % TT_BCIDS) + TT_BCIDS) % TT_BCIDS);
endfunction

function automatic string trig_counter_name(int field);
  case (field)
    TC_POSITIVE:     return "POSITIVE";
    TC_ISSUED:       return "ISSUED";
    TC_FORCED:       return "FORCED";
    TC_VETOED:       return "VETOED";
    TC_SUPPRESSED:   return "SUPPRESSED";
    TC_RECORDS_LOST: return "RECORDS_LOST";
    default:         return "?";
  endcase
endfunction

function automatic string plane_counter_name(int field);
  case (field)
    PC_HEADERS:      return "HEADERS";
    PC_RECORDS:      return "RECORDS";
    PC_LATE_RECORDS: return "LATE_RECORDS";
    PC_LATE_MAPS:    return "LATE_MAPS";
    PC_SPAN_MAPS:    return "SPAN_MAPS";
    PC_PROTOCOL:     return "PROTOCOL";
    PC_DECODE:       return "DECODE";
    PC_RATE:         return "RATE";
    PC_RESYNC:       return "RESYNC";
    PC_FLAGGED:      return "FLAGGED";
    default:         return "?";
  endcase
endfunction

function automatic int unsigned trig_count_addr(int field);
  return TT_ADDR_TRIG_COUNT + 4 * field;
endfunction

function automatic int unsigned plane_addr(int plane, int unsigned offset);
  return TT_ADDR_PLANE + TT_PLANE_STRIDE * plane + offset;
endfunction

function automatic int unsigned plane_count_addr(int plane, int field);
  return plane_addr(plane, TT_PLANE_COUNT + 4 * field);
endfunction

function automatic int unsigned coinc_value(int min_planes, int road_x, int road_y, int window);
  return (window << 16) | (road_y << 12) | (road_x << 8) | min_planes;
endfunction

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
// Own generator (xorshift64*), so both simulators draw the same stimulus.
class dmp_tt_rng;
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

  function bit chance_real(real p);
    return p > 0.0 && unit() <= p;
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
endclass
