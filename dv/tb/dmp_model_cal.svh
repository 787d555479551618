// =============================================================================
// dmp_model_cal.svh : calibration histogram and offset predictor
// =============================================================================

// ===========================================================================
// Calibration predictor
// ===========================================================================
// Works on testbench bins and cycles. Raw edges follow the leading-edge rule
// of the capture, and the histograms use raw bins before deskew.
class dmp_cal_model;
  localparam int HIST_BINS  = 66;
  localparam int BIN_EARLY  = 64;
  localparam int BIN_LATE   = 65;
  localparam int PAIR_RANGE = 64;
  localparam int COUNT_MAX  = 255;
  localparam int SKIPS_MAX  = 65535;
  localparam int OFFSET_LIMIT = 63;

  dmp_ref_model model;
  int           num_sectors;

  // raw edges, bin * 2 + multi flag
  longint       edges[MAX_SECTORS][NUM_LINES][$];

  // booked words and their pairs
  longint       booked_ref[MAX_SECTORS][$];
  int           pair_bin[MAX_SECTORS][NUM_LINES][$];

  // results
  int           hist[MAX_SECTORS][NUM_LINES][HIST_BINS];
  int           skips;
  int           booked;
  int           median[MAX_SECTORS][NUM_LINES];
  int           result[MAX_SECTORS][NUM_LINES];
  int           offset_after[MAX_SECTORS][NUM_LINES];
  bit [23:0]    range_lines[MAX_SECTORS];
  bit [23:0]    empty_lines[MAX_SECTORS];

  // lines whose load an APB write of the same cycle replaces
  bit           apb_wins[MAX_SECTORS][NUM_LINES];

  function new(dmp_ref_model model);
    this.model  = model;
    num_sectors = model.num_sectors;
  endfunction

  // ---------------------------------------------------------------------------
  // Raw leading edges
  // ---------------------------------------------------------------------------
  // Pulses of one line that touch or overlap form one high interval. An edge
  // needs min_width high bins and a low bin before it, and bin -1 of the epoch
  // counts as high. The earliest edge of a cycle is kept, flagged multi when
  // the cycle holds another.
  function void extract(longint release_cycle, int min_width);
    if (min_width == 0) min_width = 1;
    for (int s = 0; s < num_sectors; s++) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        longint events[$];
        longint rise;
        int     depth;

        edges[s][l].delete();
        events = model.pulse_events[s*NUM_LINES+l];
        events.sort();
        depth = 0;
        rise  = 0;
        foreach (events[i]) begin
          longint bin;
          bin = events[i] >>> 1;
          if (events[i][0] == 1'b0) begin
            if (depth == 0) rise = bin;
            depth++;
          end else begin
            depth--;
            if (depth == 0 && rise >= 16 * release_cycle + 1 && bin - rise >= min_width) begin
              if (edges[s][l].size() > 0 && (edges[s][l][$] >>> 5) == (rise >>> 4))
                edges[s][l][$] = edges[s][l][$] | 1;
              else edges[s][l].push_back(rise * 2);
            end
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Booking and histograms
  // ---------------------------------------------------------------------------
  // first_cycle and last_cycle bound the span in which reference edges are
  // booked or skipped.
  function void book(longint first_cycle, longint last_cycle);
    skips  = 0;
    booked = 0;
    foreach (hist[s, l, b]) hist[s][l][b] = 0;
    for (int s = 0; s < num_sectors; s++) begin
      booked_ref[s].delete();
      for (int l = 0; l < NUM_LINES; l++) pair_bin[s][l].delete();
      for (int i = 0; i < edges[s][0].size(); i++) begin
        longint g;
        longint cycle;
        bit     lonely;
        int     slot[NUM_LINES];

        g     = edges[s][0][i] >>> 1;
        cycle = g >>> 4;
        if (cycle < first_cycle || cycle > last_cycle) continue;
        lonely = !edges[s][0][i][0];
        if (i > 0 && g - (edges[s][0][i-1] >>> 1) <= PAIR_RANGE) lonely = 0;
        if (i + 1 < edges[s][0].size() && (edges[s][0][i+1] >>> 1) - g <= PAIR_RANGE) lonely = 0;
        if (!lonely) begin
          if (skips < SKIPS_MAX) skips++;
          continue;
        end

        booked++;
        slot[0] = -1;
        for (int l = 1; l < NUM_LINES; l++) begin
          slot[l] = -1;
          for (int k = 0; k < edges[s][l].size(); k++) begin
            longint d;
            d = (edges[s][l][k] >>> 1) - g;
            if (d > PAIR_RANGE) break;
            if (d < -PAIR_RANGE) continue;
            if (d < -31) slot[l] = BIN_EARLY;
            else if (d > 32) slot[l] = BIN_LATE;
            else slot[l] = int'(d) + 31;
            break;
          end
          if (slot[l] >= 0 && hist[s][l][slot[l]] < COUNT_MAX) hist[s][l][slot[l]]++;
        end
        booked_ref[s].push_back(g);
        for (int l = 0; l < NUM_LINES; l++) pair_bin[s][l].push_back(slot[l]);
      end
    end
  endfunction

  // Count of one bin from the words booked with reference bin up to last_bin.
  function int count_until(int s, int l, int b, longint last_bin);
    int n;
    n = 0;
    for (int i = 0; i < booked_ref[s].size(); i++) begin
      if (booked_ref[s][i] > last_bin) break;
      if (pair_bin[s][l][i] == b && n < COUNT_MAX) n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Offset pass
  // ---------------------------------------------------------------------------
  // offsets_before holds CAL_OFS as it stands during the pass.
  function void offset_pass(int offsets_before[MAX_SECTORS][NUM_LINES], bit manual);
    for (int s = 0; s < MAX_SECTORS; s++) begin
      range_lines[s] = '0;
      empty_lines[s] = '0;
      for (int l = 0; l < NUM_LINES; l++) begin
        offset_after[s][l] = offsets_before[s][l];
        result[s][l]       = offsets_before[s][l];
        median[s][l]       = -1;
      end
    end

    for (int s = 0; s < num_sectors; s++) begin
      for (int l = 1; l < NUM_LINES; l++) begin
        int total;
        int running;
        int order[HIST_BINS];
        int m;
        int value;

        total = 0;
        for (int b = 0; b < HIST_BINS; b++) total += hist[s][l][b];
        if (total == 0) begin
          empty_lines[s][l] = 1'b1;
          continue;
        end

        // median in the order early, 0 to 63, late
        order[0] = BIN_EARLY;
        for (int b = 0; b < 64; b++) order[b+1] = b;
        order[HIST_BINS-1] = BIN_LATE;
        running = 0;
        m       = BIN_LATE;
        foreach (order[k]) begin
          running += hist[s][l][order[k]];
          if (2 * running >= total) begin
            m = order[k];
            break;
          end
        end
        median[s][l] = m;

        if (m == BIN_EARLY) begin
          value = OFFSET_LIMIT;
          range_lines[s][l] = 1'b1;
        end else if (m == BIN_LATE) begin
          value = 0;
          range_lines[s][l] = 1'b1;
        end else begin
          value = offsets_before[s][0] + 31 - m;
          if (value < 0) begin
            value = 0;
            range_lines[s][l] = 1'b1;
          end else if (value > OFFSET_LIMIT) begin
            value = OFFSET_LIMIT;
            range_lines[s][l] = 1'b1;
          end
        end
        result[s][l] = value;
        if (!manual) offset_after[s][l] = value;
      end
    end
  endfunction

  function bit any_range();
    for (int s = 0; s < num_sectors; s++) if (range_lines[s] != 0) return 1'b1;
    return 1'b0;
  endfunction

  function bit any_empty();
    for (int s = 0; s < num_sectors; s++) if (empty_lines[s] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // Expected CAL_STAT after a completed calibration.
  function int unsigned stat_done();
    return (32'(skips) << 16) | (32'(any_empty()) << 4) | (32'(any_range()) << 3) | 32'h2;
  endfunction

  // Hands the loaded offsets to the reference model as a write in `cycle`.
  function void load_into(longint cycle);
    for (int s = 0; s < num_sectors; s++)
      for (int l = 1; l < NUM_LINES; l++)
        if (!empty_lines[s][l] && !apb_wins[s][l]) model.cal_offset(cycle, s, l, offset_after[s][l]);
  endfunction

  function void summary();
    for (int s = 0; s < num_sectors; s++)
      $display("cal model: sector %0d booked %0d range %06h empty %06h", s, booked_ref[s].size(),
               range_lines[s], empty_lines[s]);
    $display("cal model: skips %0d", skips);
  endfunction
endclass
