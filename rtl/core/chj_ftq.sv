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
  localparam int META_BANKS = 4;
  localparam int META_ROWS = FTQ_DEPTH / META_BANKS;
  localparam int META_ROW_W = FTQ_IDX_W - 2;
  localparam int REQ_W = $bits(ftq_req_t);
  localparam int STAGES = NUM_THREADS;

  typedef logic [1:0] meta_bank_t;
  typedef logic [TID_W-1:0] stage_t;

  // Truncated block end from a mispredict
  typedef struct packed {
    logic     end_rvc;
    br_type_e end_type;
    logic     taken;
    pc_t      next_pc;
  } trunc_end_t;

  // Entry of block fsn in its thread's partition
  function automatic ftq_idx_t entry_index(mode_e mode, tid_t tid, ftq_idx_t fsn_low);
    if (mode == MODE_SINGLE) begin
      return fsn_low;
    end
    return {tid, fsn_low[FTQ_IDX_W-TID_W-1:0]};
  endfunction

  // Metadata bank: FTQ half and FSN bit 0
  function automatic meta_bank_t meta_bank(ftq_idx_t entry);
    return {entry[FTQ_IDX_W-1], entry[0]};
  endfunction

  // Pending truncations that target entry, one bit per thread
  function automatic logic [NUM_THREADS-1:0] pending_hit(
      ftq_idx_t entry, logic [NUM_THREADS-1:0] valid, ftq_idx_t [NUM_THREADS-1:0] entries);
    logic [NUM_THREADS-1:0] hit;
    for (int t = 0; t < NUM_THREADS; t++) begin
      hit[t] = valid[t] && entries[t] == entry;
    end
    return hit;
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

  // Block end that pushes a return address
  function automatic logic ends_in_push(br_type_e end_type);
    return end_type inside {BR_CALL, BR_ICALL};
  endfunction

  // Thread pointer outputs
  logic         [ NUM_THREADS-1:0]                   thread_enable;
  ftq_cnt_t     [ NUM_THREADS-1:0]                   thread_share;
  fsn_t         [ NUM_THREADS-1:0]                   head;
  fsn_t         [ NUM_THREADS-1:0]                   issue;
  fsn_t         [ NUM_THREADS-1:0]                   tail;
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
  logic         [ NUM_THREADS-1:0]                   thread_retiring;

  // Entry flops
  slot_t        [   FTQ_DEPTH-1:0]                   entry_start_slot_r;
  slot_t        [   FTQ_DEPTH-1:0]                   entry_end_slot_r;
  logic         [   FTQ_DEPTH-1:0]                   entry_redirected_r;
  trunc_end_t   [   FTQ_DEPTH-1:0]                   entry_trunc_r;
  logic         [   FTQ_DEPTH-1:0]                   entry_push_r;
  ctx_t         [   FTQ_DEPTH-1:0]                   entry_ctx_r;
  logic         [   FTQ_DEPTH-1:0]                   entry_stale_r;
  logic         [   FTQ_DEPTH-1:0]                   stale_set;

  // Truncations waiting one cycle for the entry flops, and the views that bypass them
  logic         [ NUM_THREADS-1:0]                   trunc_pend_r;
  ftq_idx_t     [ NUM_THREADS-1:0]                   trunc_pend_entry_r;
  slot_t        [ NUM_THREADS-1:0]                   trunc_pend_slot_r;
  trunc_end_t   [ NUM_THREADS-1:0]                   trunc_pend_end_r;
  slot_t                                             pd_end_slot;
  slot_t                                             ex_end_slot;
  logic                                              pres_redirected;
  slot_t                                             pres_end_slot;
  trunc_end_t                                        pres_trunc;
  logic         [RETIRE_LANES-1:0]                   lane_redirected;
  slot_t        [RETIRE_LANES-1:0]                   lane_end_slot;
  logic         [RETIRE_LANES-1:0]                   lane_push;

  // s2 write and redirect targets
  logic                                              wr_valid;
  ftq_idx_t                                          wr_entry;
  ftq_idx_t                                          pd_entry;
  ftq_idx_t                                          ex_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   trunc_entry;
  redirect_in_t [ NUM_THREADS-1:0]                   trunc_src;

  // Issue and output stages
  // Partitioned mode keeps one stage per thread, the other modes use stage 0 for both threads.
  logic                                              partitioned;
  stage_t                                            show_stage;
  stage_t                                            choice_stage;
  logic                                              choose;
  logic                                              choose_valid;
  ftq_idx_t                                          issue_entry;
  ftq_req_t                                          req_rdata;
  logic         [      STAGES-1:0]                   pres_valid_r;
  logic                                              pres_fresh_r;
  tid_t         [      STAGES-1:0]                   pres_tid_r;
  fsn_t         [      STAGES-1:0]                   pres_fsn_r;
  ftq_idx_t     [      STAGES-1:0]                   pres_entry_r;
  logic         [      STAGES-1:0]                   pres_replay_r;
  slot_t        [      STAGES-1:0]                   pres_replay_slot_r;
  fetch_req_t   [      STAGES-1:0]                   pres_hold_r;
  fetch_req_t                                        pres_built;
  block_pred_t                                       pres_pred;
  slot_t                                             pres_start_slot;
  logic                                              fetch_accept;
  logic         [      STAGES-1:0]                   withdraw_now;

  // Retire metadata read
  logic         [RETIRE_LANES-1:0]                   lane_accept;
  ftq_idx_t     [RETIRE_LANES-1:0]                   lane_entry;
  meta_bank_t   [RETIRE_LANES-1:0]                   lane_bank;
  ftq_idx_t     [ NUM_THREADS-1:0]                   head_entry;
  ftq_idx_t     [ NUM_THREADS-1:0]                   next_entry;
  logic         [  META_BANKS-1:0]                   meta_re;
  logic         [  META_BANKS-1:0][  META_ROW_W-1:0] meta_raddr;
  logic         [  META_BANKS-1:0]                   meta_we;
  meta_t        [  META_BANKS-1:0]                   meta_rdata;
  logic         [RETIRE_LANES-1:0]                   rec_valid_r;
  retire_t      [RETIRE_LANES-1:0]                   rec_r;
  meta_bank_t   [RETIRE_LANES-1:0]                   rec_bank_r;
  slot_t        [RETIRE_LANES-1:0]                   rec_start_slot_r;
  logic         [RETIRE_LANES-1:0]                   rec_redirected_r;
  slot_t        [RETIRE_LANES-1:0]                   rec_redirect_slot_r;
  logic         [RETIRE_LANES-1:0]                   rec_ras_push_r;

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
    assign pres_of_thread[t] = partitioned ? pres_valid_r[t]
        : pres_valid_r[0] && pres_tid_r[0] == tid_t'(t);
    assign pres_fsn_of_thread[t] = partitioned ? pres_fsn_r[t] : pres_fsn_r[0];
    assign thread_retiring[t] = (i_retire[0].valid && i_retire[0].tid == tid_t'(t))
        || (i_retire[1].valid && i_retire[1].tid == tid_t'(t));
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
        .i_pd_start_slot   (entry_start_slot_r[pd_entry]),
        .i_pd_end_slot     (pd_end_slot),
        .i_ex_redirect     (i_ex_redirect),
        .i_ex_start_slot   (entry_start_slot_r[ex_entry]),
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
        .o_occupancy       (occupancy[t]),
        .o_cache_ready     (o_cache_ready[t])
    );

    // Truncate with the winning redirect
    assign trunc_src[t] = pd_wins[t] ? i_pd_redirect : i_ex_redirect;
    assign trunc_entry[t] = entry_index(i_mode, tid_t'(t), ftq_idx_t'(trunc_src[t].fsn));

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
  assign wr_entry    = entry_index(i_mode, i_wr.tid, ftq_idx_t'(tail[i_wr.tid]));

  // Hold each accepted mispredict for one cycle before it truncates the entry flops
  // This keeps the redirect acceptance off the 64-entry write enables. Every reader of the
  // entry flops bypasses the held truncation, so it is visible from the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trunc_pend_r <= '0;
    end else begin
      trunc_pend_r <= mispredict;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      trunc_pend_entry_r[t]        <= trunc_entry[t];
      trunc_pend_slot_r[t]         <= trunc_src[t].slot;
      trunc_pend_end_r[t].end_rvc  <= trunc_src[t].rvc;
      trunc_pend_end_r[t].end_type <= trunc_src[t].br_type;
      trunc_pend_end_r[t].taken    <= trunc_src[t].taken;
      trunc_pend_end_r[t].next_pc  <= trunc_src[t].new_pc;
    end
  end

  // Update entry flops on truncation, then on s2 write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_start_slot_r <= '0;
      entry_end_slot_r   <= '0;
      entry_redirected_r <= '0;
      entry_push_r       <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (trunc_pend_r[t]) begin
          entry_end_slot_r[trunc_pend_entry_r[t]]   <= trunc_pend_slot_r[t];
          entry_redirected_r[trunc_pend_entry_r[t]] <= 1'b1;
          entry_push_r[trunc_pend_entry_r[t]]       <= ends_in_push(trunc_pend_end_r[t].end_type);
        end
      end
      if (wr_valid) begin
        entry_start_slot_r[wr_entry] <= pc_slot(i_wr.req.start_pc);
        entry_end_slot_r[wr_entry]   <= i_wr.req.pred.end_slot;
        entry_redirected_r[wr_entry] <= 1'b0;
        entry_push_r[wr_entry]       <= ends_in_push(i_wr.req.pred.end_type);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (trunc_pend_r[t]) begin
        entry_trunc_r[trunc_pend_entry_r[t]] <= trunc_pend_end_r[t];
      end
    end
  end

  // Keep the context of every written block for the snoops of its loads
  // An entry is read only while its block is in flight, so the flops need no reset.
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      entry_ctx_r[wr_entry] <= i_wr.meta.ctx;
    end
  end

  // Mark the blocks of a thread predicted before its selective walk
  // A block written in the clear cycle was predicted before the walk too, so the set wins over
  // the clear of its s2 write.
  always_comb begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (i_mode == MODE_SINGLE) begin
        stale_set[entry] = i_queue_clear[0];
      end else begin
        stale_set[entry] = i_queue_clear[entry/HALF_ROWS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_stale_r <= '0;
    end else begin
      if (wr_valid) begin
        entry_stale_r[wr_entry] <= 1'b0;
      end
      for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
        if (stale_set[entry]) begin
          entry_stale_r[entry] <= 1'b1;
        end
      end
    end
  end

  // Check each snoop against the pointers and this cycle's accepted redirects
  // The positions are compared with both redirect inputs from the head registers, so only the
  // final select waits for the range checks. A start or a context change drops every snoop of
  // its thread, a mispredict those after its slot and a replay those at or after it.
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      tid_t  tid;
      slot_t slot;
      fsn_t  position;
      fsn_t  pd_position;
      fsn_t  ex_position;
      logic  pd_after;
      logic  ex_after;
      logic  ex_at_after;
      tid = i_snoop[l].tid;
      slot = pc_slot(i_snoop[l].pc);
      position = i_snoop[l].fsn - head[tid];
      pd_position = i_pd_redirect.fsn - head[tid];
      ex_position = i_ex_redirect.fsn - head[tid];
      pd_after = position > pd_position || (position == pd_position && slot > i_pd_redirect.slot);
      ex_after = position > ex_position || (position == ex_position && slot > i_ex_redirect.slot);
      ex_at_after = position > ex_position
          || (position == ex_position && slot >= i_ex_redirect.slot);

      snoop_enable[l] = i_snoop[l].valid && thread_enable[tid];
      snoop_inflight[l] = position < fsn_t'(tail[tid] - head[tid]);
      snoop_dropped[l] = start[tid] || (ex_accept[tid] && i_ex_ctx_change)
          || (mispredict[tid] && (pd_wins[tid] ? pd_after : ex_after))
          || (replay[tid] && ex_at_after);

      o_snoop_chk[l].ok = snoop_enable[l] && snoop_inflight[l] && !snoop_dropped[l];
      o_snoop_chk[l].not_inflight = snoop_enable[l] && !snoop_inflight[l];
      o_snoop_chk[l].ctx = entry_ctx_r[entry_index(i_mode, tid, ftq_idx_t'(i_snoop[l].fsn))];
      o_snoop_chk[l].stale = entry_stale_r[entry_index(i_mode, tid, ftq_idx_t'(i_snoop[l].fsn))];
    end
  end

  // Read the block ends for the redirect range checks
  always_comb begin
    logic [NUM_THREADS-1:0] pd_hit;
    logic [NUM_THREADS-1:0] ex_hit;
    pd_hit      = pending_hit(pd_entry, trunc_pend_r, trunc_pend_entry_r);
    ex_hit      = pending_hit(ex_entry, trunc_pend_r, trunc_pend_entry_r);
    pd_end_slot = entry_end_slot_r[pd_entry];
    ex_end_slot = entry_end_slot_r[ex_entry];
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pd_hit[t]) begin
        pd_end_slot = trunc_pend_slot_r[t];
      end
      if (ex_hit[t]) begin
        ex_end_slot = trunc_pend_slot_r[t];
      end
    end
  end

  // Request array, read by the issue choice
  chj_ram_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH(REQ_W)
  ) u_req_ram (
      .clk    (clk),
      .i_re   (choose),
      .i_raddr(issue_entry),
      .o_rdata(req_rdata),
      .i_we   (wr_valid),
      .i_waddr(wr_entry),
      .i_wdata(i_wr.req)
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
        .i_waddr(wr_entry[HALF_ROW_W-1:0]),
        .i_wdata(i_wr.ckpt)
    );
  end

  // Register each thread's repair, the checkpoint follows from the array one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_valid_r   <= '0;
      repair_restore_r <= '0;
      repair_apply_r   <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        repair_valid_r[t]   <= mispredict[t] || start[t];
        repair_restore_r[t] <= mispredict[t] || (start[t] && start_restore[t]);
        repair_apply_r[t]   <= mispredict[t];
      end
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
      o_repair[t].ckpt    = ckpt_rdata[repair_half_r[t]];
      o_repair[t].slot    = repair_slot_r[t];
      o_repair[t].br_type = repair_type_r[t];
      o_repair[t].rvc     = repair_rvc_r[t];
      o_repair[t].taken   = repair_taken_r[t];
      o_repair[t].new_pc  = repair_pc_r[t];
    end
  end

  // Locate each retire lane's block
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      lane_accept[lane] = retire_accept[i_retire[lane].tid][lane];
      lane_entry[lane] = retire_second[i_retire[lane].tid][lane]
          ? next_entry[i_retire[lane].tid] : head_entry[i_retire[lane].tid];
      lane_bank[lane] = meta_bank(lane_entry[lane]);
    end
  end

  // Metadata arrays, one per FTQ half and FSN bit 0
  // Every thread with a retire record reads both its head block and the next one. The two
  // differ in FSN bit 0 and the threads use different halves, so each bank has one reader and
  // the addresses come from the head registers only.
  for (genvar bank = 0; bank < META_BANKS; bank++) begin : g_meta
    always_comb begin
      meta_re[bank]    = 1'b0;
      meta_raddr[bank] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (thread_enable[t] && meta_bank(head_entry[t]) == meta_bank_t'(bank)) begin
          meta_re[bank]    = thread_retiring[t];
          meta_raddr[bank] = head_entry[t][FTQ_IDX_W-2:1];
        end
        if (thread_enable[t] && meta_bank(next_entry[t]) == meta_bank_t'(bank)) begin
          meta_re[bank]    = thread_retiring[t];
          meta_raddr[bank] = next_entry[t][FTQ_IDX_W-2:1];
        end
      end
    end

    assign meta_we[bank] = wr_valid && meta_bank(wr_entry) == meta_bank_t'(bank);

    chj_ram_1r1w #(
        .DEPTH(META_ROWS),
        .WIDTH(META_W)
    ) u_meta_ram (
        .clk    (clk),
        .i_re   (meta_re[bank]),
        .i_raddr(meta_raddr[bank]),
        .o_rdata(meta_rdata[bank]),
        .i_we   (meta_we[bank]),
        .i_waddr(wr_entry[FTQ_IDX_W-2:1]),
        .i_wdata(i_wr.meta)
    );
  end

  // Read the redirect state of each lane's block
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      logic [NUM_THREADS-1:0] hit;
      hit = pending_hit(lane_entry[lane], trunc_pend_r, trunc_pend_entry_r);
      lane_redirected[lane] = entry_redirected_r[lane_entry[lane]];
      lane_end_slot[lane] = entry_end_slot_r[lane_entry[lane]];
      lane_push[lane] = entry_push_r[lane_entry[lane]];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (hit[t]) begin
          lane_redirected[lane] = 1'b1;
          lane_end_slot[lane]   = trunc_pend_slot_r[t];
          lane_push[lane]       = ends_in_push(trunc_pend_end_r[t].end_type);
        end
      end
    end
  end

  // Register accepted retire records for the training unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_r <= '0;
    end else begin
      rec_valid_r <= lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      rec_r[lane] <= i_retire[lane];
      rec_bank_r[lane] <= lane_bank[lane];
      rec_start_slot_r[lane] <= entry_start_slot_r[lane_entry[lane]];
      rec_redirected_r[lane] <= lane_redirected[lane];
      rec_redirect_slot_r[lane] <= lane_redirected[lane] ? lane_end_slot[lane] : '0;
      rec_ras_push_r[lane] <= i_retire[lane].block_end && lane_push[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      o_train_rec[lane].valid         = rec_valid_r[lane];
      o_train_rec[lane].rec           = rec_r[lane];
      o_train_rec[lane].rec.valid     = rec_valid_r[lane];
      o_train_rec[lane].meta          = meta_rdata[rec_bank_r[lane]];
      o_train_rec[lane].start_slot    = rec_start_slot_r[lane];
      o_train_rec[lane].redirected    = rec_redirected_r[lane];
      o_train_rec[lane].redirect_slot = rec_redirect_slot_r[lane];
      o_train_rec[lane].ras_push      = rec_ras_push_r[lane];
    end
  end

  // Fetch output stages
  // The request array data is only valid in the cycle after the read, so the first cycle
  // presents it directly and later cycles present the held copy. A partitioned choice is made
  // in the cycle before the chosen thread's own cycle, so the fresh request always belongs to
  // the stage shown in the next cycle.
  assign partitioned = i_mode == MODE_PART;
  assign show_stage = partitioned ? stage_t'(i_cycle_tid) : '0;
  assign choice_stage = partitioned ? stage_t'(i_cache_grant_tid) : '0;
  assign fetch_accept = o_fetch_valid && i_fetch_ready;
  assign choose_valid = choose && !issue_cancel[i_cache_grant_tid];
  assign o_fetch_valid = rst_n && pres_valid_r[show_stage];
  assign o_fetch_slot_free = rst_n && (!pres_valid_r[0] || i_fetch_ready);
  assign o_fetch_stage_empty = pres_valid_r == '0;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      withdraw_now[stage] = pres_valid_r[stage] && withdraw[pres_tid_r[stage]];
      o_stage_free[stage] = rst_n && !pres_valid_r[stage];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pres_valid_r       <= '0;
      pres_fresh_r       <= 1'b0;
      pres_tid_r         <= '0;
      pres_fsn_r         <= '0;
      pres_entry_r       <= '0;
      pres_replay_r      <= '0;
      pres_replay_slot_r <= '0;
    end else begin
      pres_fresh_r <= choose_valid;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (choose_valid && choice_stage == stage_t'(stage)) begin
          pres_valid_r[stage]       <= 1'b1;
          pres_tid_r[stage]         <= i_cache_grant_tid;
          pres_fsn_r[stage]         <= issue[i_cache_grant_tid];
          pres_entry_r[stage]       <= issue_entry;
          pres_replay_r[stage]      <= replay_pending[i_cache_grant_tid];
          pres_replay_slot_r[stage] <= replay_slot[i_cache_grant_tid];
        end else if ((fetch_accept && show_stage == stage_t'(stage)) || withdraw_now[stage]) begin
          pres_valid_r[stage] <= 1'b0;
        end
      end
    end
  end

  // Read the truncated end of the presented block
  // The built request is used only in the cycle after the choice. The entry flops then hold
  // every truncation accepted before the choice, and a truncation of the choice cycle itself
  // must not apply, so the held truncation is not bypassed here.
  assign pres_redirected = entry_redirected_r[pres_entry_r[show_stage]];
  assign pres_end_slot   = entry_end_slot_r[pres_entry_r[show_stage]];
  assign pres_trunc      = entry_trunc_r[pres_entry_r[show_stage]];

  // Build the request from the array and the truncated end
  always_comb begin
    pres_pred          = req_rdata.pred;
    pres_pred.end_slot = pres_end_slot;
    if (pres_redirected) begin
      pres_pred.end_rvc  = pres_trunc.end_rvc;
      pres_pred.end_type = pres_trunc.end_type;
      pres_pred.taken    = pres_trunc.taken;
      pres_pred.next_pc  = pres_trunc.next_pc;
    end
    pres_start_slot = pres_replay_r[show_stage] ? pres_replay_slot_r[show_stage] :
        pc_slot(req_rdata.start_pc);

    pres_built = '0;
    pres_built.tid = pres_tid_r[show_stage];
    pres_built.fsn = pres_fsn_r[show_stage];
    pres_built.start_pc = {pc_window(req_rdata.start_pc), pres_start_slot};
    pres_built.len = req_length(pres_start_slot, pres_pred);
    pres_built.taken = pres_pred.taken;
    pres_built.end_slot = pres_pred.end_slot;
    pres_built.end_type = pres_pred.end_type;
    pres_built.next_pc = pres_pred.next_pc;
  end

  assign o_fetch_req = pres_fresh_r ? pres_built : pres_hold_r[show_stage];

  // Hold the shown request in its own stage
  always_ff @(posedge clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      if (show_stage == stage_t'(stage)) begin
        pres_hold_r[stage] <= o_fetch_req;
      end
    end
  end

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
      o_events[t].errors = error_count[t] > 3'd3 ? 2'd3 : error_count[t][1:0];
      o_events[t].redir_predecode = 2'(pd_accept[t]);
      o_events[t].redir_execute = 2'(ex_accept[t] && mispredict[t]);
      o_events[t].redir_replay = 2'(replay[t]);
      o_events[t].redir_start = 2'(start[t]);
    end

    o_events[1].inputs_dropped = dropped_count > 3'd3 ? 2'd3 : dropped_count[1:0];
  end

  // Assertions
  // Registered copies of the previous cycle for the one-cycle checks
  fsn_t       [ NUM_THREADS-1:0] seq_fsn_r;
  logic       [ NUM_THREADS-1:0] seq_valid_r;
  logic       [RETIRE_LANES-1:0] past_lane_accept_r;
  retire_t    [RETIRE_LANES-1:0] past_retire_r;
  logic       [      STAGES-1:0] past_fetch_hold_r;
  fetch_req_t [      STAGES-1:0] past_fetch_req_r;
  logic                          past_choose_r;
  stage_t                        past_choice_stage_r;
  logic                          stale_check_r;
  ftq_idx_t                      stale_check_entry_r;
  logic       [   FTQ_DEPTH-1:0] stale_set_r;
  logic                          meta_read_missing;
  logic                          ckpt_read_missing;
  ftq_idx_t   [ NUM_THREADS-1:0] repair_entry_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_valid_r        <= '0;
      seq_fsn_r          <= '0;
      past_lane_accept_r <= '0;
      past_fetch_hold_r  <= '0;
      past_choose_r      <= 1'b0;
      stale_check_r      <= 1'b0;
      stale_set_r        <= '0;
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
      past_lane_accept_r <= lane_accept;
      past_choose_r      <= choose_valid;
      stale_check_r      <= wr_valid && !stale_set[wr_entry];
      stale_set_r        <= stale_set;

      // Follow each stage's presented request until its next shown cycle
      for (int stage = 0; stage < STAGES; stage++) begin
        if (show_stage == stage_t'(stage)) begin
          past_fetch_hold_r[stage] <= o_fetch_valid && !i_fetch_ready && !withdraw_now[stage];
        end else if (withdraw_now[stage]) begin
          past_fetch_hold_r[stage] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    past_retire_r <= i_retire;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (show_stage == stage_t'(stage)) begin
        past_fetch_req_r[stage] <= o_fetch_req;
      end
    end
    past_choice_stage_r <= choice_stage;
    stale_check_entry_r <= wr_entry;
    repair_entry_r <= repair_entry;
  end

  assign meta_read_missing = (lane_accept[0] && !(meta_re[lane_bank[0]]
      && meta_raddr[lane_bank[0]] == lane_entry[0][FTQ_IDX_W-2:1]))
      || (lane_accept[1] && !(meta_re[lane_bank[1]]
      && meta_raddr[lane_bank[1]] == lane_entry[1][FTQ_IDX_W-2:1]));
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
  end

  for (genvar lane = 0; lane < RETIRE_LANES; lane++) begin : g_lane_assert
    a_train_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_train_rec[lane].valid == past_lane_accept_r[lane]
        && (!past_lane_accept_r[lane] || o_train_rec[lane].rec == past_retire_r[lane]));
  end

  // A presented request stays until transferred or withdrawn, in every shown cycle of its stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_assert
    a_fetch_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(show_stage == stage_t'(stage) && past_fetch_hold_r[stage])
        || (o_fetch_valid && o_fetch_req == past_fetch_req_r[stage]));

    a_stage_of_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(partitioned && pres_valid_r[stage]) || pres_tid_r[stage] == tid_t'(stage));
  end

  a_second_stage_partitioned :
  assert property (@(posedge clk) disable iff (!rst_n) partitioned || !pres_valid_r[1]);

  a_port_shows_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(partitioned && o_fetch_valid) || o_fetch_req.tid == i_cycle_tid);

  a_fresh_is_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_choose_r || (past_choice_stage_r == show_stage && pres_valid_r[show_stage]));

  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_cache_grant_valid || (o_cache_ready[i_cache_grant_tid] && (partitioned
      ? o_stage_free[i_cache_grant_tid] && i_cache_grant_tid != i_cycle_tid
      : o_fetch_slot_free)));

  a_stale_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stale_check_r || !entry_stale_r[stale_check_entry_r]);

  a_stale_set_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_stale_r & stale_set_r) == stale_set_r);

  a_meta_read_for_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !meta_read_missing);

  a_ckpt_read_for_repair :
  assert property (@(posedge clk) disable iff (!rst_n) !ckpt_read_missing);

  a_fetch_len_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_fetch_valid || (o_fetch_req.len != '0 && o_fetch_req.len <= len_t'(WINDOW_HW + 1)));

endmodule
