// =============================================================================
// dmp_cf_traffic.svh : particle clusters on the pixel matrix
// =============================================================================

`ifndef DMP_CF_TRAFFIC_SVH
`define DMP_CF_TRAFFIC_SVH

typedef struct {
  int unsigned column;
  int unsigned row;
} dmp_cf_pixel_t;

typedef struct {
  int unsigned sector;
  int unsigned dcol;
  int unsigned grow;
  int unsigned pattern;
} dmp_cf_group_t;

class dmp_cf_traffic;

  // ---------------------------------------------------------------------------
  // Geometry and shares
  // ---------------------------------------------------------------------------
  localparam int unsigned COLUMNS        = 512;
  localparam int unsigned ROWS           = 256;
  localparam int unsigned SECTOR_COLUMNS = 128;
  localparam int unsigned GROUP_COLUMNS  = 2;
  localparam int unsigned GROUP_ROWS     = 4;

  // cumulative shares of sizes 1 to 4, in percent
  localparam int unsigned SHARE_1 = 25;
  localparam int unsigned SHARE_2 = 60;
  localparam int unsigned SHARE_3 = 80;

  // pixel offsets as column * 4 + row
  localparam int unsigned SQUARE[4] = '{0, 1, 4, 5};

  // own xorshift32 state, so a seed gives the same particles in any simulator
  bit [31:0]   state;
  longint      particles;
  longint      pixels_drawn;
  longint      size_count[5];

  function new(int unsigned seed);
    state = 32'h6D2B79F5 ^ (seed * 32'h9E3779B9);
    if (state == 0) state = 32'h1;
    void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // uniform in 0 .. span - 1
  function int unsigned below(int unsigned span);
    return int'({32'b0, next()} * span >> 32);
  endfunction

  // ---------------------------------------------------------------------------
  // Particles
  // ---------------------------------------------------------------------------
  function int unsigned draw_size();
    int unsigned share;
    share = below(100);
    if (share < SHARE_1) return 1;
    if (share < SHARE_2) return 2;
    if (share < SHARE_3) return 3;
    return 4;
  endfunction

  // One particle of a drawn size. Shapes are placed at a uniform origin among
  // those that keep every pixel inside the matrix.
  function void particle(ref dmp_cf_pixel_t pixels[$]);
    particle_of_size(draw_size(), pixels);
  endfunction

  function void particle_of_size(int unsigned size, ref dmp_cf_pixel_t pixels[$]);
    int unsigned offsets[$];
    int unsigned width;
    int unsigned height;
    int unsigned column;
    int unsigned row;
    int unsigned corner;
    int unsigned step;

    // pair, line of three and L shape each lie along a column or along a row
    case (size)
      1: offsets.push_back(0);
      2: begin
        step = below(2) != 0 ? 4 : 1;
        for (int i = 0; i < 2; i++) offsets.push_back(i * step);
      end
      3: begin
        if (below(2) != 0) begin
          step = below(2) != 0 ? 4 : 1;
          for (int i = 0; i < 3; i++) offsets.push_back(i * step);
        end else begin
          corner = below(4);
          foreach (SQUARE[i]) if (i != corner) offsets.push_back(SQUARE[i]);
        end
      end
      default: foreach (SQUARE[i]) offsets.push_back(SQUARE[i]);
    endcase

    width  = 1;
    height = 1;
    foreach (offsets[i]) begin
      if (offsets[i] / 4 + 1 > width) width = offsets[i] / 4 + 1;
      if (offsets[i] % 4 + 1 > height) height = offsets[i] % 4 + 1;
    end
    column = below(COLUMNS - width + 1);
    row    = below(ROWS - height + 1);

    pixels = {};
    foreach (offsets[i]) begin
      dmp_cf_pixel_t pixel;
      pixel.column = column + offsets[i] / 4;
      pixel.row    = row + offsets[i] % 4;
      pixels.push_back(pixel);
    end

    particles++;
    pixels_drawn += longint'(pixels.size());
    size_count[size]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Groups
  // ---------------------------------------------------------------------------
  // Groups touched by the pixels, in order of their first pixel, each with the
  // pattern of all its pixels.
  static function void groups(dmp_cf_pixel_t pixels[$], ref dmp_cf_group_t touched[$]);
    touched = {};
    foreach (pixels[i]) begin
      dmp_cf_group_t group;
      int            found;
      group  = group_of(pixels[i]);
      found  = -1;
      foreach (touched[j]) begin
        if (touched[j].sector == group.sector && touched[j].dcol == group.dcol &&
            touched[j].grow == group.grow) found = j;
      end
      if (found < 0) touched.push_back(group);
      else touched[found].pattern |= group.pattern;
    end
  endfunction

  // pattern bit b is column 2 D + b[2], row 4 GROW + b[1:0]
  static function dmp_cf_group_t group_of(dmp_cf_pixel_t pixel);
    dmp_cf_group_t group;
    int unsigned   dcol_global;
    dcol_global   = pixel.column / GROUP_COLUMNS;
    group.sector  = pixel.column / SECTOR_COLUMNS;
    group.dcol    = dcol_global % (SECTOR_COLUMNS / GROUP_COLUMNS);
    group.grow    = pixel.row / GROUP_ROWS;
    group.pattern = 1 << ((pixel.column % 2) * 4 + pixel.row % 4);
    return group;
  endfunction

  // GROUP field of the record word, {DCOL, GROW}
  static function int unsigned address(dmp_cf_group_t group);
    return (group.dcol << 6) | group.grow;
  endfunction

  // pixels of one group's pattern
  static function void pixels_of(dmp_cf_group_t group, ref dmp_cf_pixel_t pixels[$]);
    for (int b = 0; b < 8; b++) begin
      if (group.pattern[b]) begin
        dmp_cf_pixel_t pixel;
        pixel.column = (group.sector * 64 + group.dcol) * 2 + b / 4;
        pixel.row    = group.grow * 4 + b % 4;
        pixels.push_back(pixel);
      end
    end
  endfunction

endclass

`endif
