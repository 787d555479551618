// =============================================================================
// dmp_fv_cf_table.sv : proof harness of the cluster finder table and walk
// =============================================================================

module dmp_fv_cf_table
  import dmp_cf_pkg::*;
#(
  localparam int LOAD_ENTRIES = 4
) (
  input logic i_clk,
  input logic i_rst_n,

  // records from the input
  input logic    i_rec_valid,
  input record_t i_rec,
  input cf_cfg_t i_rec_cfg,
  input logic    i_rec_last,
  input logic    i_close,

  // encoder side of the walk
  input logic i_walk_ready
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;
  typedef logic [LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] relation_t;
  typedef logic [NUM_BANKS-1:0] bank_vec_t;
  typedef logic [$clog2(LOAD_ENTRIES+1)-1:0] count_t;

  `include "dmp_fv_cf_reference.svh"

  // ===========================================================================
  // Reset in the first cycle
  // ===========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  a_env_reset_first :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // ===========================================================================
  // Input contract
  // ===========================================================================
  // The input marks the last record of a full load and closes only an open
  // load, never in the cycle of a record.
  logic   rec_ready;
  count_t count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (i_rec_valid && rec_ready) begin
      count_r <= i_rec_last ? '0 : count_r + count_t'(1);
    end else if (i_close) begin
      count_r <= '0;
    end
  end

  a_env_last :
  assume property (@(posedge i_clk) !i_rec_valid ||
                   (i_rec_last == (count_r == count_t'(LOAD_ENTRIES - 1))));

  a_env_close :
  assume property (@(posedge i_clk) !i_close || ((count_r != '0) && !i_rec_valid));

  // ===========================================================================
  // Design
  // ===========================================================================
  logic                                             drain_valid;
  logic        [      BANK_W-1:0]                   drain_bank;
  logic                                             next_valid;
  logic        [      BANK_W-1:0]                   next_bank;
  logic                                             release_bank;
  record_t     [   NUM_BANKS-1:0][LOAD_ENTRIES-1:0] bank_entry;
  entries_t    [   NUM_BANKS-1:0]                   bank_valid;
  entries_t    [   NUM_BANKS-1:0]                   bank_raw;
  logic        [   NUM_BANKS-1:0]                   bank_disabled;
  relation_t   [   NUM_BANKS-1:0]                   bank_member;
  relation_t   [   NUM_BANKS-1:0]                   bank_frame;
  logic        [BANK_COUNT_W-1:0]                   banks_busy;

  logic                                             walk_valid;
  record_t                                          walk_rec;
  logic                                             walk_raw;
  raw_reason_e                                      walk_reason;
  logic                                             walk_first;
  logic                                             walk_last;
  logic                                             walk_end;
  logic                                             count_piece;

  dmp_cf_table #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rec_valid  (i_rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (i_rec),
      .i_rec_cfg    (i_rec_cfg),
      .i_rec_last   (i_rec_last),
      .i_close      (i_close),
      .o_drain_valid(drain_valid),
      .o_drain_bank (drain_bank),
      .o_next_valid (next_valid),
      .o_next_bank  (next_bank),
      .i_release    (release_bank),
      .o_entry      (bank_entry),
      .o_entry_valid(bank_valid),
      .o_entry_raw  (bank_raw),
      .o_disabled   (bank_disabled),
      .o_member     (bank_member),
      .o_frame      (bank_frame),
      .o_banks_busy (banks_busy)
  );

  dmp_cf_walk #(
      .LOAD_ENTRIES(LOAD_ENTRIES)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_drain_valid(drain_valid),
      .i_drain_bank (drain_bank),
      .i_next_valid (next_valid),
      .i_next_bank  (next_bank),
      .o_release    (release_bank),
      .i_entry      (bank_entry),
      .i_entry_valid(bank_valid),
      .i_entry_raw  (bank_raw),
      .i_disabled   (bank_disabled),
      .i_member     (bank_member),
      .i_frame      (bank_frame),
      .o_valid      (walk_valid),
      .i_ready      (i_walk_ready),
      .o_rec        (walk_rec),
      .o_raw        (walk_raw),
      .o_reason     (walk_reason),
      .o_first      (walk_first),
      .o_last       (walk_last),
      .o_end        (walk_end),
      .o_count_piece(count_piece)
  );

  // ===========================================================================
  // Table invariants
  // ===========================================================================
  // Written entries of the filling bank, those merged, and the one whose
  // merge is pending.
  bank_vec_t fill_bank;
  bank_vec_t closing_bank;
  entries_t  written;
  entries_t  pending;
  entries_t  merged;
  cf_cfg_t   fill_cfg;

  assign fill_bank    = u_table.fill_valid_r ? u_table.fill_bank_r : '0;
  assign closing_bank = u_table.merge_close_r ? u_table.merge_bank_r : '0;
  assign written      = u_table.fill_used_r;
  assign pending      = (u_table.merge_bank_r & fill_bank) != '0 ? u_table.merge_self_r : '0;
  assign merged       = written & ~pending;

  always_comb begin
    fill_cfg = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fill_bank[b]) fill_cfg |= u_table.u_fv_checks.cfg_r[b];
    end
  end

  always_comb a_formal_count : assert (!i_rst_n || (u_table.fill_valid_r == (count_r != '0)));

  always_comb a_formal_count_range : assert (!i_rst_n || (32'(count_r) < LOAD_ENTRIES));

  always_comb
    a_formal_fill_next : assert (!i_rst_n || (u_table.fill_next_r == (entries_t'(1) << count_r)));

  always_comb
    a_formal_fill_used :
    assert (!i_rst_n || (u_table.fill_used_r ==
                   entries_t'((entries_t'(1) << count_r) - entries_t'(1))));

  always_comb
    a_formal_fill_bank :
    assert (!i_rst_n || (u_table.fill_valid_r ? ($countones(
        u_table.fill_bank_r
    ) == 1) : (u_table.fill_bank_r == '0)));

  always_comb
    a_formal_busy :
    assert (!i_rst_n || (u_table.busy_r == (u_table.closed_r | fill_bank | closing_bank)));

  always_comb
    a_formal_busy_apart :
    assert (!i_rst_n || (((u_table.closed_r & fill_bank) == '0) &&
                   ((u_table.closed_r & closing_bank) == '0) && ((fill_bank & closing_bank) == '0)));

  always_comb
    a_formal_merge_bank :
    assert (!i_rst_n || (u_table.merge_bank_r == '0) || (($countones(
        u_table.merge_bank_r
    ) == 1) && ((u_table.merge_bank_r & ~(fill_bank | closing_bank)) == '0)));

  always_comb
    a_formal_closing_alone : assert (!i_rst_n || !u_table.merge_close_r || !u_table.fill_valid_r);

  always_comb
    a_formal_merge_close :
    assert (!i_rst_n || !u_table.merge_close_r || (u_table.merge_bank_r != '0));

  always_comb
    a_formal_merge_self :
    assert (!i_rst_n || (u_table.merge_bank_r == '0) ||
                   (u_table.merge_self_r == (u_table.merge_close_r ?
                    entries_t'(1) << (LOAD_ENTRIES - 1) : u_table.fill_next_r >> 1)));

  always_comb
    a_formal_fill_window :
    assert (!i_rst_n || !u_table.fill_valid_r || (
                   (u_table.fill_time_win_r == fill_cfg.time_win) &&
                   (u_table.fill_time_any_r == (fill_cfg.time_win == fine_t'(TIME_WIN_MAX))) &&
                   (u_table.fill_disabled_r == !fill_cfg.enable)));

  // closed banks in close order
  always_comb
    a_formal_closed_count :
    assert (!i_rst_n || (32'(u_table.closed_count_r) == $countones(u_table.closed_r)));

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_order
    always_comb
      a_formal_order :
      assert (!i_rst_n || (32'(u_table.closed_count_r) <= k) || (
                     (32'(u_table.order_r[k]) < NUM_BANKS) &&
                     u_table.closed_r[u_table.order_r[k]]));

    for (genvar m = 0; m < k; m++) begin : g_apart
      always_comb
        a_formal_order_apart :
        assert (!i_rst_n || (32'(u_table.closed_count_r) <= k) ||
                       (u_table.order_r[k] != u_table.order_r[m]));
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    cf_cfg_t cfg;
    record_t [LOAD_ENTRIES-1:0] entries;
    entries_t valid;
    relation_t links;
    entries_t linkable;

    assign cfg      = u_table.u_fv_checks.cfg_r[b];
    assign entries  = u_table.entry_r[b];
    assign valid    = fill_bank[b] ? written : u_table.valid_r[b];
    assign links    = links_of(entries, valid, cfg);
    assign linkable = linkable_of(entries, valid, cfg);

    always_comb
      a_formal_valid : assert (!i_rst_n || !fill_bank[b] || (u_table.valid_r[b] == written));

    always_comb
      a_formal_closing_valid :
      assert (!i_rst_n || !(closing_bank[b] || u_table.closed_r[b]) ||
                     ((u_table.valid_r[b] != '0) &&
                      ((u_table.valid_r[b] & (u_table.valid_r[b] + entries_t'(1))) == '0)));

    always_comb
      a_formal_flags :
      assert (!i_rst_n || !u_table.busy_r[b] || (((u_table.raw_r[b] & valid) == (raw_of(
          entries, cfg
      ) & valid)) && ((u_table.linkable_r[b] & valid) == linkable)));

    always_comb
      a_formal_member_merged :
      assert (!i_rst_n || !fill_bank[b] || (member_within(
          u_table.member[b], merged
      ) == closure_of(
          links, merged
      )));

    for (genvar i = 0; i < LOAD_ENTRIES; i++) begin : g_entry
      always_comb
        a_formal_member_apart :
        assert (!i_rst_n || !(fill_bank[b] || closing_bank[b]) ||
                       !valid[i] || ((u_table.member[b][i] & ~(
                           (closing_bank[b] ? valid & ~u_table.merge_self_r : merged) |
                           entries_t'(1) << i)) == '0));

      always_comb
        a_formal_frame :
        assert (!i_rst_n || !u_table.busy_r[b] || !valid[i] || (
                       (u_table.o_frame[b][i] & ~valid) == '0) && frame_row_ok(
            i, entries, valid, u_table.o_frame[b][i]
        ));
    end

    always_comb
      a_formal_merge_links :
      assert (!i_rst_n || (u_table.merge_bank_r == '0) ||
                     (u_table.merge_links_r[b] ==
                     (u_table.merge_bank_r[b] ? merge_links(
          links, u_table.merge_self_r
      ) : '0)));

    always_comb
      a_formal_closing_member :
      assert (!i_rst_n || !closing_bank[b] || (member_within(
          u_table.member[b], valid & ~u_table.merge_self_r
      ) == closure_of(
          links, valid & ~u_table.merge_self_r
      )));
  end

  // ===========================================================================
  // Walk invariants
  // ===========================================================================
  // Every entry of a started bank is sent, in the output register, in the
  // rest of the piece being sent, in the queued piece or left to pick.
  bank_vec_t drain_onehot;
  bank_vec_t next_onehot;
  entries_t  handed;
  bank_vec_t handed_bank;

  assign drain_onehot = bank_vec_t'(1) << u_table.order_r[0];
  assign next_onehot  = bank_vec_t'(1) << u_table.order_r[1];
  assign handed       = u_walk.u_fv_checks.handed_entry_r;
  assign handed_bank  = u_walk.u_fv_checks.handed_bank_r;

  entries_t  [NUM_BANKS-1:0] part_sent;
  entries_t  [NUM_BANKS-1:0] part_out;
  entries_t  [NUM_BANKS-1:0] part_send;
  entries_t  [NUM_BANKS-1:0] part_piece;
  entries_t  [NUM_BANKS-1:0] part_pick;
  entries_t  [NUM_BANKS-1:0] part_all;
  bank_vec_t                 started;
  bank_vec_t                 picked;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      part_sent[b] = u_walk.u_fv_checks.sent_r[b];
      part_out[b] = (u_walk.out_valid_r && handed_bank[b]) ? handed : '0;
      part_send[b] = (u_walk.send_valid_r && u_walk.send_bank_r[b]) ? u_walk.send_entries_r : '0;
      part_piece[b] = (u_walk.piece_valid_r && u_walk.piece_bank_r[b]) ?
          u_walk.piece_entries_r : '0;
      part_pick[b] = (u_walk.pick_active_r && u_walk.pick_bank_r[b]) ? u_walk.remaining_r : '0;
      part_all[b] = part_sent[b] | part_out[b] | part_send[b] | part_piece[b] | part_pick[b];
      started[b] = (part_all[b] != '0);
      picked[b] = started[b] && !(u_walk.pick_active_r && u_walk.pick_bank_r[b]);
    end
  end

  always_comb a_walk_ahead : assert (!i_rst_n || (32'(u_walk.ahead_r) == $countones(picked)));

  always_comb
    a_walk_started :
    assert (!i_rst_n || ((started & ~drain_onehot) == '0) || (
                   (32'(u_table.closed_count_r) >= 2) && ((started & ~drain_onehot) == next_onehot) &&
                   picked[u_table.order_r[0]]));

  always_comb
    a_walk_pick :
    assert (!i_rst_n || !u_walk.pick_active_r || ((u_walk.remaining_r != '0) && ($countones(
        u_walk.pick_bank_r
    ) == 1) && (u_walk.ahead_r == 2'(u_walk.pick_bank_r != drain_onehot))));

  always_comb
    a_walk_send :
    assert (!i_rst_n || !u_walk.send_valid_r || (u_walk.out_valid_r &&
                   (u_walk.send_bank_r == handed_bank) && (u_walk.send_entries_r != '0) && !u_walk.send_raw_r &&
                   !u_walk.out_last_r));

  always_comb
    a_walk_piece :
    assert (!i_rst_n || !u_walk.piece_valid_r || ((u_walk.piece_entries_r != '0) && ($countones(
        u_walk.piece_bank_r
    ) == 1)));

  always_comb
    a_walk_out :
    assert (!i_rst_n || !u_walk.out_valid_r || (
                   (u_walk.out_last_r == !u_walk.send_valid_r) &&
                   (u_walk.out_end_r == (u_walk.out_last_r && !started_beyond_out()))));

  always_comb
    a_walk_item_open :
    assert (!i_rst_n || (u_walk.u_fv_checks.item_open_r ==
                   (u_walk.out_valid_r && !u_walk.out_first_r)));

  always_comb
    a_walk_send_end :
    assert (!i_rst_n || !u_walk.send_valid_r || (u_walk.send_end_r ==
                   ((part_piece[u_table.order_r[0]] | part_pick[u_table.order_r[0]]) == '0)));

  always_comb
    a_walk_piece_end :
    assert (!i_rst_n || !u_walk.piece_valid_r || (u_walk.piece_end_r ==
                   !(u_walk.pick_active_r && (u_walk.pick_bank_r == u_walk.piece_bank_r))));

  always_comb
    a_walk_piece_raw :
    assert (!i_rst_n || !u_walk.piece_valid_r || (u_walk.piece_raw_r == ((lowest_of(
        u_walk.piece_entries_r
    ) & raw_in(
        u_walk.piece_bank_r
    )) != '0)));

  always_comb
    a_walk_piece_raw_alone :
    assert (!i_rst_n || !u_walk.piece_valid_r || !u_walk.piece_raw_r || ($countones(
        u_walk.piece_entries_r
    ) == 1));

  always_comb
    a_walk_out_raw_alone :
    assert (!i_rst_n || !u_walk.out_valid_r || !u_walk.out_raw_r ||
                   (u_walk.out_first_r && !u_walk.send_valid_r));

  always_comb
    a_walk_out_raw :
    assert (!i_rst_n || !u_walk.out_valid_r || (u_walk.out_raw_r == ((handed & raw_in(
        handed_bank
    )) != '0)));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_walk_bank
    always_comb
      a_walk_parts :
      assert (!i_rst_n || !started[b] || (u_table.closed_r[b] &&
                     (part_all[b] == u_table.valid_r[b]) && (part_sent[b] != part_all[b]) &&
                     ($countones(
          part_all[b]
      ) == ($countones(
          part_sent[b]
      ) + $countones(
          part_out[b]
      ) + $countones(
          part_send[b]
      ) + $countones(
          part_piece[b]
      ) + $countones(
          part_pick[b]
      )))));

    always_comb a_walk_unstarted : assert (!i_rst_n || started[b] || (part_sent[b] == '0));
  end

  // the queued piece and the output register start at the lowest entry left
  always_comb
    a_walk_piece_first :
    assert (!i_rst_n || !u_walk.piece_valid_r || (lowest_of(
        u_walk.piece_entries_r
    ) == lowest_of(
        u_walk.piece_entries_r | part_pick_of(u_walk.piece_bank_r)
    )) && (u_walk.piece_entries_r == (piece_of(
        u_walk.piece_bank_r, lowest_of(u_walk.piece_entries_r)
    ) & (u_walk.piece_entries_r | part_pick_of(
        u_walk.piece_bank_r
    )))));

  always_comb
    a_walk_out_first :
    assert (!i_rst_n || !u_walk.out_valid_r || !u_walk.out_first_r || (handed == lowest_of(
        handed | part_send_of(handed_bank) | part_piece_of(handed_bank) | part_pick_of(handed_bank)
    )) && ((handed | part_send_of(
        handed_bank
    )) == (piece_of(
        handed_bank, handed
    ) & (handed | part_send_of(
        handed_bank
    ) | part_piece_of(
        handed_bank
    ) | part_pick_of(
        handed_bank
    )))));

  always_comb
    a_walk_out_rest :
    assert (!i_rst_n || !u_walk.out_valid_r || u_walk.out_first_r || (
                   (u_walk.u_fv_checks.item_sent_r | handed | part_send_of(
        handed_bank
    )) == u_walk.u_fv_checks.item_piece_r) &&
        ((u_walk.u_fv_checks.item_sent_r & (handed | part_send_of(
        handed_bank
    ))) == '0) && ((u_walk.u_fv_checks.item_sent_r & ~part_sent[u_table.order_r[0]]) == '0) &&
                   ((u_walk.u_fv_checks.item_first_r & ~u_walk.u_fv_checks.item_sent_r) == '0) &&
                   (lowest_of(u_walk.u_fv_checks.item_first_r | part_out_of(handed_bank) |
                              part_send_of(handed_bank) | part_piece_of(handed_bank) |
                              part_pick_of(handed_bank)) == u_walk.u_fv_checks.item_first_r) &&
                   (u_walk.u_fv_checks.item_piece_r == (piece_of(
                   handed_bank, u_walk.u_fv_checks.item_first_r) & (u_walk.u_fv_checks.item_sent_r |
                   part_out_of(handed_bank) | part_send_of(handed_bank) |
                   part_piece_of(handed_bank) | part_pick_of(handed_bank)))));

  function automatic logic started_beyond_out();
    return ((part_piece[u_table.order_r[0]] | part_pick[u_table.order_r[0]]) != '0);
  endfunction

  function automatic entries_t lowest_of(entries_t entries);
    entries_t lowest;
    lowest = '0;
    for (int i = LOAD_ENTRIES - 1; i >= 0; i--) if (entries[i]) lowest = entries_t'(1) << i;
    return lowest;
  endfunction

  function automatic entries_t raw_in(bank_vec_t bank);
    entries_t raw;
    raw = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank[b]) raw |= u_table.raw_r[b];
    return raw;
  endfunction

  function automatic entries_t part_out_of(bank_vec_t bank);
    entries_t part;
    part = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank[b]) part |= part_out[b];
    return part;
  endfunction

  function automatic entries_t part_send_of(bank_vec_t bank);
    entries_t part;
    part = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank[b]) part |= part_send[b];
    return part;
  endfunction

  function automatic entries_t part_piece_of(bank_vec_t bank);
    entries_t part;
    part = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank[b]) part |= part_piece[b];
    return part;
  endfunction

  function automatic entries_t part_pick_of(bank_vec_t bank);
    entries_t part;
    part = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (bank[b]) part |= part_pick[b];
    return part;
  endfunction

  // members of the cluster of an entry
  function automatic entries_t cluster_of(bank_vec_t bank, entries_t first);
    entries_t cluster;
    cluster = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < LOAD_ENTRIES; i++) begin
        if (bank[b] && first[i]) cluster |= u_table.member[b][i];
      end
    end
    return cluster;
  endfunction

  // members of the cluster of an entry within its frame
  function automatic entries_t piece_of(bank_vec_t bank, entries_t first);
    entries_t piece;
    piece = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < LOAD_ENTRIES; i++) begin
        if (bank[b] && first[i]) piece |= u_table.member[b][i] & u_table.o_frame[b][i];
      end
    end
    return piece;
  endfunction

  function automatic entries_t merge_links(relation_t links, entries_t self);
    entries_t row;
    row = '0;
    for (int i = 0; i < LOAD_ENTRIES; i++) if (self[i]) row = links[i] & (self - entries_t'(1));
    return row;
  endfunction

  function automatic logic frame_row_ok(int i, record_t [LOAD_ENTRIES-1:0] entries, entries_t valid,
                                        entries_t row);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < LOAD_ENTRIES; j++) begin
      if (valid[j] && (j >= i) && (row[j] != groups_adjacent(entries[i], entries[j]))) ok = 1'b0;
    end
    return ok;
  endfunction

  // ===========================================================================
  // Cover
  // ===========================================================================
  always_comb begin
    if (i_rst_n) begin
      c_bank_full : cover (u_table.write && u_table.fill_next_r[LOAD_ENTRIES-1]);
      c_banks_busy : cover (&u_table.busy_r);
      c_banks_closed : cover (&u_table.closed_r);
      c_repeated : cover (u_table.write && u_table.new_repeated);
      c_merge_two : cover (u_table.merge_bank_r != '0 &&
                           $countones(u_table.merge_links_r[u_table.order_r[0]] |
                                      u_table.merge_links_r[u_table.order_r[1]] |
                                      u_table.merge_links_r[u_table.order_r[2]]) > 1);
      c_piece_of_three : cover (walk_valid && i_walk_ready && walk_last && !walk_first &&
                                ($countones(u_walk.u_fv_checks.item_sent_r) == 2));
      c_frame_split : cover (walk_valid && walk_first && ((cluster_of(handed_bank, handed) &
                             ~piece_of(handed_bank, handed) & u_walk.u_fv_checks.unsent) != '0));
      c_raw_item : cover (walk_valid && walk_raw);
      c_two_ahead : cover (u_walk.ahead_r == 2'd2);
    end
  end

endmodule
