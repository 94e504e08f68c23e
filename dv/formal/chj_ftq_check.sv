// FTQ payload checker of one tracked block

module chj_ftq_check
  import chj_bpu_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input mode_e                                i_mode,
    input tid_t                                 i_cycle_tid,
    input ftq_wr_t                              i_wr,
    input fsn_t       [ NUM_THREADS-1:0]        o_tail_fsn,
    input fsn_t       [ NUM_THREADS-1:0]        o_head_fsn,
    input ftq_cnt_t   [ NUM_THREADS-1:0]        o_occupancy,
    input redirect_in_t                         i_ex_redirect,
    input logic                                 i_ex_ctx_change,
    input redirect_t                            o_redirect_pd,
    input redirect_t                            o_redirect_ex,
    input retire_t    [RETIRE_LANES-1:0]        i_retire,
    input train_rec_t [RETIRE_LANES-1:0]        o_train_rec,
    input logic                                 i_cache_grant_valid,
    input tid_t                                 i_cache_grant_tid,
    input logic       [ NUM_THREADS-1:0]        o_cache_ready,
    input logic                                 o_fetch_slot_free,
    input logic       [ NUM_THREADS-1:0]        o_stage_free,
    input logic                                 o_fetch_valid,
    input logic                                 i_fetch_ready,
    input fetch_req_t                           o_fetch_req,

    // FTQ state for the lemmas
    input fsn_t       [ NUM_THREADS-1:0]        i_issue,
    input logic       [ NUM_THREADS-1:0]        i_pending,
    input fsn_t       [ NUM_THREADS-1:0]        i_pending_fsn,
    input slot_t      [ NUM_THREADS-1:0]        i_pending_slot,
    input logic       [ NUM_THREADS-1:0]        i_pending_skip,
    input logic       [ NUM_THREADS-1:0][FTQ_DEPTH/2-1:0] i_tail_row,
    input logic       [ NUM_THREADS-1:0]        i_tail_high,
    input logic       [FTQ_META_BANKS-1:0][NUM_THREADS-1:0][FTQ_IDX_W-3:0] i_meta_row,
    input slot_t      [   FTQ_DEPTH-1:0]        i_entry_start_slot,
    input slot_t      [   FTQ_DEPTH-1:0]        i_entry_end_slot,
    input logic       [   FTQ_DEPTH-1:0]        i_entry_redirected,
    input logic       [   FTQ_DEPTH-1:0]        i_entry_hist_mark,
    input logic       [ NUM_THREADS-1:0]        i_hist_clear,
    input logic       [ NUM_THREADS-1:0]        i_trunc_pend,
    input ftq_idx_t   [ NUM_THREADS-1:0]        i_trunc_pend_entry,
    input slot_t      [ NUM_THREADS-1:0]        i_trunc_pend_slot,
    input ftq_trunc_t [ NUM_THREADS-1:0]        i_trunc_pend_end,
    input ftq_trunc_t                           i_trunc_mem_low     [FTQ_DEPTH/2],
    input ftq_trunc_t                           i_trunc_mem_high    [FTQ_DEPTH/2],
    input ftq_trunc_t [            1:0]         i_trunc_rdata,
    input logic                                 i_pres_half,
    input logic                                 i_pres_forward,
    input ftq_trunc_t                           i_pres_forward_end,
    input ftq_req_t                             i_req_mem           [FTQ_DEPTH],
    input ftq_req_t                             i_req_rdata,
    input logic       [ NUM_THREADS-1:0]        i_pres_valid,
    input logic                                 i_pres_fresh,
    input tid_t       [ NUM_THREADS-1:0]        i_pres_tid,
    input fsn_t       [ NUM_THREADS-1:0]        i_pres_fsn,
    input ftq_idx_t   [ NUM_THREADS-1:0]        i_pres_entry,
    input logic       [ NUM_THREADS-1:0]        i_pres_replay,
    input slot_t      [ NUM_THREADS-1:0]        i_pres_replay_slot,
    input fetch_req_t [ NUM_THREADS-1:0]        i_pres_hold,
    input meta_t                                i_meta_mem0         [FTQ_DEPTH/4],
    input meta_t                                i_meta_mem1         [FTQ_DEPTH/4],
    input meta_t                                i_meta_mem2         [FTQ_DEPTH/4],
    input meta_t                                i_meta_mem3         [FTQ_DEPTH/4]
);

  // Block end as a mispredict leaves it
  typedef struct packed {
    logic     valid;
    slot_t    end_slot;
    logic     end_rvc;
    br_type_e end_type;
    logic     taken;
    pc_t      next_pc;
  } block_end_t;

  logic                    pick;  // free choice of the block to track
  logic                    track_r;
  tid_t                    tid_r;
  fsn_t                    fsn_r;
  ftq_req_t                req_r;
  meta_t                   meta_r;
  block_end_t              end_r;  // end held now
  block_end_t              end_q;  // end held at the start of the previous cycle
  logic                    shown_r;  // presented and not transferred or withdrawn
  block_end_t              shown_end_r;
  logic                    replayed_r;
  logic                    sent_r;
  logic                    rewound_r;
  fsn_t                    rewind_fsn_r;
  logic                    retired_r;
  logic                    redirected_r;
  slot_t                   redirect_slot_r;
  logic                    redirected_q;
  slot_t                   redirect_slot_q;
  logic                    cleared_r;  // a history clear of the thread since the write
  logic                    clear_due_r;  // the block took a mispredict in the previous cycle
  logic                    clear_want_r;  // and its repair must clear
  logic                    track_start;
  logic                    squash;
  logic                    transfer;
  logic                    mine;
  logic                    shown;
  slot_t                   start_slot;
  block_end_t              expected_end;
  redirect_t               red [2];

  assign red[0] = o_redirect_pd;
  assign red[1] = o_redirect_ex;
  assign track_start = rst_n && pick && !track_r && i_wr.valid;
  assign transfer = o_fetch_valid && i_fetch_ready;
  assign mine = transfer && o_fetch_req.tid == tid_r;

  // Find the squash of the tracked block
  always_comb begin
    squash = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (red[r].valid && red[r].tid == tid_r) begin
        if (red[r].kind == REDIR_START) begin
          squash = 1'b1;
        end
        if (red[r].kind == REDIR_MISPREDICT && fsn_older(red[r].fsn, fsn_r)) begin
          squash = 1'b1;
        end
      end
    end
  end

  // Test a presented end against an end that the block held
  function automatic logic end_match(fetch_req_t req, block_end_t held, slot_t start_slot);
    block_pred_t pred;
    pred          = '0;
    pred.end_slot = held.end_slot;
    pred.end_rvc  = held.end_rvc;
    pred.end_type = held.end_type;
    return held.valid && req.end_slot == held.end_slot && req.end_type == held.end_type
        && req.taken == held.taken && req.next_pc == held.next_pc
        && req.len == req_length(start_slot, pred);
  endfunction

  // Block end that a request holds before any mispredict
  function automatic block_end_t request_end(ftq_req_t req);
    return block_end_t'{
        valid: 1'b1, end_slot: req.pred.end_slot, end_rvc: req.pred.end_rvc,
        end_type: req.pred.end_type, taken: req.pred.taken, next_pc: req.pred.next_pc};
  endfunction

  // Follow the tracked block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_r <= 1'b0;
    end else if (track_start) begin
      track_r         <= 1'b1;
      tid_r           <= i_wr.tid;
      fsn_r           <= o_tail_fsn[i_wr.tid];
      req_r           <= i_wr.req;
      meta_r          <= i_wr.meta;
      end_r           <= request_end(i_wr.req);
      shown_r         <= 1'b0;
      replayed_r      <= 1'b0;
      sent_r          <= 1'b0;
      rewound_r       <= 1'b0;
      retired_r       <= 1'b0;
      redirected_r    <= 1'b0;
      redirect_slot_r <= '0;
      cleared_r       <= 1'b0;
    end else if (track_r) begin
      if (i_hist_clear[tid_r]) begin
        cleared_r <= 1'b1;
      end
      if (shown) begin
        shown_r     <= 1'b1;
        shown_end_r <= expected_end;
      end
      if (mine && o_fetch_req.fsn == fsn_r) begin
        sent_r    <= 1'b1;
        rewound_r <= 1'b0;
        shown_r   <= 1'b0;
      end
      for (int r = 0; r < 2; r++) begin
        if (red[r].valid && red[r].tid == tid_r && red[r].fsn == fsn_r
            && red[r].kind == REDIR_MISPREDICT) begin
          end_r           <= block_end_t'{
              valid: 1'b1, end_slot: red[r].slot, end_rvc: red[r].rvc, end_type: red[r].br_type,
              taken: red[r].taken, next_pc: red[r].new_pc};
          redirected_r    <= 1'b1;
          redirect_slot_r <= red[r].slot;
        end
        if (red[r].valid && red[r].tid == tid_r && red[r].kind == REDIR_REPLAY) begin
          if (red[r].fsn == fsn_r) begin
            replayed_r <= 1'b1;
          end
          // A replay at or before the block empties its stage
          if (!fsn_older(fsn_r, red[r].fsn)) begin
            shown_r <= 1'b0;
          end
          // A replay acts after a transfer of the same cycle
          if ((sent_r || (mine && o_fetch_req.fsn == fsn_r)) && !fsn_older(fsn_r, red[r].fsn)
              && (!rewound_r || (mine && o_fetch_req.fsn == fsn_r)
                  || fsn_older(red[r].fsn, rewind_fsn_r))) begin
            rewound_r    <= 1'b1;
            rewind_fsn_r <= red[r].fsn;
          end
        end
      end
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (o_train_rec[lane].valid && o_train_rec[lane].rec.tid == tid_r
            && o_train_rec[lane].rec.fsn == fsn_r && o_train_rec[lane].rec.block_end) begin
          retired_r <= 1'b1;
        end
      end
      // Release the block when it is squashed, or retired and older than every block in flight
      if (squash || (retired_r && fsn_t'(o_tail_fsn[tid_r] - fsn_r) > fsn_t'(FTQ_DEPTH))) begin
        track_r <= 1'b0;
      end
    end
    if (track_start) begin
      end_q           <= request_end(i_wr.req);
      redirected_q    <= 1'b0;
      redirect_slot_q <= '0;
    end else begin
      end_q           <= end_r;
      redirected_q    <= redirected_r;
      redirect_slot_q <= redirect_slot_r;
    end
  end

  // Check the presented tracked block and the transfers of the other blocks of its thread. A
  // request is read in the cycle of its choice, the cycle before it is first presented, and then
  // stays unchanged until it is transferred.
  logic fetch_ok;
  logic order_ok;
  assign start_slot = pc_slot(o_fetch_req.start_pc);
  assign shown = track_r && o_fetch_valid && o_fetch_req.tid == tid_r && o_fetch_req.fsn == fsn_r;
  assign expected_end = shown_r ? shown_end_r : end_q;
  always_comb begin
    fetch_ok = 1'b1;
    order_ok = 1'b1;
    if (shown) begin
      fetch_ok = pc_window(o_fetch_req.start_pc) == pc_window(req_r.start_pc)
          && (start_slot == pc_slot(req_r.start_pc)
              || (replayed_r && start_slot > pc_slot(req_r.start_pc)))
          && end_match(o_fetch_req, expected_end, start_slot);
    end
    if (track_r && mine && o_fetch_req.fsn == fsn_r) begin
      order_ok = !sent_r || (rewound_r && !fsn_older(fsn_r, rewind_fsn_r));
    end
    if (track_r && mine && fsn_older(o_fetch_req.fsn, fsn_r)) begin
      order_ok = !sent_r || (rewound_r && !fsn_older(o_fetch_req.fsn, rewind_fsn_r));
    end
    if (track_r && mine && fsn_older(fsn_r, o_fetch_req.fsn)) begin
      order_ok = sent_r || retired_r || redirected_r || replayed_r;
    end
  end

  // Check each training record of the tracked block
  logic retire_ok;
  always_comb begin
    retire_ok = 1'b1;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (track_r && o_train_rec[lane].valid && o_train_rec[lane].rec.tid == tid_r
          && o_train_rec[lane].rec.fsn == fsn_r) begin
        if (retired_r || o_train_rec[lane].meta != meta_r
            || o_train_rec[lane].start_slot != pc_slot(req_r.start_pc)) begin
          retire_ok = 1'b0;
        end
        if (!(o_train_rec[lane].redirected == redirected_r
              && (!redirected_r || o_train_rec[lane].redirect_slot == redirect_slot_r))
            && !(o_train_rec[lane].redirected == redirected_q
              && (!redirected_q || o_train_rec[lane].redirect_slot == redirect_slot_q))) begin
          retire_ok = 1'b0;
        end
      end
    end
    if (o_train_rec[0].valid && o_train_rec[1].valid && o_train_rec[0].rec.block_end
        && o_train_rec[1].rec.block_end && o_train_rec[0].rec.tid == o_train_rec[1].rec.tid
        && o_train_rec[0].rec.fsn == o_train_rec[1].rec.fsn) begin
      retire_ok = 1'b0;
    end
  end

  // Lemmas on the FTQ state
  // Induction needs the queue's own copies of the tracked block tied to the checker's: the
  // pointers of both threads, the tail-row copies, the entry flops, the request, truncated-end
  // and metadata arrays at the block's entry, and the fetch output stages.

  // Entry of a block in its thread's partition
  function automatic ftq_idx_t entry_of(mode_e mode, tid_t tid, fsn_t fsn);
    if (mode == MODE_SINGLE) begin
      return ftq_idx_t'(fsn);
    end
    return {tid, fsn[FTQ_IDX_W-TID_W-1:0]};
  endfunction

  // Truncated-end fields of a block end
  function automatic ftq_trunc_t trunc_of(block_end_t held);
    ftq_trunc_t trunc;
    trunc.end_rvc  = held.end_rvc;
    trunc.end_type = held.end_type;
    trunc.taken    = held.taken;
    trunc.next_pc  = held.next_pc;
    return trunc;
  endfunction

  // Test a request against the tracked block with a given end
  function automatic logic request_ok(fetch_req_t req, tid_t tid, fsn_t fsn, ftq_req_t block,
                                      logic replayed, block_end_t held);
    slot_t slot;
    slot = pc_slot(req.start_pc);
    return req.tid == tid && req.fsn == fsn && pc_window(req.start_pc) == pc_window(block.start_pc)
        && (slot == pc_slot(block.start_pc) || (replayed && slot > pc_slot(block.start_pc)))
        && end_match(req, held, slot);
  endfunction

  logic                   pointers_ok;
  logic                   stages_ok;
  logic                   life_ok;
  logic                   entries_ok;
  logic                   shown_ok;
  tid_t                   show_tid;
  ftq_idx_t               entry;
  fsn_t                   head;
  fsn_t                   tail;
  logic                   in_flight;
  logic                   retiring;
  logic                   kept;
  logic                   pending_trunc;
  block_end_t             stored_end;
  logic                   stored_redirected;
  ftq_trunc_t             stored_trunc;
  meta_t                  stored_meta;
  logic [NUM_THREADS-1:0] holds;
  logic                   fresh_shown;

  assign show_tid = (i_mode == MODE_PART) ? i_cycle_tid : '0;
  assign entry = entry_of(i_mode, tid_r, fsn_r);
  assign head = o_head_fsn[tid_r];
  assign tail = o_tail_fsn[tid_r];
  assign in_flight = fsn_t'(fsn_r - head) < fsn_t'(tail - head);
  assign kept = in_flight || retiring;
  assign pending_trunc = i_trunc_pend[tid_r] && i_trunc_pend_entry[tid_r] == entry;
  assign stored_end = pending_trunc ? end_q : end_r;
  assign stored_redirected = pending_trunc ? redirected_q : redirected_r;
  assign stored_trunc = entry[FTQ_IDX_W-1] ? i_trunc_mem_high[entry[FTQ_IDX_W-2:0]]
      : i_trunc_mem_low[entry[FTQ_IDX_W-2:0]];
  assign fresh_shown = i_pres_fresh && holds[show_tid];

  // Read the metadata row of the tracked entry
  always_comb begin
    case ({entry[FTQ_IDX_W-1], entry[0]})
      2'd0: stored_meta = i_meta_mem0[entry[FTQ_IDX_W-2:1]];
      2'd1: stored_meta = i_meta_mem1[entry[FTQ_IDX_W-2:1]];
      2'd2: stored_meta = i_meta_mem2[entry[FTQ_IDX_W-2:1]];
      default: stored_meta = i_meta_mem3[entry[FTQ_IDX_W-2:1]];
    endcase
  end

  // Check the checker's own copies of the block end
  // A retired block of thread 1 can stay tracked across a change to single-thread mode, which
  // needs the queue empty, so the thread rule holds only until the block retires.
  logic self_ok;
  assign self_ok = !track_r || (end_r.valid && end_q.valid && (!redirected_q || redirected_r)
      && (redirected_r ? redirect_slot_r == end_r.end_slot : end_r == request_end(req_r))
      && (redirected_q ? redirect_slot_q == end_q.end_slot : end_q == request_end(req_r))
      && (!shown_r || shown_end_r.valid) && (!rewound_r || sent_r)
      && (i_mode != MODE_SINGLE || tid_r == '0 || retired_r));

  // Work out whether a mispredict at the tracked block must clear the histories: it must when
  // a clear of its thread was presented since the block was written, also in the cycle of the
  // mispredict, or when it is an execute mispredict that changes the context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_due_r <= 1'b0;
    end else begin
      clear_due_r <= 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (track_r && red[r].valid && red[r].tid == tid_r && red[r].fsn == fsn_r
            && red[r].kind == REDIR_MISPREDICT) begin
          clear_due_r  <= 1'b1;
          clear_want_r <= cleared_r || i_hist_clear[tid_r] || (r == 1 && i_ex_ctx_change);
        end
      end
    end
  end

  // Note the threads whose mispredict or start was accepted in the previous cycle
  logic [NUM_THREADS-1:0] squashed_r;
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      squashed_r[t] <= 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (rst_n && red[r].valid && red[r].tid == tid_t'(t) && red[r].kind != REDIR_REPLAY) begin
          squashed_r[t] <= 1'b1;
        end
      end
    end
  end

  // Check the clear of such a repair, the mark of the tracked entry while it is in flight, and
  // that a clear follows a mispredict or start of its thread
  logic marks_ok;
  assign marks_ok = (!clear_due_r || i_hist_clear[tid_r] == clear_want_r)
      && (!(track_r && in_flight) || i_entry_hist_mark[entry] == cleared_r)
      && (i_hist_clear & ~squashed_r) == '0;

  // Check the pointers, the tail-row copies and the output stages of both threads
  always_comb begin
    pointers_ok = 1'b1;
    stages_ok   = 1'b1;
    for (int t = 0; t < NUM_THREADS; t++) begin
      fsn_t     used;
      ftq_cnt_t share;
      tid_t     owner;
      used = o_tail_fsn[t] - o_head_fsn[t];
      if (i_mode == MODE_SINGLE) begin
        share = (t == 0) ? ftq_cnt_t'(FTQ_DEPTH) : '0;
      end else begin
        share = ftq_cnt_t'(FTQ_SHARE_SMT);
      end
      if (o_occupancy[t] != ftq_cnt_t'(used) || used > fsn_t'(share)
          || fsn_t'(i_issue[t] - o_head_fsn[t]) > used
          || (i_pending_skip[t] && !i_pending[t])
          || (i_pending[t] && fsn_t'(i_pending_fsn[t] - i_issue[t])
              >= fsn_t'(o_tail_fsn[t] - i_issue[t]))
          || i_tail_row[t] != (FTQ_DEPTH / 2)'(1) << o_tail_fsn[t][FTQ_IDX_W-2:0]
          || i_tail_high[t] != o_tail_fsn[t][FTQ_IDX_W-1]
          || (i_trunc_pend[t] && (i_mode == MODE_SINGLE ? t != 0
              : i_trunc_pend_entry[t][FTQ_IDX_W-1] != 1'(t)))) begin
        pointers_ok = 1'b0;
      end
      for (int bank = 0; bank < FTQ_META_BANKS; bank++) begin
        if (i_meta_row[bank][t] != o_tail_fsn[t][FTQ_IDX_W-2:1]) begin
          pointers_ok = 1'b0;
        end
      end
      owner = i_pres_tid[t];
      if (i_pres_valid[t]) begin
        if (i_pres_entry[t] != entry_of(i_mode, owner, i_pres_fsn[t])
            || fsn_t'(i_pres_fsn[t] - o_head_fsn[owner])
            >= fsn_t'(i_issue[owner] - o_head_fsn[owner])) begin
          stages_ok = 1'b0;
        end
        if ((i_mode == MODE_PART) ? owner != tid_t'(t) : t != 0) begin
          stages_ok = 1'b0;
        end
        if (!(i_pres_fresh && tid_t'(t) == show_tid)
            && (i_pres_hold[t].tid != owner || i_pres_hold[t].fsn != i_pres_fsn[t])) begin
          stages_ok = 1'b0;
        end
      end
    end
    if (i_pres_fresh && !i_pres_valid[show_tid]) begin
      stages_ok = 1'b0;
    end
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (i_mode == MODE_SINGLE && o_train_rec[lane].valid && o_train_rec[lane].rec.tid != '0) begin
        stages_ok = 1'b0;
      end
    end
  end

  // Check the tracked block's place in its thread
  always_comb begin
    retiring = 1'b0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (o_train_rec[lane].valid && o_train_rec[lane].rec.tid == tid_r
          && o_train_rec[lane].rec.fsn == fsn_r && o_train_rec[lane].rec.block_end) begin
        retiring = 1'b1;
      end
    end
    life_ok = 1'b1;
    if (track_r) begin
      if (retiring && (retired_r || in_flight || head == fsn_r
          || fsn_t'(head - fsn_r) > fsn_t'(RETIRE_LANES))) begin
        life_ok = 1'b0;
      end
      if (!retired_r && !retiring && !in_flight) begin
        life_ok = 1'b0;
      end
      if (retired_r && (head == fsn_r || fsn_t'(head - fsn_r) > fsn_t'(tail - fsn_r)
          || fsn_t'(tail - fsn_r) > fsn_t'(FTQ_DEPTH + RETIRE_LANES))) begin
        life_ok = 1'b0;
      end
    end
  end

  // Check the entry flops and arrays at the tracked entry while they still hold the block
  always_comb begin
    entries_ok = 1'b1;
    if (track_r && kept) begin
      if (i_entry_start_slot[entry] != pc_slot(req_r.start_pc)
          || i_entry_end_slot[entry] != stored_end.end_slot
          || i_entry_redirected[entry] != stored_redirected
          || (stored_redirected && stored_trunc != trunc_of(stored_end))
          || i_req_mem[entry] != req_r || stored_meta != meta_r) begin
        entries_ok = 1'b0;
      end
      if (pending_trunc && !(redirected_r && i_trunc_pend_slot[tid_r] == end_r.end_slot
          && i_trunc_pend_end[tid_r] == trunc_of(end_r))) begin
        entries_ok = 1'b0;
      end
    end
  end

  // Check the issue pointer and the presented block of the thread against the tracked block's
  // transfers
  logic issue_ok;
  always_comb begin
    tid_t stage;
    logic presented;
    fsn_t position;
    fsn_t issue_position;
    fsn_t shown_position;
    fsn_t rewind_position;
    stage = (i_mode == MODE_PART) ? tid_r : '0;
    presented = i_pres_valid[stage] && i_pres_tid[stage] == tid_r;
    position = fsn_r - head;
    issue_position = i_issue[tid_r] - head;
    shown_position = i_pres_fsn[stage] - head;
    rewind_position = rewind_fsn_r - head;
    issue_ok = 1'b1;
    if (track_r && i_pending[tid_r] && i_pending_skip[tid_r] && i_pending_fsn[tid_r] == fsn_r
        && !redirected_r) begin
      issue_ok = 1'b0;
    end
    if (track_r && (retiring || retired_r) && !(sent_r || redirected_r || replayed_r)) begin
      issue_ok = 1'b0;
    end
    if (track_r && rewound_r && (fsn_older(fsn_r, rewind_fsn_r)
        || (!in_flight && !(redirected_r && replayed_r)))) begin
      issue_ok = 1'b0;
    end
    if (track_r && in_flight) begin
      if (((!sent_r && !retired_r && !redirected_r && !replayed_r)
           || (rewound_r && !(redirected_r && replayed_r)))
          && !((issue_position <= position && !(presented && shown_position > position))
               || (presented && shown_position == position))) begin
        issue_ok = 1'b0;
      end
      if (sent_r && !rewound_r
          && !(issue_position > position && !(presented && shown_position <= position))) begin
        issue_ok = 1'b0;
      end
      if (rewound_r && !fsn_older(rewind_fsn_r, head) && !(issue_position >= rewind_position
          && !(presented && shown_position < rewind_position))) begin
        issue_ok = 1'b0;
      end
    end
  end

  // Check the output stages that hold the tracked block
  always_comb begin
    logic held;
    holds    = '0;
    shown_ok = 1'b1;
    held     = 1'b0;
    for (int stage = 0; stage < NUM_THREADS; stage++) begin
      holds[stage] = track_r && i_pres_valid[stage] && i_pres_tid[stage] == tid_r
          && i_pres_fsn[stage] == fsn_r;
    end
    for (int stage = 0; stage < NUM_THREADS; stage++) begin
      if (holds[stage] && !(i_pres_fresh && tid_t'(stage) == show_tid)) begin
        held = 1'b1;
        if (!shown_r || !request_ok(i_pres_hold[stage], tid_r, fsn_r, req_r, replayed_r,
                                    shown_end_r)) begin
          shown_ok = 1'b0;
        end
      end
      if (holds[stage] && i_pres_replay[stage]
          && !(replayed_r && i_pres_replay_slot[stage] >= pc_slot(req_r.start_pc))) begin
        shown_ok = 1'b0;
      end
    end
    if (track_r && shown_r && !held) begin
      shown_ok = 1'b0;
    end
    if (fresh_shown && (shown_r || !kept || i_req_rdata != req_r
        || i_pres_half != entry[FTQ_IDX_W-1] || (redirected_q && (i_pres_forward
        ? i_pres_forward_end : i_trunc_rdata[i_pres_half]) != trunc_of(end_q)))) begin
      shown_ok = 1'b0;
    end
    if (track_r && i_pending[tid_r] && i_pending_fsn[tid_r] == fsn_r
        && !(replayed_r && i_pending_slot[tid_r] >= pc_slot(req_r.start_pc))) begin
      shown_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);
  (* anyseq *) logic pick_free;
  assign pick = pick_free;

  // Modes, quiesce and walks: the mode is one of three and changes only with the FTQ empty, which
  // the proof does not reach, so it is held
  mode_e mode_r;
  always_ff @(posedge clk) mode_r <= i_mode;
  always_comb assume (i_mode != mode_e'(2'd3));
  always_comb if (!init_r) assume (i_mode == mode_r);

  // Slot arbitration: the cycle owner toggles every cycle from 0 after reset
  tid_t cycle_tid_r;
  always_ff @(posedge clk) cycle_tid_r <= rst_n ? !cycle_tid_r : 1'b0;
  always_comb if (!init_r) assume (i_cycle_tid == cycle_tid_r);

  // Slot arbitration: a block is written only while its thread is below its share, only thread 0
  // predicts in single-thread mode, and only the owner of the cycle in partitioned mode
  always_comb begin
    if (i_wr.valid) begin
      assume (o_occupancy[i_wr.tid] < ((i_mode == MODE_SINGLE) ? ftq_cnt_t'(FTQ_DEPTH)
                                                              : ftq_cnt_t'(FTQ_SHARE_SMT)));
      assume (i_mode != MODE_SINGLE || i_wr.tid == '0);
      assume (pc_slot(i_wr.req.start_pc) <= i_wr.req.pred.end_slot);
    end
  end

  // Cycle rules: blocks of the thread in the pipeline are discarded by its mispredict or start,
  // so it writes nothing in that cycle and the next
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (i_wr.valid && red[r].valid && red[r].tid == i_wr.tid && red[r].kind != REDIR_REPLAY) begin
        assume (1'b0);
      end
    end
    if (!init_r && i_wr.valid) begin
      assume (!squashed_r[i_wr.tid]);
    end
  end

  // Execute redirect: the kind is mispredict, replay or start
  always_comb assume (!i_ex_redirect.valid || i_ex_redirect.kind != redir_kind_e'(2'd3));

  // Issue to the instruction cache: the cache-slot arbiter chooses a cache-ready thread with a free
  // stage, thread 0 in single-thread mode, and in partitioned mode the thread that does not own
  // the cycle
  always_comb begin
    if (i_cache_grant_valid) begin
      assume (o_cache_ready[i_cache_grant_tid]);
      assume (i_mode != MODE_SINGLE || i_cache_grant_tid == '0);
      if (i_mode == MODE_PART) begin
        assume (i_cache_grant_tid != i_cycle_tid && o_stage_free[i_cache_grant_tid]);
      end else begin
        assume (o_fetch_slot_free);
      end
    end
  end

  // Retire records: a block-end record arrives only when its block has nothing more to send, so
  // its request was transferred, it is not presented, and no replay of it is pending
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      tid_t tid;
      fsn_t position;
      tid = i_retire[lane].tid;
      position = i_retire[lane].fsn - o_head_fsn[tid];
      if (i_retire[lane].valid && i_retire[lane].block_end
          && position < fsn_t'(o_tail_fsn[tid] - o_head_fsn[tid])) begin
        assume (position < fsn_t'(i_issue[tid] - o_head_fsn[tid]));
        assume (!(i_pending[tid] && !i_pending_skip[tid] && i_pending_fsn[tid] == i_retire[lane].fsn));
        for (int stage = 0; stage < NUM_THREADS; stage++) begin
          assume (!(i_pres_valid[stage] && i_pres_tid[stage] == tid
                    && i_pres_fsn[stage] == i_retire[lane].fsn));
        end
      end
    end
  end

  // Check every property, or in the inductive step one of them with all of them held in the
  // cycle before. Each step run then gives one conjunct of the induction step, which the solver
  // closes far sooner than the whole conjunction at once.
`ifdef CHJ_FORMAL_FTQ_COVER
  // Reach the checks under the assumptions: a transfer of the tracked block, one after a
  // truncation, one after a replay, and its block-end record
  always_comb cover (rst_n && shown && transfer);
  always_comb cover (rst_n && shown && transfer && redirected_r);
  always_comb cover (rst_n && shown && transfer && sent_r);
  always_comb cover (rst_n && track_r && retiring);
  always_comb cover (rst_n && clear_due_r && clear_want_r && !i_ex_ctx_change);
`elsif CHJ_FORMAL_FTQ_STEP
  logic [10:0] held_r;
  always_ff @(posedge clk) begin
    held_r <= {11{!rst_n}} | {fetch_ok, order_ok, retire_ok, self_ok, pointers_ok, stages_ok,
                              life_ok, entries_ok, shown_ok, issue_ok, marks_ok};
  end
  always_comb assume (&held_r);
  always_comb if (rst_n) ap_step: assert (`CHJ_FORMAL_FTQ_STEP);
`else
  always_comb if (rst_n) ap_fetch: assert (fetch_ok);
  always_comb if (rst_n) ap_order: assert (order_ok);
  always_comb if (rst_n) ap_retire: assert (retire_ok);
  always_comb if (rst_n) ap_self: assert (self_ok);
  always_comb if (rst_n) ap_pointers: assert (pointers_ok);
  always_comb if (rst_n) ap_stages: assert (stages_ok);
  always_comb if (rst_n) ap_life: assert (life_ok);
  always_comb if (rst_n) ap_entries: assert (entries_ok);
  always_comb if (rst_n) ap_shown: assert (shown_ok);
  always_comb if (rst_n) ap_issue: assert (issue_ok);
  always_comb if (rst_n) ap_marks: assert (marks_ok);
`endif
`else
  // Track one block in eight in simulation
  always_comb pick = i_wr.tid == tid_t'(i_wr.req.start_pc[5]) && i_wr.req.start_pc[4:3] == 2'd0;

  ap_fetch: assert property (@(posedge clk) disable iff (!rst_n) fetch_ok);
  ap_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  ap_retire: assert property (@(posedge clk) disable iff (!rst_n) retire_ok);
  ap_self: assert property (@(posedge clk) disable iff (!rst_n) self_ok);
  ap_pointers: assert property (@(posedge clk) disable iff (!rst_n) pointers_ok);
  ap_stages: assert property (@(posedge clk) disable iff (!rst_n) stages_ok);
  ap_life: assert property (@(posedge clk) disable iff (!rst_n) life_ok);
  ap_entries: assert property (@(posedge clk) disable iff (!rst_n) entries_ok);
  ap_shown: assert property (@(posedge clk) disable iff (!rst_n) shown_ok);
  ap_issue: assert property (@(posedge clk) disable iff (!rst_n) issue_ok);
  ap_marks: assert property (@(posedge clk) disable iff (!rst_n) marks_ok);
`endif

endmodule
