// =============================================================================
// dmp_cf_scoreboard.svh : exact compare and lossless check of the output
// =============================================================================

// Words between two headers. Idle words end segments but cannot be seen at
// the output, so the lossless check works on the spans between headers.
class dmp_cf_span;
  int        pixels[int];
  int        records[bit [31:0]];
  bit [31:0] raw_words[$];
  longint    record_count;
  longint    data_words;
  bit [31:0] header;

  function void add_pixels(int keys[$], int sign);
    foreach (keys[k]) begin
      if (pixels.exists(keys[k])) pixels[keys[k]] += sign;
      else pixels[keys[k]] = sign;
    end
  endfunction

  function void add_record(bit [31:0] word);
    if (records.exists(word)) records[word]++;
    else records[word] = 1;
    record_count++;
  endfunction
endclass

class dmp_cf_scoreboard;
  dmp_cf_model model;
  int          errors;
  bit          trace;

  // exact compare
  longint      compared;
  longint      out_records;
  longint      out_clusters;
  longint      out_headers;
  longint      in_records;
  longint      in_headers;
  longint      in_idles;
  longint      flushed;

  // lossless check
  dmp_cf_span  in_spans[$];
  dmp_cf_span  in_span;
  dmp_cf_span  out_span;
  longint      spans_checked;
  longint      spans_dropped;
  longint      records_checked;
  int          lossless_errors;

  function new(dmp_cf_model model);
    this.model = model;
    this.trace = $test$plusargs("trace");
    in_span    = new();
    out_span   = new();
  endfunction

  function void fail(longint cycle, string msg);
    errors++;
    if (errors <= 20) $display("ERROR scoreboard: cycle %0d: %s", cycle, msg);
  endfunction

  function void lossless_fail(longint cycle, string msg);
    lossless_errors++;
    fail(cycle, {"lossless: ", msg});
  endfunction

  // Words in flight are lost with a reset, so every open expectation goes.
  function void reset();
    flushed += model.expected.size();
    spans_dropped += in_spans.size() + 1;
    model.reset();
    in_spans = {};
    in_span  = new();
    out_span = new();
  endfunction

  // ---------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------
  function void word_in(longint cycle, bit [31:0] data, bit ctrl, bit [31:0] ctrl_value);
    if (trace) $display("trace: cycle %0d in  %s ctrl %04h", cycle, word_text(data, ctrl ? KIND_CONTROL : KIND_RECORD), ctrl_value[15:0]);
    model.word_in(data, ctrl, ctrl_value);

    if (!ctrl) begin
      int keys[$];
      in_records++;
      record_pixels(data, keys);
      in_span.add_pixels(keys, 1);
      in_span.add_record(data);
      if (record_raw_flags(data)) in_span.raw_words.push_back(data);
    end else if (data[31:30] == TYPE_IDLE) begin
      in_idles++;
    end else begin
      in_headers++;
      in_span.header = data;
      in_spans.push_back(in_span);
      in_span = new();
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Output side, non-idle words only
  // ---------------------------------------------------------------------------
  function void word_out(longint cycle, bit [31:0] data, bit [1:0] kind);
    dmp_cf_expect_t item;

    if (trace) $display("trace: cycle %0d out %s", cycle, word_text(data, kind));
    if (model.expected.size() == 0) begin
      fail(cycle, $sformatf("unexpected %s", word_text(data, kind)));
    end else begin
      item = model.expected.pop_front();
      if (item.data !== data || item.kind !== kind)
        fail(cycle, $sformatf("expected %s, seen %s (load %0d)", word_text(item.data, item.kind),
                              word_text(data, kind), item.load));
      else model.step(item.counter);
      compared++;
    end

    case (kind)
      KIND_RECORD: begin
        int keys[$];
        out_records++;
        record_pixels(data, keys);
        out_span.add_pixels(keys, -1);
        out_span.add_record(data);
        out_span.data_words++;
      end
      KIND_CLUSTER: begin
        int keys[$];
        out_clusters++;
        if (!cluster_pixels(data, keys))
          lossless_fail(cycle, $sformatf("%s maps a pixel outside the matrix", word_text(data, kind)));
        out_span.add_pixels(keys, -1);
        out_span.data_words++;
      end
      KIND_CONTROL: begin
        out_headers++;
        if (in_spans.size() == 0) begin
          lossless_fail(cycle, $sformatf("header %08h not yet sent", data));
        end else begin
          dmp_cf_span span;
          span = in_spans.pop_front();
          if (span.header !== data)
            lossless_fail(cycle, $sformatf("header %08h out of order, %08h expected", data, span.header));
          compare_span(cycle, span, out_span);
        end
        out_span = new();
      end
      default: fail(cycle, $sformatf("o_kind %0d sent", kind));
    endcase
  endfunction

  function void compare_span(longint cycle, dmp_cf_span span_in, dmp_cf_span span_out);
    int pixel_errors;
    int raw_left[bit [31:0]];

    spans_checked++;
    records_checked += span_in.record_count;

    // out adds -1 per pixel to its own span, in +1 to its own
    foreach (span_out.pixels[key]) begin
      if (span_in.pixels.exists(key)) span_in.pixels[key] += span_out.pixels[key];
      else span_in.pixels[key] = span_out.pixels[key];
    end
    foreach (span_in.pixels[key]) begin
      if (span_in.pixels[key] != 0) begin
        pixel_errors++;
        if (pixel_errors <= 4)
          lossless_fail(cycle, $sformatf("pixel (%0d, %0d) in %0d times more than out", key / CF_ROWS,
                                         key % CF_ROWS, span_in.pixels[key]));
      end
    end

    foreach (span_out.records[word]) begin
      if (!span_in.records.exists(word) || span_in.records[word] < span_out.records[word])
        lossless_fail(cycle, $sformatf("record %08h sent more often than received", word));
    end
    foreach (span_in.raw_words[i]) begin
      bit [31:0] word;
      word = span_in.raw_words[i];
      if (!raw_left.exists(word)) raw_left[word] = span_out.records.exists(word) ? span_out.records[word] : 0;
      if (raw_left[word] == 0) lossless_fail(cycle, $sformatf("raw record %08h not sent unchanged", word));
      else raw_left[word]--;
    end
    if (span_out.data_words > span_in.record_count)
      lossless_fail(cycle, $sformatf("%0d data words sent for %0d records", span_out.data_words,
                                     span_in.record_count));
  endfunction

  // ---------------------------------------------------------------------------
  // End of test, with the output drained
  // ---------------------------------------------------------------------------
  function int final_check(longint cycle);
    if (model.load_open()) fail(cycle, "the test left a load open");
    if (model.expected.size() > 0) begin
      fail(cycle, $sformatf("%0d expected words not sent, first %s", model.expected.size(),
                            word_text(model.expected[0].data, model.expected[0].kind)));
    end
    if (in_spans.size() > 0) lossless_fail(cycle, $sformatf("%0d headers not sent", in_spans.size()));
    else compare_span(cycle, in_span, out_span);
    return errors;
  endfunction
endclass
