// Fetch target queue

module chj_ftq
  import chj_bpu_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input mode_e i_mode,
    input tid_t  i_cycle_tid,

    // s2 write and pointers seen by prediction
    input  ftq_wr_t                    i_wr,
    output fsn_t     [NUM_THREADS-1:0] o_tail_fsn,
    output fsn_t     [NUM_THREADS-1:0] o_head_fsn,
    output ftq_cnt_t [NUM_THREADS-1:0] o_occupancy,
    output logic                       o_empty,
    input  logic     [NUM_THREADS-1:0] i_queue_clear,

    // Redirects
    input  redirect_in_t                   i_pd_redirect,
    input  redirect_in_t                   i_ex_redirect,
    input  cid_t                           i_ex_redirect_cid,
    input  logic                           i_ex_ctx_change,
    output redirect_t                      o_redirect_pd,
    output redirect_t                      o_redirect_ex,
    output repair_t      [NUM_THREADS-1:0] o_repair,

    // Retire and training records
    input  retire_t    [RETIRE_LANES-1:0] i_retire,
    output train_rec_t [RETIRE_LANES-1:0] o_train_rec,

    // Load snoop check
    input  snoop_t     [SNOOP_LANES-1:0] i_snoop,
    output snoop_chk_t [SNOOP_LANES-1:0] o_snoop_chk,

    // Instruction cache issue
    input  logic                         i_cache_grant_valid,
    input  tid_t                         i_cache_grant_tid,
    output logic       [NUM_THREADS-1:0] o_cache_ready,
    output logic                         o_fetch_slot_free,
    output logic       [NUM_THREADS-1:0] o_stage_free,
    output logic                         o_fetch_stage_empty,
    output logic                         o_fetch_valid,
    input  logic                         i_fetch_ready,
    output fetch_req_t                   o_fetch_req,

    // Errors and events
    output err_t                      o_err,
    output events_t [NUM_THREADS-1:0] o_events
);

  localparam int HALVES = 2;
  localparam int HALF_ROWS = FTQ_DEPTH / HALVES;
  localparam int HALF_ROW_W = FTQ_IDX_W - 1;
  localparam int META_BANKS = FTQ_META_BANKS;

  typedef logic [HALF_ROW_W-1:0] half_row_t;
  typedef logic [HALF_ROW_W-2:0] meta_row_t;

  // Entry of block fsn in its thread's partition
  function automatic ftq_idx_t entry_index(mode_e mode, tid_t tid, ftq_idx_t fsn_low);
    if (mode == MODE_SINGLE) begin
      return fsn_low;
    end
    return {tid, fsn_low[FTQ_IDX_W-TID_W-1:0]};
  endfunction

  // Block fsn of thread tid sits in entry
  function automatic logic entry_holds(mode_e mode, tid_t tid, ftq_idx_t entry, ftq_idx_t head_low,
                                       ftq_cnt_t count);
    ftq_idx_t offset;
    if (mode == MODE_SINGLE) begin
      offset = entry - head_low;
      return tid == '0 && ftq_cnt_t'(offset) < count;
    end
    offset = {1'b0, entry[FTQ_IDX_W-2:0] - head_low[FTQ_IDX_W-2:0]};
    return entry[FTQ_IDX_W-1] == tid && ftq_cnt_t'(offset) < count;
  endfunction

  // Thread pointer outputs
  logic         [ NUM_THREADS-1:0]                   thread_enable;
  ftq_cnt_t     [ NUM_THREADS-1:0]                   thread_share;
  fsn_t         [ NUM_THREADS-1:0]                   head;
  fsn_t         [ NUM_THREADS-1:0]                   issue;
  fsn_t         [ NUM_THREADS-1:0]                   tail;
  fsn_t         [ NUM_THREADS-1:0]                   tail_next;
  ftq_idx_t     [ NUM_THREADS-1:0]                   tail_next_index;
  ftq_cnt_t     [ NUM_THREADS-1:0]                   occupancy;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0] retire_accept;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0] retire_second;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0] retire_range_err;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0] retire_order_err;
  logic         [ NUM_THREADS-1:0]                   pd_wins;
  logic         [ NUM_THREADS-1:0]                   pd_accept;
  logic         [ NUM_THREADS-1:0]                   ex_accept;
  logic         [ NUM_THREADS-1:0]                   mispredict;
  logic         [ NUM_THREADS-1:0]                   replay;
  logic         [ NUM_THREADS-1:0]                   start;
  logic         [ NUM_THREADS-1:0]                   pd_err;
  logic         [ NUM_THREADS-1:0]                   ex_err;
  logic         [ NUM_THREADS-1:0]                   issue_choose;
  logic         [ NUM_THREADS-1:0]                   issue_cancel;
  logic         [ NUM_THREADS-1:0]                   replay_pending;
  slot_t        [ NUM_THREADS-1:0]                   replay_slot;
  logic         [ NUM_THREADS-1:0]                   pres_of_thread;
  fsn_t         [ NUM_THREADS-1:0]                   pres_fsn_of_thread;
  logic         [ NUM_THREADS-1:0]                   withdraw;
  logic         [ NUM_THREADS-1:0]                   issue_skip;
  logic         [ NUM_THREADS-1:0]                   thread_wr;

  // Entry state read by the redirects, the issue stage and the retire lanes
  slot_t                                             pd_start_slot;
  slot_t                                             pd_end_slot;
  slot_t                                             ex_start_slot;
  slot_t                                             ex_end_slot;
  ftq_idx_t                                          pres_entry;
  logic                                              pres_redirected;
  slot_t                                             pres_end_slot;
  ftq_trunc_t                                        pres_trunc;
  ftq_idx_t     [RETIRE_LANES-1:0]                   lane_entry;
  logic         [RETIRE_LANES-1:0]                   lane_accept;
  slot_t        [RETIRE_LANES-1:0]                   lane_start_slot;
  logic         [RETIRE_LANES-1:0]                   lane_redirected;
  slot_t        [RETIRE_LANES-1:0]                   lane_end_slot;
  logic         [RETIRE_LANES-1:0]                   lane_push;
  ftq_idx_t     [ SNOOP_LANES-1:0]                   snoop_entry;
  ctx_t         [ SNOOP_LANES-1:0]                   snoop_ctx;
  logic         [ SNOOP_LANES-1:0]                   snoop_stale;

  // s2 write and redirect targets
  logic                                              wr_valid;
  ftq_idx_t                                          wr_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   tail_entry;
  ftq_idx_t                                          pd_entry;
  ftq_idx_t                                          ex_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   trunc_entry;
  redirect_in_t [ NUM_THREADS-1:0]                   trunc_src;

  // Copies of the tail rows, one per RAM that s2 writes
  half_row_t    [      HALVES-1:0][ NUM_THREADS-1:0] ckpt_row_r;
  meta_row_t    [  META_BANKS-1:0][ NUM_THREADS-1:0] meta_row_r;
  half_row_t    [      HALVES-1:0]                   ckpt_wr_row;
  meta_row_t    [  META_BANKS-1:0]                   meta_wr_row;

  // Issue choice
  logic                                              choose;
  logic                                              choose_valid;
  ftq_idx_t                                          issue_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   head_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   next_entry;

  // Checkpoint read
  logic         [      HALVES-1:0]                   ckpt_re;
  logic         [      HALVES-1:0][  HALF_ROW_W-1:0] ckpt_raddr;
  logic         [      HALVES-1:0]                   ckpt_we;
  ckpt_t        [      HALVES-1:0]                   ckpt_rdata;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0] retire_free;
  logic         [ NUM_THREADS-1:0]                   start_restore;
  ftq_idx_t     [ NUM_THREADS-1:0]                   start_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   repair_entry;

  // Repair of each thread, presented one cycle after its redirect
  logic         [ NUM_THREADS-1:0]                   repair_valid_r;
  logic         [ NUM_THREADS-1:0]                   repair_restore_r;
  logic         [ NUM_THREADS-1:0]                   repair_apply_r;
  logic         [ NUM_THREADS-1:0]                   repair_ctx_change_r;
  logic         [ NUM_THREADS-1:0]                   repair_start;
  logic         [ NUM_THREADS-1:0]                   repair_mark;
  logic         [ NUM_THREADS-1:0]                   repair_clear;
  logic         [ NUM_THREADS-1:0]                   repair_half_r;
  slot_t        [ NUM_THREADS-1:0]                   repair_slot_r;
  br_type_e     [ NUM_THREADS-1:0]                   repair_type_r;
  logic         [ NUM_THREADS-1:0]                   repair_rvc_r;
  logic         [ NUM_THREADS-1:0]                   repair_taken_r;
  pc_t          [ NUM_THREADS-1:0]                   repair_pc_r;

  // Snoop positions against the redirect of their thread
  logic         [ SNOOP_LANES-1:0]                   snoop_enable;
  logic         [ SNOOP_LANES-1:0]                   snoop_inflight;
  logic         [ SNOOP_LANES-1:0]                   snoop_dropped;
  fsn_hi_t                                           pd_hi_next;
  fsn_hi_t                                           ex_hi_next;
  fsn_low_t                                          pd_span;
  fsn_low_t                                          ex_span;

  // Inputs dropped in single mode and errors, up to six and four per cycle
  logic         [             2:0]                   dropped_count;
  logic         [ NUM_THREADS-1:0][             2:0] error_count;

  // Gate thread inputs by reset and mode
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_enable[t] = rst_n && !(i_mode == MODE_SINGLE && t != 0);
      if (i_mode == MODE_SINGLE) begin
        thread_share[t] = (t == 0) ? ftq_cnt_t'(FTQ_DEPTH) : '0;
      end else begin
        thread_share[t] = ftq_cnt_t'(FTQ_SHARE_SMT);
      end
    end
  end

  // Locate the stored slot range of each redirect's block
  assign pd_entry = entry_index(i_mode, i_pd_redirect.tid, ftq_idx_t'(i_pd_redirect.fsn));
  assign ex_entry = entry_index(i_mode, i_ex_redirect.tid, ftq_idx_t'(i_ex_redirect.fsn));

  // Issue choice from the cache-slot arbiter
  assign choose = rst_n && i_cache_grant_valid;
  assign issue_entry = entry_index(i_mode, i_cache_grant_tid, ftq_idx_t'(issue[i_cache_grant_tid]));

  // Per-thread pointers
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    assign issue_choose[t] = choose && i_cache_grant_tid == tid_t'(t);
    assign thread_wr[t]      = rst_n && i_wr.valid && i_wr.tid == tid_t'(t)
        && !mispredict[t] && !start[t];

    chj_ftq_ptrs #(
        .TID(t)
    ) u_ptrs (
        .clk               (clk),
        .rst_n             (rst_n),
        .i_enable          (thread_enable[t]),
        .i_share           (thread_share[t]),
        .i_retire          (i_retire),
        .o_retire_accept   (retire_accept[t]),
        .o_retire_second   (retire_second[t]),
        .o_retire_range_err(retire_range_err[t]),
        .o_retire_order_err(retire_order_err[t]),
        .i_pd_redirect     (i_pd_redirect),
        .i_pd_start_slot   (pd_start_slot),
        .i_pd_end_slot     (pd_end_slot),
        .i_ex_redirect     (i_ex_redirect),
        .i_ex_start_slot   (ex_start_slot),
        .i_ex_end_slot     (ex_end_slot),
        .o_pd_wins         (pd_wins[t]),
        .o_pd_accept       (pd_accept[t]),
        .o_ex_accept       (ex_accept[t]),
        .o_mispredict      (mispredict[t]),
        .o_replay          (replay[t]),
        .o_start           (start[t]),
        .o_pd_err          (pd_err[t]),
        .o_ex_err          (ex_err[t]),
        .i_issue_choose    (issue_choose[t]),
        .o_issue_cancel    (issue_cancel[t]),
        .o_replay_pending  (replay_pending[t]),
        .o_replay_slot     (replay_slot[t]),
        .i_pres_valid      (pres_of_thread[t]),
        .i_pres_fsn        (pres_fsn_of_thread[t]),
        .o_withdraw        (withdraw[t]),
        .o_issue_skip      (issue_skip[t]),
        .i_wr              (thread_wr[t]),
        .o_head            (head[t]),
        .o_issue           (issue[t]),
        .o_tail            (tail[t]),
        .o_tail_next       (tail_next[t]),
        .o_occupancy       (occupancy[t]),
        .o_cache_ready     (o_cache_ready[t])
    );

    // Truncate with the winning redirect
    assign trunc_src[t] = pd_wins[t] ? i_pd_redirect : i_ex_redirect;
    assign trunc_entry[t] = entry_index(i_mode, tid_t'(t), ftq_idx_t'(trunc_src[t].fsn));

    // Entry that the next s2 write of the thread fills
    assign tail_entry[t] = entry_index(i_mode, tid_t'(t), ftq_idx_t'(tail[t]));
    assign tail_next_index[t] = ftq_idx_t'(tail_next[t]);

    // Entries of the head block and the next one
    assign head_entry[t] = entry_index(i_mode, tid_t'(t), ftq_idx_t'(head[t]));
    assign next_entry[t] = entry_index(i_mode, tid_t'(t), ftq_idx_t'(head[t] + fsn_t'(1)));

    // Find the head block after this cycle's retirement for a start redirect
    assign retire_free[t][0] = retire_accept[t][0] && i_retire[0].block_end;
    assign retire_free[t][1] = retire_accept[t][1] && i_retire[1].block_end;
    always_comb begin
      case (retire_free[t])
        2'b00: begin
          start_entry[t]   = head_entry[t];
          start_restore[t] = occupancy[t] != '0;
        end
        2'b11: begin
          start_entry[t]   = entry_index(i_mode, tid_t'(t), ftq_idx_t'(head[t] + fsn_t'(2)));
          start_restore[t] = occupancy[t] > ftq_cnt_t'(2);
        end
        default: begin
          start_entry[t]   = next_entry[t];
          start_restore[t] = occupancy[t] > ftq_cnt_t'(1);
        end
      endcase
    end
    assign repair_entry[t] = start[t] ? start_entry[t] : trunc_entry[t];
  end

  assign o_tail_fsn  = tail;
  assign o_head_fsn  = head;
  assign o_occupancy = occupancy;
  assign o_empty     = occupancy[0] == '0 && occupancy[1] == '0;

  // s2 write target
  // The write is not gated by same-cycle redirects here because the tail entry is never in
  // flight, so an unwanted write only fills a free entry.
  assign wr_valid    = rst_n && i_wr.valid;
  assign wr_entry    = tail_entry[i_wr.tid];

  // Keep a copy of each thread's tail row for every checkpoint and metadata RAM
  // The row bits of the write index are the low tail bits in every mode. One index net on the
  // address pins of all the FTQ macros is far beyond what its driver was sized for, because
  // synthesis does not see the macro pin loads, so each RAM takes its row from its own copy.
  // The keep stops synthesis from merging the copies again.
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ckpt_row_r <= '0;
      meta_row_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int half = 0; half < HALVES; half++) begin
          ckpt_row_r[half][t] <= half_row_t'(tail_next[t]);
        end
        for (int bank = 0; bank < META_BANKS; bank++) begin
          meta_row_r[bank][t] <= tail_next[t][HALF_ROW_W-1:1];
        end
      end
    end
  end

  // Pick the writing thread's row in each copy
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      ckpt_wr_row[half] = ckpt_row_r[half][i_wr.tid];
    end
    for (int bank = 0; bank < META_BANKS; bank++) begin
      meta_wr_row[bank] = meta_row_r[bank][i_wr.tid];
    end
  end

  // Per-entry flops
  chj_ftq_entries u_entries (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_mode           (i_mode),
      .i_wr_valid       (wr_valid),
      .i_wr_tid         (i_wr.tid),
      .i_tail_next      (tail_next_index),
      .i_wr_entry       (wr_entry),
      .i_wr_start_slot  (pc_slot(i_wr.req.start_pc)),
      .i_wr_end_slot    (i_wr.req.pred.end_slot),
      .i_wr_end_type    (i_wr.req.pred.end_type),
      .i_wr_ctx         (i_wr.meta.ctx),
      .i_trunc          (mispredict),
      .i_trunc_entry    (trunc_entry),
      .i_trunc_src      (trunc_src),
      .i_queue_clear    (i_queue_clear),
      .i_hist_clear     (repair_clear),
      .i_pd_entry       (pd_entry),
      .o_pd_start_slot  (pd_start_slot),
      .o_pd_end_slot    (pd_end_slot),
      .i_ex_entry       (ex_entry),
      .o_ex_start_slot  (ex_start_slot),
      .o_ex_end_slot    (ex_end_slot),
      .o_trunc_mark     (repair_mark),
      .i_lane_entry     (lane_entry),
      .o_lane_start_slot(lane_start_slot),
      .o_lane_redirected(lane_redirected),
      .o_lane_end_slot  (lane_end_slot),
      .o_lane_push      (lane_push),
      .i_choose         (choose),
      .i_choose_entry   (issue_entry),
      .i_pres_entry     (pres_entry),
      .o_pres_redirected(pres_redirected),
      .o_pres_end_slot  (pres_end_slot),
      .o_pres_trunc     (pres_trunc),
      .i_snoop_entry    (snoop_entry),
      .o_snoop_ctx      (snoop_ctx),
      .o_snoop_stale    (snoop_stale)
  );

  // Locate each snoop's block
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      snoop_entry[l] = entry_index(i_mode, i_snoop[l].tid, ftq_idx_t'(i_snoop[l].fsn));
    end
  end

  // Take each redirect's span to the tail of its own thread
  assign pd_hi_next = fsn_hi_next(i_pd_redirect.fsn);
  assign ex_hi_next = fsn_hi_next(i_ex_redirect.fsn);
  assign pd_span = fsn_span(i_pd_redirect.fsn, tail[i_pd_redirect.tid]);
  assign ex_span = fsn_span(i_ex_redirect.fsn, tail[i_ex_redirect.tid]);

  // Check each snoop against the pointers and this cycle's accepted redirects
  // The positions are compared with both redirect inputs, so only the final select waits for the
  // range checks. A start or a context change drops every snoop of its thread, a mispredict those
  // after its slot and a replay those at or after it.
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      tid_t  tid;
      slot_t slot;
      fsn_t  position;
      logic  pd_after;
      logic  ex_after;
      logic  ex_at_after;
      tid = i_snoop[l].tid;
      slot = pc_slot(i_snoop[l].pc);
      position = i_snoop[l].fsn - head[tid];
      pd_after = fsn_squashed(i_snoop[l].fsn, i_pd_redirect.fsn, pd_hi_next, pd_span,
                              slot > i_pd_redirect.slot);
      ex_after = fsn_squashed(i_snoop[l].fsn, i_ex_redirect.fsn, ex_hi_next, ex_span,
                              slot > i_ex_redirect.slot);
      ex_at_after = fsn_squashed(i_snoop[l].fsn, i_ex_redirect.fsn, ex_hi_next, ex_span,
                                 slot >= i_ex_redirect.slot);

      snoop_enable[l] = i_snoop[l].valid && thread_enable[tid];
      snoop_inflight[l] = position < fsn_t'(tail[tid] - head[tid]);
      snoop_dropped[l] = start[tid] || (ex_accept[tid] && i_ex_ctx_change)
          || (mispredict[tid] && (pd_wins[tid] ? pd_after : ex_after))
          || (replay[tid] && ex_at_after);

      o_snoop_chk[l].ok = snoop_enable[l] && snoop_inflight[l] && !snoop_dropped[l];
      o_snoop_chk[l].not_inflight = snoop_enable[l] && !snoop_inflight[l];
      o_snoop_chk[l].ctx = snoop_ctx[l];
      o_snoop_chk[l].stale = snoop_stale[l];
    end
  end

  // Request array and fetch output stages
  chj_ftq_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_mode             (i_mode),
      .i_cycle_tid        (i_cycle_tid),
      .i_wr_valid         (wr_valid),
      .i_wr_entry         (wr_entry),
      .i_wr_req           (i_wr.req),
      .i_cache_grant_valid(i_cache_grant_valid),
      .i_cache_grant_tid  (i_cache_grant_tid),
      .i_issue_entry      (issue_entry),
      .i_issue            (issue),
      .i_issue_cancel     (issue_cancel),
      .i_replay_pending   (replay_pending),
      .i_replay_slot      (replay_slot),
      .i_withdraw         (withdraw),
      .i_cache_ready      (o_cache_ready),
      .o_choose_valid     (choose_valid),
      .o_pres_valid       (pres_of_thread),
      .o_pres_fsn         (pres_fsn_of_thread),
      .o_pres_entry       (pres_entry),
      .i_pres_redirected  (pres_redirected),
      .i_pres_end_slot    (pres_end_slot),
      .i_pres_trunc       (pres_trunc),
      .o_fetch_slot_free  (o_fetch_slot_free),
      .o_stage_free       (o_stage_free),
      .o_fetch_stage_empty(o_fetch_stage_empty),
      .o_fetch_valid      (o_fetch_valid),
      .i_fetch_ready      (i_fetch_ready),
      .o_fetch_req        (o_fetch_req)
  );

  // Checkpoint arrays, one per FTQ half
  // The read is started for every mispredict candidate and the same-thread winner picks the
  // address. Only that select waits for the range checks, and only when both sources of one
  // thread address the same half.
  // A start reads the checkpoint of the thread's head block after this cycle's retirement.
  for (genvar half = 0; half < HALVES; half++) begin : g_ckpt
    logic     pd_sel;
    logic     ex_sel;
    ftq_idx_t ex_read_entry;

    assign ex_read_entry = i_ex_redirect.kind == REDIR_START
        ? start_entry[i_ex_redirect.tid] : ex_entry;
    assign pd_sel = i_pd_redirect.valid && thread_enable[i_pd_redirect.tid]
        && pd_entry[FTQ_IDX_W-1] == 1'(half);
    assign ex_sel = i_ex_redirect.valid && thread_enable[i_ex_redirect.tid]
        && i_ex_redirect.kind != REDIR_REPLAY
        && ex_read_entry[FTQ_IDX_W-1] == 1'(half);
    assign ckpt_re[half] = pd_sel || ex_sel;
    assign ckpt_raddr[half] = (pd_sel && (!ex_sel || pd_wins[i_pd_redirect.tid]))
        ? pd_entry[HALF_ROW_W-1:0] : ex_read_entry[HALF_ROW_W-1:0];
    assign ckpt_we[half] = wr_valid && wr_entry[FTQ_IDX_W-1] == 1'(half);

    chj_ram_1r1w #(
        .DEPTH(HALF_ROWS),
        .WIDTH(CKPT_W)
    ) u_ckpt_ram (
        .clk    (clk),
        .i_re   (ckpt_re[half]),
        .i_raddr(ckpt_raddr[half]),
        .o_rdata(ckpt_rdata[half]),
        .i_we   (ckpt_we[half]),
        .i_waddr(ckpt_wr_row[half]),
        .i_wdata(i_wr.ckpt)
    );
  end

  // Register each thread's repair, the checkpoint follows from the array one cycle later
  // The context change is registered from the predecode winner bit alone, its one load on the
  // accept nets, so that the clear adds none to the start and mispredict nets.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_valid_r      <= '0;
      repair_restore_r    <= '0;
      repair_apply_r      <= '0;
      repair_ctx_change_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        repair_valid_r[t]      <= mispredict[t] || start[t];
        repair_restore_r[t]    <= mispredict[t] || (start[t] && start_restore[t]);
        repair_apply_r[t]      <= mispredict[t];
        repair_ctx_change_r[t] <= !pd_wins[t] && i_ex_ctx_change;
      end
    end
  end

  // Clear the histories in the repair cycle
  // A start, an execute mispredict that changes the context and a mispredict at a block marked
  // by an earlier clear clear the histories. The mark is read at the held truncation of the
  // same mispredict.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_start[t] = repair_valid_r[t] && !repair_apply_r[t];
      repair_clear[t] = repair_start[t] || repair_mark[t]
          || (repair_apply_r[t] && repair_ctx_change_r[t]);
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_half_r[t]  <= repair_entry[t][FTQ_IDX_W-1];
      repair_slot_r[t]  <= trunc_src[t].slot;
      repair_type_r[t]  <= trunc_src[t].br_type;
      repair_rvc_r[t]   <= trunc_src[t].rvc;
      repair_taken_r[t] <= trunc_src[t].taken;
      repair_pc_r[t]    <= trunc_src[t].new_pc;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_repair[t].valid   = repair_valid_r[t];
      o_repair[t].restore = repair_restore_r[t];
      o_repair[t].apply   = repair_apply_r[t];
      o_repair[t].clear   = repair_clear[t];
      o_repair[t].ckpt    = ckpt_rdata[repair_half_r[t]];
      o_repair[t].slot    = repair_slot_r[t];
      o_repair[t].br_type = repair_type_r[t];
      o_repair[t].rvc     = repair_rvc_r[t];
      o_repair[t].taken   = repair_taken_r[t];
      o_repair[t].new_pc  = repair_pc_r[t];
    end
  end

  // Metadata arrays and training records
  chj_ftq_retire u_retire (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_wr_valid       (wr_valid),
      .i_wr_entry       (wr_entry),
      .i_wr_row         (meta_wr_row),
      .i_wr_meta        (i_wr.meta),
      .i_thread_enable  (thread_enable),
      .i_retire         (i_retire),
      .i_retire_accept  (retire_accept),
      .i_retire_second  (retire_second),
      .i_head_entry     (head_entry),
      .i_next_entry     (next_entry),
      .o_lane_entry     (lane_entry),
      .o_lane_accept    (lane_accept),
      .i_lane_start_slot(lane_start_slot),
      .i_lane_redirected(lane_redirected),
      .i_lane_end_slot  (lane_end_slot),
      .i_lane_push      (lane_push),
      .o_train_rec      (o_train_rec)
  );

  // Broadcast accepted redirects
  always_comb begin
    o_redirect_pd = '0;
    o_redirect_pd.valid = pd_accept != '0;
    o_redirect_pd.tid = i_pd_redirect.tid;
    o_redirect_pd.kind = REDIR_MISPREDICT;
    o_redirect_pd.src = REDIR_SRC_PREDECODE;
    o_redirect_pd.fsn = i_pd_redirect.fsn;
    o_redirect_pd.slot = i_pd_redirect.slot;
    o_redirect_pd.br_type = i_pd_redirect.br_type;
    o_redirect_pd.rvc = i_pd_redirect.rvc;
    o_redirect_pd.taken = i_pd_redirect.taken;
    o_redirect_pd.new_pc = i_pd_redirect.new_pc;

    o_redirect_ex = '0;
    o_redirect_ex.valid = ex_accept != '0;
    o_redirect_ex.tid = i_ex_redirect.tid;
    o_redirect_ex.kind       = i_ex_redirect.kind inside {REDIR_REPLAY, REDIR_START}
        ? i_ex_redirect.kind : REDIR_MISPREDICT;
    o_redirect_ex.src = REDIR_SRC_EXECUTE;
    o_redirect_ex.fsn = i_ex_redirect.fsn;
    o_redirect_ex.slot = i_ex_redirect.slot;
    o_redirect_ex.br_type = i_ex_redirect.br_type;
    o_redirect_ex.rvc = i_ex_redirect.rvc;
    o_redirect_ex.taken = i_ex_redirect.taken;
    o_redirect_ex.new_pc = i_ex_redirect.new_pc;
    o_redirect_ex.ctx_change = i_ex_ctx_change;
    o_redirect_ex.ctx.tid = i_ex_redirect.tid;
    o_redirect_ex.ctx.priv = i_ex_redirect.priv;
    o_redirect_ex.ctx.cid = i_ex_redirect_cid;
  end

  // Count thread 1 inputs dropped in single mode
  always_comb begin
    dropped_count = '0;
    if (rst_n && i_mode == MODE_SINGLE) begin
      dropped_count = dropped_count + 3'(i_pd_redirect.valid && i_pd_redirect.tid != '0);
      dropped_count = dropped_count + 3'(i_ex_redirect.valid && i_ex_redirect.tid != '0);
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        dropped_count = dropped_count + 3'(i_retire[lane].valid && i_retire[lane].tid != '0);
      end
      for (int lane = 0; lane < SNOOP_LANES; lane++) begin
        dropped_count = dropped_count + 3'(i_snoop[lane].valid && i_snoop[lane].tid != '0);
      end
    end
  end

  // Report errors and events
  // Both redirects and both retire lanes of one thread can fail together, and the 2-bit
  // increments saturate at 3.
  always_comb begin
    o_err                = '0;
    o_err.redirect_range = pd_err != '0 || ex_err != '0;
    o_err.retire_range   = retire_range_err != '0;
    o_err.retire_order   = retire_order_err != '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      error_count[t] = 3'(pd_err[t]) + 3'(ex_err[t])
          + 3'(retire_range_err[t][0] || retire_order_err[t][0])
          + 3'(retire_range_err[t][1] || retire_order_err[t][1]);
      o_events[t] = '0;
      o_events[t].errors = event_increment(4'(error_count[t]));
      o_events[t].redir_predecode = 2'(pd_accept[t]);
      o_events[t].redir_execute = 2'(ex_accept[t] && mispredict[t]);
      o_events[t].redir_replay = 2'(replay[t]);
      o_events[t].redir_start = 2'(start[t]);
    end

    o_events[1].inputs_dropped = event_increment(4'(dropped_count));
  end

  // Assertions
  // Registered copies of the previous cycle for the one-cycle checks
  fsn_t     [NUM_THREADS-1:0] seq_fsn_r;
  logic     [NUM_THREADS-1:0] seq_valid_r;
  ftq_idx_t [NUM_THREADS-1:0] repair_entry_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid_r <= '0;
      seq_fsn_r   <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if ((choose_valid && i_cache_grant_tid == tid_t'(t)) || issue_skip[t]) begin
          seq_valid_r[t] <= 1'b1;
          seq_fsn_r[t]   <= issue[t];
        end
        if (mispredict[t] || replay[t] || start[t]) begin
          seq_valid_r[t] <= 1'b0;
        end

        // A retired block that was never sent pulls issue up to head
        for (int lane = 0; lane < RETIRE_LANES; lane++) begin
          if (lane_accept[lane] && i_retire[lane].block_end && i_retire[lane].tid == tid_t'(t)
              && i_retire[lane].fsn - head[t] >= issue[t] - head[t]) begin
            seq_valid_r[t] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    repair_entry_r <= repair_entry;
  end

  // Presented block of each thread in the previous cycle
  // The FTQ testbench defines CHJ_FTQ_FREE_RETIRE to leave out the retire check, because it drives
  // retire without the port register of the top and also retires blocks that were never sent.
`ifndef SYNTHESIS
`ifndef CHJ_FTQ_FREE_RETIRE
  logic [NUM_THREADS-1:0] pres_valid_past_r;
  fsn_t [NUM_THREADS-1:0] pres_fsn_past_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pres_valid_past_r <= '0;
    end else begin
      pres_valid_past_r <= pres_of_thread;
    end
    pres_fsn_past_r <= pres_fsn_of_thread;
  end
`endif
`endif

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_assert
    logic chosen;
    logic truncate_ok;
    logic write_clear;

    assign chosen = choose_valid && i_cache_grant_tid == tid_t'(t);
    assign truncate_ok = entry_holds(
        i_mode, tid_t'(t), trunc_entry[t], ftq_idx_t'(head[t]), occupancy[t]
    );
    assign write_clear = !entry_holds(
        i_mode, tid_t'(t), wr_entry, ftq_idx_t'(head[t]), occupancy[t]
    );

    a_fetch_consecutive :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(chosen && seq_valid_r[t]) || issue[t] == seq_fsn_r[t] + fsn_t'(1));

    a_truncate_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n) !mispredict[t] || truncate_ok);

    a_write_outside_flight :
    assert property (@(posedge clk) disable iff (!rst_n) !wr_valid || write_clear);

    // A start restores from the block that is head once the start has been applied
    a_start_restores_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(repair_valid_r[t] && repair_restore_r[t] && !repair_apply_r[t])
        || repair_entry_r[t] == head_entry[t]);

    a_apply_restores :
    assert property (@(posedge clk) disable iff (!rst_n)
        !repair_apply_r[t] || (repair_valid_r[t] && repair_restore_r[t]));

    a_clear_with_repair :
    assert property (@(posedge clk) disable iff (!rst_n) !repair_clear[t] || repair_valid_r[t]);

    a_start_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$past(start[t]) || repair_clear[t]);

    a_mark_with_apply :
    assert property (@(posedge clk) disable iff (!rst_n) !repair_mark[t] || repair_apply_r[t]);

    c_clear_at_mark :
    cover property (@(posedge clk) disable iff (!rst_n) repair_mark[t] && !repair_ctx_change_r[t]);

    c_mispredict_beside_clear :
    cover property (@(posedge clk) disable iff (!rst_n) mispredict[t] && repair_clear[t]);

    // The top registers the retire port, so a record that acts here was presented at the top in the
    // cycle before. A block-end record frees only a block that was chosen since the last rewind, or
    // skipped, and that was presented in neither cycle, so that every request of it was transferred
    // before the record was presented.
