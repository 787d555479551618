// =============================================================================
// dmp_cf_model.svh : transaction-level reference model of the cluster finder
// =============================================================================

typedef struct {
  bit [31:0] data;
  bit [1:0]  kind;
  int        counter;
  longint    load;
} dmp_cf_expect_t;

class dmp_cf_model;
  dmp_cf_expect_t expected[$];
  longint         count[CF_NUM_COUNTERS];

  // open load
  bit [31:0]      load_words[$];
  bit             load_enable;
  int             load_time_win;
  longint         loads;

  // entries of the load being clustered
  int             d       [CF_LOAD_SIZE];
  int             grow    [CF_LOAD_SIZE];
  int             fine    [CF_LOAD_SIZE];
  bit             raw     [CF_LOAD_SIZE];
  bit             repeated[CF_LOAD_SIZE];
  bit             sent    [CF_LOAD_SIZE];
  int             label   [CF_LOAD_SIZE];

  // statistics
  longint         pieces_fallen_back;
  longint         repeated_entries;
  longint         longest_piece;
  longint         split_clusters;

  function void reset();
    expected   = {};
    load_words = {};
    foreach (count[f]) count[f] = 0;
  endfunction

  function void step(int field);
    if (field == CNT_NONE) return;
    if (count[field] < 64'hFFFF_FFFF) count[field]++;
  endfunction

  function void clear(int field);
    count[field] = 0;
  endfunction

  function bit load_open();
    return load_words.size() > 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Input words
  // ---------------------------------------------------------------------------
  // One word as it transfers at the input port, with the CTRL value in force
  // in its transfer cycle.
  function void word_in(bit [31:0] data, bit ctrl, bit [31:0] ctrl_value);
    dmp_cf_expect_t item;

    if (!ctrl) begin
      step(CNT_RECORDS);
      if (load_words.size() == 0) begin
        load_enable   = ctrl_value[0];
        load_time_win = int'(ctrl_value[15:8]);
      end
      load_words.push_back(data);
      if (load_words.size() == CF_LOAD_SIZE) begin
        step(CNT_LOADS_CUT);
        close_load();
      end
      return;
    end

    if (load_words.size() > 0) close_load();
    if (data[31:30] == TYPE_IDLE) return;
    step(CNT_HEADERS);
    item.data    = data;
    item.kind    = KIND_CONTROL;
    item.counter = CNT_NONE;
    item.load    = -1;
    expected.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // Clustering of one load
  // ---------------------------------------------------------------------------
  function bit adjacent(int d_a, int grow_a, int d_b, int grow_b);
    return (d_a - d_b <= 1) && (d_b - d_a <= 1) && (grow_a - grow_b <= 1) && (grow_b - grow_a <= 1);
  endfunction

  function void close_load();
    int n;
    int pieces_of_label[int];

    n = load_words.size();
    for (int i = 0; i < n; i++) begin
      d[i]        = record_d(load_words[i]);
      grow[i]     = record_grow(load_words[i]);
      fine[i]     = record_fine(load_words[i]);
      raw[i]      = !load_enable || record_raw_flags(load_words[i]);
      repeated[i] = 1'b0;
      sent[i]     = 1'b0;
      label[i]    = i;
      if (!raw[i]) begin
        for (int j = 0; j < i; j++) begin
          if (!raw[j] && d[j] == d[i] && grow[j] == grow[i]) repeated[i] = 1'b1;
        end
      end
      if (repeated[i]) repeated_entries++;
    end

    // clusters as connected sets of links
    for (int i = 0; i < n; i++) begin
      for (int j = i + 1; j < n; j++) begin
        if (linked(i, j) && label[i] != label[j]) begin
          int old_label;
          old_label = label[j];
          for (int k = 0; k < n; k++) if (label[k] == old_label) label[k] = label[i];
        end
      end
    end

    // items in entry order
    for (int f = 0; f < n; f++) begin
      int piece[$];
      if (sent[f]) continue;
      sent[f] = 1'b1;
      if (raw[f]) begin
        push(load_words[f], KIND_RECORD, load_enable ? CNT_RAW_ERROR : CNT_RAW_DISABLED);
        continue;
      end
      piece.push_back(f);
      for (int j = 0; j < n; j++) begin
        if (!sent[j] && label[j] == label[f] && adjacent(d[f], grow[f], d[j], grow[j])) begin
          piece.push_back(j);
          sent[j] = 1'b1;
        end
      end
      if (pieces_of_label.exists(label[f])) pieces_of_label[label[f]]++;
      else pieces_of_label[label[f]] = 1;
      if (pieces_of_label[label[f]] == 2) split_clusters++;
      if (piece.size() > longest_piece) longest_piece = piece.size();
      encode(piece);
    end
    loads++;
    load_words = {};
  endfunction

  function bit linked(int i, int j);
    int difference;
    if (raw[i] || raw[j] || repeated[i] || repeated[j]) return 1'b0;
    if (!adjacent(d[i], grow[i], d[j], grow[j])) return 1'b0;
    difference = fine[i] > fine[j] ? fine[i] - fine[j] : fine[j] - fine[i];
    return load_time_win == CF_FINE_MAX || difference <= load_time_win;
  endfunction

  // ---------------------------------------------------------------------------
  // Words of one piece
  // ---------------------------------------------------------------------------
  function void encode(int piece[$]);
    bit        hit[int];
    int        keys[$];
    int        fine_low;
    bit [31:0] words[$];

    step(CNT_PIECES);
    fine_low = CF_FINE_MAX + 64;
    foreach (piece[i]) begin
      keys = {};
      record_pixels(load_words[piece[i]], keys);
      foreach (keys[k]) hit[keys[k]] = 1'b1;
      if (fine[piece[i]] < fine_low) fine_low = fine[piece[i]];
    end

    while (hit.size() > 0 && words.size() <= piece.size()) begin
      int        anchor;
      int        column;
      int        row;
      bit [6:0]  map;
      anchor = -1;
      foreach (hit[key]) begin
        if (anchor < 0 || key % CF_ROWS < anchor % CF_ROWS ||
            (key % CF_ROWS == anchor % CF_ROWS && key < anchor))
          anchor = key;
      end
      column = anchor / CF_ROWS;
      row    = anchor % CF_ROWS;
      hit.delete(anchor);
      map = '0;
      for (int k = 0; k < 7; k++) begin
        int c;
        int r;
        c = column + MAP_COLUMN[k];
        r = row + MAP_ROW[k];
        if (c >= 0 && c < CF_COLUMNS && r < CF_ROWS && hit.exists(pixel_key(c, r))) begin
          map[k] = 1'b1;
          hit.delete(pixel_key(c, r));
        end
      end
      words.push_back(make_cluster(column, row, fine_low, map));
    end

    // a piece without hit pixels falls back too, so no record disappears
    if (words.size() >= 1 && words.size() <= piece.size()) begin
      foreach (words[w]) push(words[w], KIND_CLUSTER, CNT_CLUSTERS);
    end else begin
      pieces_fallen_back++;
      foreach (piece[i]) push(load_words[piece[i]], KIND_RECORD, CNT_RAW_FALLBACK);
    end
  endfunction

  function void push(bit [31:0] data, bit [1:0] kind, int counter);
    dmp_cf_expect_t item;
    item.data    = data;
    item.kind    = kind;
    item.counter = counter;
    item.load    = loads;
    expected.push_back(item);
  endfunction
endclass
