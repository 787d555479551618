// =============================================================================
// dmp_fv_cf_reference.svh : reference links, closure and frames of a load
// =============================================================================

// Included in a module that defines LOAD_ENTRIES, entries_t and relation_t.

function automatic int dcolumn_of(record_t rec);
  return int'(record_dcolumn(rec));
endfunction

function automatic logic groups_adjacent(record_t a, record_t b);
  return (dcolumn_of(a) - dcolumn_of(b) <= 1) && (dcolumn_of(b) - dcolumn_of(a) <= 1) &&
      (int'(a.grow) - int'(b.grow) <= 1) && (int'(b.grow) - int'(a.grow) <= 1);
endfunction

function automatic logic same_group(record_t a, record_t b);
  return (record_dcolumn(a) == record_dcolumn(b)) && (a.grow == b.grow);
endfunction

function automatic logic close_in_time(record_t a, record_t b, fine_t window);
  return (window == fine_t'(TIME_WIN_MAX)) || ((int'(a.fine) - int'(b.fine) <= int'(window)) &&
      (int'(b.fine) - int'(a.fine) <= int'(window)));
endfunction

function automatic entries_t raw_of(record_t [LOAD_ENTRIES-1:0] entries, cf_cfg_t cfg);
  entries_t raw;
  for (int i = 0; i < LOAD_ENTRIES; i++) raw[i] = record_marked(entries[i]) || !cfg.enable;
  return raw;
endfunction

// not raw and not a repeat of an earlier entry that is not raw
function automatic entries_t linkable_of(record_t [LOAD_ENTRIES-1:0] entries, entries_t valid,
                                         cf_cfg_t cfg);
  entries_t raw;
  entries_t linkable;
  raw = raw_of(entries, cfg);
  for (int i = 0; i < LOAD_ENTRIES; i++) begin
    linkable[i] = valid[i] && !raw[i];
    for (int j = 0; j < i; j++) begin
      if (valid[j] && !raw[j] && same_group(entries[i], entries[j])) linkable[i] = 1'b0;
    end
  end
  return linkable;
endfunction

function automatic relation_t links_of(record_t [LOAD_ENTRIES-1:0] entries, entries_t valid,
                                       cf_cfg_t cfg);
  entries_t  linkable;
  relation_t links;
  linkable = linkable_of(entries, valid, cfg);
  for (int i = 0; i < LOAD_ENTRIES; i++) begin
    for (int j = 0; j < LOAD_ENTRIES; j++) begin
      links[i][j] = linkable[i] && linkable[j] && groups_adjacent(entries[i], entries[j]) &&
          close_in_time(entries[i], entries[j], cfg.time_win);
    end
  end
  return links;
endfunction

// reflexive transitive closure over the entries of a set, by Warshall
function automatic relation_t closure_of(relation_t links, entries_t entries);
  relation_t reach;
  for (int i = 0; i < LOAD_ENTRIES; i++) begin
    for (int j = 0; j < LOAD_ENTRIES; j++) begin
      reach[i][j] = entries[i] && entries[j] && (links[i][j] || (i == j));
    end
  end
  for (int k = 0; k < LOAD_ENTRIES; k++) begin
    for (int i = 0; i < LOAD_ENTRIES; i++) begin
      for (int j = 0; j < LOAD_ENTRIES; j++) begin
        reach[i][j] = reach[i][j] || (reach[i][k] && reach[k][j]);
      end
    end
  end
  return reach;
endfunction

// membership within a set, as a relation
function automatic relation_t member_within(relation_t rows, entries_t entries);
  relation_t restricted;
  for (int i = 0; i < LOAD_ENTRIES; i++) restricted[i] = entries[i] ? (rows[i] & entries) : '0;
  return restricted;
endfunction

function automatic logic is_equivalence(relation_t rows, entries_t entries);
  logic ok;
  ok = 1'b1;
  for (int i = 0; i < LOAD_ENTRIES; i++) begin
    if (entries[i]) begin
      if (!rows[i][i] || ((rows[i] & ~entries) != '0)) ok = 1'b0;
      for (int j = 0; j < LOAD_ENTRIES; j++) begin
        if (entries[j] && (rows[i][j] != rows[j][i])) ok = 1'b0;
        if (entries[j] && rows[i][j] && ((rows[j] & ~rows[i] & entries) != '0)) ok = 1'b0;
      end
    end
  end
  return ok;
endfunction

function automatic logic frame_ok(record_t [LOAD_ENTRIES-1:0] entries, entries_t valid,
                                  relation_t frame);
  logic ok;
  ok = 1'b1;
  for (int i = 0; i < LOAD_ENTRIES; i++) begin
    for (int j = i; j < LOAD_ENTRIES; j++) begin
      if (valid[i] && valid[j] && (frame[i][j] != groups_adjacent(entries[i], entries[j])))
        ok = 1'b0;
    end
  end
  return ok;
endfunction
