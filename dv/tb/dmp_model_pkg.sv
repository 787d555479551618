// =============================================================================
// dmp_model_pkg.sv : transaction-level reference model and scoreboard
// =============================================================================

package dmp_model_pkg;

  import dmp_tb_types_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int          NUM_LINES        = 24;
  localparam int          MAX_SECTORS      = 4;
  localparam int          NUM_COUNTERS     = 6;
  localparam int          XING_CYCLES      = 12;
  localparam int          BCID_MOD         = 4096;
  localparam longint      FOREVER          = 64'sh3fff_ffff_ffff_ffff;

  // register map
  localparam int unsigned ADDR_MODE        = 32'h0_0008;
  localparam int unsigned ADDR_BC_RST      = 32'h0_000C;
  localparam int unsigned ADDR_TRG_CFG     = 32'h0_0010;
  localparam int unsigned ADDR_ASM_CFG     = 32'h0_0014;
  localparam int unsigned ADDR_EXT_CFG     = 32'h0_0018;
  localparam int unsigned ADDR_CAL_CTRL    = 32'h0_0028;
  localparam int unsigned ADDR_ERR_CNT     = 32'h0_0100;
  localparam int unsigned ADDR_CAL_OFS     = 32'h0_0400;
  localparam int unsigned ERR_CNT_STRIDE   = 32'h20;
  localparam int unsigned CAL_OFS_STRIDE   = 32'h80;

  // register reset values
  localparam int unsigned RESET_TRG_CFG    = 32'h0001_0064;
  localparam int unsigned RESET_ASM_CFG    = 32'h0000_204C;
  localparam int unsigned RESET_EXT_CFG    = 32'h03C0_0004;
  localparam int unsigned RESET_CAL_OFS    = 32;

  // counter fields of ERR_CNT
  localparam int          CNT_MERGED       = 0;
  localparam int          CNT_PARITY       = 1;
  localparam int          CNT_OVERFLOW     = 2;
  localparam int          CNT_STUCK        = 3;
  localparam int          CNT_LATE         = 4;
  localparam int          CNT_LOST         = 5;

  // modes
  localparam int          MODE_OFF         = 0;
  localparam int          MODE_STREAM      = 1;
  localparam int          MODE_TRIGGERED   = 2;

  // header types and bits
  localparam int          HDR_CROSSING     = 1;
  localparam int          HDR_TRIGGER      = 2;
  localparam int          HDR_TIMEOUT      = 3;
  localparam int          BIT_OVERFLOW     = 0;
  localparam int          BIT_TRIG_LOST    = 1;
  localparam int          BIT_DROP         = 2;

  // tolerances, in cycles
  localparam int          GUARD_TOL        = 16;
  localparam int          STUCK_TOL        = 16;
  localparam int          COUNT_TOL        = 24;
  localparam int          DROP_TOL         = 64;
  localparam int          TRIG_TOL         = 64;
  localparam int          EVICT_TOL        = 64;
  localparam int          RESYNC_DEPTH     = 8;
  localparam int          MAX_REPORTED     = 10;

  // trigger queue and ring
  localparam int          TRIG_QUEUE_DEPTH = 16;
  // Records that can still find a freed crossing's space taken. This is the
  // free lag given in the interface datasheet, section 6 (Latency Buffer).
  localparam int          FREE_LAG_RECORDS = 7;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct {
    longint      cycle;
    int unsigned addr;
    int unsigned data;
  } dmp_reg_write_t;

  typedef struct {
    longint      cycle;
    byte unsigned id;
  } dmp_trigger_t;

  typedef struct {
    int          sector;
    int unsigned group;
    int unsigned pattern;
    bit          flag;
    int          fine;
    bit          parity;
    bit          merged;
    bit          merged_dc;
    bit          stuck;
    bit          stuck_dc;
    bit          error;
    bit          error_dc;
    int          merged_count;
    longint      xing;
    longint      ref_time;
    longint      ref_bin;
  } dmp_record_t;

  typedef struct {
    bit [31:0]   word;
    bit [31:0]   care;
    bit          ctrl;
    longint      xing;
    int          record;
    int          trig;
  } dmp_exp_word_t;

  // one served trigger and the words of its readout
  typedef struct {
    int          first_word;
    int          end_word;
    int unsigned id;
    int unsigned bcid;
    longint      evict_cycle;
    bit          timeout;
    longint      arrival;
    longint      first_xing;
    int          window;
    longint      leave_xing;
  } dmp_trig_group_t;

  // hold of a trigger on the ring, in raw cycles of its epoch
  typedef struct {
    longint      start_cycle;
    longint      end_cycle;
    longint      last_xing;
  } dmp_ring_hold_t;

  // outcome of a trigger as seen at the output
  typedef enum int {
    TRIG_READ      = 0,
    TRIG_TIMEOUT   = 1,
    TRIG_PARTIAL   = 2,
    TRIG_DISCARDED = 3,
    TRIG_FULL      = 4
  } dmp_trig_outcome_e;

  typedef struct {
    longint      cycle;
    bit [31:0]   word;
    bit          ctrl;
  } dmp_dut_word_t;

  // one matched record, for the fine-time and BCID targets
  typedef struct {
    int          epoch;
    int          sector;
    int unsigned group;
    int unsigned pattern;
    bit          flag;
    int          fine;
    longint      xing;
    int unsigned seq;
    int unsigned bcid;
    longint      xing_start_cycle;
    longint      tb_bin;
  } dmp_timing_t;

  // ===========================================================================
  // Search helpers on sorted queues
  // ===========================================================================
  function automatic int last_at_or_before(ref longint q[$], input longint x);
    int lo;
    int hi;
    lo = 0;
    hi = q.size() - 1;
    if (hi < 0 || q[0] > x) return -1;
    while (lo < hi) begin
      int mid;
      mid = (lo + hi + 1) / 2;
      if (q[mid] <= x) lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function automatic longint nearest_distance(ref longint q[$], input longint x);
    int     i;
    longint best;
    best = FOREVER;
    i = last_at_or_before(q, x);
    if (i >= 0) best = x - q[i];
    if (i + 1 < q.size() && q[i+1] - x < best) best = q[i+1] - x;
    return best;
  endfunction

  function automatic string decode_word(bit [31:0] word, bit ctrl);
    if (!ctrl)
      return $sformatf("rec s%0d grp %03h pat %02h flag %0d fine %0d err %0d",
                       word[31:30], word[29:18], word[17:10], word[9], word[8:1], word[0]);
    return $sformatf("hdr type %0d bcid %0d trig %0d win %0d drop %0d tlost %0d ovf %0d",
                     word[31:30], word[29:18], word[17:10], word[9:8], word[2], word[1], word[0]);
  endfunction

  // ===========================================================================
  // Value timeline, changes in cycle order
  // ===========================================================================
  class dmp_timeline;
    longint      at[$];
    int unsigned value[$];

    function new(int unsigned initial_value);
      at.push_back(-FOREVER);
      value.push_back(initial_value);
    endfunction

    function void set(longint cycle, int unsigned new_value);
      if (at[$] == cycle) value[$] = new_value;
      else begin
        at.push_back(cycle);
        value.push_back(new_value);
      end
    endfunction

    function int unsigned get(longint cycle);
      int i;
      i = last_at_or_before(at, cycle);
      return value[(i < 0) ? 0 : i];
    endfunction
  endclass

  // ===========================================================================
  // Prediction for one reset epoch
  // ===========================================================================
  class dmp_model_epoch;
    int            index;
    longint        release_cycle;
    longint        end_raw;
    bit            final_epoch;

    // time base
    longint        xing_start[$];
    int unsigned   xing_bcid[$];
    int            xing_mode[$];

    // records and expected output
    dmp_record_t   records[$];
    dmp_exp_word_t words[$];
    int            group_word[$];
    int            num_stream_records;

    // triggers
    dmp_trig_group_t trig_groups[$];
    int            cur_trig;
    longint        lost_triggers[$];
    int            num_triggered_xings;

    // overflow count of the triggered ring, as a range
    longint        ring_drop_lo[MAX_SECTORS];
    longint        ring_drop_hi[MAX_SECTORS];
    dmp_timeline   ring_trg_cfg;
    int            ring_records[MAX_SECTORS][$];

    // counters, as a range
    longint        count_lo[MAX_SECTORS][NUM_COUNTERS];
    longint        count_hi[MAX_SECTORS][NUM_COUNTERS];
    longint        clear_at[MAX_SECTORS][NUM_COUNTERS];

    // features the model does not predict
    string         unsupported[$];

    function new(int index, longint release_cycle, longint end_raw, bit final_epoch);
      this.index         = index;
      this.release_cycle = release_cycle;
      this.end_raw       = end_raw;
      this.final_epoch   = final_epoch;
      cur_trig           = -1;
      foreach (ring_drop_lo[s]) begin
        ring_drop_lo[s] = 0;
        ring_drop_hi[s] = 0;
      end
      foreach (count_lo[s, f]) begin
        count_lo[s][f] = 0;
        count_hi[s][f] = 0;
        clear_at[s][f] = -FOREVER;
      end
    endfunction

    function int xing_of(longint cycle);
      return last_at_or_before(xing_start, cycle);
    endfunction

    // Steps a counter for an event near `cycle`. An event close to a clear
    // may land on either side of it, so it only widens the range.
    function int count_event(int sector, int field, longint cycle, int tol, bit sure);
      longint clear;
      clear = clear_at[sector][field];
      if (cycle >= clear + tol) begin
        if (sure) count_lo[sector][field]++;
        count_hi[sector][field]++;
        return 1;
      end
      if (cycle >= clear - tol) begin
        count_hi[sector][field]++;
        return 2;
      end
      return 0;
    endfunction
  endclass

  // ===========================================================================
  // Reference model
  // ===========================================================================
  class dmp_ref_model;
    bit               small_build;
    int               num_sectors;
    int               index_depth;
    int               max_latency;
    int               ring_depth;

    // inputs
    longint           pulse_events[MAX_SECTORS*NUM_LINES][$];
    longint           reset_low[$];
    longint           reset_high[$];
    bit               bc_pulse[longint];
    dmp_reg_write_t   writes[$];
    dmp_trigger_t     triggers[$];
    int               input_errors;
    string            notes[$];

    // results
    dmp_model_epoch   epochs[$];
    bit               computed;

    function new(bit small_build);
      this.small_build = small_build;
      num_sectors      = small_build ? 1 : 4;
      index_depth      = small_build ? 192 : 640;
      max_latency      = small_build ? 128 : 512;
      ring_depth       = small_build ? 512 : 2048;
      input_errors     = 0;
      computed         = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus
    // -------------------------------------------------------------------------
    function void add_pulse(line_pulse_t p);
      longint rise_bin;
      longint fall_bin;
      int     idx;
      if (p.sector < 0 || p.sector >= num_sectors || p.line < 0 || p.line >= NUM_LINES) begin
        $error("model: pulse on sector %0d line %0d is outside the build", p.sector, p.line);
        input_errors++;
        return;
      end
      rise_bin = bin_at_or_after(p.rise_ps);
      fall_bin = bin_at_or_after(p.fall_ps);
      if (fall_bin <= rise_bin) return;

      // Rises sort ahead of falls in the same bin, so touching pulses join.
      idx = p.sector * NUM_LINES + p.line;
      pulse_events[idx].push_back(rise_bin * 2);
      pulse_events[idx].push_back(fall_bin * 2 + 1);
      computed = 0;
    endfunction

    function void reset_asserted(longint cycle);
      reset_low.push_back(cycle);
      computed = 0;
    endfunction

    function void reset_released(longint cycle);
      reset_high.push_back(cycle);
      computed = 0;
    endfunction

    function void bc_reset(longint cycle);
      bc_pulse[cycle] = 1;
      computed = 0;
    endfunction

    function void reg_write(longint cycle, int unsigned addr, int unsigned data);
      dmp_reg_write_t w;
      w.cycle = cycle;
      w.addr  = addr;
      w.data  = data;
      writes.push_back(w);
      if (addr == ADDR_BC_RST) bc_pulse[cycle] = 1;
      computed = 0;
    endfunction

    // An offset loaded by the calibration engine, as read back from CAL_OFS.
    // It is handled like an APB write completing in `cycle`.
    function void cal_offset(longint cycle, int sector, int line, int unsigned value);
      reg_write(cycle, ADDR_CAL_OFS + CAL_OFS_STRIDE * sector + 4 * line, value);
    endfunction

    function void trigger(longint cycle, byte unsigned id);
      dmp_trigger_t t;
      t.cycle = cycle;
      t.id    = id;
      triggers.push_back(t);
      computed = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Prediction
    // -------------------------------------------------------------------------
    function void compute(longint end_cycle);
      if (computed) return;
      epochs.delete();
      foreach (pulse_events[i]) pulse_events[i].sort();
      writes.sort(w) with (w.cycle);
      triggers.sort(t) with (t.cycle);
      reset_low.sort();
      reset_high.sort();

      foreach (reset_high[i]) begin
        longint         stop;
        dmp_model_epoch e;
        stop = end_cycle;
        foreach (reset_low[j]) begin
          if (reset_low[j] > reset_high[i] && reset_low[j] < stop) stop = reset_low[j];
        end
        e = new(i, reset_high[i], stop - reset_high[i], i == reset_high.size() - 1);
        compute_epoch(e);
        epochs.push_back(e);
      end
      computed = 1;
    endfunction

    local function void compute_epoch(dmp_model_epoch e);
      longint      bc_cycles[$];
      dmp_timeline asm_cfg;
      dmp_timeline ext_cfg;
      dmp_timeline trg_cfg;
      dmp_timeline mode_by_xing;
      dmp_timeline offsets[MAX_SECTORS*NUM_LINES];
      longint      guard[MAX_SECTORS][$];
      longint      ref_keys[MAX_SECTORS][$];
      longint      data_keys[MAX_SECTORS][$];
      longint      stuck_start[MAX_SECTORS][$];
      longint      stuck_end[MAX_SECTORS][$];
      longint      start;
      int unsigned bcid;
      int          next_bc;

      // bunch-crossing resets in this epoch
      foreach (bc_pulse[c]) begin
        if (c >= e.release_cycle && c - e.release_cycle < e.end_raw) bc_cycles.push_back(c - e.release_cycle);
      end
      bc_cycles.sort();

      // crossing starts, one past the end
      start   = 0;
      bcid    = 0;
      next_bc = 0;
      while (1) begin
        e.xing_start.push_back(start);
        e.xing_bcid.push_back(bcid);
        if (start > e.end_raw) break;
        while (next_bc < bc_cycles.size() && bc_cycles[next_bc] < start) next_bc++;
        if (next_bc < bc_cycles.size() && bc_cycles[next_bc] < start + XING_CYCLES) begin
          start = bc_cycles[next_bc] + 1;
          bcid  = 0;
          next_bc++;
        end else begin
          start += XING_CYCLES;
          bcid   = (bcid + 1) % BCID_MOD;
        end
      end

      // register writes
      asm_cfg      = new(RESET_ASM_CFG);
      ext_cfg      = new(RESET_EXT_CFG);
      trg_cfg      = new(RESET_TRG_CFG);
      mode_by_xing = new(MODE_OFF);
      foreach (offsets[i]) offsets[i] = new(RESET_CAL_OFS);
      foreach (writes[i]) begin
        longint      raw;
        int unsigned addr;
        int unsigned data;
        int          k;
        raw  = writes[i].cycle - e.release_cycle;
        addr = writes[i].addr;
        data = writes[i].data;
        if (raw < 0 || raw >= e.end_raw) continue;
        k = e.xing_of(raw);
        if (addr == ADDR_MODE) begin
          if (data[1:0] != 2'd3) mode_by_xing.set(k + 1, data[1:0]);
        end else if (addr == ADDR_TRG_CFG) begin
          trg_cfg.set(raw + 1, data);
        end else if (addr == ADDR_ASM_CFG) begin
          asm_cfg.set(raw, data);
        end else if (addr == ADDR_EXT_CFG) begin
          ext_cfg.set(raw, data);
        end else if (addr == ADDR_CAL_CTRL) begin
          if (data[0] && !data[1])
            notes.push_back($sformatf("calibration with automatic load at raw cycle %0d, offsets follow cal_offset()", raw));
        end else if (addr >= ADDR_ERR_CNT && addr < ADDR_ERR_CNT + ERR_CNT_STRIDE * num_sectors) begin
          int sector;
          int field;
          sector = (addr - ADDR_ERR_CNT) / ERR_CNT_STRIDE;
          field  = ((addr - ADDR_ERR_CNT) % ERR_CNT_STRIDE) / 4;
          if (field == CNT_LATE) begin
            for (int s = 0; s < MAX_SECTORS; s++) e.clear_at[s][field] = raw;
          end else if (field < NUM_COUNTERS) begin
            e.clear_at[sector][field] = raw;
          end
        end else if (addr >= ADDR_CAL_OFS && addr < ADDR_CAL_OFS + CAL_OFS_STRIDE * num_sectors) begin
          int sector;
          int line;
          sector = (addr - ADDR_CAL_OFS) / CAL_OFS_STRIDE;
          line   = ((addr - ADDR_CAL_OFS) % CAL_OFS_STRIDE) / 4;
          if (line < NUM_LINES) begin
            int j;
            // the first crossing start after one of at least four cycles
            j = k + 1;
            while (j < e.xing_start.size() && e.xing_start[j] - e.xing_start[j-1] < 4) j++;
            if (j < e.xing_start.size()) offsets[sector*NUM_LINES+line].set(e.xing_start[j], data[5:0]);
          end
        end
      end
      for (int k = 0; k < e.xing_start.size(); k++) e.xing_mode.push_back(mode_by_xing.get(k));

      // deskew guard points, where an offset really changes
      for (int s = 0; s < num_sectors; s++) begin
        for (int l = 0; l < NUM_LINES; l++) begin
          dmp_timeline t;
          t = offsets[s*NUM_LINES+l];
          for (int i = 1; i < t.at.size(); i++) begin
            if (t.value[i] != t.value[i-1]) guard[s].push_back(t.at[i]);
          end
        end
        guard[s].sort();
      end

      // edges of every line
      for (int s = 0; s < num_sectors; s++) begin
        for (int l = 0; l < NUM_LINES; l++) begin
          extract_line(e, s, l, ext_cfg, offsets[s*NUM_LINES+l], ref_keys[s], data_keys[s],
                       stuck_start[s], stuck_end[s]);
        end
        data_keys[s].sort();
      end

      // word assembly
      for (int s = 0; s < num_sectors; s++) begin
        assemble_sector(e, s, asm_cfg, offsets[s*NUM_LINES], ref_keys[s], data_keys[s],
                        guard[s], stuck_start[s], stuck_end[s]);
      end

      build_output(e, trg_cfg);
    endfunction

    // -------------------------------------------------------------------------
    // Leading edges, stuck episodes, deskew and folding of one line
    // -------------------------------------------------------------------------
    local function void extract_line(dmp_model_epoch e, int s, int l, dmp_timeline ext_cfg,
                                     dmp_timeline offset, ref longint ref_keys[$],
                                     ref longint data_keys[$], ref longint stuck_start[$],
                                     ref longint stuck_end[$]);
      longint raw_bin[$];
      bit     raw_multi[$];
      longint keys[$];
      longint shift;
      longint limit;
      longint rise;
      longint episode_start;
      longint episode_end;
      int     depth;
      int     idx;

      idx           = s * NUM_LINES + l;
      shift         = 16 * e.release_cycle;
      limit         = 16 * e.end_raw;
      depth         = 0;
      rise          = 0;
      episode_start = FOREVER;
      episode_end   = FOREVER;

      for (int i = 0; i < pulse_events[idx].size(); i++) begin
        longint key;
        longint bin;
        key = pulse_events[idx][i];
        bin = (key >>> 1) - shift;
        if (key[0] == 1'b0) begin
          if (depth == 0) rise = bin;
          depth++;
        end else begin
          depth--;
          if (depth == 0) begin
            longint a;
            longint b;
            longint lo;
            longint hi;
            a  = rise;
            b  = bin;
            lo = (a < 0) ? 0 : a;
            hi = (b > limit) ? limit : b;
            if (hi > lo) begin
              longint first_high;
              longint last_high;

              // Bin -1 counts as high, so a line high at bin 0 has no edge.
              if (a >= 1) begin
                int unsigned min_width;
                longint      cycle;
                min_width = ext_cfg.get(a >>> 4) & 4'hF;
                if (min_width == 0) min_width = 1;
                cycle = a >>> 4;
                if (b - a >= min_width && !(cycle >= episode_start && cycle < episode_end)) begin
                  if (raw_bin.size() > 0 && (raw_bin[$] >>> 4) == cycle) raw_multi[$] = 1;
                  else begin
                    raw_bin.push_back(a);
                    raw_multi.push_back(0);
                  end
                end
              end

              // high cycles of this interval
              first_high = (lo + 15) >>> 4;
              last_high  = (hi >>> 4) - 1;
              if (last_high >= first_high) begin
                longint stuck_limit;
                stuck_limit = ext_cfg.get(first_high) >> 16;
                if (last_high - first_high + 1 >= stuck_limit + 1) begin
                  episode_start = first_high + stuck_limit + 1;
                  episode_end   = last_high + 2;
                  if (episode_start < e.end_raw) begin
                    stuck_start.push_back(episode_start);
                    stuck_end.push_back(episode_end);
                    void'(e.count_event(s, CNT_STUCK, episode_start, STUCK_TOL, 1));
                  end
                end
              end
            end
          end
        end
      end

      // deskew, then fold edges sharing a deskewed cycle into the earliest
      foreach (raw_bin[i]) begin
        longint o;
        o = offset.get(raw_bin[i] >>> 4);
        keys.push_back((raw_bin[i] + o) * 128 + o * 2 + raw_multi[i]);
      end
      keys.sort();
      begin
        longint folded[$];
        foreach (keys[i]) begin
          if (folded.size() > 0 && ((folded[$] >>> 7) >>> 4) == ((keys[i] >>> 7) >>> 4))
            folded[$] = folded[$] | 1;
          else folded.push_back(keys[i]);
        end
        foreach (folded[i]) begin
          if (l == 0) ref_keys.push_back(folded[i]);
          else data_keys.push_back((folded[i] >>> 7) * 64 + l * 2 + (folded[i] & 1));
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Word assembly and orphan groups of one sector
    // -------------------------------------------------------------------------
    local function void assemble_sector(dmp_model_epoch e, int s, dmp_timeline asm_cfg,
                                        dmp_timeline ref_offset,
                                        ref longint ref_keys[$], ref longint data_keys[$],
                                        ref longint guard[$], ref longint stuck_start[$],
                                        ref longint stuck_end[$]);
      longint stuck_lo[$];
      longint stuck_hi[$];
      longint bounds[$];
      longint refs[$];
      int     data_ptr;
      int     ref_ptr;
      longint group_start;

      // union of stuck episodes over the lines of the sector
      begin
        longint order[$];
        foreach (stuck_start[i]) order.push_back(stuck_start[i] * 1024 * 1024 + i);
        order.sort();
        foreach (order[k]) begin
          int i;
          i = order[k] % (1024 * 1024);
          if (stuck_hi.size() > 0 && stuck_start[i] <= stuck_hi[$]) begin
            if (stuck_end[i] > stuck_hi[$]) stuck_hi[$] = stuck_end[i];
          end else begin
            stuck_lo.push_back(stuck_start[i]);
            stuck_hi.push_back(stuck_end[i]);
          end
          bounds.push_back(stuck_start[i]);
          bounds.push_back(stuck_end[i]);
        end
        bounds.sort();
      end

      foreach (ref_keys[i]) refs.push_back(ref_keys[i] >>> 7);
      data_ptr = 0;
      foreach (ref_keys[i]) begin
        dmp_record_t rec;
        longint      r;
        longint      g;
        longint      cycle;
        int unsigned cfg;
        int          window;
        int          spread;
        int          merge_dist;
        bit [23:0]   lines;
        int          k;

        r          = refs[i];
        g          = r - ((ref_keys[i] >>> 1) & 63);
        cycle      = g >>> 4;
        cfg        = asm_cfg.get(cycle);
        window     = cfg & 4'hF;
        spread     = (cfg >> 4) & 4'hF;
        merge_dist = (cfg >> 8) & 6'h3F;
        lines      = 24'h1;
        rec.merged = ref_keys[i][0];

        // neighbouring references
        if (i > 0 && r - refs[i-1] < merge_dist) rec.merged = 1;
        if (i + 1 < refs.size() && refs[i+1] - r < merge_dist) rec.merged = 1;

        // data edges around the reference
        while (data_ptr < data_keys.size() && (data_keys[data_ptr] >>> 6) < r - 64) data_ptr++;
        for (int j = data_ptr; j < data_keys.size(); j++) begin
          longint d;
          longint distance;
          int     line;
          d = data_keys[j] >>> 6;
          if (d > r + merge_dist) break;
          distance = (d > r) ? d - r : r - d;
          line = (data_keys[j] >> 1) & 31;
          if (distance <= window) begin
            if (lines[line]) rec.merged = 1;
            lines[line] = 1;
            if (data_keys[j][0]) rec.merged = 1;
            if (distance > spread) rec.merged = 1;
          end else if (distance <= merge_dist) begin
            rec.merged = 1;
          end
        end

        // fields and error bits
        rec.sector    = s;
        rec.group     = lines[12:1];
        rec.pattern   = lines[20:13];
        rec.flag      = lines[23];
        rec.parity    = ((^lines[12:1]) ^ lines[21]) != 1'b1 || ((^lines[20:13]) ^ lines[23] ^ lines[22]) != 1'b0;
        rec.merged_dc = !rec.merged && (nearest_distance(guard, cycle) <= GUARD_TOL ||
                                        nearest_distance(guard, r >>> 4) <= GUARD_TOL);
        k             = last_at_or_before(stuck_lo, cycle);
        rec.stuck     = k >= 0 && cycle < stuck_hi[k];
        rec.stuck_dc  = nearest_distance(bounds, cycle) <= STUCK_TOL;
        rec.error     = rec.parity || rec.merged || (rec.stuck && !rec.stuck_dc);
        rec.error_dc  = !rec.error && (rec.merged_dc || rec.stuck_dc);

        // stamp from the raw bin of the reference edge
        k             = e.xing_of(cycle);
        rec.xing      = k;
        rec.fine      = (cycle - e.xing_start[k]) * 16 + (g & 15);
        rec.ref_time  = r;
        rec.ref_bin   = g;

        // a word at or behind the next crossing's deskewed start is late
        if (k + 1 < e.xing_start.size()) begin
          longint next_start;
          next_start = e.xing_start[k+1] * 16 + ref_offset.get(e.xing_start[k+1]);
          if (r >= next_start) begin
            void'(e.count_event(s, CNT_LOST, cycle + 4, COUNT_TOL, 1));
            continue;
          end
        end

        // counters
        if (rec.parity) void'(e.count_event(s, CNT_PARITY, cycle + 4, COUNT_TOL, 1));
        rec.merged_count = 0;
        if (rec.merged) rec.merged_count = e.count_event(s, CNT_MERGED, cycle + 4, COUNT_TOL, 1);
        else if (rec.merged_dc) begin
          rec.merged_count = e.count_event(s, CNT_MERGED, cycle + 4, COUNT_TOL, 0);
        end
        e.records.push_back(rec);
      end

      // orphan data edges and lost-word groups
      ref_ptr     = 0;
      group_start = -FOREVER;
      foreach (data_keys[j]) begin
        longint d;
        int     merge_dist;
        bit     orphan;
        d          = data_keys[j] >>> 6;
        merge_dist = (asm_cfg.get(d >>> 4) >> 8) & 6'h3F;
        while (ref_ptr < refs.size() && refs[ref_ptr] < d - 64) ref_ptr++;
        orphan = 1;
        for (int i = ref_ptr; i < refs.size() && refs[i] <= d + merge_dist; i++) begin
          if (refs[i] >= d - merge_dist) begin
            orphan = 0;
            break;
          end
        end
        if (orphan && d - group_start > merge_dist) begin
          group_start = d;
          void'(e.count_event(s, CNT_LOST, (d >>> 4) + 4, COUNT_TOL, 1));
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Output in crossing order, stream crossings and served triggers
    // -------------------------------------------------------------------------
    local function void push_header(dmp_model_epoch e, int kind, longint xing, int unsigned bcid,
                                    int unsigned id, int unsigned win_idx);
      dmp_exp_word_t hdr;
      hdr.word   = {2'(kind), 12'(bcid), 8'(id), 2'(win_idx), 8'd0};
      hdr.care   = ~((32'd1 << BIT_DROP) | (32'd1 << BIT_TRIG_LOST));
      hdr.ctrl   = 1;
      hdr.xing   = xing;
      hdr.record = -1;
      hdr.trig   = e.cur_trig;
      e.group_word.push_back(e.words.size());
      e.words.push_back(hdr);
    endfunction

    local function void push_records(dmp_model_epoch e, longint xing, ref int by_xing[longint][$]);
      int list[$];
      if (!by_xing.exists(xing)) return;
      list = by_xing[xing];
      foreach (list[i]) begin
        dmp_exp_word_t w;
        dmp_record_t   r;
        r        = e.records[list[i]];
        w.word   = {2'(r.sector), 12'(r.group), 8'(r.pattern), r.flag, 8'(r.fine), r.error};
        w.care   = r.error_dc ? 32'hFFFF_FFFE : 32'hFFFF_FFFF;
        w.ctrl   = 0;
        w.xing   = xing;
        w.record = list[i];
        w.trig   = e.cur_trig;
        e.words.push_back(w);
        e.num_stream_records++;
      end
    endfunction

    local function void build_output(dmp_model_epoch e, dmp_timeline trg_cfg);
      int     ordered[MAX_SECTORS][$];
      int     by_xing[longint][$];
      int     next_trigger;
      longint serve_bound[$];
      longint leave_after[$];

      // records of each sector by crossing, then reference time
      foreach (e.records[i]) ordered[e.records[i].sector].push_back(i);
      for (int s = 0; s < num_sectors; s++) begin
        bit sorted;
        sorted = 1;
        for (int i = 1; i < ordered[s].size(); i++) begin
          if (e.records[ordered[s][i]].xing < e.records[ordered[s][i-1]].xing) sorted = 0;
        end
        if (!sorted) begin
          longint keys[$];
          int     by_key[longint];
          for (int i = 0; i < ordered[s].size(); i++) begin
            longint key;
            key = (e.records[ordered[s][i]].xing << 40) + e.records[ordered[s][i]].ref_time;
            keys.push_back(key);
            by_key[key] = ordered[s][i];
          end
          keys.sort();
          foreach (keys[i]) ordered[s][i] = by_key[keys[i]];
        end
        for (int i = 0; i < ordered[s].size(); i++) by_xing[e.records[ordered[s][i]].xing].push_back(ordered[s][i]);
      end

      // first crossing out of triggered mode after each crossing
      begin
        longint leave;
        leave = -1;
        for (int k = e.xing_mode.size() - 1; k >= 0; k--) begin
          leave_after.push_front(leave);
          if (e.xing_mode[k] != MODE_TRIGGERED) leave = k;
        end
      end

      // A stream crossing goes out after it closes, and a trigger is served
      // in its own crossing, so both are walked by crossing.
      e.num_stream_records = 0;
      next_trigger         = 0;
      for (int k = 0; k + 1 < e.xing_start.size(); k++) begin
        if (e.xing_start[k+1] > e.end_raw) break;
        if (e.xing_mode[k] == MODE_STREAM && by_xing.exists(k)) begin
          push_header(e, HDR_CROSSING, k, e.xing_bcid[k], 0, 0);
          push_records(e, k, by_xing);
        end

        while (next_trigger < triggers.size()) begin
          longint          raw;
          int unsigned     cfg;
          longint          latency;
          int              window;
          longint          first;
          longint          last;
          bit              freed;
          int              waiting;
          dmp_trig_group_t group;
          raw = triggers[next_trigger].cycle - e.release_cycle;
          if (raw >= e.xing_start[k+1]) break;
          next_trigger++;
          if (raw < 0 || e.xing_mode[k] != MODE_TRIGGERED) continue;

          cfg     = trg_cfg.get(raw);
          latency = cfg & 10'h3FF;
          window  = (cfg >> 16) & 3'h7;
          first   = k - latency;
          last    = first + window - 1;

          // A trigger is served once its last window crossing has closed, so
          // triggers whose windows are still open are surely queued.
          waiting = 0;
          foreach (serve_bound[i]) if (serve_bound[i] > raw) waiting++;
          if (waiting >= TRIG_QUEUE_DEPTH) begin
            e.lost_triggers.push_back(triggers[next_trigger-1].cycle);
            for (int s = 0; s < num_sectors; s++) void'(e.count_event(s, CNT_LATE, raw, COUNT_TOL, 1));
            continue;
          end
          begin
            longint bound;
            bound = (last + 1 < e.xing_start.size()) ? e.xing_start[last+1] : FOREVER;
            if (serve_bound.size() > 0 && serve_bound[$] > bound) bound = serve_bound[$];
            serve_bound.push_back(bound);
          end

          freed = first < 0;
          for (int c = 0; c < window && !freed; c++) begin
            if (e.xing_mode[first+c] != MODE_TRIGGERED) freed = 1;
          end
          if (!freed) freed = freed_before(e, trg_cfg, first, k);

          e.cur_trig        = e.trig_groups.size();
          group.first_word  = e.words.size();
          group.id          = triggers[next_trigger-1].id;
          group.bcid        = e.xing_bcid[k];
          group.timeout     = freed;
          group.evict_cycle = (first >= 0 && first + index_depth - 7 < e.xing_start.size()) ?
                              e.release_cycle + e.xing_start[first+index_depth-7] : FOREVER;
          group.arrival     = raw;
          group.first_xing  = first;
          group.window      = window;
          group.leave_xing  = leave_after[k];
          if (freed) begin
            push_header(e, HDR_TIMEOUT, k, e.xing_bcid[k], triggers[next_trigger-1].id, 0);
            for (int s = 0; s < num_sectors; s++) void'(e.count_event(s, CNT_LATE, raw, COUNT_TOL, 1));
          end else begin
            for (int c = 0; c < window; c++) begin
              push_header(e, HDR_TRIGGER, first + c, e.xing_bcid[first+c], triggers[next_trigger-1].id, c);
              push_records(e, first + c, by_xing);
            end
          end
          group.end_word = e.words.size();
          e.trig_groups.push_back(group);
          e.cur_trig = -1;
        end
      end

      ring_overflow(e, trg_cfg, by_xing);
    endfunction

    // Crossing `first` was freed before a trigger of crossing k if a crossing
    // closed before k reached first + LATENCY + WINDOW - 1 under the TRG_CFG
    // of its close. Closes within the trigger's own crossing are left out.
    local function bit freed_before(dmp_model_epoch e, dmp_timeline trg_cfg, longint first, longint k);
      for (longint c = first; c <= k - 2; c++) begin
        int unsigned cfg;
        cfg = trg_cfg.get(e.xing_start[c+1]);
        if (c >= first + (cfg & 10'h3FF) + ((cfg >> 16) & 3'h7) - 1) return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Ring occupancy in triggered mode
    // -------------------------------------------------------------------------
    // Crossing c is freed when crossing c + LATENCY + WINDOW - 1 closes, which
    // is when the start marker of the next crossing passes the hold, just
    // ahead of its first record. The low count frees there, and the high
    // count FREE_LAG_RECORDS records later. Records of other modes never stay
    // in the ring.
    local function void ring_overflow(dmp_model_epoch e, dmp_timeline trg_cfg, ref int by_xing[longint][$]);
      dmp_ring_hold_t no_holds[$];

      // kept for held_ring_drops
      e.ring_trg_cfg = trg_cfg;
      for (int k = 0; k + 1 < e.xing_start.size(); k++) begin
        if (!by_xing.exists(k)) continue;
        for (int i = 0; i < by_xing[k].size(); i++)
          e.ring_records[e.records[by_xing[k][i]].sector].push_back(by_xing[k][i]);
      end

      for (int s = 0; s < num_sectors; s++) begin
        longint stored[longint];
        longint used;
        longint oldest;
        longint dropped;
        used    = 0;
        oldest  = 0;
        dropped = 0;
        for (int k = 0; k + 1 < e.xing_start.size(); k++) begin
          int unsigned cfg;
          longint      keep_from;
          if (e.xing_mode[k] != MODE_TRIGGERED) begin
            free_ring(stored, used, oldest, k);
            oldest = k + 1;
            continue;
          end
          cfg       = trg_cfg.get(e.xing_start[k]);
          keep_from = k - (cfg & 10'h3FF) - ((cfg >> 16) & 3'h7) + 1;
          free_ring(stored, used, oldest, keep_from);
          stored[k] = 0;
          if (by_xing.exists(k)) begin
            for (int i = 0; i < by_xing[k].size(); i++) begin
              if (e.records[by_xing[k][i]].sector != s) continue;
              if (used >= ring_depth) dropped++;
              else begin
                used++;
                stored[k]++;
              end
            end
          end
        end
        e.ring_drop_lo[s] = dropped;
        e.ring_drop_hi[s] = held_ring_drops(e, s, no_holds);
      end
      e.num_triggered_xings = 0;
      for (int k = 0; k + 1 < e.xing_start.size(); k++)
        if (e.xing_mode[k] == MODE_TRIGGERED) e.num_triggered_xings++;
    endfunction

    // frees the crossings before limit, oldest first
    local function void free_ring(ref longint stored[longint], ref longint used, ref longint oldest,
                                  input longint limit);
      while (oldest < limit) begin
        if (stored.exists(oldest)) used -= stored[oldest];
        oldest++;
      end
    endfunction

    // Ring drops of one sector with every free FREE_LAG_RECORDS records
    // behind its rule, and with triggers holding the ring, each from its
    // arrival until the cycle given. While a hold lasts no crossing up to the
    // end of its window is freed, because a readout stalled by the serializer
    // keeps its records and its read requests go ahead of frees. The end of
    // a hold frees with the same lag. Cycles are raw cycles of the epoch.
    function longint held_ring_drops(dmp_model_epoch e, int s, ref dmp_ring_hold_t holds[$]);
      longint stored[longint];
      longint arrival[$];
      int     released[$];
      int     list[$];
      longint rule_keep[$];
      int     rule_count[$];
      longint used;
      longint oldest;
      longint dropped;
      longint keep;
      int     next;

      // arrival cycles, made monotonic for the search
      list = e.ring_records[s];
      foreach (list[i]) begin
        longint cycle;
        cycle = e.records[list[i]].ref_bin >>> 4;
        if (i > 0 && cycle < arrival[i-1]) cycle = arrival[i-1];
        arrival.push_back(cycle);
      end
      foreach (holds[h]) released.push_back(last_at_or_before(arrival, holds[h].end_cycle) + 1 + FREE_LAG_RECORDS);

      used    = 0;
      oldest  = 0;
      dropped = 0;
      keep    = 0;
      next    = 0;
      for (int k = 0; k + 1 < e.xing_start.size(); k++) begin
        int unsigned cfg;
        longint      keep_from;
        if (e.xing_mode[k] != MODE_TRIGGERED) begin
          free_ring(stored, used, oldest, k);
          oldest = k + 1;
          keep   = oldest;
          rule_keep.delete();
          rule_count.delete();
          while (next < list.size() && e.records[list[next]].xing <= k) next++;
          continue;
        end

        // the close of crossing k - 1 meets the rule
        cfg       = e.ring_trg_cfg.get(e.xing_start[k]);
        keep_from = longint'(k) - longint'(cfg & 10'h3FF) - longint'((cfg >> 16) & 3'h7) + 1;
        rule_keep.push_back(keep_from);
        rule_count.push_back(next);

        while (next < list.size() && e.records[list[next]].xing <= k) begin
          while (rule_keep.size() > 0 && next - rule_count[0] >= FREE_LAG_RECORDS) begin
            if (rule_keep[0] > keep) keep = rule_keep[0];
            void'(rule_keep.pop_front());
            void'(rule_count.pop_front());
          end
          while (oldest < keep) begin
            bit held;
            held = 0;
            foreach (holds[h]) begin
              if (oldest <= holds[h].last_xing && arrival[next] >= holds[h].start_cycle && next < released[h]) begin
                held = 1;
                break;
              end
            end
            if (held) break;
            if (stored.exists(oldest)) used -= stored[oldest];
            oldest++;
          end
          if (used >= ring_depth) dropped++;
          else begin
            used++;
            if (stored.exists(k)) stored[k]++;
            else stored[k] = 1;
          end
          next++;
        end
      end
      return dropped;
    endfunction

    // -------------------------------------------------------------------------
    // Queries
    // -------------------------------------------------------------------------
    function int epoch_of(longint cycle);
      int found;
      found = -1;
      foreach (epochs[i]) begin
        if (epochs[i].release_cycle <= cycle) found = i;
      end
      return found;
    endfunction

    function int num_records();
      int n;
      n = 0;
      foreach (epochs[i]) n += epochs[i].records.size();
      return n;
    endfunction
  endclass

  // ===========================================================================
  // Hook for matched records
  // ===========================================================================
  virtual class dmp_timing_sink;
    pure virtual function void put(dmp_timing_t t);
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  class dmp_scoreboard;
    dmp_ref_model   model;
    dmp_timing_sink timing_sink;
    dmp_timing_t    timing[$];
    bit             lossy;
    dmp_dut_word_t  dut_words[$];
    longint         dut_count[int];
    int             evicted_xings[$];
    longint         drop_cycles[$];
    longint         header_cycles[$];

    // results
    int             errors;
    int             words_compared;
    int             records_matched;
    int             headers_matched;
    longint         missing[MAX_SECTORS];
    bit             missed[longint];
    longint         merged_fixed_lo;
    longint         merged_fixed_hi;
    longint         late_adjust;
    longint         timeout_headers;
    longint         trig_lost_flags;
    int             alt_outcome[int];
    longint         group_seen[int];
    longint         group_start[int];
    longint         full_lost[$];
    longint         stall_from[$];
    longint         stall_until[$];
    longint         held_drops[MAX_SECTORS];
    int             require_timeout_ids[$];
    string          reports[$];

    function new(dmp_ref_model model);
      this.model  = model;
      lossy       = 0;
      timing_sink = null;
    endfunction

    function void set_lossy(bit lossy);
      this.lossy = lossy;
    endfunction

    function void set_timing_sink(dmp_timing_sink sink);
      timing_sink = sink;
    endfunction

    // the last trigger with this ID must end with a timeout header
    function void require_timeout(int unsigned id);
      require_timeout_ids.push_back(id);
    endfunction

    function void dut_word(longint cycle, int unsigned word, bit ctrl);
      dmp_dut_word_t w;
      if (ctrl && word == 0) return;
      w.cycle = cycle;
      w.word  = word;
      w.ctrl  = ctrl;
      if (ctrl && word[31:30] == HDR_TIMEOUT) timeout_headers++;
      if (ctrl && word[BIT_TRIG_LOST]) trig_lost_flags++;
      dut_words.push_back(w);
    endfunction

    function void dut_counter(int sector, int field, int unsigned value);
      dut_count[sector * 8 + field] = value;
    endfunction

    // i_ready held low by the test, in cycle order
    function void add_stall(longint from_cycle, longint cycles);
      stall_from.push_back(from_cycle);
      stall_until.push_back(from_cycle + cycles);
    endfunction

    // Cycle by which the output has flowed for `cycles` cycles since `at`,
    // leaving out the stalls. Words formed before an event leave after it
    // for that long.
    function longint flow_after(longint at, longint cycles);
      longint t;
      t = at;
      foreach (stall_from[k]) begin
        if (stall_until[k] <= t) continue;
        if (stall_from[k] >= t + cycles) break;
        if (stall_from[k] > t) cycles -= stall_from[k] - t;
        t = stall_until[k];
      end
      return t + cycles;
    endfunction

    // -------------------------------------------------------------------------
    // Error log
    // -------------------------------------------------------------------------
    local function void fail(string what);
      errors++;
      if (reports.size() < MAX_REPORTED) reports.push_back(what);
    endfunction

    local function string show_expected(dmp_model_epoch e, int i);
      string text;
      text = decode_word(e.words[i].word, e.words[i].ctrl);
      if (e.words[i].record >= 0) begin
        dmp_record_t r;
        r = e.records[e.words[i].record];
        text = {text, $sformatf(" (crossing %0d, raw bin %0d", r.xing, r.ref_bin)};
        if (r.parity) text = {text, ", parity"};
        if (r.merged) text = {text, ", merged"};
        if (r.stuck) text = {text, ", stuck"};
        if (r.error_dc) text = {text, ", error bit free"};
        text = {text, ")"};
      end else begin
        text = {text, $sformatf(" (crossing %0d)", e.words[i].xing)};
      end
      return text;
    endfunction

    local function bit same(dmp_exp_word_t x, bit [31:0] care, dmp_dut_word_t w);
      return x.ctrl == w.ctrl && ((x.word ^ w.word) & care) == 0;
    endfunction

    // a type 3 header for a trigger expected to be read out
    local function bit is_timeout_of(dmp_trig_group_t g, dmp_dut_word_t w);
      return !g.timeout && w.ctrl && w.word[31:30] == HDR_TIMEOUT && w.word[17:10] == g.id[7:0] &&
             w.word[29:18] == g.bcid[11:0];
    endfunction

    // -------------------------------------------------------------------------
    // Lost triggers against TRIG_LOST
    // -------------------------------------------------------------------------
    // Each lost trigger is flagged on a header leaving after it and no later
    // than the first header that leaves TRIG_TOL cycles after it, not
    // counting stalled cycles. A flag covers every loss since the flag before.
    local function void check_trig_lost(dmp_model_epoch e, ref dmp_dut_word_t seen[$]);
      longint hdr_cycle[$];
      bit     hdr_flag[$];
      int     next_loss;
      longint lost[$];
      lost = e.lost_triggers;
      foreach (full_lost[k]) lost.push_back(full_lost[k]);
      lost.sort();
      foreach (seen[j]) begin
        if (!seen[j].ctrl) continue;
        hdr_cycle.push_back(seen[j].cycle);
        hdr_flag.push_back(seen[j].word[BIT_TRIG_LOST]);
      end
      next_loss = 0;
      foreach (hdr_cycle[h]) begin
        int covered;
        if (!hdr_flag[h]) continue;
        covered = 0;
        while (next_loss < lost.size() && lost[next_loss] <= hdr_cycle[h]) begin
          longint due;
          due = FOREVER;
          foreach (hdr_cycle[k]) begin
            if (hdr_cycle[k] >= flow_after(lost[next_loss], TRIG_TOL)) begin
              due = hdr_cycle[k];
              break;
            end
          end
          if (hdr_cycle[h] > due)
            fail($sformatf("cycle %0d: TRIG_LOST for the trigger lost in cycle %0d comes after the header of cycle %0d",
                           hdr_cycle[h], lost[next_loss], due));
          next_loss++;
          covered++;
        end
        if (covered == 0) fail($sformatf("cycle %0d: TRIG_LOST set with no trigger lost since the flag before", hdr_cycle[h]));
      end
      for (; next_loss < lost.size(); next_loss++)
        fail($sformatf("trigger lost in cycle %0d is never flagged with TRIG_LOST", lost[next_loss]));
    endfunction

    // -------------------------------------------------------------------------
    // Matched words
    // -------------------------------------------------------------------------
    local function void matched(dmp_model_epoch e, int i, dmp_dut_word_t w);
      dmp_record_t r;
      dmp_timing_t t;
      words_compared++;
      if (e.words[i].record < 0) begin
        headers_matched++;
        return;
      end
      records_matched++;
      r = e.records[e.words[i].record];

      // a guard-tolerant merged bit is settled by the word seen
      if (e.final_epoch && r.merged_dc && r.merged_count == 1) begin
        if (!w.word[0]) merged_fixed_hi++;
        else if (!r.parity && !r.stuck && !r.stuck_dc) merged_fixed_lo++;
      end

      t.epoch            = e.index;
      t.sector           = w.word[31:30];
      t.group            = w.word[29:18];
      t.pattern          = w.word[17:10];
      t.flag             = w.word[9];
      t.fine             = w.word[8:1];
      t.xing             = r.xing;
      t.seq              = r.xing & 16'hFFFF;
      t.bcid             = e.xing_bcid[r.xing];
      t.xing_start_cycle = e.release_cycle + e.xing_start[r.xing];
      t.tb_bin           = 16 * t.xing_start_cycle + t.fine;
      timing.push_back(t);
      if (timing_sink != null) timing_sink.put(t);
    endfunction

    // -------------------------------------------------------------------------
    // Exact order, with resynchronisation after a mismatch
    // -------------------------------------------------------------------------
    // The first word of a trigger that arrived before a change out of
    // triggered mode. It may still have been queued when the output side
    // finished crossing c0 - 1.
    local function bit queued_at_change(dmp_model_epoch e, int i);
      int t;
      t = e.words[i].trig;
      return t >= 0 && i == e.trig_groups[t].first_word && e.trig_groups[t].leave_xing >= 0;
    endfunction

    local function void discard_trigger(dmp_model_epoch e, int t, ref longint discarding);
      alt_outcome[(e.index << 20) + t] = TRIG_DISCARDED;
      late_adjust++;
      discarding = e.trig_groups[t].leave_xing;
    endfunction

    // The queue holds triggers until they are served, which the output can
    // delay without a bound the datasheet gives. A trigger may therefore find
    // the queue full when 16 earlier triggers had sent no word by its arrival.
    local function bit may_find_full(dmp_model_epoch e, int t);
      longint arrival;
      int     waiting;
      arrival = e.release_cycle + e.trig_groups[t].arrival;
      waiting = 0;
      for (int g = 0; g < t; g++) begin
        int key;
        key = (e.index << 20) + g;
        if (alt_outcome.exists(key) && alt_outcome[key] == TRIG_FULL) continue;
        if (!group_start.exists(key) || group_start[key] > arrival) waiting++;
      end
      return waiting >= TRIG_QUEUE_DEPTH;
    endfunction

    // A trigger that sent no word: discarded at a mode change or lost on a
    // full queue, where either is possible.
    local function bit unsent_trigger(dmp_model_epoch e, int i, ref longint discarding);
      int t;
      t = e.words[i].trig;
      if (queued_at_change(e, i)) begin
        discard_trigger(e, t, discarding);
        return 1;
      end
      if (t >= 0 && i == e.trig_groups[t].first_word && may_find_full(e, t)) begin
        alt_outcome[(e.index << 20) + t] = TRIG_FULL;
        late_adjust++;
        full_lost.push_back(e.release_cycle + e.trig_groups[t].arrival);
        return 1;
      end
      return 0;
    endfunction

    local function void compare_exact(dmp_model_epoch e, ref dmp_dut_word_t seen[$]);
      int     i;
      int     j;
      longint lost;
      longint discarding;
      i           = 0;
      j           = 0;
      lost        = 0;
      late_adjust = 0;
      discarding  = -1;
      full_lost.delete();
      while (i < e.words.size() && j < seen.size()) begin
        int skip;

        // Triggers are served in arrival order, so those discarded at a
        // mode change are the last ones before it.
        if (e.words[i].trig >= 0 && i == e.trig_groups[e.words[i].trig].first_word) begin
          dmp_trig_group_t g;
          bit              sent;
          g    = e.trig_groups[e.words[i].trig];
          sent = same(e.words[i], e.words[i].care, seen[j]) || is_timeout_of(g, seen[j]);
          if (sent) group_start[(e.index << 20) + e.words[i].trig] = seen[j].cycle;
          if (sent && g.leave_xing >= 0 && discarding == g.leave_xing)
            fail($sformatf("cycle %0d: trigger %0d sent after an earlier trigger was discarded at the change in crossing %0d",
                           seen[j].cycle, g.id, g.leave_xing));
          if (!sent && unsent_trigger(e, i, discarding)) begin
            i = g.end_word;
            continue;
          end
        end

        // eviction of a waiting trigger's window, or of a readout under way
        if (e.words[i].trig >= 0 && is_timeout_of(e.trig_groups[e.words[i].trig], seen[j])) begin
          dmp_trig_group_t g;
          g = e.trig_groups[e.words[i].trig];
          if (seen[j].cycle < g.evict_cycle - EVICT_TOL)
            fail($sformatf("cycle %0d: timeout for trigger %0d before its window could be evicted (cycle %0d)",
                           seen[j].cycle, g.id, g.evict_cycle));
          alt_outcome[(e.index << 20) + e.words[i].trig] = (i > g.first_word) ? TRIG_PARTIAL : TRIG_TIMEOUT;
          late_adjust++;
          words_compared++;
          headers_matched++;
          i = g.end_word;
          j++;
          continue;
        end

        if (same(e.words[i], e.words[i].care, seen[j])) begin
          if (seen[j].ctrl && seen[j].word[BIT_DROP] && lost == 0)
            fail($sformatf("cycle %0d: DROP set with nothing dropped: %s", seen[j].cycle,
                           decode_word(seen[j].word, 1)));
          matched(e, i, seen[j]);
          i++;
          j++;
          continue;
        end

        // words missing from the output
        skip = 0;
        for (int d = 1; d <= RESYNC_DEPTH && i + d < e.words.size(); d++) begin
          if (same(e.words[i+d], e.words[i+d].care, seen[j])) begin
            skip = d;
            break;
          end
        end
        if (skip > 0) begin
          for (int d = 0; d < skip; d++) begin
            fail($sformatf("cycle %0d: missing %s", seen[j].cycle, show_expected(e, i + d)));
            if (e.words[i+d].record >= 0) lost++;
          end
          i += skip;
          continue;
        end

        // words the model does not expect
        for (int d = 1; d <= RESYNC_DEPTH && j + d < seen.size(); d++) begin
          if (same(e.words[i], e.words[i].care, seen[j+d])) begin
            skip = d;
            break;
          end
        end
        if (skip > 0) begin
          for (int d = 0; d < skip; d++)
            fail($sformatf("cycle %0d: unexpected %s", seen[j+d].cycle, decode_word(seen[j+d].word, seen[j+d].ctrl)));
          j += skip;
          continue;
        end

        fail($sformatf("cycle %0d: expected %s, seen %s", seen[j].cycle, show_expected(e, i),
                       decode_word(seen[j].word, seen[j].ctrl)));
        i++;
        j++;
      end

      while (i < e.words.size() && e.words[i].trig >= 0 && unsent_trigger(e, i, discarding))
        i = e.trig_groups[e.words[i].trig].end_word;

      // A reset cuts the output of an earlier epoch short, so only its prefix is checked.
      if (e.final_epoch) begin
        int left;
        left = e.words.size() - i;
        if (left > 0) fail($sformatf("%0d expected words never sent, first %s", left, show_expected(e, i)));
        errors += (left > 1) ? left - 1 : 0;
      end
      for (; j < seen.size(); j++)
        fail($sformatf("cycle %0d: unexpected %s", seen[j].cycle, decode_word(seen[j].word, seen[j].ctrl)));
    endfunction

    // -------------------------------------------------------------------------
    // Lossy order: records of each crossing form an in-order subsequence
    // -------------------------------------------------------------------------
    // A record shared by overlapping trigger windows is counted once.
    local function void note_missing(dmp_model_epoch e, int i);
      longint key;
      key = (longint'(e.index) << 32) + e.words[i].record;
      if (missed.exists(key)) return;
      missed[key] = 1;
      missing[e.records[e.words[i].record].sector]++;
    endfunction

    // Eviction of crossing x happens when the sector closes crossing
    // x + INDEX_DEPTH - 8, shortly after that crossing's successor starts.
    local function longint evict_cycle(dmp_model_epoch e, int x);
      int k;
      k = x + model.index_depth - 7;
      if (k >= e.xing_start.size()) return FOREVER;
      return e.release_cycle + e.xing_start[k];
    endfunction

    // close_cycle is the cycle of the header that follows the crossing. Loss
    // without OVERFLOW is eviction, so it cannot come before the eviction.
    local function void close_group(dmp_model_epoch e, int x, int next_record, bit overflow,
                                    bit has_header, longint close_cycle, int skipped, bit full_around,
                                    ref longint lost);
      int last;
      int dropped;
      last    = (x + 1 < e.group_word.size()) ? e.group_word[x+1] : e.words.size();
      dropped = skipped;
      for (int i = next_record; i < last; i++) begin
        note_missing(e, i);
        dropped++;
      end
      lost += dropped - skipped;
      if (has_header && overflow && dropped == 0)
        fail($sformatf("crossing %0d: OVERFLOW set but every record was sent", e.words[e.group_word[x]].xing));
      if (dropped > 0 && !(has_header && overflow)) begin
        if (close_cycle + DROP_TOL < evict_cycle(e, int'(e.words[e.group_word[x]].xing)))
          fail($sformatf("cycle %0d: crossing %0d lost %0d records to a full ring, but %s", close_cycle,
                         e.words[e.group_word[x]].xing, dropped,
                         has_header ? "its header has no OVERFLOW" : "sent no header with OVERFLOW"));
        // An evicted crossing whose records all went to a full ring had
        // nothing unsent, so it owes no DROP.
        if (!(full_around && !has_header)) evicted_xings.push_back(e.words[e.group_word[x]].xing);
      end
    endfunction

    local function void compare_lossy(dmp_model_epoch e, ref dmp_dut_word_t seen[$]);
      bit [31:0] header_care;
      int        next_group;
      int        group;
      int        next_record;
      bit        overflow;
      longint    lost;
      int        skipped;

      skipped            = 0;
      full_lost.delete();
      header_care        = ~((32'd1 << BIT_DROP) | (32'd1 << BIT_OVERFLOW) | (32'd1 << BIT_TRIG_LOST));
      late_adjust        = 0;
      evicted_xings.delete();
      drop_cycles.delete();
      header_cycles.delete();
      next_group         = 0;
      group              = -1;
      next_record        = 0;
      overflow           = 0;
      lost               = 0;

      foreach (seen[j]) begin
        if (seen[j].ctrl) begin
          int found;
          int trig;

          // a timeout in place of a readout, or ending one under way
          trig = -1;
          if (seen[j].word[31:30] == HDR_TIMEOUT) begin
            for (int x = next_group; x < e.group_word.size() && trig < 0; x++) begin
              int t;
              t = e.words[e.group_word[x]].trig;
              if (t >= 0 && is_timeout_of(e.trig_groups[t], seen[j])) begin
                trig  = t;
                found = x;
              end
            end
          end
          if (trig >= 0) begin
            dmp_trig_group_t g;
            g = e.trig_groups[trig];
            if (seen[j].cycle < g.evict_cycle - EVICT_TOL)
              fail($sformatf("cycle %0d: timeout for trigger %0d before its window could be evicted (cycle %0d)",
                             seen[j].cycle, g.id, g.evict_cycle));
            if (group >= 0) close_group(e, group, next_record, overflow, 1, seen[j].cycle, skipped, 0, lost);
            for (int x = next_group; x < found; x++)
              close_group(e, x, e.group_word[x] + 1, 0, 0, seen[j].cycle, 0, 0, lost);
            skipped = 0;
            alt_outcome[(e.index << 20) + trig] =
              (group >= 0 && e.words[e.group_word[group]].trig == trig) ? TRIG_PARTIAL : TRIG_TIMEOUT;
            group_seen[(e.index << 20) + trig] = seen[j].cycle;
            late_adjust++;
            words_compared++;
            headers_matched++;
            header_cycles.push_back(seen[j].cycle);
            if (seen[j].word[BIT_DROP]) drop_cycles.push_back(seen[j].cycle);

            // the trigger's remaining records are discarded, not dropped
            next_group = found;
            while (next_group < e.group_word.size() && e.group_word[next_group] < g.end_word) next_group++;
            group = -1;
            continue;
          end

          found = -1;
          for (int x = next_group; x < e.group_word.size(); x++) begin
            if (same(e.words[e.group_word[x]], header_care, seen[j])) begin
              found = x;
              break;
            end
          end
          if (found < 0) begin
            fail($sformatf("cycle %0d: header of no expected crossing %s", seen[j].cycle,
                           decode_word(seen[j].word, 1)));
            continue;
          end

          // close the open crossing and those skipped without a header
          if (group >= 0) close_group(e, group, next_record, overflow, 1, seen[j].cycle, skipped, 0, lost);
          for (int x = next_group; x < found; x++)
            close_group(e, x, e.group_word[x] + 1, 0, 0, seen[j].cycle, 0,
                        group >= 0 && overflow && seen[j].word[BIT_OVERFLOW], lost);
          skipped = 0;

          header_cycles.push_back(seen[j].cycle);
          if (seen[j].word[BIT_DROP]) drop_cycles.push_back(seen[j].cycle);
          group       = found;
          next_group  = found + 1;
          next_record = e.group_word[found] + 1;
          overflow    = seen[j].word[BIT_OVERFLOW];
          matched(e, e.group_word[found], seen[j]);
          trig        = e.words[e.group_word[found]].trig;
          if (trig >= 0) group_seen[(e.index << 20) + trig] = seen[j].cycle;
        end else begin
          int last;
          int found;
          if (group < 0) begin
            fail($sformatf("cycle %0d: record before any header %s", seen[j].cycle, decode_word(seen[j].word, 0)));
            continue;
          end
          last  = (group + 1 < e.group_word.size()) ? e.group_word[group+1] : e.words.size();
          found = -1;
          for (int i = next_record; i < last; i++) begin
            if (same(e.words[i], e.words[i].care, seen[j])) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            fail($sformatf("cycle %0d: record not expected here (invented, repeated or out of order) %s",
                           seen[j].cycle, decode_word(seen[j].word, 0)));
            continue;
          end
          for (int i = next_record; i < found; i++) begin
            note_missing(e, i);
            lost++;
            skipped++;
          end
          next_record = found + 1;
          matched(e, found, seen[j]);
          if (e.words[found].trig >= 0) group_seen[(e.index << 20) + e.words[found].trig] = seen[j].cycle;
        end
      end

      if (group >= 0) close_group(e, group, next_record, overflow, 1, FOREVER, skipped, 0, lost);
      if (e.final_epoch) begin
        for (int x = next_group; x < e.group_word.size(); x++)
          close_group(e, x, e.group_word[x] + 1, 0, 0, FOREVER, 0, 0, lost);
      end

      // DROP goes on the next header to leave after an eviction, which can
      // come before the evicted crossings in output order
      foreach (drop_cycles[i]) begin
        bit justified;
        justified = 0;
        foreach (evicted_xings[k]) if (evict_cycle(e, evicted_xings[k]) <= drop_cycles[i] + DROP_TOL) justified = 1;
        if (!justified) fail($sformatf("cycle %0d: DROP set with no eviction loss before it", drop_cycles[i]));
      end
      foreach (evicted_xings[k]) begin
        bit later_header;
        bit flagged;
        later_header = 0;
        flagged      = 0;
        foreach (header_cycles[i]) if (header_cycles[i] >= evict_cycle(e, evicted_xings[k]) + DROP_TOL) later_header = 1;
        foreach (drop_cycles[i]) if (drop_cycles[i] >= evict_cycle(e, evicted_xings[k]) - DROP_TOL) flagged = 1;
        if (header_cycles.size() == 0 || evict_cycle(e, evicted_xings[k]) > header_cycles[$] + DROP_TOL)
          fail($sformatf("crossing %0d lost records without OVERFLOW before it could be evicted", evicted_xings[k]));
        else if (later_header && !flagged)
          fail($sformatf("crossing %0d lost records unsent, but no later header carries DROP", evicted_xings[k]));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Counters of the last epoch
    // -------------------------------------------------------------------------
    local function void compare_counters(dmp_model_epoch e, ref int checked);
      checked = 0;
      foreach (dut_count[key]) begin
        int     sector;
        int     field;
        longint lo;
        longint hi;
        sector = key / 8;
        field  = key % 8;
        if (sector >= model.num_sectors || field >= NUM_COUNTERS) begin
          fail($sformatf("counter [%0d][%0d] read outside the build", sector, field));
          continue;
        end
        lo = e.count_lo[sector][field];
        hi = e.count_hi[sector][field];
        if (field == CNT_MERGED) begin
          lo += merged_fixed_lo;
          hi -= merged_fixed_hi;
        end
        if (field == CNT_OVERFLOW) begin
          lo = missing[sector];
          hi = missing[sector];
          if (lossy && e.num_triggered_xings > 0) begin
            // records of crossings no trigger asked for are counted too
            if (e.ring_drop_lo[sector] > lo) lo = e.ring_drop_lo[sector];
            hi = e.ring_drop_hi[sector];
            if (held_drops[sector] > hi) hi = held_drops[sector];
          end
        end
        if (field == CNT_LATE) begin
          lo += late_adjust;
          hi += late_adjust;
        end
        checked++;
        if (dut_count[key] < lo || dut_count[key] > hi) begin
          string name;
          case (field)
            CNT_MERGED:   name = "merged";
            CNT_PARITY:   name = "parity";
            CNT_OVERFLOW: name = "overflow";
            CNT_STUCK:    name = "stuck-line";
            CNT_LATE:     name = "late-trigger";
            default:      name = "lost-word";
          endcase
          if (lo == hi)
            fail($sformatf("ERR_CNT[%0d] %s: expected %0d, read %0d", sector, name, lo, dut_count[key]));
          else
            fail($sformatf("ERR_CNT[%0d] %s: expected %0d to %0d, read %0d", sector, name, lo, hi, dut_count[key]));
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Ring held by triggers
    // -------------------------------------------------------------------------
    // A trigger needs its window from its arrival until its readout has
    // copied the records, which is no later than its last word at the port.
    // A trigger with no word seen holds the ring to the end.
    local function void hold_windows(dmp_model_epoch e);
      dmp_ring_hold_t holds[$];
      foreach (e.trig_groups[g]) begin
        dmp_ring_hold_t h;
        int             key;
        if (e.trig_groups[g].timeout) continue;
        key           = (e.index << 20) + g;
        h.start_cycle = e.trig_groups[g].arrival;
        h.end_cycle   = group_seen.exists(key) ? group_seen[key] - e.release_cycle : FOREVER;
        h.last_xing   = e.trig_groups[g].first_xing + e.trig_groups[g].window - 1;
        holds.push_back(h);
      end
      for (int s = 0; s < model.num_sectors; s++) held_drops[s] = model.held_ring_drops(e, s, holds);
    endfunction

    // -------------------------------------------------------------------------
    // Trigger outcomes
    // -------------------------------------------------------------------------
    function dmp_trig_outcome_e outcome(dmp_model_epoch e, int g);
      int key;
      key = (e.index << 20) + g;
      if (alt_outcome.exists(key)) return dmp_trig_outcome_e'(alt_outcome[key]);
      return e.trig_groups[g].timeout ? TRIG_TIMEOUT : TRIG_READ;
    endfunction

    local function void check_required_timeouts(dmp_model_epoch e);
      foreach (require_timeout_ids[k]) begin
        int found;
        found = -1;
        foreach (e.trig_groups[g]) if (e.trig_groups[g].id == require_timeout_ids[k]) found = g;
        if (found < 0) fail($sformatf("trigger %0d was never served", require_timeout_ids[k]));
        else if (outcome(e, found) == TRIG_READ)
          fail($sformatf("trigger %0d was read out, not ended by a timeout header", require_timeout_ids[k]));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Final check
    // -------------------------------------------------------------------------
    function int final_check(longint end_cycle);
      dmp_model_epoch last;
      int             next_word;
      int             counters_checked;
      int             expected_words;

      errors          = model.input_errors;
      words_compared  = 0;
      records_matched = 0;
      headers_matched = 0;
      merged_fixed_lo = 0;
      merged_fixed_hi = 0;
      foreach (missing[s]) missing[s] = 0;
      missed.delete();
      alt_outcome.delete();
      group_seen.delete();
      group_start.delete();
      reports.delete();
      timing.delete();

      model.compute(end_cycle);
      if (model.epochs.size() == 0) begin
        fail("no reset release was reported to the model");
        $display("SCOREBOARD: %0d errors", errors);
        return errors;
      end

      // output of each reset epoch in turn
      next_word = 0;
      while (next_word < dut_words.size() && dut_words[next_word].cycle < model.epochs[0].release_cycle) begin
        fail($sformatf("cycle %0d: word before the first reset release", dut_words[next_word].cycle));
        next_word++;
      end
      expected_words = 0;
      foreach (model.epochs[i]) begin
        dmp_model_epoch e;
        dmp_dut_word_t  seen[$];
        longint         stop;
        e    = model.epochs[i];
        stop = (i + 1 < model.epochs.size()) ? model.epochs[i+1].release_cycle : FOREVER;
        while (next_word < dut_words.size() && dut_words[next_word].cycle < stop) begin
          seen.push_back(dut_words[next_word]);
          next_word++;
        end
        expected_words += e.words.size();
        if ($test$plusargs("trace")) foreach (e.words[k]) $display("expect: %s", show_expected(e, k));
        foreach (e.unsupported[k]) fail({"not predicted by the model: ", e.unsupported[k]});
        if (lossy) compare_lossy(e, seen);
        else compare_exact(e, seen);
        check_trig_lost(e, seen);
      end
      check_required_timeouts(model.epochs[$]);

      last = model.epochs[$];
      foreach (held_drops[s]) held_drops[s] = 0;
      if (lossy && last.num_triggered_xings > 0) hold_windows(last);
      compare_counters(last, counters_checked);

      // summary
      $display("SCOREBOARD: %0d words seen, %0d expected, %0d compared (%0d records, %0d headers), %s",
               dut_words.size(), expected_words, words_compared, records_matched, headers_matched,
               lossy ? "lossy" : "exact");
      $display("SCOREBOARD: %0d model records in %0d epochs, %0d counters checked",
               model.num_records(), model.epochs.size(), counters_checked);
      $display("SCOREBOARD: %0d triggers served, %0d lost, %0d timeout headers, %0d TRIG_LOST flags",
               last.trig_groups.size(), last.lost_triggers.size(), timeout_headers, trig_lost_flags);
      begin
        int discarded;
        discarded = 0;
        foreach (last.trig_groups[g]) if (outcome(last, g) == TRIG_DISCARDED) discarded++;
        if (discarded > 0) $display("SCOREBOARD: %0d triggers discarded at a mode change", discarded);
        if (full_lost.size() > 0) $display("SCOREBOARD: %0d triggers lost on a queue full of unserved triggers",
                                           full_lost.size());
      end
      if (last.num_triggered_xings > 0) begin
        for (int s = 0; s < model.num_sectors; s++)
          $display("SCOREBOARD: sector %0d, triggered ring drops %0d to %0d predicted, %0d with held windows, %0d counted", s,
                   last.ring_drop_lo[s], last.ring_drop_hi[s], held_drops[s],
                   dut_count.exists(s * 8 + CNT_OVERFLOW) ? dut_count[s * 8 + CNT_OVERFLOW] : -1);
      end
      if (lossy) begin
        for (int s = 0; s < model.num_sectors; s++)
          $display("SCOREBOARD: sector %0d, %0d records missing", s, missing[s]);
      end
      foreach (model.notes[k]) $display("SCOREBOARD: note: %s", model.notes[k]);
      foreach (reports[k]) $display("SCOREBOARD: error %0d: %s", k + 1, reports[k]);
      $display("SCOREBOARD: %0d errors", errors);
      return errors;
    endfunction
  endclass

  `include "dmp_model_cal.svh"
endpackage
