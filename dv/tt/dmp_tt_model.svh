// =============================================================================
// dmp_tt_model.svh : track trigger reference model
// =============================================================================

typedef enum {
  MODE_RESYNC,
  MODE_TAKE,
  MODE_LATE,
  MODE_PROTOCOL
} tt_mode_e;

// One port cycle of a plane, held until its action cycle
class dmp_tt_port_sample;
  longint    port_cycle;
  bit        valid;
  bit [31:0] data;
  bit        ctrl;
  bit        error;
  bit        locked;
  int        ofs_col;
  int        ofs_row;
  int        ofs_bc;
  bit        use_error;
endclass

// A decision and what became of it
class dmp_tt_decision;
  longint  start_cycle;
  longint  xing_count;
  int      xing;
  int      window;
  int      trig_delay;
  bit      positive;
  int      count;
  int      true_count;
  int      first_bin;
  bit [7:0] mask;
  // outcome of the issue check: none, off, vetoed, suppressed, issued, abandoned
  string   outcome = "none";
endclass

class dmp_tt_trigger;
  longint   check_cycle;
  longint   out_cycle;
  int       out_phase;
  int       out_bcid;
  int       trig_delay;
  int       id;
  bit       forced;
  bit       decided;
  int       xing;
  int       count;
  int       first_bin;
  bit [7:0] mask;
endclass

// -----------------------------------------------------------------------------
// Plane receiver and map ring
// -----------------------------------------------------------------------------
class dmp_tt_plane_model;
  int                plane;
  tt_mode_e          mode;
  bit                open_valid;
  int                open_xing;
  tt_map_t           open_map;
  bit                snap_valid;
  int                snap_xing;
  tt_map_t           snap_map;
  longint            snap_made;
  int                snap_rows;
  longint            last_pass;
  bit [255:0]        ring[2*TT_SLOTS];
  bit                slot_valid[TT_SLOTS];
  longint            counts[TT_PLANE_COUNTERS];
  longint            last_close;
  int                headers_in_xing;

  function new(int plane);
    this.plane = plane;
    foreach (ring[i]) ring[i] = '0;
    reset();
  endfunction

  function void reset();
    mode       = MODE_RESYNC;
    open_valid = 1'b0;
    open_xing  = 0;
    open_map   = '0;
    snap_valid = 1'b0;
    snap_xing  = 0;
    snap_map   = '0;
    snap_rows  = 0;
    last_pass  = -TT_NEVER;
    last_close = -TT_NEVER;
    foreach (slot_valid[s]) slot_valid[s] = 1'b0;
    foreach (counts[f]) counts[f] = 0;
  endfunction

  function void clear_maps();
    open_valid = 1'b0;
    snap_valid = 1'b0;
  endfunction

  function tt_map_t slot_map(int xing);
    int s;
    s = xing % TT_SLOTS;
    if (!slot_valid[s]) return '0;
    return {ring[2*s+1], ring[2*s]};
  endfunction

  // map of one crossing as it stands now
  function tt_map_t map_of(int xing);
    tt_map_t map;
    map = slot_map(xing);
    if (open_valid && open_xing == xing) map |= open_map;
    if (snap_valid && snap_xing == xing) map |= snap_map;
    return map;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Block model
