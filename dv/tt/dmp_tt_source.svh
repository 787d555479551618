// =============================================================================
// dmp_tt_source.svh : telescope tracks, plane streams and links
// =============================================================================

class dmp_tt_link_word;
  bit [31:0] data;
  bit        ctrl;
  bit        error;
  longint    ready;
endclass

// hits of one plane in one crossing, in the plane's own pixels
class dmp_tt_bucket;
  int  bcid;
  int  pixels[$];
  bit  header_only;
  bit  overflow;
  bit  drop;
endclass

// A track as the telescope made it
class dmp_tt_track;
  longint xing;
  int     bcid;
  int     column[TT_PLANES];
  int     row[TT_PLANES];
  bit     seen[TT_PLANES];
  int     shift[TT_PLANES];
  bit     qualifies;
endclass

// -----------------------------------------------------------------------------
// Stream settings of the planes
// -----------------------------------------------------------------------------
class dmp_tt_stream_cfg;
  int  latency_min     = 24;
  int  latency_max     = 120;
  int  jitter          = 12;
  int  idle_pm         = 100;
  int  flag_pm         = 0;
  int  decode_ppm      = 0;
  int  rate_ppm        = 0;
  int  lock_ppm        = 0;
  int  protocol_pm     = 0;
  int  late_pm         = 0;
  int  span_pm         = 0;
  int  late_crossings  = 40;
  bit  rated           = 1'b0;
  int  rated_records   = 2;
endclass

