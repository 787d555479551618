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

    // trigger matcher
    input  logic                  i_job_valid,
    input  trig_job_t             i_job,
    output logic                  o_job_ready,
    output logic                  o_job_done,
    input  logic                  i_trig_lost,
    output logic      [INC_W-1:0] o_late_inc,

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
  typedef logic [WIN_IDX_W-1:0] win_idx_t;

  // A crossing job asks for one header and the records of the sectors in its
  // mask. The stream walk pushes one job per stream crossing, a trigger one
  // job per window crossing, or a single header job when it timed out.
  typedef struct packed {
    xing_t        xing;
    header_t      hdr;
    bcid_t        trig_bcid;
    logic         bcid_lookup;
    logic         hdr_always;
    logic         window;
    logic         trig_end;
    sector_mask_t sectors;
  } job_t;

  // A gathered job, ready to be sent. Records of a discarded job are popped
  // and not sent.
  typedef struct packed {
    xing_t        xing;
    header_t      hdr;
    logic         hdr_valid;
    logic         discard;
    logic         window;
    logic         trig_end;
    bcid_t        trig_bcid;
    sector_mask_t nonempty;
    sector_t      first;
    counts_t      counts;
  } emit_t;

  localparam int JOB_W = $bits(job_t);
  localparam int EMIT_W = $bits(emit_t);
  localparam int JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int EMIT_COUNT_W = $clog2(EMIT_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int TRIG_INFLIGHT = 1 + JOB_DEPTH + EMIT_DEPTH;
  localparam int JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int EMIT_PTR_W = $clog2(EMIT_DEPTH);
  localparam int WALK_SLACK = 16;

  // the far bits stand for eviction only well past the index depth
  if ((2 ** JOB_PTR_W != JOB_DEPTH) || (2 ** EMIT_PTR_W != EMIT_DEPTH) || (build_index_depth(
          BUILD
      ) + WALK_SLACK >= 2 ** (FAR_SHIFT - 1))) begin : g_size_error
    $error("dmp_event_builder: queue depths or index depth do not fit the far bits");
  end

  typedef logic [$clog2(TRIG_INFLIGHT + 1)-1:0] trig_count_t;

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
  xing_t       walk_r;
  xing_t       walk_nxt;
  logic        walk_closed;
  logic        walk_stream;
  logic        walk_triggered;
  logic        port_ready;
  logic        stream_issue;
  logic        issue;
  logic        walk_step;
  logic        job_push;
  job_t        job_in;
  logic        job_full;

  logic        walk_gone_r;
  logic        walk_gone_now;
  logic        walk_gone_after;
  logic        trig_busy_r;
  trig_count_t trig_count_r;
  trig_count_t trig_count_nxt;
  logic        trig_idle_r;
  trig_job_t   trig_r;
  xing_t       trig_xing_r;
  win_idx_t    trig_idx_r;
  logic        trig_issue;
  logic        trig_timeout_push;
  logic        trig_far_r;
  logic        trig_far_push;
  logic        trig_step;
  logic        trig_last;
  logic        trig_end;
  logic        job_accept;

  always_comb begin
    walk_closed = 1'b1;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      if (!seq_ge(i_wm[s], walk_r.seq)) walk_closed = 1'b0;
    end
  end

  // A stream crossing already evicted in every sector is passed without a
  // request, so that the walk never falls further behind the live crossings
  // than the index depth, however long the output stalls. The check is made
  // a cycle ahead for the crossing that the walk holds next.
  always_comb begin
    walk_gone_now   = 1'b1;
    walk_gone_after = 1'b1;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      seq_t lead;
      lead = walk_r.seq - i_live[s];
      if (!lead[SEQ_W-1]) walk_gone_now = 1'b0;
      if (!lead[SEQ_W-1] || (lead == '1)) walk_gone_after = 1'b0;
    end
  end

  assign walk_stream    = (mode_of(i_mode, walk_r.seq) == MODE_STREAM);
  assign walk_triggered = (mode_of(i_mode, walk_r.seq) == MODE_TRIGGERED);

  // Requests go to every sector and the crossing table in one cycle, so the
  // replies of all of them stay in job order. After a change to stream mode
  // the walk requests nothing until every trigger already taken has been
  // sent, because a stream request frees the triggered crossings it skips.
  assign port_ready     = (&i_rq_ready) && i_xtab_rd_ready && !job_full;
  assign stream_issue   = walk_closed && walk_stream && !walk_gone_r && trig_idle_r && port_ready;
  assign issue          = stream_issue || trig_issue;
  assign walk_step      = stream_issue || (walk_closed && (!walk_stream || walk_gone_r));
  assign walk_nxt       = walk_step ? xing_next(BUILD, build_index_depth(BUILD), walk_r) : walk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r      <= '0;
      walk_gone_r <= 1'b0;
    end else begin
      walk_r      <= walk_nxt;
      walk_gone_r <= walk_step ? walk_gone_after : walk_gone_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Trigger expansion
  // ---------------------------------------------------------------------------
  // Triggers are taken only while the walk is in a triggered crossing, so
  // their output follows every stream crossing before the mode boundary.
  // A window crossing held here far behind the live crossing is evicted, and
  // is pushed without a request so that the buffer never compares it.
  assign trig_issue        = trig_busy_r && !trig_r.timeout && !trig_far_r && port_ready;
  assign trig_timeout_push = trig_busy_r && trig_r.timeout && !job_full;
  assign trig_far_push     = trig_busy_r && !trig_r.timeout && trig_far_r && !job_full;
  assign trig_step         = trig_issue || trig_timeout_push || trig_far_push;
  assign trig_last         = trig_r.timeout || (trig_idx_r == trig_r.last_idx);
  assign trig_end          = trig_step && trig_last;
  assign o_job_ready       = walk_triggered && (!trig_busy_r || trig_end);
  assign job_accept        = i_job_valid && o_job_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_busy_r <= 1'b0;
      trig_idx_r  <= '0;
    end else if (job_accept) begin
      trig_busy_r <= 1'b1;
      trig_idx_r  <= '0;
    end else if (trig_end) begin
      trig_busy_r <= 1'b0;
    end else if (trig_step) begin
      trig_idx_r <= trig_idx_r + win_idx_t'(1);
    end
  end

  // triggers taken and not yet sent
  always_comb begin
    trig_count_nxt = trig_count_r;
    if (job_accept && !o_job_done) trig_count_nxt = trig_count_r + trig_count_t'(1);
    if (!job_accept && o_job_done) trig_count_nxt = trig_count_r - trig_count_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_count_r <= '0;
      trig_idle_r  <= 1'b1;
    end else begin
      trig_count_r <= trig_count_nxt;
      trig_idle_r  <= (trig_count_nxt == '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || job_accept) begin
      trig_far_r <= 1'b0;
    end else if (seq_far(far_tag(trig_xing_r.seq), i_live[0])) begin
      trig_far_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_accept) begin
      trig_r      <= i_job;
      trig_xing_r <= i_job.first;
    end else if (trig_step) begin
      trig_xing_r <= xing_next(BUILD, build_index_depth(BUILD), trig_xing_r);
    end
  end

  assign o_rq_valid      = {NUM_SECTORS{issue}};
  assign o_rq.xing       = trig_busy_r ? trig_xing_r : walk_r;
  assign o_rq.keep       = trig_busy_r;
  assign o_xtab_rd_valid = issue;
  assign o_xtab_rd_slot  = o_rq.xing.slot;
  assign o_walk_seq      = walk_r.seq;

  always_comb begin
    job_in = '0;
    if (trig_busy_r) begin
      job_in.xing        = trig_xing_r;
      job_in.hdr.kind    = trig_r.timeout ? HDR_TIMEOUT : HDR_TRIGGER;
      job_in.hdr.bcid    = trig_r.bcid;
      job_in.hdr.trig_id = trig_r.id;
      job_in.hdr.win_idx = trig_r.timeout ? '0 : trig_idx_r;
      job_in.trig_bcid   = trig_r.bcid;
      job_in.bcid_lookup = !trig_r.timeout && !trig_far_r;
      job_in.hdr_always  = 1'b1;
      job_in.window      = !trig_r.timeout;
      job_in.trig_end    = trig_last;
      job_in.sectors     = (trig_r.timeout || trig_far_r) ? '0 : sectors_built;
    end else begin
      job_in.xing        = walk_r;
      job_in.hdr.kind    = HDR_XING;
      job_in.bcid_lookup = 1'b1;
      job_in.hdr_always  = 1'b0;
      job_in.sectors     = sectors_built;
    end
  end

  assign job_push = issue || trig_timeout_push || trig_far_push;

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

  // far bits of queued and gathered jobs
  logic     [ JOB_DEPTH-1:0] job_far_r;
  far_tag_t [ JOB_DEPTH-1:0] job_tag_r;
  logic     [ JOB_PTR_W-1:0] job_wr_r;
  logic     [ JOB_PTR_W-1:0] job_rd_r;
  logic                      job_far;
  logic     [EMIT_DEPTH-1:0] emit_far_r;
  far_tag_t [EMIT_DEPTH-1:0] emit_tag_r;
  logic     [EMIT_PTR_W-1:0] emit_wr_r;
  logic     [EMIT_PTR_W-1:0] emit_rd_r;
  logic                      emit_far;

  // ---------------------------------------------------------------------------
  // Descriptor gather
  // ---------------------------------------------------------------------------
  logic                      desc_ready;
  logic                      bcid_ready;
  logic                      gather;
  logic                      any_overflow;
  logic                      any_evicted;
  logic                      abort;
  logic                      send_header;
  emit_t                     emit_in;
  logic                      emit_push;
  logic                      emit_full;
  logic                      drop_r;
  logic                      trig_lost_r;
  logic                      abort_r;
  logic                      late_r;

  always_comb begin
    desc_ready   = 1'b1;
    any_overflow = 1'b0;
    any_evicted  = 1'b0;
    emit_in      = '0;
    for (int s = MAX_SECTORS - 1; s >= 0; s--) begin
      if (job_head.sectors[s]) begin
        if (!desc_valid_all[s]) desc_ready = 1'b0;
        if (desc_all[s].overflow) any_overflow = 1'b1;
        if (desc_all[s].evicted) any_evicted = 1'b1;
        emit_in.counts[s] = desc_all[s].count;
        if (desc_all[s].count != '0) begin
          emit_in.nonempty[s] = 1'b1;
          emit_in.first       = sector_t'(s);
        end
      end
    end

    send_header                 = job_head.hdr_always || any_overflow || (emit_in.nonempty != '0);
    abort                       = job_head.window && (abort_r || any_evicted || job_far);

    emit_in.xing                = job_head.xing;
    emit_in.hdr                 = job_head.hdr;
    emit_in.hdr.flags.overflow  = job_head.hdr.flags.overflow | any_overflow;
    emit_in.hdr.flags.drop      = drop_r;
    emit_in.hdr.flags.trig_lost = trig_lost_r;
    if (job_head.bcid_lookup) emit_in.hdr.bcid = bcid_head;
    emit_in.hdr_valid = send_header;
    emit_in.trig_end  = job_head.trig_end;
    emit_in.window    = job_head.window;
    emit_in.trig_bcid = job_head.trig_bcid;

    // An evicted window crossing ends its trigger with one timeout header,
    // and the records still due for that trigger are discarded.
    if (abort) begin
      emit_in.discard            = 1'b1;
      emit_in.hdr_valid          = job_head.trig_end;
      emit_in.hdr.kind           = HDR_TIMEOUT;
      emit_in.hdr.bcid           = job_head.trig_bcid;
      emit_in.hdr.win_idx        = '0;
      emit_in.hdr.flags.overflow = 1'b0;
    end
  end

  assign bcid_ready   = !job_head.bcid_lookup || !bcid_empty;
  assign gather       = !job_empty && desc_ready && bcid_ready && !emit_full;

  assign job_pop      = gather;
  assign bcid_pop     = gather && job_head.bcid_lookup;
  assign desc_pop_all = gather ? job_head.sectors : '0;
  assign emit_push    = gather && (emit_in.hdr_valid || (emit_in.nonempty != '0));

  // drop and trigger-lost flags, cleared by the header that carries them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r      <= 1'b0;
      trig_lost_r <= 1'b0;
    end else begin
      drop_r      <= (drop_r && !(emit_push && emit_in.hdr_valid)) || (|i_evict_drop);
      trig_lost_r <= (trig_lost_r && !(emit_push && emit_in.hdr_valid)) || i_trig_lost;
    end
  end

  // trigger readout cut short by eviction
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
      late_r  <= 1'b0;
    end else begin
      late_r <= gather && abort && job_head.trig_end;
      if (gather && job_head.window) abort_r <= abort && !job_head.trig_end;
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

  // ---------------------------------------------------------------------------
  // Far bits of queued jobs
  // ---------------------------------------------------------------------------
  // Jobs and gathered jobs can wait behind the output for any number of
  // crossings. Each keeps the far bit of its crossing beside its queue, with
  // the top sequence bits it is checked on. A job pushed without a request
  // for a far window crossing starts with the bit set.
  assign job_far   = job_far_r[job_rd_r];
  assign emit_far  = emit_far_r[emit_rd_r];

  // payload, not reset
  always_ff @(posedge i_clk) begin
    if (job_push) job_tag_r[job_wr_r] <= far_tag(job_in.xing.seq);
    if (emit_push) emit_tag_r[emit_wr_r] <= far_tag(emit_in.xing.seq);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_far_r  <= '0;
      job_wr_r   <= '0;
      job_rd_r   <= '0;
      emit_far_r <= '0;
      emit_wr_r  <= '0;
      emit_rd_r  <= '0;
    end else begin
      for (int i = 0; i < JOB_DEPTH; i++) begin
        if (seq_far(job_tag_r[i], i_live[0])) job_far_r[i] <= 1'b1;
      end
      for (int i = 0; i < EMIT_DEPTH; i++) begin
        if (seq_far(emit_tag_r[i], i_live[0])) emit_far_r[i] <= 1'b1;
      end
      if (job_push) begin
        job_far_r[job_wr_r] <= trig_far_push;
        job_wr_r            <= job_wr_r + JOB_PTR_W'(1);
      end
      if (job_pop) job_rd_r <= job_rd_r + JOB_PTR_W'(1);
      if (emit_push) begin
        emit_far_r[emit_wr_r] <= job_far;
        emit_wr_r             <= emit_wr_r + EMIT_PTR_W'(1);
      end
      if (emit_pop) emit_rd_r <= emit_rd_r + EMIT_PTR_W'(1);
    end
  end

  // A window crossing can be evicted after its lookup while the output is
  // stalled. It is checked again before its header leaves, and from there on
  // its trigger is cut short as at the lookup. Flags of a header dropped this
  // way move to the next header.
  logic    emit_gone;
  logic    emit_abort;
  logic    emit_discard;
  logic    emit_hdr_valid;
  header_t emit_hdr;
  logic    header_done;
  logic    discard_r;
  logic    emit_abort_r;
  logic    emit_late_r;
  logic    carry_drop_r;
  logic    carry_lost_r;

  always_comb begin
    emit_gone = 1'b0;
    for (int s = 0; s < NUM_SECTORS; s++) begin
      if (!seq_ge(emit_head.xing.seq, i_live[s])) emit_gone = 1'b1;
    end
    if (emit_far) emit_gone = 1'b1;
  end

  assign emit_abort   = emit_head.window && !emit_head.discard && (emit_abort_r || emit_gone);
  assign emit_discard = emit_head.discard || emit_abort;

  always_comb begin
    emit_hdr_valid           = emit_head.hdr_valid;
    emit_hdr                 = emit_head.hdr;
    emit_hdr.flags.drop      = emit_head.hdr.flags.drop | carry_drop_r;
    emit_hdr.flags.trig_lost = emit_head.hdr.flags.trig_lost | carry_lost_r;
    if (emit_abort) begin
      emit_hdr_valid          = emit_head.trig_end;
      emit_hdr.kind           = HDR_TIMEOUT;
      emit_hdr.bcid           = emit_head.trig_bcid;
      emit_hdr.win_idx        = '0;
      emit_hdr.flags.overflow = 1'b0;
    end
  end

  assign header_done = !emit_empty && !header_sent_r && (!emit_hdr_valid || !out_full);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r    <= 1'b0;
      emit_abort_r <= 1'b0;
      emit_late_r  <= 1'b0;
      carry_drop_r <= 1'b0;
      carry_lost_r <= 1'b0;
    end else begin
      emit_late_r <= header_done && emit_abort && emit_head.trig_end;
      if (header_done) begin
        discard_r <= emit_discard;
        if (emit_head.window) emit_abort_r <= (emit_abort_r || emit_abort) && !emit_head.trig_end;
        if (emit_hdr_valid) begin
          carry_drop_r <= 1'b0;
          carry_lost_r <= 1'b0;
        end else if (emit_head.hdr_valid) begin
          carry_drop_r <= carry_drop_r | emit_head.hdr.flags.drop;
          carry_lost_r <= carry_lost_r | emit_head.hdr.flags.trig_lost;
        end
      end
    end
  end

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

    if (!emit_empty) begin
      if (!header_sent_r) begin
        if (!emit_hdr_valid || !out_full) begin
          out_push = emit_hdr_valid;
          out_in   = {1'b1, emit_hdr};
          if (emit_head.nonempty == '0) begin
            emit_pop = 1'b1;
          end else begin
            header_sent_nxt = 1'b1;
            sector_nxt      = emit_head.first;
            remain_nxt      = emit_head.counts[emit_head.first];
          end
        end
      end else if (rd_valid_all[sector_r] && (discard_r || !out_full)) begin
        out_push             = !discard_r;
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

  assign o_job_done = emit_pop && emit_head.trig_end;
  assign o_late_inc = INC_W'(late_r) + INC_W'(emit_late_r);

  // A word leaves in one beat in the large build and in two in the small one
  assign last_beat  = !SMALL || beat_low_r;
  assign load       = !valid_r || (i_ready && last_beat);
  assign out_pop    = load && !out_empty;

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

  logic unused_signals;
  assign unused_signals = ^{
    trig_r.first,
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
      BUILD, build_index_depth(BUILD), $past(walk_r)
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

    // gone stream crossings are passed, so the walk stays within reach of
    // seq_ge however long the output stalls
    a_walk_near :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_ge(
        walk_r.seq + seq_t'(WALK_SLACK), i_live[s]
    ));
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

  // triggered path
  int trig_inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trig_inflight_r <= 0;
    else trig_inflight_r <= trig_inflight_r + int'(job_accept) - int'(o_job_done);
  end

  a_trigger_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(trig_count_r) == trig_inflight_r) && (trig_idle_r == (trig_inflight_r == 0)));

  // the far bits beside the job and gathered-job queues move with them
  a_far_bits_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (JOB_PTR_W'(job_wr_r - job_rd_r) == JOB_PTR_W'(job_count)) &&
    (EMIT_PTR_W'(emit_wr_r - emit_rd_r) == EMIT_PTR_W'(emit_count)));

  // no stream request while a trigger taken before it is still being sent
  a_stream_after_triggers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_issue |-> ((trig_inflight_r == 0) && !trig_busy_r));

  a_trigger_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_accept |-> walk_triggered);

  a_trigger_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig_issue |-> (o_rq.keep && issue));

  a_window_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trig_step && !trig_end) |=> (trig_xing_r == xing_next(
      BUILD, build_index_depth(BUILD), $past(trig_xing_r)
  )));

  a_trigger_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_busy_r |-> (trig_idx_r <= trig_r.last_idx));

  a_done_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_done |-> (trig_inflight_r > 0));

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trig_inflight_r <= 1 + JOB_DEPTH + EMIT_DEPTH);

  a_discard_no_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (header_sent_r && discard_r) |-> !(out_push && !out_in[WORD_W]));

  a_formal_trigger_keeps :
  assert property (@(posedge i_clk) !i_rst_n || !trig_issue || o_rq.keep);

  a_formal_trigger_in_mode :
  assert property (@(posedge i_clk) !i_rst_n || !job_accept || walk_triggered);

  a_formal_trigger_ends :
  assert property (@(posedge i_clk) !i_rst_n || !trig_busy_r || (trig_idx_r <= trig_r.last_idx));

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
