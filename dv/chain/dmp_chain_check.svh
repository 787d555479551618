// =============================================================================
// dmp_chain_check.svh : link monitor, output sink and crossing compare
// =============================================================================

localparam int KIND_RECORD  = 0;
localparam int KIND_CONTROL = 1;
localparam int KIND_CLUSTER = 2;
localparam int MATRIX_COLUMNS = 512;
localparam int MATRIX_ROWS    = 256;
localparam int LOAD_RECORDS   = 32;
localparam int FRAME_GROUPS   = 9;

typedef struct {
  bit [31:0] data;
  bit [1:0]  kind;
} dmp_chain_word_t;

// records of one crossing at the link, ended by the header that follows them
typedef struct {
  bit [31:0] records[$];
} dmp_chain_interval_t;

// -----------------------------------------------------------------------------
// Crossing compare
// -----------------------------------------------------------------------------
class dmp_chain_check;
  int     errors;
  int     reported;

  // link side
  dmp_chain_interval_t link_open;
  dmp_chain_interval_t link_closed[$];
  bit [31:0]           link_headers[$];
  int                  segment_records;
  longint              records_in;
  longint              raw_in;
  longint              headers_in;
  longint              idles_in;
  longint              stalls;
  longint              loads_cut;
  longint              lost_flags;

  // output side
  dmp_chain_word_t     out_open[$];
  longint              clusters_out;
  longint              raw_error_out;
  longint              raw_fallback_out;
  longint              headers_out;
  longint              idles_out;

  // results
  longint              crossings;
  longint              pixels_in;
  longint              mismatches;
  longint              record_faults;
  longint              header_faults;
  longint              word_faults;

  function void fail(longint cycle, string msg);
    errors++;
    reported++;
    if (reported <= 20) $display("ERROR chain: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Link, the EOC's output
  // ---------------------------------------------------------------------------
  function void link_stall();
    stalls++;
  endfunction

  function void link_word(longint cycle, bit [31:0] data, bit ctrl);
    if (!ctrl) begin
      link_open.records.push_back(data);
      records_in++;
      if (data[0] || data[9]) raw_in++;
      segment_records++;
      if (segment_records % LOAD_RECORDS == 0) loads_cut++;
      return;
    end

    segment_records = 0;
    if (data == 0) begin
      idles_in++;
      return;
    end
    headers_in++;
    if (data[dmp_model_pkg::BIT_DROP] || data[dmp_model_pkg::BIT_OVERFLOW]) begin
      lost_flags++;
      fail(cycle, $sformatf("EOC header %08h carries DROP or OVERFLOW", data));
    end
    link_headers.push_back(data);
    link_closed.push_back(link_open);
    link_open.records = {};
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster finder output
  // ---------------------------------------------------------------------------
  function void output_word(longint cycle, bit [31:0] data, bit [1:0] kind);
    dmp_chain_word_t word;

    if (kind == KIND_CONTROL && data == 0) begin
      idles_out++;
      return;
    end
    if (kind == KIND_CONTROL) begin
      headers_out++;
      if (link_headers.size() == 0) begin
        header_faults++;
        fail(cycle, $sformatf("header %08h was not sent by the EOC", data));
        return;
      end
      if (link_headers[0] != data) begin
        header_faults++;
        fail(cycle, $sformatf("header %08h, the EOC sent %08h next", data, link_headers[0]));
      end
      void'(link_headers.pop_front());
      compare(cycle, link_closed.pop_front(), data);
      out_open = {};
      return;
    end

    if (kind == KIND_CLUSTER) clusters_out++;
    else if (kind == KIND_RECORD && (data[0] || data[9])) raw_error_out++;
    else if (kind == KIND_RECORD) raw_fallback_out++;
    word.data = data;
    word.kind = kind;
    out_open.push_back(word);
  endfunction

  // The records of the crossing still open, once both streams are idle.
  function void final_compare(longint cycle);
    if (link_headers.size() > 0) begin
      header_faults += link_headers.size();
      fail(cycle, $sformatf("%0d headers sent by the EOC never left, the first %08h",
                            link_headers.size(), link_headers[0]));
    end
    compare(cycle, link_open, 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Pixels of one crossing
  // ---------------------------------------------------------------------------
  local function int pixel_key(int column, int row);
    return column * MATRIX_ROWS + row;
  endfunction

  local function void record_pixels(bit [31:0] data, ref int count[int]);
    int d;
    d = int'(data[31:30]) * 64 + int'(data[29:24]);
    for (int b = 0; b < 8; b++) begin
      if (data[10 + b]) begin
        int key;
        key = pixel_key(2 * d + b / 4, 4 * int'(data[23:18]) + b % 4);
        count[key] += 1;
      end
    end
  endfunction

  // Returns 0 when a MAP bit points outside the matrix.
  local function bit cluster_pixels(bit [31:0] data, ref int count[int]);
    int column;
    int row;
    int delta_column[7] = '{1, -1, 0, 1, -1, 0, 1};
    int delta_row[7]    = '{0, 1, 1, 1, 2, 2, 2};
    bit in_matrix;

    column = int'(data[31:23]);
    row    = int'(data[22:15]);
    in_matrix = 1'b1;
    count[pixel_key(column, row)] += 1;
    for (int k = 0; k < 7; k++) begin
      if (data[k]) begin
        int c;
        int r;
        c = column + delta_column[k];
        r = row + delta_row[k];
        if (c < 0 || c >= MATRIX_COLUMNS || r >= MATRIX_ROWS) in_matrix = 1'b0;
        else count[pixel_key(c, r)] += 1;
      end
    end
    return in_matrix;
  endfunction

  local function void pixel_fault(longint cycle, int key, int sent, int left, bit [31:0] header);
    fail(cycle, $sformatf("pixel (%0d, %0d) sent %0d and left %0d times, crossing before header %08h",
                          key / MATRIX_ROWS, key % MATRIX_ROWS, sent, left, header));
  endfunction

  local function void compare(longint cycle, dmp_chain_interval_t link, bit [31:0] header);
    int   count_in[int];
    int   count_out[int];
    int   sent[bit [31:0]];
    bit   fines[int];
    int   data_words;
    int   difference;

    crossings++;
    foreach (link.records[i]) begin
      record_pixels(link.records[i], count_in);
      sent[link.records[i]] += 1;
      fines[int'(link.records[i][8:1])] = 1'b1;
    end
    foreach (count_in[key]) pixels_in += count_in[key];

    data_words = 0;
    foreach (out_open[i]) begin
      bit [31:0] data;
      data = out_open[i].data;
      data_words++;
      if (out_open[i].kind == KIND_RECORD) begin
        if (!sent.exists(data) || sent[data] == 0) begin
          record_faults++;
          fail(cycle, $sformatf("record %08h of the crossing before header %08h was not sent by the EOC",
                                data, header));
        end else begin
          sent[data] -= 1;
        end
        record_pixels(data, count_out);
      end else if (out_open[i].kind == KIND_CLUSTER) begin
        if (!cluster_pixels(data, count_out)) begin
          word_faults++;
          fail(cycle, $sformatf("cluster word %08h reaches outside the matrix", data));
        end
        if (!fines.exists(int'(data[14:7]))) begin
          word_faults++;
          fail(cycle, $sformatf("cluster word %08h carries a FINE of no record of its crossing", data));
        end
      end else begin
        word_faults++;
        fail(cycle, $sformatf("word %08h of kind %0d", data, out_open[i].kind));
      end
    end

    // raw records leave unchanged
    foreach (sent[data]) begin
      if (sent[data] > 0 && (data[0] || data[9])) begin
        record_faults += sent[data];
        fail(cycle, $sformatf("raw record %08h of the crossing before header %08h did not leave",
                              data, header));
      end
    end

    foreach (count_in[key]) begin
      int left;
      left       = count_out.exists(key) ? count_out[key] : 0;
      difference = (count_in[key] > left) ? count_in[key] - left : left - count_in[key];
      if (difference != 0) pixel_fault(cycle, key, count_in[key], left, header);
      mismatches += difference;
    end
    foreach (count_out[key]) begin
      if (!count_in.exists(key)) begin
        pixel_fault(cycle, key, 0, count_out[key], header);
        mismatches += count_out[key];
      end
    end

    if (data_words > link.records.size()) begin
      word_faults++;
      fail(cycle, $sformatf("%0d data words out for %0d records, crossing before header %08h",
                            data_words, link.records.size(), header));
    end
  endfunction

  function longint data_words_out();
    return clusters_out + raw_error_out + raw_fallback_out;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Output sink
// -----------------------------------------------------------------------------
class dmp_chain_sink;
  dmp_rng         rng;
  dmp_chain_check check;
  int             ready_low_pm;
  bit             ready;

  bit             prev_active;
  bit             prev_valid;
  bit             prev_ready;
  bit [31:0]      prev_data;
  bit [1:0]       prev_kind;

  longint         last_word_cycle;
  longint         held_cycles;
  longint         ready_low_cycles;
  longint         active_cycles;
  int             errors;

  function new(dmp_rng rng, dmp_chain_check check, int ready_low_pm);
    this.rng          = rng;
    this.check        = check;
    this.ready_low_pm = ready_low_pm;
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR sink: cycle %0d: %s", cycle, msg);
  endfunction

  function void drive_ready(virtual dmp_chain_if vif, bit rst_n);
    ready    = rst_n && !rng.chance(ready_low_pm);
    vif.ready = ready;
  endfunction

  // valid_due: o_valid must be high. valid_low: o_valid must be low.
  function void sample(virtual dmp_chain_if vif, longint cycle, bit rst_n, bit valid_due, bit valid_low);
    if (valid_low && vif.valid !== 1'b0) fail(cycle, "o_valid is not low in reset");
    if (!rst_n) begin
      prev_active = 1'b0;
      return;
    end

    if ($isunknown(vif.valid)) fail(cycle, "o_valid is unknown");
    if (valid_due && vif.valid !== 1'b1) fail(cycle, "o_valid is low out of reset");
    if (vif.valid === 1'b1 && ($isunknown(vif.data) || $isunknown(vif.kind)))
      fail(cycle, "output word is unknown");
    if (valid_due) begin
      active_cycles++;
      if (!ready) ready_low_cycles++;
    end

    // hold rule
    if (prev_active && prev_valid && !prev_ready) begin
      held_cycles++;
      if (vif.valid !== 1'b1) fail(cycle, "o_valid dropped while not accepted");
      else if (vif.data !== prev_data || vif.kind !== prev_kind)
        fail(cycle, $sformatf("output changed while not accepted: %08h/%0d -> %08h/%0d",
                              prev_data, prev_kind, vif.data, vif.kind));
    end

    if (vif.valid === 1'b1 && ready) begin
      if (!(vif.kind == KIND_CONTROL && vif.data == 0)) last_word_cycle = cycle;
      check.output_word(cycle, vif.data, vif.kind);
    end

    prev_active = 1'b1;
    prev_valid  = (vif.valid === 1'b1);
    prev_ready  = ready;
    prev_data   = vif.data;
    prev_kind   = vif.kind;
  endfunction
endclass