// -----------------------------------------------------------------------------
// One plane: EOC stream and link
// -----------------------------------------------------------------------------
class dmp_tt_plane_source;
  int                plane;
  dmp_tt_rng         rng;
  dmp_tt_stream_cfg  cfg;
  dmp_tt_link_word   words[$];
  longint            last_ready = -TT_NEVER;
  longint            last_sent  = -TT_NEVER;
  int                latency;
  longint            locked_until = -1;
  bit                locked = 1'b1;

  // words forced into chosen cycles by directed tests
  dmp_tt_link_word   forced[longint];

  // plane geometry: the block's offsets that align this plane
  int                ofs_col;
  int                ofs_row;
  int                ofs_bc;

  // figures
  longint            sent_headers;
  longint            sent_records;
  longint            sent_idle;
  longint            sent_junk;
  longint            decode_errors;
  longint            lock_losses;
  longint            protocol_headers;
  longint            late_spikes;
  longint            span_headers;
  int                queue_highest;

  function new(int plane, dmp_tt_rng rng, dmp_tt_stream_cfg cfg);
    this.plane = plane;
    this.rng   = rng;
    this.cfg   = cfg;
    latency    = int'(rng.range(cfg.latency_min, cfg.latency_max));
  endfunction

  function bit busy();
    return words.size() > 0 || forced.size() > 0;
  endfunction

  function void flush();
    words.delete();
    forced.delete();
    last_ready = -TT_NEVER;
  endfunction

  function void push(bit [31:0] data, bit ctrl, longint ready, bit error = 1'b0);
    dmp_tt_link_word w = new();
    w.data  = data;
    w.ctrl  = ctrl;
    w.error = error;
    if (ready < last_ready) ready = last_ready;
    w.ready    = ready;
    last_ready = ready;
    words.push_back(w);
    if (words.size() > queue_highest) queue_highest = words.size();
  endfunction

  function void force_word(longint cycle, bit [31:0] data, bit ctrl, bit error = 1'b0);
    dmp_tt_link_word w = new();
    w.data        = data;
    w.ctrl        = ctrl;
    w.error       = error;
    w.ready       = cycle;
    forced[cycle] = w;
  endfunction

  // EOC stream of one closed crossing, into the link at cycle now
  function void emit(dmp_tt_bucket bucket, longint now, int trig_delay);
    bit [31:0] records[$];
    longint    ready;
    int        header_bcid;
    bit        late;
    if (bucket.pixels.size() == 0 && !bucket.header_only) return;
    records_of(bucket.pixels, records);
    if (cfg.rated) begin
      while (records.size() > cfg.rated_records) void'(records.pop_back());
    end

    ready = now + latency;
    if (!cfg.rated && cfg.jitter > 0) ready += rng.range(0, cfg.jitter);
    late = rng.chance(cfg.late_pm);
    if (late) begin
      ready += longint'(trig_delay + rng.range(0, cfg.late_crossings)) * TT_XING_CYCLES;
      late_spikes++;
    end

    header_bcid = tt_bcid(bucket.bcid - ofs_bc);
    if (rng.chance(cfg.span_pm)) begin
      header_bcid = tt_bcid(bucket.bcid - ofs_bc + rng.range(TT_SPAN_AHEAD + 1, 2000));
      span_headers++;
    end
    if (rng.chance(cfg.protocol_pm)) begin
      push(tt_header_word(rng.chance(500) ? HDR_TRIGGER : HDR_TIMEOUT, header_bcid), 1'b1, ready);
      protocol_headers++;
    end
    push(tt_header_word(HDR_STREAM, header_bcid, bucket.drop || rng.chance(cfg.flag_pm),
                        bucket.overflow || rng.chance(cfg.flag_pm)), 1'b1, ready);
    sent_headers++;
    foreach (records[i]) begin
      if (i > 0 && rng.chance(cfg.protocol_pm)) begin
        push(tt_header_word(HDR_TIMEOUT, header_bcid), 1'b1, ready);
        protocol_headers++;
      end
      push(records[i], 1'b0, ready);
      sent_records++;
    end
  endfunction

  // pixels to records in EOC geometry, one record per group
  static function void records_of(int pixels[$], ref bit [31:0] records[$]);
    bit [7:0] pattern[int];
    foreach (pixels[i]) begin
      int column;
      int row;
      int key;
      column = pixels[i] % TT_COLUMNS;
      row    = pixels[i] / TT_COLUMNS;
      key    = (column / 2) * 64 + row / 4;
      if (!pattern.exists(key)) pattern[key] = '0;
      pattern[key][tt_pattern_bit(column, row)] = 1'b1;
    end
    foreach (pattern[key]) records.push_back(tt_record_word(key / 64, key % 64, pattern[key]));
  endfunction

  // ---------------------------------------------------------------------------
  // Port, for the cycle that begins
  // ---------------------------------------------------------------------------
  function void drive(longint cycle, output bit valid, output bit [31:0] data, output bit ctrl,
                      output bit error, output bit lock);
    valid = 1'b0;
    data  = 32'(rng.next());
    ctrl  = rng.chance(500);
    error = rng.chance(500);

    // lock
    if (locked_until >= cycle) begin
      locked = 1'b0;
    end else begin
      locked = 1'b1;
      if (rng.chance_ppm(cfg.lock_ppm)) begin
        locked_until = cycle + rng.range(1, 60);
        locked       = 1'b0;
        lock_losses++;
      end
    end
    lock = locked;

    if (forced.exists(cycle)) begin
      valid = 1'b1;
      data  = forced[cycle].data;
      ctrl  = forced[cycle].ctrl;
      error = forced[cycle].error;
      forced.delete(cycle);
      last_sent = cycle;
      return;
    end

    // a junk word inside the four-cycle spacing
    if (cycle - last_sent < TT_MIN_SPACING && cycle - last_sent > 0 && rng.chance_ppm(cfg.rate_ppm)) begin
      valid = 1'b1;
      data  = rng.chance(500) ? tt_header_word(HDR_STREAM, int'(rng.range(0, 4095))) : 32'(rng.next());
      ctrl  = data[31:30] == HDR_STREAM && rng.chance(500);
      error = 1'b0;
      sent_junk++;
      return;
    end
    error = 1'b0;
    if (cycle - last_sent < TT_MIN_SPACING) return;

    if (words.size() > 0 && words[0].ready <= cycle) begin
      dmp_tt_link_word w;
      w     = words.pop_front();
      valid = 1'b1;
      data  = w.data;
      ctrl  = w.ctrl;
      error = w.error;
      if (rng.chance_ppm(cfg.decode_ppm)) begin
        error = 1'b1;
        decode_errors++;
      end
      last_sent = cycle;
      return;
    end
    if (rng.chance(cfg.idle_pm)) begin
      valid = 1'b1;
      data  = tt_header_word(HDR_IDLE, 0);
      ctrl  = 1'b1;
      sent_idle++;
      last_sent = cycle;
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Telescope: tracks, noise and the planes' crossings
// -----------------------------------------------------------------------------
class dmp_tt_telescope;
  dmp_tt_rng           rng;
  dmp_tt_stream_cfg    cfg;
  dmp_tt_plane_source  planes[TT_PLANES];
  int                  num_planes = TT_PLANES;

  // beam
  real                 track_mean    = 0.0;
  real                 noise_mean    = 0.0;
  int                  efficiency_pm = 990;
  int                  straddle_pm   = 0;
  int                  slope         = 2;
  int                  scatter       = 16;
  int                  two_pixel_pm  = 300;
  bit                  running;

  // misalignment of each plane in pixels, undone by the block's offsets
  int                  shift_col[TT_PLANES];
  int                  shift_row[TT_PLANES];

  dmp_tt_bucket        buckets[TT_PLANES][longint];
  dmp_tt_track         tracks[$];
  bit                  keep_tracks;
  longint              tracks_made;
  longint              noise_hits;
  longint              last_xing = -1;

  function new(dmp_tt_rng rng);
    this.rng = rng;
    cfg      = new();
    for (int p = 0; p < TT_PLANES; p++) begin
      planes[p]    = new(p, rng, cfg);
      shift_col[p] = 0;
      shift_row[p] = 0;
    end
  endfunction

  function bit busy();
    foreach (planes[p]) if (planes[p].busy()) return 1'b1;
    foreach (buckets[p]) if (buckets[p].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  function dmp_tt_bucket bucket(int p, longint xing, int bcid);
    if (!buckets[p].exists(xing)) begin
      buckets[p][xing]      = new();
      buckets[p][xing].bcid = bcid;
    end
    return buckets[p][xing];
  endfunction

  // one hit of a plane, in telescope pixels; lost when the plane's own
  // pixel is off its matrix
  function bit add_hit(int p, longint xing, int bcid, int column, int row);
    int raw_column;
    int raw_row;
    raw_column = column - shift_col[p];
    raw_row    = row - shift_row[p];
    if (raw_column < 0 || raw_column >= TT_COLUMNS || raw_row < 0 || raw_row >= TT_ROWS) return 1'b0;
    bucket(p, xing, bcid).pixels.push_back(raw_row * TT_COLUMNS + raw_column);
    return 1'b1;
  endfunction

  // raw pixel of a plane, placed without the alignment
  function void add_raw(int p, longint xing, int bcid, int raw_column, int raw_row);
    bucket(p, xing, bcid).pixels.push_back(raw_row * TT_COLUMNS + raw_column);
  endfunction

  function void add_header_only(int p, longint xing, int bcid, bit overflow = 1'b1);
    dmp_tt_bucket b;
    b             = bucket(p, xing, bcid);
    b.header_only = 1'b1;
    b.overflow    = overflow;
  endfunction

  function dmp_tt_track add_track(longint xing, int bcid, int column, int row, int slope_col = 0, int slope_row = 0,
                                  bit all_planes = 1'b1);
    dmp_tt_track t = new();
    t.xing = xing;
    t.bcid = bcid;
    for (int p = 0; p < num_planes; p++) begin
      int column_p;
      int row_p;
      column_p    = column + slope_col * p;
      row_p       = row + slope_row * p;
      t.column[p] = column_p;
      t.row[p]    = row_p;
      t.shift[p]  = 0;
      t.seen[p]   = all_planes ? add_hit(p, xing, bcid, column_p, row_p) : 1'b0;
    end
    tracks_made++;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Random beam of one crossing
  // ---------------------------------------------------------------------------
  function void beam(longint xing, int bcid);
    int n;
    n = track_mean > 0.0 ? rng.poisson(track_mean) : 0;
    repeat (n) random_track(xing, bcid);
    if (noise_mean > 0.0) begin
      for (int p = 0; p < num_planes; p++) begin
        int hits;
        hits = rng.poisson(noise_mean);
        repeat (hits) begin
          add_raw(p, xing, bcid, int'(rng.range(0, TT_COLUMNS - 1)), int'(rng.range(0, TT_ROWS - 1)));
          noise_hits++;
        end
      end
    end
  endfunction

  function void random_track(longint xing, int bcid);
    dmp_tt_track t = new();
    int          column;
    int          row;
    int          slope_col;
    int          slope_row;
    t.xing    = xing;
    t.bcid    = bcid;
    column    = int'(rng.range(0, TT_COLUMNS - 1));
    row       = int'(rng.range(0, TT_ROWS - 1));
    slope_col = int'(rng.range(-slope, slope));
    slope_row = int'(rng.range(-slope, slope));
    for (int p = 0; p < num_planes; p++) begin
      int     column_p;
      int     row_p;
      longint hit_xing;
      column_p    = column + slope_col * p + int'(rng.range(-scatter, scatter) + rng.range(-scatter, scatter)) / 2;
      row_p       = row + slope_row * p + int'(rng.range(-scatter, scatter) + rng.range(-scatter, scatter)) / 2;
      t.column[p] = column_p;
      t.row[p]    = row_p;
      t.shift[p]  = rng.chance(straddle_pm) ? 1 : 0;
      t.seen[p]   = 1'b0;
      if (!rng.chance(efficiency_pm)) continue;
      hit_xing  = xing + t.shift[p];
      t.seen[p] = add_hit(p, hit_xing, tt_bcid(bcid + t.shift[p]), column_p, row_p);
      if (t.seen[p] && rng.chance(two_pixel_pm)) begin
        if (rng.chance(500)) void'(add_hit(p, hit_xing, tt_bcid(bcid + t.shift[p]), column_p + 1, row_p));
        else void'(add_hit(p, hit_xing, tt_bcid(bcid + t.shift[p]), column_p, row_p + 1));
      end
    end
    tracks_made++;
    if (keep_tracks) tracks.push_back(t);
  endfunction

  // ---------------------------------------------------------------------------
  // Crossing start: beam of this crossing, stream of the one that closed
  // ---------------------------------------------------------------------------
  function void crossing(longint xing, int bcid, longint now, int trig_delay);
    if (xing == last_xing) return;
    last_xing = xing;
    if (running && cfg.rated) fill_rated(xing, bcid);
    if (running) beam(xing, bcid);
    for (int p = 0; p < num_planes; p++) begin
      longint keys[$];
      longint k;
      if (buckets[p].first(k)) begin
        do if (k < xing) keys.push_back(k); while (buckets[p].next(k));
      end
      foreach (keys[i]) begin
        if (cfg.rated) pad_rated(p, buckets[p][keys[i]]);
        planes[p].emit(buckets[p][keys[i]], now, trig_delay);
        buckets[p].delete(keys[i]);
      end
    end
  endfunction

  // rated input: exactly the set number of records a crossing
  function void pad_rated(int p, dmp_tt_bucket b);
    bit [31:0] records[$];
    dmp_tt_plane_source::records_of(b.pixels, records);
    while (records.size() < cfg.rated_records) begin
      b.pixels.push_back(int'(rng.range(0, TT_ROWS - 1)) * TT_COLUMNS + int'(rng.range(0, TT_COLUMNS - 1)));
      records.delete();
      dmp_tt_plane_source::records_of(b.pixels, records);
    end
  endfunction

  // rated input also needs a crossing for every plane without hits
  function void fill_rated(longint xing, int bcid);
    for (int p = 0; p < num_planes; p++) void'(bucket(p, xing, bcid));
  endfunction
endclass
