// =============================================================================
// dmp_env_base.svh : constants, random source and run settings
// =============================================================================

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam int NUM_LINES      = 24;
localparam int MAX_SECTORS    = 4;
localparam int BINS_PER_CYCLE = 16;
localparam int CYCLES_PER_BC  = 12;
localparam int BINS_PER_BC    = 192;
localparam int NUM_COUNTERS   = 6;
localparam int OFFSET_MAX     = 63;
localparam int OFFSET_CENTRE  = 32;

// ERR_CNT fields
localparam int CNT_MERGED     = 0;
localparam int CNT_PARITY     = 1;
localparam int CNT_OVERFLOW   = 2;
localparam int CNT_STUCK      = 3;
localparam int CNT_LATE       = 4;
localparam int CNT_LOST       = 5;

// register addresses
localparam int unsigned ADDR_ID       = 'h00000;
localparam int unsigned ADDR_BUILD    = 'h00004;
localparam int unsigned ADDR_MODE     = 'h00008;
localparam int unsigned ADDR_BC_RST   = 'h0000C;
localparam int unsigned ADDR_TRG_CFG  = 'h00010;
localparam int unsigned ADDR_ERR_CNT  = 'h00100;
localparam int unsigned ADDR_CAL_OFS  = 'h00400;

localparam int unsigned MODE_OFF      = 0;
localparam int unsigned MODE_STREAM   = 1;
localparam int unsigned MODE_TRIGGERED = 2;
localparam int unsigned MODE_PENDING  = 'h100;

// line map
localparam int LINE_REF       = 0;
localparam int LINE_GROUP     = 1;
localparam int LINE_PATTERN   = 13;
localparam int LINE_PARITY_A  = 21;
localparam int LINE_PARITY_B  = 22;
localparam int LINE_FLAG      = 23;

function automatic int unsigned err_cnt_addr(int sector, int field);
  return ADDR_ERR_CNT + 32'h20 * sector + 4 * field;
endfunction

function automatic int unsigned cal_ofs_addr(int sector, int line);
  return ADDR_CAL_OFS + 32'h80 * sector + 4 * line;
endfunction

// first picosecond whose bin is g, so that bin_at_or_after() returns g
function automatic longint bin_time_ps(longint g);
  longint scaled;
  scaled = g * BIN_NUM;
  if (scaled <= 0) return -((-scaled) / BIN_DEN);
  return (scaled + BIN_DEN - 1) / BIN_DEN;
endfunction

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
// Own generator (xorshift64*) so that both simulators draw the same stimulus
// from one seed, whatever the order of their processes.
class dmp_rng;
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
    span = hi - lo + 1;
    return lo + longint'((next() >> 1) % span);
  endfunction

  // uniform in (0, 1]
  function real unit();
    return (real'(next() >> 11) + 1.0) / 9007199254740992.0;
  endfunction

  function bit chance(int per_mille);
    return range(0, 999) < per_mille;
  endfunction

  function real gauss();
    return $sqrt(-2.0 * $ln(unit())) * $cos(6.283185307179586 * unit());
  endfunction

  // exponential interval in ps for a rate in words per second
  function longint exp_interval_ps(real rate);
    return longint'(-$ln(unit()) * 1.0e12 / rate);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Run settings
// -----------------------------------------------------------------------------
class dmp_env_cfg;
  bit     small_build;
  int     sectors;
  longint seed          = 1;
  real    rate          = 80.0e6;   // words per second per sector
  int     max_skew_ps   = 3000;
  int     jitter_rms_ps = 60;
  int     min_width_ps  = 1000;
  int     max_width_ps  = 4000;
  int     spacing_ps    = 5000;
  int     ready_low_pm  = 100;      // per mille of cycles with ready low
  int     apb_gap_max   = 2;
  longint drain_idle    = 2000;
  longint drain_limit   = 200000;

  function new(bit small_build);
    this.small_build = small_build;
    sectors          = small_build ? 1 : MAX_SECTORS;
  endfunction
endclass
