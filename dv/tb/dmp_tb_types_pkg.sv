// =============================================================================
// dmp_tb_types_pkg.sv : time base and pulse types shared by the testbench
// =============================================================================

package dmp_tb_types_pkg;

  // ---------------------------------------------------------------------------
  // Bin grid
  // ---------------------------------------------------------------------------
  // Testbench bin g has its sampling instant at g * 3125 / 24 ps, so sixteen
  // bins make one 480 MHz cycle. Bin g of the grid lies in testbench cycle
  // g / 16 at bin g % 16. Integer arithmetic keeps sampler and model exact.
  localparam longint BIN_NUM = 3125;
  localparam longint BIN_DEN = 24;

  // first bin whose sampling instant is at or after t_ps
  function automatic longint bin_at_or_after(longint t_ps);
    longint scaled;
    scaled = t_ps * BIN_DEN;
    if (scaled <= 0) return -((-scaled) / BIN_NUM);
    return (scaled + BIN_NUM - 1) / BIN_NUM;
  endfunction

  // A pulse [rise_ps, fall_ps) is seen high in bins [bin(rise), bin(fall)).
  typedef struct {
    int     sector;
    int     line;
    longint rise_ps;
    longint fall_ps;
  } line_pulse_t;

endpackage
