// =============================================================================
// dmp_cf_table.sv : entry banks with link compare and membership merge
// =============================================================================

module dmp_cf_table
  import dmp_cf_pkg::*;
#(
  parameter int LOAD_ENTRIES = LOAD_MAX
) (
  input logic i_clk,
  input logic i_rst_n,

  // records from the input
  input  logic    i_rec_valid,
  output logic    o_rec_ready,
  input  record_t i_rec,
  input  cf_cfg_t i_rec_cfg,
  input  logic    i_rec_last,
  input  logic    i_close,

  // closed banks, oldest first
  output logic              o_drain_valid,
  output logic [BANK_W-1:0] o_drain_bank,
  output logic              o_next_valid,
  output logic [BANK_W-1:0] o_next_bank,
  input  logic              i_release,

  // bank contents
  output record_t [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   o_entry,
  output logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   o_entry_valid,
  output logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0]                   o_entry_raw,
  output logic    [NUM_BANKS-1:0]                                     o_disabled,
  output logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] o_member,
  output logic    [NUM_BANKS-1:0][LOAD_ENTRIES-1:0][LOAD_ENTRIES-1:0] o_frame,

  output logic [BANK_COUNT_W-1:0] o_banks_busy
);

  typedef logic [LOAD_ENTRIES-1:0] entries_t;
  typedef logic [NUM_BANKS-1:0] bank_vec_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Positions carry one spare bit, so that D + 1 at 255 and D - 1 at 0 match
  // no stored entry and nothing wraps at the matrix edge.
  localparam int WIDE_DCOLUMN_W = DCOLUMN_W + 1;
  localparam int WIDE_GROW_W = GROW_W + 1;

  // Membership is symmetric and frame bits below the diagonal are 0, and
  // both have a set diagonal, so only the pairs i < j are stored, column by
  // column.
  localparam int NUM_PAIRS = LOAD_ENTRIES * (LOAD_ENTRIES - 1) / 2;

  typedef logic [NUM_PAIRS-1:0] pair_vec_t;

  function automatic int pair_index(int i, int j);
    return j * (j - 1) / 2 + i;
  endfunction

  function automatic bank_t bank_index(bank_vec_t onehot);
    bank_t index;
    index = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (onehot[b]) index |= bank_t'(b);
    end
    return index;
  endfunction

  function automatic bank_vec_t bank_onehot(bank_t index);
    bank_vec_t onehot;
    for (int b = 0; b < NUM_BANKS; b++) onehot[b] = (index == bank_t'(b));
    return onehot;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================
  record_t   [   NUM_BANKS-1:0][LOAD_ENTRIES-1:0] entry_r;
  entries_t  [   NUM_BANKS-1:0]                   valid_r;
  entries_t  [   NUM_BANKS-1:0]                   raw_r;
  entries_t  [   NUM_BANKS-1:0]                   linkable_r;
  logic      [   NUM_BANKS-1:0]                   disabled_r;
  pair_vec_t [   NUM_BANKS-1:0]                   member_r;
  pair_vec_t [   NUM_BANKS-1:0]                   near_r;
  entries_t  [   NUM_BANKS-1:0][LOAD_ENTRIES-1:0] member;

  // ===========================================================================
  // Bank state
  // ===========================================================================
  bank_vec_t                                      busy_r;
  bank_vec_t                                      closed_r;
  bank_t     [   NUM_BANKS-1:0]                   order_r;
  logic      [BANK_COUNT_W-1:0]                   closed_count_r;

  // filling bank
  logic                                           fill_valid_r;
  bank_vec_t                                      fill_bank_r;
  entries_t                                       fill_next_r;
  entries_t                                       fill_used_r;
  fine_t                                          fill_time_win_r;
  logic                                           fill_time_any_r;
  logic                                           fill_disabled_r;

  // merge stage
  logic                                           merge_close_r;
  bank_vec_t                                      merge_bank_r;
  entries_t                                       merge_self_r;
  entries_t  [   NUM_BANKS-1:0]                   merge_links_r;

  logic                                           write;
  logic                                           open;
  logic                                           last;
  bank_vec_t                                      free_first;
  bank_vec_t                                      write_bank;
  logic                                           close_fill;
  logic                                           enqueue;
  bank_t                                          enqueue_bank;

  always_comb begin
    free_first = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (!busy_r[b]) free_first = bank_vec_t'(1) << b;
    end
  end

  assign o_rec_ready = fill_valid_r || !(&busy_r);
  assign write       = i_rec_valid && o_rec_ready;
  assign open        = write && !fill_valid_r;
  assign write_bank  = fill_valid_r ? fill_bank_r : free_first;
  assign last        = i_rec_last || fill_next_r[LOAD_ENTRIES-1];

  // ===========================================================================
  // Compare with the filling bank
  // ===========================================================================
  record_t  [  LOAD_ENTRIES-1:0] fill_entry;
  entries_t                      fill_raw;
  entries_t                      fill_linkable;

  logic     [WIDE_DCOLUMN_W-1:0] new_column;
  logic     [WIDE_DCOLUMN_W-1:0] new_column_up;
  logic     [WIDE_DCOLUMN_W-1:0] new_column_down;
  logic     [   WIDE_GROW_W-1:0] new_row;
  logic     [   WIDE_GROW_W-1:0] new_row_up;
  logic     [   WIDE_GROW_W-1:0] new_row_down;
  logic     [          FINE_W:0] fine_high;
  logic     [          FINE_W:0] fine_low;

  entries_t                      adjacent;
  entries_t                      same_group;
  entries_t                      close_in_time;
  logic                          new_raw;
  logic                          new_repeated;
  logic                          new_linkable;
  entries_t                      links;

  always_comb begin
    fill_entry    = '0;
    fill_raw      = '0;
    fill_linkable = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (fill_bank_r[b]) begin
        fill_entry |= entry_r[b];
        fill_raw |= raw_r[b];
        fill_linkable |= linkable_r[b];
      end
    end
  end

  // neighbour positions and the fine window, once per record
  always_comb begin
    new_column      = {1'b0, record_dcolumn(i_rec)};
    new_column_up   = new_column + WIDE_DCOLUMN_W'(1);
    new_column_down = new_column - WIDE_DCOLUMN_W'(1);
    new_row         = {1'b0, i_rec.grow};
    new_row_up      = new_row + WIDE_GROW_W'(1);
    new_row_down    = new_row - WIDE_GROW_W'(1);
    fine_high       = {1'b0, i_rec.fine} + {1'b0, fill_time_win_r};
    fine_low        = {1'b0, i_rec.fine} - {1'b0, fill_time_win_r};
  end

  always_comb begin
    for (int i = 0; i < LOAD_ENTRIES; i++) begin
      logic [WIDE_DCOLUMN_W-1:0] column;
      logic [   WIDE_GROW_W-1:0] row;
      logic [          FINE_W:0] fine;
      logic                      column_same;
      logic                      row_same;
      logic                      column_near;
      logic                      row_near;
      logic                      above_low;

      column           = {1'b0, record_dcolumn(fill_entry[i])};
      row              = {1'b0, fill_entry[i].grow};
      fine             = {1'b0, fill_entry[i].fine};
      column_same      = (column == new_column);
      row_same         = (row == new_row);
      column_near      = column_same || (column == new_column_up) || (column == new_column_down);
      row_near         = row_same || (row == new_row_up) || (row == new_row_down);

      // fine_low below 0 passes every entry
      above_low        = fine_low[FINE_W] || (fine[FINE_W-1:0] >= fine_low[FINE_W-1:0]);

      adjacent[i]      = column_near && row_near && fill_used_r[i];
      same_group[i]    = column_same && row_same && fill_used_r[i] && !fill_raw[i];
      close_in_time[i] = fill_time_any_r || (above_low && (fine <= fine_high));
    end
  end

  assign new_raw = record_marked(i_rec) || (fill_valid_r ? fill_disabled_r : !i_rec_cfg.enable);
  assign new_repeated = !new_raw && (|same_group);
  assign new_linkable = !new_raw && !new_repeated;
  assign links = new_linkable ? (adjacent & close_in_time & fill_linkable) : '0;

  // ===========================================================================
  // Write
  // ===========================================================================
  // entries, flags and frame
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (write && write_bank[b]) begin
        for (int i = 0; i < LOAD_ENTRIES; i++) begin
          if (fill_next_r[i]) begin
            entry_r[b][i]    <= i_rec;
            raw_r[b][i]      <= new_raw;
            linkable_r[b][i] <= new_linkable;
          end
        end
        if (open) disabled_r[b] <= !i_rec_cfg.enable;

        // own row cleared, neighbours in its column set
        for (int j = 1; j < LOAD_ENTRIES; j++) begin
          for (int i = 0; i < j; i++) begin
            if (fill_next_r[i]) near_r[b][pair_index(i, j)] <= 1'b0;
            else if (fill_next_r[j] && adjacent[i]) near_r[b][pair_index(i, j)] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (write && write_bank[b]) valid_r[b] <= fill_used_r | fill_next_r;
      end
    end
  end

  // filling bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r    <= 1'b0;
      fill_bank_r     <= '0;
      fill_next_r     <= entries_t'(1);
      fill_used_r     <= '0;
      fill_time_win_r <= '0;
      fill_time_any_r <= 1'b0;
      fill_disabled_r <= 1'b0;
    end else if (write) begin
      if (last) begin
        fill_valid_r <= 1'b0;
        fill_bank_r  <= '0;
        fill_next_r  <= entries_t'(1);
        fill_used_r  <= '0;
      end else begin
        fill_valid_r <= 1'b1;
        fill_bank_r  <= write_bank;
        fill_next_r  <= fill_next_r << 1;
        fill_used_r  <= fill_used_r | fill_next_r;
      end
      if (open) begin
        fill_time_win_r <= i_rec_cfg.time_win;
        fill_time_any_r <= (i_rec_cfg.time_win == fine_t'(TIME_WIN_MAX));
        fill_disabled_r <= !i_rec_cfg.enable;
      end
    end else if (close_fill) begin
      fill_valid_r <= 1'b0;
      fill_bank_r  <= '0;
      fill_next_r  <= entries_t'(1);
      fill_used_r  <= '0;
    end
  end

  // ===========================================================================
  // Membership merge
  // ===========================================================================
  // The union of the linked clusters is formed from the registered link
  // vector in the cycle after the write. The next record compares against
  // the stored entry and flags, which are written at once, so only the
  // membership lags, and it is complete one cycle after the last write.
  //
  // Pairs of an entry with later ones are cleared when it is written, so a
  // merge only sets the pairs of its union, and no entry joins a cluster
  // before its own merge.
  entries_t merge_union;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < LOAD_ENTRIES; i++) begin
        for (int j = 0; j < LOAD_ENTRIES; j++) begin
          if (j > i) member[b][i][j] = member_r[b][pair_index(i, j)];
          else if (j < i) member[b][i][j] = member_r[b][pair_index(j, i)];
          else member[b][i][j] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_close_r <= 1'b0;
      merge_bank_r  <= '0;
    end else begin
      merge_close_r <= write && last;
      merge_bank_r  <= write ? write_bank : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    merge_self_r <= fill_next_r;
    for (int b = 0; b < NUM_BANKS; b++) merge_links_r[b] <= write_bank[b] ? links : '0;
  end

  always_comb begin
    merge_union = merge_self_r;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int j = 0; j < LOAD_ENTRIES; j++) begin
        if (merge_links_r[b][j]) merge_union |= member[b][j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int j = 1; j < LOAD_ENTRIES; j++) begin
        for (int i = 0; i < j; i++) begin
          if (write && write_bank[b] && fill_next_r[i]) begin
            member_r[b][pair_index(i, j)] <= 1'b0;
          end else if (merge_bank_r[b] && merge_union[i] && merge_union[j]) begin
            member_r[b][pair_index(i, j)] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Close order
  // ===========================================================================
  // A close by i_close finds the last merge done in its own cycle. A close
  // by the last record waits for the merge of that record.
  bank_t     [   NUM_BANKS-1:0] order_nxt;
  logic      [BANK_COUNT_W-1:0] closed_count_nxt;
  bank_vec_t                    released_bank;

  assign close_fill    = i_close && fill_valid_r;
  assign enqueue       = close_fill || merge_close_r;
  assign enqueue_bank  = merge_close_r ? bank_index(merge_bank_r) : bank_index(fill_bank_r);
  assign released_bank = i_release ? bank_onehot(order_r[0]) : '0;

  always_comb begin
    order_nxt        = order_r;
    closed_count_nxt = closed_count_r;
    if (i_release) begin
      for (int k = 0; k < NUM_BANKS - 1; k++) order_nxt[k] = order_r[k+1];
      closed_count_nxt = closed_count_nxt - BANK_COUNT_W'(1);
    end
    if (enqueue) begin
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (closed_count_nxt == BANK_COUNT_W'(k)) order_nxt[k] = enqueue_bank;
      end
      closed_count_nxt = closed_count_nxt + BANK_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r         <= '0;
      closed_r       <= '0;
      order_r        <= '0;
      closed_count_r <= '0;
    end else begin
      busy_r         <= (busy_r | (open ? write_bank : '0)) & ~released_bank;
      closed_r       <= (closed_r | (enqueue ? bank_onehot(enqueue_bank) : '0)) & ~released_bank;
      order_r        <= order_nxt;
      closed_count_r <= closed_count_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_drain_valid = (closed_count_r != '0);
  assign o_drain_bank  = order_r[0];
  assign o_next_valid  = (closed_count_r > BANK_COUNT_W'(1));
  assign o_next_bank   = order_r[1];

  assign o_entry       = entry_r;
  assign o_entry_valid = valid_r;
  assign o_entry_raw   = raw_r;
  assign o_disabled    = disabled_r;
  assign o_member      = member;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < LOAD_ENTRIES; i++) begin
        for (int j = 0; j < LOAD_ENTRIES; j++) begin
          if (j > i) o_frame[b][i][j] = near_r[b][pair_index(i, j)];
          else o_frame[b][i][j] = (j == i);
        end
      end
    end
  end

  always_comb begin
    o_banks_busy = '0;
    for (int b = 0; b < NUM_BANKS; b++) o_banks_busy += BANK_COUNT_W'(busy_r[b]);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Membership of every closed bank is an equivalence over its valid
  // entries, and raw and repeated entries stand alone.
  logic [NUM_BANKS-1:0] member_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      member_ok[b] = 1'b1;
      if (closed_r[b]) begin
        for (int i = 0; i < LOAD_ENTRIES; i++) begin
          if (valid_r[b][i]) begin
            if ((member[b][i] & ~valid_r[b]) != '0) member_ok[b] = 1'b0;
            if (!linkable_r[b][i] && (member[b][i] != (entries_t'(1) << i))) member_ok[b] = 1'b0;
            for (int j = 0; j < LOAD_ENTRIES; j++) begin
              if (member[b][i][j] && (member[b][j] != member[b][i])) member_ok[b] = 1'b0;
            end
          end
        end
      end
    end
  end

  a_write_open_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> ((write_bank & closed_r) == '0) && $onehot(
      write_bank
  ));

  a_write_free_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open |-> ((write_bank & busy_r) == '0));

  a_last_at_capacity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> (i_rec_last == fill_next_r[LOAD_ENTRIES-1]));

  a_close_has_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |-> fill_valid_r);

  a_close_apart_from_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_close && i_rec_valid));

  a_one_close_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(close_fill && merge_close_r));

  a_release_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_drain_valid);

  a_membership :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &member_ok);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    a_closed_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_r[b] |=> ($stable(
        entry_r[b]
    ) && $stable(
        valid_r[b]
    ) && $stable(
        raw_r[b]
    ) && $stable(
        disabled_r[b]
    ) && $stable(
        member_r[b]
    ) && $stable(
        near_r[b]
    )));

    a_closed_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_r[b] |-> busy_r[b]);
  end
`endif

endmodule
