// =============================================================================
// dmp_cf_base.svh : constants, word fields and random source
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int          CF_LOAD_SIZE     = 32;
localparam int          CF_HEADER_DEPTH  = 16;
localparam int          CF_INPUT_DEPTH   = 2;
localparam int          CF_OUTPUT_SPARE  = 1;
localparam int          CF_FINE_MAX      = 191;
localparam int          CF_COLUMNS       = 512;
localparam int          CF_ROWS          = 256;
localparam int          CF_APB_WAITS     = 3;
localparam int          CF_CYCLES_PER_BC = 12;
localparam real         CF_CLOCK_HZ      = 480.0e6;

// register addresses and values
localparam int unsigned CF_ADDR_ID       = 'h00000;
localparam int unsigned CF_ADDR_CTRL     = 'h00004;
localparam int unsigned CF_ADDR_STATUS   = 'h00008;
localparam int unsigned CF_ADDR_COUNT    = 'h00010;
localparam int unsigned CF_ID            = 'h44434C46;
localparam int unsigned CF_CTRL_RESET    = 'h0000BF01;
localparam int unsigned CF_CTRL_MASK     = 'h0000FF01;

// counters
localparam int          CF_NUM_COUNTERS  = 9;
localparam int          CNT_RECORDS      = 0;
localparam int          CNT_HEADERS      = 1;
localparam int          CNT_CLUSTERS     = 2;
localparam int          CNT_RAW_ERROR    = 3;
localparam int          CNT_RAW_DISABLED = 4;
localparam int          CNT_RAW_FALLBACK = 5;
localparam int          CNT_PIECES       = 6;
localparam int          CNT_LOADS_CUT    = 7;
localparam int          CNT_STALLS       = 8;
localparam int          CNT_NONE         = -1;

// output kinds
localparam bit [1:0]    KIND_RECORD      = 2'd0;
localparam bit [1:0]    KIND_CONTROL     = 2'd1;
localparam bit [1:0]    KIND_CLUSTER     = 2'd2;

// header types
localparam bit [1:0]    TYPE_IDLE        = 2'd0;
localparam bit [1:0]    TYPE_CROSSING    = 2'd1;
localparam bit [1:0]    TYPE_TRIGGER     = 2'd2;
localparam bit [1:0]    TYPE_TIMEOUT     = 2'd3;

function automatic int unsigned count_addr(int field);
  return CF_ADDR_COUNT + 4 * field;
endfunction

function automatic string counter_name(int field);
  case (field)
    CNT_RECORDS:      return "RECORDS";
    CNT_HEADERS:      return "HEADERS";
    CNT_CLUSTERS:     return "CLUSTERS";
    CNT_RAW_ERROR:    return "RAW_ERROR";
    CNT_RAW_DISABLED: return "RAW_DISABLED";
    CNT_RAW_FALLBACK: return "RAW_FALLBACK";
    CNT_PIECES:       return "PIECES";
    CNT_LOADS_CUT:    return "LOADS_CUT";
    CNT_STALLS:       return "STALLS";
    default:          return "none";
  endcase
endfunction

// -----------------------------------------------------------------------------
// Word fields
// -----------------------------------------------------------------------------
function automatic bit [31:0] make_record(int d, int grow, int pattern, int fine,
                                          bit flag = 1'b0, bit error = 1'b0);
  bit [31:0] word;
  word[31:30] = 2'(d / 64);
  word[29:24] = 6'(d % 64);
  word[23:18] = 6'(grow);
  word[17:10] = 8'(pattern);
  word[9]     = flag;
  word[8:1]   = 8'(fine);
  word[0]     = error;
  return word;
endfunction

function automatic bit [31:0] make_header(bit [1:0] kind, int bcid, int trig_id = 0,
                                          int win_idx = 0, bit [2:0] flags = 3'b000);
  bit [31:0] word;
  word        = '0;
  word[31:30] = kind;
  word[29:18] = 12'(bcid);
  word[17:10] = 8'(trig_id);
  word[9:8]   = 2'(win_idx);
  word[2:0]   = flags;
  return word;
endfunction

function automatic int record_d(bit [31:0] word);
  return int'(word[31:30]) * 64 + int'(word[29:24]);
endfunction

function automatic int record_grow(bit [31:0] word);
  return int'(word[23:18]);
endfunction

function automatic int record_fine(bit [31:0] word);
  return int'(word[8:1]);
endfunction

function automatic bit record_raw_flags(bit [31:0] word);
  return word[9] | word[0];
endfunction

// pixel key, column * 256 + row
function automatic int pixel_key(int column, int row);
  return column * CF_ROWS + row;
endfunction

function automatic void record_pixels(bit [31:0] word, ref int keys[$]);
  int d;
  int grow;
  d    = record_d(word);
  grow = record_grow(word);
  for (int b = 0; b < 8; b++) begin
    if (word[10+b]) keys.push_back(pixel_key(2 * d + b / 4, 4 * grow + b % 4));
  end
endfunction

// MAP bit k is the pixel at (c + MAP_COLUMN[k], r + MAP_ROW[k])
localparam int MAP_COLUMN[7] = '{1, -1, 0, 1, -1, 0, 1};
localparam int MAP_ROW[7]    = '{0, 1, 1, 1, 2, 2, 2};

function automatic bit [31:0] make_cluster(int column, int row, int fine, bit [6:0] map);
  return {9'(column), 8'(row), 8'(fine), map};
endfunction

// Returns 0 when a mapped pixel lies outside the matrix.
function automatic bit cluster_pixels(bit [31:0] word, ref int keys[$]);
  int column;
  int row;
  bit in_matrix;
  column = int'(word[31:23]);
  row    = int'(word[22:15]);
  in_matrix = 1'b1;
  keys.push_back(pixel_key(column, row));
  for (int k = 0; k < 7; k++) begin
    if (word[k]) begin
      int c;
      int r;
      c = column + MAP_COLUMN[k];
      r = row + MAP_ROW[k];
      if (c < 0 || c >= CF_COLUMNS || r >= CF_ROWS) in_matrix = 1'b0;
      else keys.push_back(pixel_key(c, r));
    end
  end
  return in_matrix;
endfunction

function automatic string word_text(bit [31:0] word, bit [1:0] kind);
  case (kind)
    KIND_RECORD:
      return $sformatf("record %08h (D %0d GROW %0d PATTERN %02h FINE %0d%s%s)", word,
                       record_d(word), record_grow(word), word[17:10], record_fine(word),
                       word[9] ? " FLAG" : "", word[0] ? " ERROR" : "");
    KIND_CONTROL:
      if (word[31:30] == TYPE_IDLE) return $sformatf("idle %08h", word);
      else return $sformatf("header %08h (type %0d BCID %0d)", word, word[31:30], word[29:18]);
    KIND_CLUSTER:
      return $sformatf("cluster %08h (%0d, %0d FINE %0d MAP %02h)", word, word[31:23],
                       word[22:15], word[14:7], word[6:0]);
    default: return $sformatf("kind %0d %08h", kind, word);
  endcase
endfunction

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
// Own generator (xorshift64*), so both simulators draw the same stimulus.
class dmp_cf_rng;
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
    return range(0, 999) < per_mille;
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