// -----------------------------------------------------------------------------
class dmp_tt_model;
  int                 planes = TT_PLANES;
  dmp_tt_plane_model  plane[TT_PLANES];
  dmp_tt_port_sample  pending[TT_PLANES][$];

  // settings in force, and the decision bundle of the running crossing
  tt_cfg_t            cfg;
  tt_cfg_t            bundle;
  bit                 bundle_start;

  // time base
  longint             now = -1;
  int                 phase;
  int                 bcid;
  longint             xing_count;
  longint             decide_from;
  longint             hold_until_count;
  int                 hold_trig_delay;
  longint             decisions_in_hold;
  bit                 hold;
  longint             total_xings;

  // decision of the running crossing
  dmp_tt_decision     decision;
  dmp_tt_decision     decisions[$];
  bit                 keep_decisions;

  // issue
  bit                 force_pending;
  int                 dead;
  int                 trig_id;
  dmp_tt_trigger      next_trigger;
  dmp_tt_trigger      triggers[$];
  bit                 keep_triggers;
  longint             trig_counts[TT_TRIG_COUNTERS];

  // record FIFO, as words expected at the port
  bit [31:0]          fifo_words[$];
  bit [31:0]          fifo_masks[$];
  longint             fifo_entries;
  longint             fifo_left;
  bit                 record_lost;
  int                 words_out;
  bit                 expect_trig;
  int                 expect_id;

  // figures
  longint             issued;
  longint             forced_undecided;
  longint             bc_resets;
  longint             words_acted;
  int                 errors;

  // cover points
  longint             cover_port_worst;
  longint             cover_close_spacing;
  longint             cover_fifo_full;
  longint             cover_busy_veto;
  longint             cover_suppressed;
  longint             cover_forced;
  longint             cover_retire_decision;
  longint             cover_retire_time;
  longint             cover_late_map;
  longint             cover_span_map;
  longint             cover_hold;
  longint             cover_bcid_wrap;
  longint             cover_count_saturation;
  longint             cover_open_at_decision;
  longint             cover_busy_edge;

  function new(int planes = TT_PLANES);
    this.planes = planes;
    for (int p = 0; p < TT_PLANES; p++) plane[p] = new(p);
    reset(0);
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR model: cycle %0d: %s", now, msg);
  endfunction

  static function tt_cfg_t reset_cfg(int planes);
    tt_cfg_t c;
    c.enable     = 1'b0;
    c.use_error  = 1'b0;
    c.plane_en   = 8'((1 << planes) - 1);
    c.min_planes = planes;
    c.road_x     = 1;
    c.road_y     = 1;
    c.window     = 2;
    c.trig_delay = 40;
    c.deadtime   = 1;
    for (int p = 0; p < TT_PLANES; p++) begin
      c.ofs_col[p] = 0;
      c.ofs_row[p] = 0;
      c.ofs_bc[p]  = 0;
    end
    return c;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, first_cycle being the first cycle after it
  // ---------------------------------------------------------------------------
  function void reset(longint first_cycle);
    now              = first_cycle - 1;
    total_xings++;
    phase            = 0;
    bcid             = 0;
    xing_count       = 0;
    decide_from      = 1;
    hold_until_count = -1;
    hold             = 1'b0;
    cfg              = reset_cfg(planes);
    bundle           = cfg;
    bundle_start     = 1'b0;
    decision         = null;
    force_pending    = 1'b0;
    dead             = 0;
    trig_id          = 0;
    next_trigger     = null;
    expect_trig      = 1'b0;
    fifo_words.delete();
    fifo_masks.delete();
    fifo_entries     = 0;
    fifo_left        = 0;
    record_lost      = 1'b0;
    words_out        = 0;
    foreach (trig_counts[f]) trig_counts[f] = 0;
    for (int p = 0; p < TT_PLANES; p++) begin
      plane[p].reset();
      pending[p].delete();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Settings, written in the completion cycle and in force from the next
  // ---------------------------------------------------------------------------
  function int fifo_level();
    return int'(fifo_entries - fifo_left);
  endfunction

  function void clear_trig_count(int field);
    trig_counts[field] = 0;
  endfunction

  function void clear_plane_count(int p, int field);
    plane[p].counts[field] = 0;
  endfunction

  function void write_force();
    force_pending = 1'b1;
  endfunction

  function void clear_id();
    trig_id = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Port samples, captured with the offsets in force in the next cycle
  // ---------------------------------------------------------------------------
  function void capture(int p, bit valid, bit [31:0] data, bit ctrl, bit error, bit locked);
    dmp_tt_port_sample s = new();
    s.port_cycle = now;
    s.valid      = valid;
    s.data       = data;
    s.ctrl       = ctrl;
    s.error      = error;
    s.locked     = locked;
    s.ofs_col    = cfg.ofs_col[p];
    s.ofs_row    = cfg.ofs_row[p];
    s.ofs_bc     = cfg.ofs_bc[p];
    s.use_error  = cfg.use_error;
    pending[p].push_back(s);
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------
  // bc_reset is i_bc_rst or a BC_RST write answered in this cycle. Returns
  // through expect_trig and expect_id the o_trig of this cycle.
  function void step(longint cycle, bit bc_reset, bit busy);
    bit check_cycle;
    now = cycle;

    // trigger out and its record
    expect_trig = 1'b0;
    if (next_trigger != null) begin
      next_trigger.out_cycle = cycle;
      next_trigger.out_phase = phase;
      next_trigger.out_bcid  = bcid;
      expect_trig            = 1'b1;
      expect_id              = next_trigger.id;
      push_record(next_trigger);
      next_trigger = null;
    end

    if (bc_reset) begin
      bc_reset_cycle();
      advance(1'b1);
      return;
    end

    // crossing start
    if (phase == 0) crossing_start();

    // ring writes and the valid clear after the last read
    if (phase >= 4) ring_writes();
    if (phase == 2 && decision != null) begin
      for (int p = 0; p < planes; p++) plane[p].slot_valid[decision.xing % TT_SLOTS] = 1'b0;
    end

    // receivers
    for (int p = 0; p < planes; p++) plane_cycle(p);

    // issue checks and bundle
    check_cycle = phase == TT_XING_CYCLES - 1;
    if (check_cycle) begin
      issue_check(busy);
      capture_bundle();
    end
    advance(1'b0);
  endfunction

  function void advance(bit bc_reset);
    if (bc_reset) begin
      phase      = 0;
      bcid       = 0;
      xing_count = 0;
      total_xings++;
    end else if (phase == TT_XING_CYCLES - 1) begin
      phase = 0;
      bcid  = (bcid + 1) % TT_BCIDS;
      xing_count++;
      total_xings++;
    end else begin
      phase++;
    end
    hold = hold_until_count >= 0 && xing_count <= hold_until_count;
  endfunction

  // ---------------------------------------------------------------------------
  // Bunch-crossing reset
  // ---------------------------------------------------------------------------
  function void bc_reset_cycle();
    int h;
    bc_resets++;
    h = cfg.trig_delay + cfg.window;
    if (decision != null && decision.outcome == "none") decision.outcome = "abandoned";
    decision = null;
    dead     = 0;
    for (int p = 0; p < planes; p++) begin
      plane[p].clear_maps();
      plane[p].mode = MODE_RESYNC;
      foreach (plane[p].slot_valid[s]) plane[p].slot_valid[s] = 1'b0;
    end
    // words acting now pass the first checks and are then discarded
    for (int p = 0; p < planes; p++) plane_cycle(p, 1'b1);
    hold_until_count = h - 1;
    hold_trig_delay  = cfg.trig_delay;
    decide_from      = 2 * cfg.trig_delay + cfg.window;

    // the bundle of the new crossing 0, without a decision
    bundle       = cfg;
    bundle_start = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle 0: time clear, decision start and retirement
  // ---------------------------------------------------------------------------
  function void crossing_start();
    int ahead;
    int slot_ahead;
    int oldest;
    ahead      = (bcid + TT_SPAN_AHEAD) % TT_BCIDS;
    slot_ahead = ahead % TT_SLOTS;
    oldest     = tt_bcid(bcid - TT_RETIRE_BEHIND);
    decision   = null;

    if (bundle_start) begin
      decision             = new();
      decision.start_cycle = now;
      decision.xing_count  = total_xings;
      decision.xing        = tt_bcid(bcid - bundle.trig_delay);
      decision.window      = bundle.window;
      decision.trig_delay  = bundle.trig_delay;
      // No decision on a crossing whose words the hold discarded, unless
      // TRIG_DELAY was raised after the reset: R is fixed at the reset, so a
      // higher TRIG_DELAY then reaches back into the hold.
      if (hold_until_count >= 0 && xing_count - bundle.trig_delay <= hold_until_count) begin
        if (bundle.trig_delay <= hold_trig_delay)
          fail($sformatf("decision of crossing %0d, inside the hold of %0d crossings", decision.xing,
                         hold_until_count + 1));
        else decisions_in_hold++;
      end
      decide();
      if (keep_decisions) decisions.push_back(decision);
    end

    for (int p = 0; p < planes; p++) plane[p].slot_valid[slot_ahead] = 1'b0;
    for (int p = 0; p < planes; p++) begin
      dmp_tt_plane_model pm = plane[p];
      if (pm.open_valid && (pm.open_xing == oldest || (decision != null && pm.open_xing == decision.xing))) begin
        if (pm.open_xing == oldest) cover_retire_time++;
        else cover_retire_decision++;
        pm.open_valid = 1'b0;
        if (pm.mode == MODE_TAKE) pm.mode = MODE_LATE;
      end
      if (pm.snap_valid && (pm.snap_xing == oldest || (decision != null && pm.snap_xing == decision.xing))) begin
        if (pm.snap_xing == oldest) cover_retire_time++;
        else cover_retire_decision++;
        pm.snap_valid = 1'b0;
      end
      pm.headers_in_xing = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  static function tt_map_t dilate(tt_map_t map, int road_x, int road_y);
    bit [31:0] wide[TT_BIN_ROWS];
    tt_map_t   out;
    for (int r = 0; r < TT_BIN_ROWS; r++) begin
      bit [31:0] row;
      bit [31:0] acc;
      row = map[r*32+:32];
      acc = row;
      for (int d = 1; d <= road_x; d++) acc |= (row << d) | (row >> d);
      wide[r] = acc;
    end
    out = '0;
    for (int r = 0; r < TT_BIN_ROWS; r++) begin
      bit [31:0] acc;
      acc = '0;
      for (int d = -road_y; d <= road_y; d++) begin
        if (r + d >= 0 && r + d < TT_BIN_ROWS) acc |= wide[r+d];
      end
      out[r*32+:32] = acc;
    end
    return out;
  endfunction

  function void decide();
    tt_map_t dilated[TT_PLANES];
    int      busy_planes;
    busy_planes = 0;
    for (int p = 0; p < planes; p++) begin
      tt_map_t window_map;
      window_map = '0;
      if (bundle.plane_en[p]) begin
        for (int c = 0; c < bundle.window; c++) window_map |= plane[p].map_of((decision.xing + c) % TT_BCIDS);
        if (plane[p].open_valid && plane[p].open_xing == decision.xing) cover_open_at_decision++;
      end
      dilated[p] = window_map == '0 ? window_map : dilate(window_map, bundle.road_x, bundle.road_y);
      if (window_map != '0) busy_planes++;
    end
    decision.positive   = 1'b0;
    decision.count      = 0;
    decision.true_count = 0;
    decision.first_bin  = 0;
    decision.mask       = '0;
    if (busy_planes < bundle.min_planes) return;
    for (int b = 0; b < TT_BINS; b++) begin
      int agree;
      agree = 0;
      for (int p = 0; p < planes; p++) agree += dilated[p][b];
      if (agree >= bundle.min_planes) begin
        if (!decision.positive) begin
          decision.first_bin = b;
          for (int p = 0; p < planes; p++) decision.mask[p] = dilated[p][b];
        end
        decision.positive = 1'b1;
        decision.true_count++;
      end
    end
    decision.count = decision.true_count > TT_COUNT_SATURATE ? TT_COUNT_SATURATE : decision.true_count;
    if (decision.true_count > TT_COUNT_SATURATE) cover_count_saturation++;
    if (decision.positive && (decision.xing == TT_BCIDS - 1 || decision.xing + decision.window > TT_BCIDS))
      cover_bcid_wrap++;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle 11: issue checks, dead time, ID and the next bundle
  // ---------------------------------------------------------------------------
  function void issue_check(bit busy);
    bit            positive;
    bit            forced;
    bit            issue;
    dmp_tt_trigger trig;
    positive = decision != null && decision.positive;
    forced   = force_pending;
    issue    = 1'b0;
    if (positive) trig_counts[TC_POSITIVE]++;
    if (positive || forced) begin
      force_pending = 1'b0;
      if (!cfg.enable) begin
        if (decision != null) decision.outcome = "off";
      end else if (busy) begin
        trig_counts[TC_VETOED]++;
        cover_busy_veto++;
        if (decision != null) decision.outcome = "vetoed";
      end else if (dead != 0) begin
        trig_counts[TC_SUPPRESSED]++;
        cover_suppressed++;
        if (decision != null) decision.outcome = "suppressed";
      end else begin
        issue = 1'b1;
        trig_counts[TC_ISSUED]++;
        if (forced) begin
          trig_counts[TC_FORCED]++;
          cover_forced++;
        end
        if (decision != null) decision.outcome = "issued";
      end
    end else if (decision != null) begin
      decision.outcome = "negative";
    end

    if (issue) begin
      trig             = new();
      trig.check_cycle = now;
      trig.id          = trig_id;
      trig.forced      = forced;
      trig.decided     = decision != null;
      trig.trig_delay  = decision != null ? decision.trig_delay : bundle.trig_delay;
      trig.xing        = decision != null ? decision.xing : tt_bcid(bcid - bundle.trig_delay);
      trig.count       = positive ? decision.count : 0;
      trig.first_bin   = positive ? decision.first_bin : 0;
      trig.mask        = positive ? decision.mask : '0;
      next_trigger     = trig;
      if (keep_triggers) triggers.push_back(trig);
      issued++;
      trig_id = (trig_id + 1) % 256;
      dead    = cfg.deadtime;
    end else if (dead != 0) begin
      dead--;
    end
  endfunction

  function void capture_bundle();
    bundle       = cfg;
    bundle_start = xing_count + 1 >= decide_from;
  endfunction

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  function void push_record(dmp_tt_trigger trig);
    bit [31:0] head;
    bit [31:0] tail;
    if (fifo_level() >= TT_FIFO_RECORDS) begin
      trig_counts[TC_RECORDS_LOST]++;
      record_lost = 1'b1;
      cover_fifo_full++;
      return;
    end
    head        = '0;
    head[31]    = 1'b1;
    head[30]    = trig.forced;
    head[29]    = record_lost;
    head[27:20] = 8'(trig.id);
    head[19:8]  = 12'(trig.xing);
    tail        = '0;
    tail[30:23] = trig.mask;
    tail[22:15] = 8'(trig.count);
    tail[8:0]   = 9'(trig.first_bin);
    fifo_words.push_back(head);
    fifo_words.push_back(tail);
    fifo_masks.push_back(32'hFFFF_FFFF);
    fifo_masks.push_back(32'hFFFF_FFFF);
    fifo_entries++;
    record_lost = 1'b0;
    if (!trig.decided) forced_undecided++;
  endfunction

  // a word transferred at the record port, after the cycle's step
  function void word_out();
    words_out++;
    if (words_out % 2 == 0) fifo_left++;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring writes of the snapshots, in cycles 4 to 11
  // ---------------------------------------------------------------------------
  function void ring_writes();
    for (int p = 0; p < planes; p++) begin
      dmp_tt_plane_model pm = plane[p];
      int                s;
      if (!pm.snap_valid || pm.snap_made >= now) continue;
      s = pm.snap_xing % TT_SLOTS;
      if (pm.snap_rows == 0) begin
        pm.ring[2*s] = pm.snap_map[255:0];
        pm.snap_rows = 1;
      end else begin
        pm.ring[2*s+1]   = pm.snap_map[511:256];
        pm.slot_valid[s] = 1'b1;
        pm.snap_valid    = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Receiver, one action cycle
  // ---------------------------------------------------------------------------
  function void plane_cycle(int p, bit bc_reset = 1'b0);
    dmp_tt_plane_model pm;
    dmp_tt_port_sample s;
    bit                idle;
    pm = plane[p];
    if (pending[p].size() == 0 || pending[p][0].port_cycle + TT_ACTION_DELAY != now) begin
      if (!cfg.plane_en[p]) begin
        pm.mode = MODE_RESYNC;
        pm.clear_maps();
      end
      return;
    end
    s = pending[p].pop_front();

    if (!s.locked) pm.mode = MODE_RESYNC;
    if (!cfg.plane_en[p]) begin
      pm.mode = MODE_RESYNC;
      pm.clear_maps();
      return;
    end
    if (!s.locked || !s.valid) return;

    words_acted++;
    if (now - pm.last_pass < TT_MIN_SPACING) begin
      count(p, PC_RATE);
      return;
    end
    pm.last_pass = now;
    if (s.error) begin
      count(p, PC_DECODE);
      return;
    end
    idle = s.ctrl && s.data[31:30] == HDR_IDLE;
    if (bc_reset || hold) begin
      if (!idle) begin
        count(p, PC_RESYNC);
        if (hold) cover_hold++;
      end
      return;
    end
    if (idle) return;

    if (s.ctrl) begin
      if (s.data[31:30] == HDR_STREAM) header(p, s);
      else begin
        pm.mode = MODE_PROTOCOL;
        count(p, PC_PROTOCOL);
      end
      return;
    end

    case (pm.mode)
      MODE_TAKE: begin
        pm.open_map |= record_bins(s);
        count(p, PC_RECORDS);
      end
      MODE_RESYNC:   count(p, PC_RESYNC);
      MODE_LATE:     count(p, PC_LATE_RECORDS);
      MODE_PROTOCOL: count(p, PC_PROTOCOL);
      default: ;
    endcase
  endfunction

  function void header(int p, dmp_tt_port_sample s);
    dmp_tt_plane_model pm;
    int                b;
    int                ahead;
    int                behind;
    pm = plane[p];

    // close
    if (pm.open_valid && pm.open_map != '0) begin
      if (pm.snap_valid) fail($sformatf("plane %0d closes crossing %0d with the snapshot of %0d still waiting", p,
                                        pm.open_xing, pm.snap_xing));
      if (now - pm.last_close == 2 * TT_MIN_SPACING) cover_close_spacing++;
      pm.last_close = now;
      pm.snap_valid = 1'b1;
      pm.snap_xing  = pm.open_xing;
      pm.snap_map   = pm.open_map;
      pm.snap_made  = now;
      pm.snap_rows  = 0;
    end
    pm.open_valid = 1'b0;
    pm.headers_in_xing++;
    if (pm.headers_in_xing == 3) port_worst_check();

    // check
    // both differences modulo 4,096, from 0 to 4,095
    b      = tt_bcid(int'(s.data[29:18]) + s.ofs_bc);
    ahead  = tt_bcid(b - bcid);
    behind = tt_bcid(bcid - b);
    if (ahead > TT_SPAN_AHEAD && ahead <= TT_BCIDS / 2) begin
      pm.mode = MODE_LATE;
      count(p, PC_SPAN_MAPS);
      cover_span_map++;
    end else if (behind >= bundle.trig_delay - bundle.window + 1 && behind < TT_BCIDS / 2) begin
      pm.mode = MODE_LATE;
      count(p, PC_LATE_MAPS);
      cover_late_map++;
    end else begin
      pm.open_valid = 1'b1;
      pm.open_xing  = b;
      pm.open_map   = '0;
      pm.mode       = MODE_TAKE;
      count(p, PC_HEADERS);
      if (s.data[2] || s.data[0]) count(p, PC_FLAGGED);
    end
  endfunction

  function void port_worst_check();
    for (int p = 0; p < planes; p++) begin
      if (cfg.plane_en[p] && plane[p].headers_in_xing < 3) return;
    end
    cover_port_worst++;
  endfunction

  function tt_map_t record_bins(dmp_tt_port_sample s);
    tt_map_t map;
    int      d;
    int      grow;
    map = '0;
    if (s.data[0] && !s.use_error) return map;
    d    = 64 * int'(s.data[31:30]) + int'(s.data[29:24]);
    grow = int'(s.data[23:18]);
    for (int k = 0; k < 8; k++) begin
      int column;
      int row;
      if (!s.data[10+k]) continue;
      column = 2 * d + k / 4 + s.ofs_col;
      row    = 4 * grow + k % 4 + s.ofs_row;
      if (column < 0 || column >= TT_COLUMNS || row < 0 || row >= TT_ROWS) continue;
      map[tt_bin_of(column, row)] = 1'b1;
    end
    return map;
  endfunction

  function void count(int p, int field);
    if (plane[p].counts[field] < 64'hFFFF_FFFF) plane[p].counts[field]++;
  endfunction

  // ---------------------------------------------------------------------------
  // Counter values
  // ---------------------------------------------------------------------------
  function longint plane_count(int p, int field);
    return plane[p].counts[field];
  endfunction

  function longint trig_count(int field);
    return trig_counts[field];
  endfunction
endclass
