// FTQ thread pointers and range checks

module chj_ftq_ptrs
  import chj_bpu_pkg::*;
#(
    parameter int TID = 0
) (
    input logic     clk,
    input logic     rst_n,
    input logic     i_enable,
    input ftq_cnt_t i_share,

    // Retire lanes
    input  retire_t [RETIRE_LANES-1:0] i_retire,
    output logic    [RETIRE_LANES-1:0] o_retire_accept,
    output logic    [RETIRE_LANES-1:0] o_retire_second,
    output logic    [RETIRE_LANES-1:0] o_retire_range_err,
    output logic    [RETIRE_LANES-1:0] o_retire_order_err,

    // Redirects with the stored slot range of their blocks
    // Only the position and kind fields are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_in_t i_pd_redirect,
    input  slot_t        i_pd_start_slot,
    input  slot_t        i_pd_end_slot,
    input  redirect_in_t i_ex_redirect,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_t        i_ex_start_slot,
    input  slot_t        i_ex_end_slot,
    output logic         o_pd_wins,
    output logic         o_pd_accept,
    output logic         o_ex_accept,
    output logic         o_mispredict,
    output logic         o_replay,
    output logic         o_start,
    output logic         o_pd_err,
    output logic         o_ex_err,

    // Cache issue, output stage and s2 write
    input  logic  i_issue_choose,
    output logic  o_issue_cancel,
    output logic  o_replay_pending,
    output slot_t o_replay_slot,
    input  logic  i_pres_valid,
    input  fsn_t  i_pres_fsn,
    output logic  o_withdraw,
    output logic  o_issue_skip,
    input  logic  i_wr,

    // Pointers
    output fsn_t     o_head,
    output fsn_t     o_issue,
    output fsn_t     o_tail,
    output fsn_t     o_tail_next,
    output ftq_cnt_t o_occupancy,
    output logic     o_cache_ready
);

  localparam tid_t THREAD = tid_t'(TID);
  localparam int HIGH_W = FSN_W - FTQ_IDX_W;

  typedef logic [HIGH_W-1:0] fsn_high_t;

  // Split a check against the head at the FTQ index width
  // An FSN lies less than FTQ_DEPTH past the head exactly when its high bits equal the head's,
  // plus one when its low bits are below the head's. Its offset is then the low difference. The
  // port value passes one index-wide subtract and one equality against registered values, so no
  // full-width subtract sits between a redirect or retire port and the pointers.
  function automatic logic near_head(fsn_t fsn, fsn_t head, fsn_high_t head_high_plus1);
    logic borrow;
    borrow = fsn[FTQ_IDX_W-1:0] < head[FTQ_IDX_W-1:0];
    return fsn[FSN_W-1:FTQ_IDX_W] == (borrow ? head_high_plus1 : head[FSN_W-1:FTQ_IDX_W]);
  endfunction

  function automatic ftq_cnt_t low_offset(ftq_idx_t fsn_low, ftq_idx_t head_low);
    return ftq_cnt_t'(ftq_idx_t'(fsn_low - head_low));
  endfunction

  fsn_t                        head_r;
  fsn_t                        issue_r;
  fsn_t                        tail_r;
  fsn_t                        head_nxt;
  fsn_t                        issue_nxt;
  fsn_t                        tail_nxt;
  logic                        retired_valid_r;
  slot_t                       retired_slot_r;
  logic                        retired_valid_nxt;
  slot_t                       retired_slot_nxt;
  logic                        pending_r;
  fsn_t                        pending_fsn_r;
  slot_t                       pending_slot_r;
  logic                        pending_skip_r;
  logic                        pending_nxt;
  fsn_t                        pending_fsn_nxt;
  slot_t                       pending_slot_nxt;
  logic                        pending_skip_nxt;
  ftq_cnt_t                    occupancy_r;
  ftq_cnt_t                    occupancy_nxt;

  ftq_cnt_t                    occupancy;
  ftq_cnt_t                    issue_offset;
  fsn_t                        head_plus1;
  fsn_t                        head_plus2;
  fsn_t                        head_new;
  fsn_high_t                   head_high_plus1;
  logic                        occupied;
  logic                        occupied_two;

  logic     [RETIRE_LANES-1:0] lane_valid;
  fsn_t     [RETIRE_LANES-1:0] lane_diff;
  logic     [RETIRE_LANES-1:0] lane_in_flight;
  logic     [RETIRE_LANES-1:0] lane_at_head;
  logic                        lane1_at_next;
  logic     [RETIRE_LANES-1:0] lane_in_order;
  logic     [RETIRE_LANES-1:0] lane_accept;
  logic     [RETIRE_LANES-1:0] lane_free;
  logic                        lane1_prev_valid;
  slot_t                       lane1_prev_slot;
  logic     [             1:0] freed;

  logic                        pd_valid;
  logic                        ex_valid;
  logic                        pd_near;
  logic                        ex_near;
  logic                        pd_in_flight;
  logic                        ex_in_flight;
  logic                        pd_at_head;
  logic                        ex_at_head;
  logic                        pd_at_next;
  logic                        ex_at_next;
  logic                        pd_in_range;
  logic                        ex_in_range;
  logic                        ex_is_start;
  logic                        ex_is_replay;
  logic                        pd_below;
  logic                        ex_below;
  logic                        pd_ok;
  logic                        ex_ok;
  logic                        pd_older;
  logic                        pd_low_first;
  logic                        pd_wraps;
  logic                        ex_wraps;
  logic                        pd_wins;
  logic                        ex_wins;
  fsn_t                        target_fsn;
  fsn_t                        target_fsn_plus1;
  ftq_cnt_t                    pd_offset;
  ftq_cnt_t                    ex_offset;
  logic                        pd_behind_issue;
  logic                        ex_behind_issue;
  logic                        ex_at_issue;
  logic                        ex_cancels_pending;
  fsn_hi_t                     pd_hi_next;
  fsn_hi_t                     ex_hi_next;
  fsn_low_t                    pd_span;
  fsn_low_t                    ex_span;
  logic                        pd_squashes_pres;
  logic                        ex_squashes_pres;
  logic                        pd_squashes_pending;
  logic                        ex_squashes_pending;
  slot_t                       target_slot;

  ftq_cnt_t                    pending_offset;
  logic                        pending_at_issue;
  logic                        pending_freed;
  logic                        pending_cancel;
  logic                        pd_drops_pending_block;
  logic                        ex_drops_pending_block;
  logic                        drop_pending_block;
  logic                        drop_at_issue;
  logic                        skip_at_issue;
  logic                        replay_sets_pending;
  logic                        choose_taken;
  logic                        rewind_mispredict;
  logic                        rewind_replay;
  logic                        issue_lag;

  // Offsets from the head, all below 2^FTQ_CNT_W
  // The occupancy is kept in its own register, because the arbiter compares it with the share in
  // the cycle that its grant picks the L0 lookup.
  assign occupancy    = occupancy_r;
  assign issue_offset = ftq_cnt_t'(issue_r - head_r);
  assign head_plus1   = head_r + fsn_t'(1);
  assign head_plus2   = head_r + fsn_t'(2);
  assign head_high_plus1 = head_r[FSN_W-1:FTQ_IDX_W] + fsn_high_t'(1);
  assign occupied     = occupancy != '0;
  assign occupied_two = occupancy > ftq_cnt_t'(1);

  // Filter this thread's retire records
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      lane_valid[lane] = i_enable && i_retire[lane].valid && i_retire[lane].tid == THREAD;
      lane_diff[lane]  = i_retire[lane].fsn - head_r;
    end
  end

  // Check lane 0 against the head block
  // A record at the head is in flight whenever the queue holds a block, so acceptance needs only
  // equalities. The full in-flight compare decides between the two errors.
  assign lane_in_flight[0] = lane_diff[0] < fsn_t'(occupancy);
  assign lane_at_head[0] = i_retire[0].fsn == head_r && occupied;
  assign lane_in_order[0] = !retired_valid_r || i_retire[0].slot > retired_slot_r;
  assign lane_accept[0] = lane_valid[0] && lane_at_head[0] && lane_in_order[0];
  assign lane_free[0] = lane_accept[0] && i_retire[0].block_end;

  // Check lane 1 after lane 0 has been applied
  assign lane_in_flight[1] = lane_diff[1] < fsn_t'(occupancy)
      && !(lane_free[0] && lane_diff[1] == '0);
  assign lane1_at_next = i_retire[1].fsn == head_plus1 && occupied_two;
  assign lane_at_head[1] = lane_free[0] ? lane1_at_next : i_retire[1].fsn == head_r && occupied;
  assign lane1_prev_valid = lane_accept[0] ? !i_retire[0].block_end : retired_valid_r;
  assign lane1_prev_slot = lane_accept[0] ? i_retire[0].slot : retired_slot_r;
  assign lane_in_order[1] = !lane1_prev_valid || i_retire[1].slot > lane1_prev_slot;
  assign lane_accept[1] = lane_valid[1] && lane_at_head[1] && lane_in_order[1];
  assign lane_free[1] = lane_accept[1] && i_retire[1].block_end;

  assign freed = {1'b0, lane_free[0]} + {1'b0, lane_free[1]};

  always_comb begin
    case (freed)
      2'd1:    head_new = head_plus1;
      2'd2:    head_new = head_plus2;
      default: head_new = head_r;
    endcase
  end

  assign o_retire_accept = lane_accept;
  assign o_retire_second = {lane_free[0], 1'b0};

  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      o_retire_range_err[lane] = lane_valid[lane] && !lane_in_flight[lane];
      o_retire_order_err[lane] = lane_valid[lane] && lane_in_flight[lane] && !lane_accept[lane];
    end
  end

  // Filter this thread's redirects
  assign pd_valid = i_enable && i_pd_redirect.valid && i_pd_redirect.tid == THREAD;
  assign ex_valid = i_enable && i_ex_redirect.valid && i_ex_redirect.tid == THREAD;
  assign ex_is_start = i_ex_redirect.kind == REDIR_START;
  assign ex_is_replay = i_ex_redirect.kind == REDIR_REPLAY;

  // Check the range after this cycle's retirement
  // The blocks freed in this cycle are the head and the one after it, so the freed count gates
  // two equalities instead of feeding a compare.
  assign pd_near = near_head(i_pd_redirect.fsn, head_r, head_high_plus1);
  assign ex_near = near_head(i_ex_redirect.fsn, head_r, head_high_plus1);
  assign pd_offset = low_offset(ftq_idx_t'(i_pd_redirect.fsn), ftq_idx_t'(head_r));
  assign ex_offset = low_offset(ftq_idx_t'(i_ex_redirect.fsn), ftq_idx_t'(head_r));
  assign pd_in_flight = pd_near && pd_offset < occupancy;
  assign ex_in_flight = ex_near && ex_offset < occupancy;
  assign pd_at_head = i_pd_redirect.fsn == head_r;
  assign ex_at_head = i_ex_redirect.fsn == head_r;
  assign pd_at_next = i_pd_redirect.fsn == head_plus1;
  assign ex_at_next = i_ex_redirect.fsn == head_plus1;
  assign pd_below = (pd_at_head && freed != '0) || (pd_at_next && freed == 2'd2);
  assign ex_below = (ex_at_head && freed != '0) || (ex_at_next && freed == 2'd2);
  assign pd_in_range  = pd_in_flight && !pd_below
      && i_pd_start_slot <= i_pd_redirect.slot && i_pd_redirect.slot <= i_pd_end_slot;
  assign ex_in_range  = ex_in_flight && !ex_below
      && i_ex_start_slot <= i_ex_redirect.slot && i_ex_redirect.slot <= i_ex_end_slot;

  // Accept or drop each source on its own range check
  assign pd_ok = pd_valid && pd_in_range;
  assign ex_ok = ex_valid && (ex_is_start || ex_in_range);
  assign o_pd_err = pd_valid && !pd_in_range;
  assign o_ex_err = ex_valid && !ex_is_start && !ex_in_range;

  // Compare the ages in parallel with the range checks
  // The result is only used when both are in range, so both offsets lie past the freed blocks
  // and the old head orders them as the new head would. Two in-flight blocks order as their low
  // bits do, flipped once for each that lies past the wrap of the low bits.
  assign pd_low_first = i_pd_redirect.fsn[FTQ_IDX_W-1:0] < i_ex_redirect.fsn[FTQ_IDX_W-1:0];
  assign pd_wraps = i_pd_redirect.fsn[FTQ_IDX_W-1:0] < head_r[FTQ_IDX_W-1:0];
  assign ex_wraps = i_ex_redirect.fsn[FTQ_IDX_W-1:0] < head_r[FTQ_IDX_W-1:0];
  assign pd_older = (pd_low_first ^ pd_wraps ^ ex_wraps)
      || (i_pd_redirect.fsn[FTQ_IDX_W-1:0] == i_ex_redirect.fsn[FTQ_IDX_W-1:0]
      && i_pd_redirect.slot < i_ex_redirect.slot);

  // Pick one of two accepted same-thread redirects
  // Each winner is formed from both range checks side by side, not one from the other
  assign pd_wins = pd_ok && (!ex_ok || (!ex_is_start && pd_older));
  assign ex_wins = ex_ok && (!pd_ok || ex_is_start || !pd_older);

  assign o_pd_wins = pd_wins;
  assign o_pd_accept = pd_wins;
  assign o_ex_accept = ex_wins;
  assign o_start = ex_wins && ex_is_start;
  assign o_replay = ex_wins && ex_is_replay;
  assign o_mispredict = pd_wins || (ex_wins && !ex_is_start && !ex_is_replay);

  // Select the winning position
  assign target_fsn = pd_wins ? i_pd_redirect.fsn : i_ex_redirect.fsn;
  assign target_fsn_plus1 = pd_wins ? i_pd_redirect.fsn + fsn_t'(1) : i_ex_redirect.fsn + fsn_t'(1);
  assign target_slot = pd_wins ? i_pd_redirect.slot : i_ex_redirect.slot;

  // Decide what the redirect does to the issue pointer
  // A mispredict at f pulls the issue pointer back to f+1 and a replay at f pulls it back to f,
  // never forward. Each source is compared on its own so the winner selects results rather
  // than operands.
  assign pd_behind_issue = issue_offset > pd_offset;
  assign ex_behind_issue = issue_offset > ex_offset;
  assign ex_at_issue = issue_offset == ex_offset;
  assign rewind_mispredict = o_mispredict && (pd_wins ? pd_behind_issue : ex_behind_issue);
  assign rewind_replay = o_replay && (ex_behind_issue || ex_at_issue);
  assign o_issue_cancel = o_start || rewind_mispredict || rewind_replay || drop_at_issue;
  assign issue_lag = issue_offset + ftq_cnt_t'(skip_at_issue || i_issue_choose) < ftq_cnt_t'(freed);

  // Take each redirect's span to the tail for the squash tests
  assign pd_hi_next = fsn_hi_next(i_pd_redirect.fsn);
  assign ex_hi_next = fsn_hi_next(i_ex_redirect.fsn);
  assign pd_span = fsn_span(i_pd_redirect.fsn, tail_r);
  assign ex_span = fsn_span(i_ex_redirect.fsn, tail_r);

  // Cancel a pending replay at a younger position than the mispredict
  // A mispredict in the pending block below the replay slot leaves nothing of it to send.
  assign pending_offset = ftq_cnt_t'(pending_fsn_r - head_r);
  assign pending_at_issue = pending_r && pending_fsn_r == issue_r;
  assign pending_freed = pending_r && pending_fsn_r - head_r < fsn_t'(freed);
  assign ex_cancels_pending = pending_offset > ex_offset
      || (pending_offset == ex_offset && pending_slot_r > i_ex_redirect.slot);
  // A mispredict in the pending block itself drops the block below instead of cancelling
  assign pd_squashes_pending = fsn_squashed(pending_fsn_r, i_pd_redirect.fsn, pd_hi_next, pd_span,
                                            1'b0);
  assign ex_squashes_pending = fsn_squashed(pending_fsn_r, i_ex_redirect.fsn, ex_hi_next, ex_span,
                                            1'b0);
  assign pending_cancel = o_mispredict && (pd_wins ? pd_squashes_pending : ex_squashes_pending);

  // Drop the rest of the pending block when the mispredict lies below the replay slot
  // The core already holds that block up to the replay slot, so nothing of it is sent again. At
  // the issue pointer the pointer moves past it now, and further out the replay turns into a skip.
  assign pd_drops_pending_block = pending_offset == pd_offset
      && pending_slot_r > i_pd_redirect.slot;
  assign ex_drops_pending_block = pending_offset == ex_offset
      && pending_slot_r > i_ex_redirect.slot;
  assign drop_pending_block = pending_r && o_mispredict
      && (pd_wins ? pd_drops_pending_block : ex_drops_pending_block);
  assign drop_at_issue = drop_pending_block && pending_at_issue;

  // Step over a skipped block when the issue pointer reaches it
  assign skip_at_issue = pending_at_issue && pending_skip_r;

  // Keep an older pending replay, because the core discarded everything from there
  assign replay_sets_pending = o_replay && (!pending_r || pending_freed || ex_cancels_pending);
  assign choose_taken = i_issue_choose && !o_issue_cancel;

  // Withdraw the presented block when the redirect squashes it
  // A mispredict keeps its own block, which it truncates, and a replay sends its block again.
  assign pd_squashes_pres = fsn_squashed(i_pres_fsn, i_pd_redirect.fsn, pd_hi_next, pd_span,
                                         1'b0);
  assign ex_squashes_pres = fsn_squashed(i_pres_fsn, i_ex_redirect.fsn, ex_hi_next, ex_span,
                                         ex_is_replay);
  assign o_withdraw = i_pres_valid
      && (o_start || (pd_wins && pd_squashes_pres) || (ex_wins && ex_squashes_pres));

  // Update head, issue and tail
  always_comb begin
    head_nxt = head_new;
    tail_nxt = tail_r + fsn_t'(i_wr);
    if (issue_lag) begin
      issue_nxt = head_new;
    end else begin
      issue_nxt = issue_r + fsn_t'(skip_at_issue || i_issue_choose);
    end

    if (o_start) begin
      tail_nxt  = head_new;
      issue_nxt = head_new;
    end else if (o_mispredict) begin
      tail_nxt = target_fsn_plus1;
      if (rewind_mispredict || drop_at_issue) begin
        issue_nxt = target_fsn_plus1;
      end
    end else if (rewind_replay) begin
      issue_nxt = target_fsn;
    end
  end

  // Follow tail minus head
  // A winning mispredict lies in flight and past the freed blocks, so its offset from the old head
  // is at least the freed count.
  always_comb begin
    occupancy_nxt = occupancy + ftq_cnt_t'(i_wr) - ftq_cnt_t'(freed);
    if (o_start) begin
      occupancy_nxt = '0;
    end else if (o_mispredict) begin
      occupancy_nxt = (pd_wins ? pd_offset : ex_offset) + ftq_cnt_t'(1) - ftq_cnt_t'(freed);
    end
  end

  // Track the pending replay block and its start slot
  // A replay of a block not chosen yet leaves the issue pointer alone, so the pending block can
  // lie past the issue pointer until the pointer reaches it.
  always_comb begin
    pending_nxt      = pending_r;
    pending_fsn_nxt  = pending_fsn_r;
    pending_slot_nxt = pending_slot_r;
    pending_skip_nxt = pending_skip_r;
    if ((choose_taken && pending_at_issue) || skip_at_issue || pending_freed || pending_cancel
        || drop_at_issue || o_start) begin
      pending_nxt = 1'b0;
    end
    if (drop_pending_block && !pending_at_issue) begin
      pending_skip_nxt = 1'b1;
    end
    if (replay_sets_pending) begin
      pending_nxt      = 1'b1;
      pending_fsn_nxt  = target_fsn;
      pending_slot_nxt = target_slot;
      pending_skip_nxt = 1'b0;
    end
    if (!pending_nxt) begin
      pending_skip_nxt = 1'b0;
    end
  end

  // Track the last retired slot of the head block
  always_comb begin
    retired_valid_nxt = retired_valid_r;
    retired_slot_nxt  = retired_slot_r;
    if (lane_accept[1]) begin
      retired_valid_nxt = !i_retire[1].block_end;
      retired_slot_nxt  = i_retire[1].slot;
    end else if (lane_accept[0]) begin
      retired_valid_nxt = !i_retire[0].block_end;
      retired_slot_nxt  = i_retire[0].slot;
    end
    if (o_start) begin
      retired_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r          <= '0;
      issue_r         <= '0;
      tail_r          <= '0;
      occupancy_r     <= '0;
      retired_valid_r <= 1'b0;
      retired_slot_r  <= '0;
      pending_r       <= 1'b0;
      pending_fsn_r   <= '0;
      pending_slot_r  <= '0;
      pending_skip_r  <= 1'b0;
    end else begin
      head_r          <= head_nxt;
      issue_r         <= issue_nxt;
      tail_r          <= tail_nxt;
      occupancy_r     <= occupancy_nxt;
      retired_valid_r <= retired_valid_nxt;
      retired_slot_r  <= retired_slot_nxt;
      pending_r       <= pending_nxt;
      pending_fsn_r   <= pending_fsn_nxt;
      pending_slot_r  <= pending_slot_nxt;
      pending_skip_r  <= pending_skip_nxt;
    end
  end

  assign o_replay_pending = pending_at_issue && !pending_skip_r;
  assign o_issue_skip     = skip_at_issue;
  assign o_replay_slot    = pending_slot_r;
  assign o_head           = head_r;
  assign o_issue          = issue_r;
  assign o_tail           = tail_r;
  assign o_tail_next      = tail_nxt;
  assign o_occupancy      = occupancy;
  assign o_cache_ready    = issue_r != tail_r && !skip_at_issue;

  // Assertions
  a_occupancy_register :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_r == ftq_cnt_t'(tail_r - head_r));

  a_occupancy_within_share :
  assert property (@(posedge clk) disable iff (!rst_n) tail_r - head_r <= fsn_t'(i_share));

  a_issue_between_head_and_tail :
  assert property (@(posedge clk) disable iff (!rst_n) issue_r - head_r <= tail_r - head_r);

  a_write_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) !i_wr || occupancy < i_share);

  a_choose_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !i_issue_choose || o_cache_ready);

  a_one_redirect :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_pd_accept && o_ex_accept));

  a_pending_at_issue :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_r || issue_r != tail_r);

  a_redirect_error_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_pd_err && o_pd_accept) && !(o_ex_err && o_ex_accept));

  a_skip_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_skip_r || pending_r);

  a_no_choice_of_skipped_block :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_issue_choose && skip_at_issue));

  a_dropped_block_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) drop_at_issue |=> issue_r == $past(
      target_fsn_plus1
  ));

  // The split checks agree with full-width offsets from the head
  a_pd_range_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_in_flight == (fsn_t'(i_pd_redirect.fsn - head_r) < fsn_t'(occupancy)));
  a_ex_range_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_in_flight == (fsn_t'(i_ex_redirect.fsn - head_r) < fsn_t'(occupancy)));
  a_below_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      pd_below == (fsn_t'(i_pd_redirect.fsn - head_r) < fsn_t'(freed))
      && ex_below == (fsn_t'(i_ex_redirect.fsn - head_r) < fsn_t'(freed)));
  a_age_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pd_in_flight && ex_in_flight) || pd_older == (ftq_cnt_t'(i_pd_redirect.fsn - head_r)
      < ftq_cnt_t'(i_ex_redirect.fsn - head_r) || (i_pd_redirect.fsn == i_ex_redirect.fsn
      && i_pd_redirect.slot < i_ex_redirect.slot)));
  a_retire_accept_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lane_accept[0] || lane_in_flight[0]) && (!lane_accept[1] || lane_in_flight[1])
      && (!(lane_valid[0] && lane_in_flight[0] && i_retire[0].fsn == head_r
      && lane_in_order[0]) || lane_accept[0]));

  a_withdraw_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_withdraw == (i_pres_valid && (o_start || (fsn_t'(i_pres_fsn - head_r) < fsn_t'(occupancy)
      && ((o_mispredict && fsn_t'(i_pres_fsn - head_r) > fsn_t'(target_fsn - head_r))
      || (o_replay && fsn_t'(i_pres_fsn - head_r) >= fsn_t'(target_fsn - head_r)))))));
  a_pending_cancel_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pending_r || pending_cancel == (o_mispredict
      && fsn_t'(pending_fsn_r - head_r) > fsn_t'(target_fsn - head_r)));

  a_pending_from_issue_to_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pending_r || (pending_fsn_r - issue_r < tail_r - issue_r));

endmodule
