// =============================================================================
// dmp_event_builder.sv : crossing walk, sector merge and output stream
// =============================================================================

module dmp_event_builder
  import dmp_pkg::*;
#(
    parameter build_e BUILD = BUILD_LARGE,
    localparam int NUM_SECTORS = build_sectors(BUILD),
    localparam int OUT_W = build_out_width(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    input mode_bcast_t                   i_mode,
    input seq_t        [NUM_SECTORS-1:0] i_wm,
    input seq_t        [NUM_SECTORS-1:0] i_live,

    // latency buffer read side
    output logic       [NUM_SECTORS-1:0] o_rq_valid,
    output read_req_t                    o_rq,
    input  logic       [NUM_SECTORS-1:0] i_rq_ready,
    input  logic       [NUM_SECTORS-1:0] i_desc_valid,
    input  read_desc_t [NUM_SECTORS-1:0] i_desc,
    output logic       [NUM_SECTORS-1:0] o_desc_pop,
    input  logic       [NUM_SECTORS-1:0] i_rd_valid,
    input  entry_t     [NUM_SECTORS-1:0] i_rd,
    output logic       [NUM_SECTORS-1:0] o_rd_pop,
    input  logic       [NUM_SECTORS-1:0] i_evict_drop,

    // crossing table
    output logic  o_xtab_rd_valid,
    output slot_t o_xtab_rd_slot,
    input  logic  i_xtab_rd_ready,
    input  logic  i_xtab_valid,
    input  bcid_t i_xtab_data,

    output seq_t o_walk_seq,

    // serializer
    output logic [OUT_W-1:0] o_data,
    output logic             o_ctrl,
    output logic             o_first,
    output logic             o_valid,
    input  logic             i_ready
);

  localparam int JOB_DEPTH = 4;
  localparam int EMIT_DEPTH = 2;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_ENTRY_W = WORD_W + 1;
  localparam logic SMALL = (BUILD == BUILD_SMALL);

  typedef logic [MAX_SECTORS-1:0] sector_mask_t;
  typedef logic [SECTOR_W-1:0] sector_t;
  typedef logic [MAX_SECTORS-1:0][COUNT_W-1:0] counts_t;

  // A crossing job asks for one header and the records of the sectors in its
  // mask. The stream walk pushes one job per stream crossing.
  typedef struct packed {
    xing_t        xing;
    header_t      hdr;
    logic         bcid_lookup;
    logic         hdr_always;
    sector_mask_t sectors;
  } job_t;

  // A gathered job, ready to be sent
  typedef struct packed {
    xing_t        xing;
    header_t      hdr;
    sector_mask_t nonempty;
    sector_t      first;
    counts_t      counts;
  } emit_t;

  localparam int JOB_W = $bits(job_t);
  localparam int EMIT_W = $bits(emit_t);
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int EMIT_COUNT_W = $clog2(EMIT_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Sector inputs padded to the full sector count
  // ---------------------------------------------------------------------------
  sector_mask_t                   desc_valid_all;
  read_desc_t   [MAX_SECTORS-1:0] desc_all;
  sector_mask_t                   rd_valid_all;
  entry_t       [MAX_SECTORS-1:0] rd_all;
  sector_mask_t                   desc_pop_all;
  sector_mask_t                   rd_pop_all;
  sector_mask_t                   sectors_built;

  always_comb begin
    desc_valid_all = '0;
    desc_all       = '0;
    rd_valid_all   = '0;
    rd_all         = '0;
    sectors_built  = '0;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      desc_valid_all[s] = i_desc_valid[s];
      desc_all[s]       = i_desc[s];
      rd_valid_all[s]   = i_rd_valid[s];
      rd_all[s]         = i_rd[s];
      sectors_built[s]  = 1'b1;
    end
  end

  assign o_desc_pop = desc_pop_all[NUM_SECTORS-1:0];
  assign o_rd_pop   = rd_pop_all[NUM_SECTORS-1:0];

  // ---------------------------------------------------------------------------
  // Crossing walk
  // ---------------------------------------------------------------------------
  xing_t walk_r;
  xing_t walk_nxt;
  logic  walk_closed;
  logic  walk_stream;
  logic  issue;
  logic  walk_step;
  logic  job_push;
  job_t  job_in;
  logic  job_full;

  always_comb begin
    walk_closed = 1'b1;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      if (!seq_ge(i_wm[s], walk_r.seq)) walk_closed = 1'b0;
    end
  end

  assign walk_stream = (mode_of(i_mode, walk_r.seq) == MODE_STREAM);

  // Requests go to every sector and the crossing table in one cycle, so the
  // replies of all of them stay in job order.
  assign issue       = walk_closed && walk_stream && (&i_rq_ready) && i_xtab_rd_ready && !job_full;
  assign walk_step   = issue || (walk_closed && !walk_stream);
  assign walk_nxt    = walk_step ? xing_next(BUILD, walk_r) : walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= '0;
    end else begin
      walk_r <= walk_nxt;
    end
  end

  assign o_rq_valid      = {NUM_SECTORS{issue}};
  assign o_rq.xing       = walk_r;
  assign o_rq.keep       = 1'b0;
  assign o_xtab_rd_valid = issue;
  assign o_xtab_rd_slot  = walk_r.slot;
  assign o_walk_seq      = walk_r.seq;

  always_comb begin
    job_in             = '0;
    job_in.xing        = walk_r;
    job_in.hdr.kind    = HDR_XING;
    job_in.bcid_lookup = 1'b1;
    job_in.hdr_always  = 1'b0;
    job_in.sectors     = sectors_built;
  end

  assign job_push = issue;

  // ---------------------------------------------------------------------------
  // Job and BCID queues
  // ---------------------------------------------------------------------------
  // A BCID is pushed two cycles after its job and both leave together, so the
  // BCID queue never holds more entries than the job queue.
  logic  [      JOB_W-1:0] job_head_bits;
  job_t                    job_head;
  logic                    job_empty;
  logic                    job_pop;
  bcid_t                   bcid_head;
  logic                    bcid_full;
  logic                    bcid_empty;
  logic                    bcid_pop;
  logic  [JOB_COUNT_W-1:0] job_count;
  logic  [JOB_COUNT_W-1:0] bcid_count;

  dmp_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (job_push),
      .i_data (job_in),
      .o_full (job_full),
      .i_pop  (job_pop),
      .o_data (job_head_bits),
      .o_empty(job_empty),
      .o_count(job_count)
  );

  assign job_head = job_t'(job_head_bits);

  dmp_fifo #(
      .WIDTH(BCID_W),
      .DEPTH(JOB_DEPTH)
  ) u_bcid_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_xtab_valid),
      .i_data (i_xtab_data),
      .o_full (bcid_full),
      .i_pop  (bcid_pop),
      .o_data (bcid_head),
      .o_empty(bcid_empty),
      .o_count(bcid_count)
  );

  // ---------------------------------------------------------------------------
  // Descriptor gather
  // ---------------------------------------------------------------------------
  logic  desc_ready;
  logic  bcid_ready;
  logic  gather;
  logic  any_overflow;
  logic  send_header;
  emit_t emit_in;
  logic  emit_push;
  logic  emit_full;
  logic  drop_r;

  always_comb begin
    desc_ready   = 1'b1;
    any_overflow = 1'b0;
    emit_in      = '0;
    for (int s = MAX_SECTORS - 1; s >= 0; s--) begin
      if (job_head.sectors[s]) begin
        if (!desc_valid_all[s]) desc_ready = 1'b0;
        if (desc_all[s].overflow) any_overflow = 1'b1;
        emit_in.counts[s] = desc_all[s].count;
        if (desc_all[s].count != '0) begin
          emit_in.nonempty[s] = 1'b1;
          emit_in.first       = sector_t'(s);
        end
      end
    end

    emit_in.xing               = job_head.xing;
    emit_in.hdr                = job_head.hdr;
    emit_in.hdr.flags.overflow = job_head.hdr.flags.overflow | any_overflow;
    emit_in.hdr.flags.drop     = drop_r;
    if (job_head.bcid_lookup) emit_in.hdr.bcid = bcid_head;
  end

  assign bcid_ready   = !job_head.bcid_lookup || !bcid_empty;
  assign gather       = !job_empty && desc_ready && bcid_ready && !emit_full;
  assign send_header  = job_head.hdr_always || any_overflow || (emit_in.nonempty != '0);

  assign job_pop      = gather;
  assign bcid_pop     = gather && job_head.bcid_lookup;
  assign desc_pop_all = gather ? job_head.sectors : '0;
  assign emit_push    = gather && send_header;

  // drop flag, cleared by the header that carries it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= 1'b0;
    end else begin
      drop_r <= (drop_r && !emit_push) || (|i_evict_drop);
    end
  end

  // ---------------------------------------------------------------------------
  // Word emission
  // ---------------------------------------------------------------------------
  logic    [      EMIT_W-1:0] emit_head_bits;
  emit_t                      emit_head;
  logic                       emit_empty;
  logic                       emit_pop;
  logic                       header_sent_r;
  logic                       header_sent_nxt;
  sector_t                    sector_r;
  sector_t                    sector_nxt;
  logic    [     COUNT_W-1:0] remain_r;
  logic    [     COUNT_W-1:0] remain_nxt;
  logic                       more_sectors;
  sector_t                    next_sector;
  record_t                    record;
  logic                       out_push;
  logic    [ OUT_ENTRY_W-1:0] out_in;
  logic                       out_full;
  logic    [EMIT_COUNT_W-1:0] emit_count;

  dmp_fifo #(
      .WIDTH(EMIT_W),
      .DEPTH(EMIT_DEPTH)
  ) u_emit_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (emit_push),
      .i_data (emit_in),
      .o_full (emit_full),
      .i_pop  (emit_pop),
      .o_data (emit_head_bits),
      .o_empty(emit_empty),
      .o_count(emit_count)
  );

  assign emit_head = emit_t'(emit_head_bits);

  always_comb begin
    more_sectors = 1'b0;
    next_sector  = sector_r;
    for (int s = MAX_SECTORS - 1; s >= 0; s--) begin
      if (emit_head.nonempty[s] && (sector_t'(s) > sector_r)) begin
        more_sectors = 1'b1;
        next_sector  = sector_t'(s);
      end
    end
  end

  always_comb begin
    record.sector  = sector_r;
    record.group   = rd_all[sector_r].group;
    record.pattern = rd_all[sector_r].pattern;
    record.flag    = rd_all[sector_r].flag;
    record.fine    = rd_all[sector_r].fine;
    record.error   = rd_all[sector_r].parity_err | rd_all[sector_r].merged | rd_all[sector_r].stuck;
  end

  // One word per cycle: the header, then the records sector by sector. The
  // output queue is full on its registered count only, so no readout pop
  // waits on i_ready.
  always_comb begin
    out_push        = 1'b0;
    out_in          = '0;
    emit_pop        = 1'b0;
    rd_pop_all      = '0;
    header_sent_nxt = header_sent_r;
    sector_nxt      = sector_r;
    remain_nxt      = remain_r;

    if (!emit_empty && !out_full) begin
      if (!header_sent_r) begin
        out_push = 1'b1;
        out_in   = {1'b1, emit_head.hdr};
        if (emit_head.nonempty == '0) begin
          emit_pop = 1'b1;
        end else begin
          header_sent_nxt = 1'b1;
          sector_nxt      = emit_head.first;
          remain_nxt      = emit_head.counts[emit_head.first];
        end
      end else if (rd_valid_all[sector_r]) begin
        out_push             = 1'b1;
        out_in               = {1'b0, record};
        rd_pop_all[sector_r] = 1'b1;
        remain_nxt           = remain_r - COUNT_W'(1);
        if (remain_r == COUNT_W'(1)) begin
          if (more_sectors) begin
            sector_nxt = next_sector;
            remain_nxt = emit_head.counts[next_sector];
          end else begin
            emit_pop        = 1'b1;
            header_sent_nxt = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_sent_r <= 1'b0;
      sector_r      <= '0;
      remain_r      <= '0;
    end else begin
      header_sent_r <= header_sent_nxt;
      sector_r      <= sector_nxt;
      remain_r      <= remain_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queue and beat register
  // ---------------------------------------------------------------------------
  logic [OUT_ENTRY_W-1:0] out_head;
  logic                   out_empty;
  logic                   out_pop;
  logic                   valid_r;
  logic [     WORD_W-1:0] word_r;
  logic                   ctrl_r;
  logic                   beat_low_r;
  logic                   last_beat;
  logic                   load;
  logic [OUT_COUNT_W-1:0] out_count;

  dmp_fifo #(
      .WIDTH(OUT_ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (out_push),
      .i_data (out_in),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  // A word leaves in one beat in the large build and in two in the small one
  assign last_beat = !SMALL || beat_low_r;
  assign load      = !valid_r || (i_ready && last_beat);
  assign out_pop   = load && !out_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= 1'b0;
      word_r     <= '0;
      ctrl_r     <= 1'b1;
      beat_low_r <= 1'b0;
    end else begin
      valid_r <= 1'b1;
      if (load) begin
        beat_low_r <= 1'b0;
        if (!out_empty) begin
          ctrl_r <= out_head[WORD_W];
          word_r <= out_head[WORD_W-1:0];
        end else begin
          ctrl_r <= 1'b1;
          word_r <= '0;
        end
      end else if (i_ready) begin
        beat_low_r <= 1'b1;
      end
    end
  end

  // gated so that the first cycle of a reset already shows no transfer
  assign o_valid = valid_r && i_rst_n;
  assign o_ctrl  = ctrl_r;
  assign o_first = !beat_low_r;
  assign o_data  = beat_low_r ? word_r[OUT_W-1:0] : word_r[WORD_W-1-:OUT_W];

  // Evicted crossings still answer with a descriptor, so the walk does not
  // need the live pointers.
  logic unused_signals;
  assign unused_signals = ^{
    i_live,
    bcid_full,
    job_count,
    bcid_count,
    emit_count,
    out_count,
    desc_pop_all,
    rd_pop_all
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // crossing order
  a_walk_steps_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_step |=> (walk_r == xing_next(
      BUILD, $past(walk_r)
  )));

  a_walk_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_step |=> $stable(walk_r));

  for (genvar s = 0; s < NUM_SECTORS; s++) begin : g_sector_checks
    a_desc_xing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (gather && job_head.sectors[s]) |-> (i_desc[s].xing == job_head.xing));

    a_desc_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_pop[s] |-> i_desc_valid[s]);

    a_rd_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_pop[s] |-> i_rd_valid[s]);

    a_rd_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_pop[s] |-> (i_rd[s].tag == xing_tag(
        emit_head.xing
    )));

    a_evicted_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_desc_valid[s] && i_desc[s].evicted) |-> (i_desc[s].count == '0));

    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_valid[s] |-> (i_desc[s].count <= COUNT_W'(12)));
  end

  a_xtab_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xtab_valid |-> !bcid_full);

  // one header per crossing, records only after it
  a_one_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_push && out_in[WORD_W]) |-> !header_sent_r);

  a_records_after_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (out_push && !out_in[WORD_W]) |-> header_sent_r);

  a_emit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((emit_pop && (emit_head.hdr.kind == HDR_XING)) ##1
     (!emit_empty && (emit_head.hdr.kind == HDR_XING)))
    |-> seq_ge(
      emit_head.xing.seq, $past(emit_head.xing.seq) + seq_t'(1)
  ));

  a_remain_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_sent_r |-> (remain_r != '0));

  // output handshake
  a_valid_after_reset :
  assert property (@(posedge i_clk) (i_rst_n && $past(i_rst_n)) |-> o_valid);

  a_valid_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_valid);

  a_hold_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> ($stable(
      o_data
  ) && $stable(
      o_ctrl
  ) && $stable(
      o_first
  )));

  if (SMALL) begin : g_beat_checks
    a_second_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && i_ready && o_first) |=> !o_first);

    a_next_first_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && i_ready && !o_first) |=> o_first);
  end else begin : g_word_checks
    a_always_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first);
  end
`endif

endmodule