`ifndef SYNTHESIS
`ifndef CHJ_FTQ_FREE_RETIRE
    for (genvar lane = 0; lane < RETIRE_LANES; lane++) begin : g_lane
      logic sent;
      logic presented;

      assign sent = fsn_t'(i_retire[lane].fsn - head[t]) < fsn_t'(issue[t] - head[t])
          || (issue_skip[t] && i_retire[lane].fsn == issue[t]);
      assign presented = (pres_of_thread[t] && pres_fsn_of_thread[t] == i_retire[lane].fsn)
          || (pres_valid_past_r[t] && pres_fsn_past_r[t] == i_retire[lane].fsn);

      a_retire_after_fetch :
      assert property (@(posedge clk) disable iff (!rst_n)
          !retire_free[t][lane] || (sent && !presented));
    end
`endif
`endif
  end

`ifndef SYNTHESIS
  logic ckpt_read_missing;

  always_comb begin
    ckpt_read_missing = 1'b0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if ((mispredict[t] || (start[t] && start_restore[t]))
          && !(ckpt_re[repair_entry[t][FTQ_IDX_W-1]]
          && ckpt_raddr[repair_entry[t][FTQ_IDX_W-1]] == repair_entry[t][HALF_ROW_W-1:0])) begin
        ckpt_read_missing = 1'b1;
      end
    end
  end

  a_ckpt_read_for_repair :
  assert property (@(posedge clk) disable iff (!rst_n) !ckpt_read_missing);

  // Count the clears of each thread and note the count at every write
  localparam int CLEAR_COUNT_W = 16;

  logic [NUM_THREADS-1:0][CLEAR_COUNT_W-1:0] clear_count_r;
  logic [  FTQ_DEPTH-1:0][CLEAR_COUNT_W-1:0] entry_clears_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (repair_clear[t]) begin
          clear_count_r[t] <= clear_count_r[t] + CLEAR_COUNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      entry_clears_r[wr_entry] <= clear_count_r[i_wr.tid];
    end
  end

  // A repair that does not clear restores a block written after the last clear of its thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_clear_assert
    a_restore_after_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(repair_valid_r[t] && repair_restore_r[t] && !repair_clear[t])
        || entry_clears_r[repair_entry_r[t]] == clear_count_r[t]);
  end

  // Every copy of a tail row matches the tail register
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_row_assert
    for (genvar half = 0; half < HALVES; half++) begin : g_ckpt
      a_ckpt_row_matches_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          ckpt_row_r[half][t] == half_row_t'(tail[t]));
    end
    for (genvar bank = 0; bank < META_BANKS; bank++) begin : g_meta
      a_meta_row_matches_tail :
      assert property (@(posedge clk) disable iff (!rst_n)
          meta_row_r[bank][t] == tail[t][HALF_ROW_W-1:1]);
    end
  end

  // The snoop drops agree with full-width offsets from the head
  for (genvar l = 0; l < SNOOP_LANES; l++) begin : g_snoop_assert
    tid_t  snoop_tid;
    slot_t snoop_slot;
    fsn_t  position;
    fsn_t  pd_position;
    fsn_t  ex_position;
    logic  pd_past;
    logic  ex_past;
    logic  ex_at_or_past;
    logic  dropped;

    assign snoop_tid = i_snoop[l].tid;
    assign snoop_slot = pc_slot(i_snoop[l].pc);
    assign position = i_snoop[l].fsn - head[snoop_tid];
    assign pd_position = i_pd_redirect.fsn - head[snoop_tid];
    assign ex_position = i_ex_redirect.fsn - head[snoop_tid];
    assign pd_past = position > pd_position
        || (position == pd_position && snoop_slot > i_pd_redirect.slot);
    assign ex_past = position > ex_position
        || (position == ex_position && snoop_slot > i_ex_redirect.slot);
    assign ex_at_or_past = position > ex_position
        || (position == ex_position && snoop_slot >= i_ex_redirect.slot);
    assign dropped = start[snoop_tid] || (ex_accept[snoop_tid] && i_ex_ctx_change)
        || (mispredict[snoop_tid] && (pd_wins[snoop_tid] ? pd_past : ex_past))
        || (replay[snoop_tid] && ex_at_or_past);

    a_snoop_drop_split :
    assert property (@(posedge clk) disable iff (!rst_n)
        !snoop_inflight[l] || snoop_dropped[l] == dropped);
  end
`endif

endmodule
