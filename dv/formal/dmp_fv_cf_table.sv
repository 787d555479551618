// =============================================================================
// dmp_fv_cf_table.sv : proof harness of the cluster finder table and walk
// =============================================================================

module dmp_fv_cf_table
  import dmp_cf_pkg::*;
#(
  localparam int LOAD_ENTRIES = 4,

  // the input unit drives the table, else the harness does
  parameter bit WITH_INPUT = 0,

  // the encoder takes every entry offered
  parameter bit WALK_READY = 0
) (
  input logic i_clk,
  input logic i_rst_n,

  // records from the harness
  input logic    i_rec_valid,
  input record_t i_rec,
  input cf_cfg_t i_rec_cfg,
  input logic    i_rec_last,
  input logic    i_close,

  // input port and header queue room, with the input unit
  input logic    i_valid,
  input word_t   i_data,
  input logic    i_ctrl,
  input cf_cfg_t i_cfg,
  input logic    i_hdr_ready,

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

  always_comb a_env_reset_first : assume (started_r || !i_rst_n);

  // ===========================================================================
  // Input contract
  // ===========================================================================
  // The input marks the last record of a full load and closes only an open
  // load, never in the cycle of a record.
  logic    rec_valid;
  logic    rec_ready;
  record_t rec;
  cf_cfg_t rec_cfg;
  logic    rec_last;
  logic    load_close;
  count_t  count_r;
  logic    contract_last;
  logic    contract_close;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if (rec_valid && rec_ready) begin
      count_r <= rec_last ? '0 : count_r + count_t'(1);
    end else if (load_close) begin
      count_r <= '0;
    end
  end

  assign contract_last  = !rec_valid || (rec_last == (count_r == count_t'(LOAD_ENTRIES - 1)));
  assign contract_close = !load_close || ((count_r != '0) && !rec_valid);

  if (!WITH_INPUT) begin : g_harness
    assign rec_valid  = i_rec_valid;
    assign rec        = i_rec;
    assign rec_cfg    = i_rec_cfg;
    assign rec_last   = i_rec_last;
    assign load_close = i_close;

    always_comb a_env_last : assume (contract_last);

    always_comb a_env_close : assume (contract_close);
  end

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
      .i_rec_valid  (rec_valid),
      .o_rec_ready  (rec_ready),
      .i_rec        (rec),
      .i_rec_cfg    (rec_cfg),
      .i_rec_last   (rec_last),
      .i_close      (load_close),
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
  // Input unit
  // ===========================================================================
  // With the input unit in place the contract above is proved, and the
  // handover latency is measured from the input port.
  if (WITH_INPUT) begin : g_input
    logic      ready;
    word_t     hdr;
    load_seq_t hdr_tag;
    logic      hdr_valid;
    logic      load_open;
    logic [3:0] count;

    dmp_cf_input #(
        .LOAD_ENTRIES(LOAD_ENTRIES)
    ) u_input (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_valid       (i_valid),
        .o_ready       (ready),
        .i_data        (i_data),
        .i_ctrl        (i_ctrl),
        .i_cfg         (i_cfg),
        .o_rec_valid   (rec_valid),
        .i_rec_ready   (rec_ready),
        .o_rec         (rec),
        .o_rec_cfg     (rec_cfg),
        .o_rec_last    (rec_last),
        .o_close       (load_close),
        .o_hdr_valid   (hdr_valid),
        .i_hdr_ready   (i_hdr_ready),
        .o_hdr         (hdr),
        .o_hdr_tag     (hdr_tag),
        .o_load_open   (load_open),
        .o_count_record(count[0]),
        .o_count_header(count[1]),
        .o_count_cut   (count[2]),
        .o_count_stall (count[3])
    );

    dmp_fv_cf_top_checks #(
        .LOAD_ENTRIES(LOAD_ENTRIES)
    ) u_latency (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (i_valid),
        .o_ready     (ready),
        .i_data      (i_data),
        .i_ctrl      (i_ctrl),
        .o_valid     (1'b0),
        .i_ready     (1'b0),
        .o_data      ('0),
        .o_kind      (KIND_CONTROL),
        .walk_valid  (walk_valid),
        .walk_ready  (i_walk_ready),
        .walk_first  (walk_first),
        .walk_end    (walk_end),
        .hdr_queued  (1'b0),
        .hdr_head_tag('0),
        .loads_done  ('0)
    );

    if (WALK_READY) begin : g_walk_ready
      always_comb a_env_walk_ready : assume (i_walk_ready);
    end

    always_comb a_input_last : assert (!i_rst_n || contract_last);

    always_comb a_input_close : assert (!i_rst_n || contract_close);

    // slot fields
    logic [1:0] held;
    logic [1:0] record;
    logic [1:0] last;
    logic [1:0] closes;
    logic       closed;
    logic [1:0] opens_r;
    logic [1:0] opens_shifted;
    int         pending_closes;
    int         port_records;

    always_comb begin
      held   = u_input.held_r;
      closed = u_input.closed_r;
      for (int i = 0; i < 2; i++) begin
        record[i] = u_input.slot_r[i].record;
        last[i]   = u_input.slot_r[i].last;
        closes[i] = u_input.slot_r[i].closes;
      end
    end

    // which held records open a load, shifted as the input shifts its slots
    assign opens_shifted = u_input.pop ? {1'b0, opens_r[1]} : opens_r;

    always_ff @(posedge i_clk) begin
      opens_r <= opens_shifted;
      if (u_input.port_take) begin
        if (!(u_input.pop ? held[1] : held[0])) opens_r[0] <= u_input.port_opens;
        else opens_r[1] <= u_input.port_opens;
      end
    end

    // loads closed at the port and not yet at the table
    assign pending_closes = int'(held[0] && ((closes[0] && !closed) || (record[0] && last[0]))) +
        int'(held[1] && (closes[1] || (record[1] && last[1])));

    // records held of the load open at the port
    assign port_records = held[1] ? (int'(record[1] && !last[1]) +
        int'(record[1] && !last[1] && record[0] && !last[0])) :
        int'(held[0] && record[0] && !last[0]);

    function automatic logic slot_ok(int i);
      return (!u_input.slot_r[i].closes || !u_input.slot_r[i].record) &&
          (!u_input.slot_r[i].last || u_input.slot_r[i].record) &&
          (u_input.slot_r[i].header == (!u_input.slot_r[i].record &&
           (u_input.slot_r[i].data[WORD_W-1-:2] != HDR_IDLE)));
    endfunction

    always_comb
      a_input_slots :
      assert (!i_rst_n || ((!held[1] || held[0]) && (u_input.ready_r == !held[1]) &&
              (!closed || (held[0] && closes[0])) && (!held[0] || slot_ok(0)) &&
              (!held[1] || slot_ok(1)) &&
              (!held[1] || record[1] || (closes[1] == (record[0] && !last[0]))) &&
              (!held[1] || !(closes[1] || (record[1] && last[1])) || (record[0] && !last[0])) &&
              (!held[0] || ((held[1] ? (record[1] && !last[1]) : (record[0] && !last[0])) ==
               (u_input.port_count_r != '0))) &&
              (u_latency.loads_closed_r == u_input.port_seq_r) &&
              (u_latency.port_count_r == u_input.port_count_r)));

    // the records of the load filling the table, written and held
    always_comb
      a_input_table :
      assert (!i_rst_n || (
              (!held[0] || !record[0] || (opens_r[0] == (count_r == '0))) &&
              (!held[1] || (opens_r[1] == (record[1] && !(record[0] && !last[0])))) &&
              (!held[0] || !record[0] || !last[0] || (32'(count_r) == LOAD_ENTRIES - 1)) &&
              (!held[1] || !record[1] || !last[1] || (32'(count_r) == LOAD_ENTRIES - 2)) &&
              (!held[0] || !closes[0] || closed || (count_r != '0)) &&
              (!held[0] || record[0] || (closes[0] && !closed) || (count_r == '0)) &&
              (!held[0] || !closes[0] || !closed || (count_r == '0)) &&
              ((pending_closes != 0) ? (int'(u_input.port_count_r) == port_records) :
               (int'(u_input.port_count_r) == int'(count_r) + port_records))));

    // loads closed at the port and not yet handed over, by where they are
    int unstarted_banks;

    always_comb begin
      unstarted_banks = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (u_table.closed_r[b] && (u_walk.u_fv_checks.sent_r[b] == '0)) begin
          unstarted_banks = unstarted_banks + 1;
        end
      end
    end

    always_comb
      a_latency_loads :
      assert (!i_rst_n || ((!u_latency.stalled_r || !WALK_READY) &&
              (u_latency.walk_between_r == (u_walk.u_fv_checks.sent_r == '0)) &&
              (int'(load_seq_t'(u_latency.loads_closed_r - u_latency.loads_started_r)) ==
               pending_closes + int'(u_table.merge_close_r) + unstarted_banks)));

    // how long the next load can have waited, by where it is
    logic drain_unstarted;
    logic slot0_pending;
    int   wait_limit;

    assign drain_unstarted = (unstarted_banks != 0) &&
        (u_walk.u_fv_checks.sent_r[u_table.order_r[0]] == '0);
    assign slot0_pending   = held[0] && ((closes[0] && !closed) || (record[0] && last[0]));
    assign wait_limit      = (unstarted_banks != 0) ? (u_walk.out_valid_r ? 4 : 3) :
        u_table.merge_close_r ? 2 : slot0_pending ? 1 : 0;

    always_comb
      a_latency_wait :
      assert (!i_rst_n || !WALK_READY || !u_latency.waiting || (drain_unstarted &&
              (32'(u_latency.wait_r) <= wait_limit)) || ((unstarted_banks == 0) &&
              (32'(u_latency.wait_r) <= wait_limit)));
  end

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
    ) == 1) && (u_walk.ahead_r == 2'(u_walk.pick_bank_r != drain_onehot)) &&
        !u_walk.remaining_r[0]));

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

    always_comb
      a_walk_unstarted :
      assert (!i_rst_n || ((started[b] || (part_sent[b] == '0)) &&
              ((part_sent[b] == '0) || drain_onehot[b])));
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
