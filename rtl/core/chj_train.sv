// Retire training

module chj_train
  import chj_bpu_pkg::*;
  import chj_train_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  mode_e                                              i_mode,
    // The queue fills in record fields that training does not read (the return-stack push flag,
    // the pre-computation lookahead flag).
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_rec_t    [ RETIRE_LANES-1:0]                  i_rec,
    input  redirect_t                                          i_redirect_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    input  walk_t                                              i_walk,
    input  slot_grant_t                                        i_grant,
    input  ittage_ctrl_t  [ITTAGE_TABLES-1:0]                  i_ittage_rdata,
    input  epoch_t        [  NUM_THREADS-1:0]                  i_epoch,
    input  logic          [  NUM_THREADS-1:0]                  i_walk_hold,
    input  logic          [  NUM_THREADS-1:0]                  i_queue_clear,
    input  tage_entry_t   [     BR_SLOTS-1:0][TAGE_TABLES-1:0] i_tage_rdata,
    output logic          [  NUM_THREADS-1:0]                  o_write_request,
    output logic          [  NUM_THREADS-1:0]                  o_queue_busy,
    output logic          [ RETIRE_LANES-1:0]                  o_rec_trains,
    output logic          [  NUM_THREADS-1:0]                  o_write_two,
    output btb_wr_t                                            o_btb_wr,
    output bim_wr_t                                            o_bim_wr,
    output tage_rd_t                                           o_tage_rd,
    output tage_wr_t                                           o_tage_wr,
    output use_alt_upd_t  [ RETIRE_LANES-1:0]                  o_use_alt_upd,
    output ittage_rd_t                                         o_ittage_rd,
    output ittage_wr_t                                         o_ittage_wr,
    output l2j_rec_t      [ RETIRE_LANES-1:0]                  o_l2j_rec,
    output pbt_conf_upd_t [ RETIRE_LANES-1:0]                  o_conf_upd,
    output logic                                               o_idle,
    output err_t                                               o_err,
    output events_t       [  NUM_THREADS-1:0]                  o_events
);

  accum_t       [ NUM_THREADS-1:0]                   accum_r;
  filter_t      [ NUM_THREADS-1:0]                   filter_r;
  logic         [   BTB_WAY_W-1:0]                   victim_r;
  logic         [ NUM_THREADS-1:0][   BTB_WAY_W-1:0] victim_part_r;
  logic         [ NUM_THREADS-1:0][   BTB_WAY_W-1:0] victim_part_nxt;
  logic                                              partitioned;
  logic                                              walk_clean;
  logic                                              walk_clean_first;
  logic         [ NUM_THREADS-1:0]                   start_clear_r;

  train_rec_t   [RETIRE_LANES-1:0]                   lane_rec;
  tid_t         [RETIRE_LANES-1:0]                   lane_tid;
  lane_state_t                                       lane0_in;
  lane_state_t                                       lane1_in;
  lane_result_t                                      lane0_out;
  lane_result_t                                      lane1_out;
  lane_result_t [RETIRE_LANES-1:0]                   lane_out;
  logic                                              same_thread;
  logic         [ NUM_THREADS-1:0][ QUEUE_CNT_W-1:0] queue_count;
  logic         [ NUM_THREADS-1:0]                   room_one;
  logic         [ NUM_THREADS-1:0]                   room_two;
  logic         [RETIRE_LANES-1:0]                   fill;
  pc_t          [RETIRE_LANES-1:0]                   branch_pc;
  logic         [ NUM_THREADS-1:0][RETIRE_LANES-1:0][ALLOC_FILTER_DEPTH-1:0] filter_match;
  logic         [RETIRE_LANES-1:0][ALLOC_FILTER_DEPTH-1:0] lane_match;
  logic                                              lane1_at_lane0;
  logic         [RETIRE_LANES-1:0]                   held;
  logic         [RETIRE_LANES-1:0][   BTB_SET_W-1:0] lane_set;
  logic         [    BTB_WAYS-1:0]                   named_lane0;
  logic         [    BTB_WAYS-1:0]                   named_kept;
  logic         [    BTB_WAYS-1:0]                   named_shifted;
  logic         [    BTB_WAYS-1:0]                   named_lane1;
  logic         [RETIRE_LANES-1:0]                   push;
  logic         [RETIRE_LANES-1:0]                   drop;
  update_t      [RETIRE_LANES-1:0]                   lane_update;
  accum_t       [ NUM_THREADS-1:0]                   accum_nxt;
  filter_t      [ NUM_THREADS-1:0]                   filter_nxt;
  logic         [ NUM_THREADS-1:0]                   accum_busy;
  logic         [ NUM_THREADS-1:0]                   queue_busy;
  update_t                                           write_entry;
  logic         [RETIRE_LANES-1:0]                   pce_correct;
  logic         [RETIRE_LANES-1:0]                   pce_correct_event;

  // Clean walk in this cycle, and its first cycle
  // A selective walk step sets active without clean. Its thread is held through i_walk_hold and
  // cleared through i_queue_clear instead. The clean flag is read alone, because active also
  // follows this cycle's walk grant, and the write request must not depend on the grant.
  assign partitioned = i_mode == MODE_PART;
  assign walk_clean = i_walk.clean;
  assign walk_clean_first = walk_clean && i_walk.row == '0;

  // Keep the records that train
  // A record trains when its epoch is the thread's and no selective walk of the thread is pending
  // or running. The committed return stack writes the entries of the others invalid.
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      lane_tid[l] = i_rec[l].rec.tid;
      lane_rec[l] = i_rec[l];
      lane_rec[l].valid = i_rec[l].valid && i_rec[l].meta.epoch == i_epoch[lane_tid[l]]
          && !i_walk_hold[lane_tid[l]] && !walk_clean;
      o_rec_trains[l] = lane_rec[l].valid;
    end
  end

  // Check each record's branch against both threads' allocation filters
  // Lane 1 also checks against the branch of lane 0, so that its check runs beside lane 0 and
  // lane 0's allocation only picks the result. Lane 0's allocation shifts the oldest entry out.
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      branch_pc[l] = {pc_window(lane_rec[l].meta.start_pc), lane_rec[l].rec.slot};
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
          filter_match[t][l][f] = filter_r[t][f].valid && filter_r[t][f].pc == branch_pc[l]
              && filter_r[t][f].ctx == lane_rec[l].meta.ctx;
        end
      end
      lane_match[l] = filter_match[lane_tid[l]][l];
    end
    lane1_at_lane0 = branch_pc[1] == branch_pc[0] && lane_rec[1].meta.ctx == lane_rec[0].meta.ctx;

    held[0] = lane_match[0] != '0;
    if (same_thread && lane0_out.alloc) begin
      held[1] = lane1_at_lane0 || lane_match[1][ALLOC_FILTER_DEPTH-2:0] != '0;
    end else begin
      held[1] = lane_match[1] != '0;
    end
  end

  // Form each record's BTB set for the way masks and the lanes
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      lane_set[l] = btb_set(lane_rec[l].meta.start_pc, lane_rec[l].meta.ctx.tid, i_mode);
    end
  end

  // Find the ways that the filter entries of both threads name for each record's set
  // Lane 1 sees the filters as lane 0 leaves them. Its mask is formed beside lane 0 apart from
  // the oldest entry of lane 0's thread, which lane 0's allocation shifts out, and lane 0's
  // allocation then adds its own way.
  always_comb begin
    named_lane0 = '0;
    named_kept = '0;
    named_shifted = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
        if (filter_r[t][f].valid && filter_r[t][f].set == lane_set[0]) begin
          named_lane0[filter_r[t][f].way] = 1'b1;
        end
        if (filter_r[t][f].valid && filter_r[t][f].set == lane_set[1]) begin
          if (tid_t'(t) == lane_tid[0] && f == ALLOC_FILTER_DEPTH - 1) begin
            named_shifted[filter_r[t][f].way] = 1'b1;
          end else begin
            named_kept[filter_r[t][f].way] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    named_lane1 = named_kept;
    if (!lane0_out.alloc) begin
      named_lane1 |= named_shifted;
    end else if (lane_set[1] == lane_set[0]) begin
      named_lane1[lane0_out.state.filter[0].way] = 1'b1;
    end
  end

  // Run lane 0, then lane 1 on the state lane 0 left
  // The accumulator and filter are per thread. The victim counter is global, or per thread in
  // partitioned mode, so that one thread's allocations never move the other's victim.
  assign same_thread = lane_tid[1] == lane_tid[0];

  // The lanes, the filter checks and the update queue are written out for two retire lanes
  if (RETIRE_LANES != 2) begin : g_lane_check
    $error("chj_train runs two retire lanes in series");
  end

  always_comb begin
    lane0_in.accum = accum_r[lane_tid[0]];
    lane0_in.filter = filter_r[lane_tid[0]];
    lane0_in.victim = partitioned ? victim_part_r[lane_tid[0]] : victim_r;
  end

  chj_train_lane u_lane0 (
      .i_set   (lane_set[0]),
      .i_state (lane0_in),
      .i_held  (held[0]),
      .i_named (named_lane0),
      .i_rec   (lane_rec[0]),
      .o_result(lane0_out)
  );

  always_comb begin
    lane1_in.accum = same_thread ? lane0_out.state.accum : accum_r[lane_tid[1]];
    lane1_in.filter = same_thread ? lane0_out.state.filter : filter_r[lane_tid[1]];
    lane1_in.victim = lane0_out.state.victim;
    if (partitioned && !same_thread) begin
      lane1_in.victim = victim_part_r[lane_tid[1]];
    end
  end

  chj_train_lane u_lane1 (
      .i_set   (lane_set[1]),
      .i_state (lane1_in),
      .i_held  (held[1]),
      .i_named (named_lane1),
      .i_rec   (lane_rec[1]),
      .o_result(lane1_out)
  );

  assign lane_out[0] = lane0_out;
  assign lane_out[1] = lane1_out;

  // Next per-thread victim counters
  always_comb begin
    victim_part_nxt = victim_part_r;
    if (partitioned) begin
      victim_part_nxt[lane_tid[0]] = lane_out[0].state.victim;
      victim_part_nxt[lane_tid[1]] = lane_out[1].state.victim;
    end
  end

  // Next accumulator and filter per thread
  // A start redirect registered last cycle clears the block after this
  // cycle's records, because the squashed block never sends its end.
  always_comb begin
    accum_nxt  = accum_r;
    filter_nxt = filter_r;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (lane_rec[l].valid) begin
        accum_nxt[lane_tid[l]]  = lane_out[l].state.accum;
        filter_nxt[lane_tid[l]] = lane_out[l].state.filter;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (start_clear_r[t] || walk_clean || i_queue_clear[t]) begin
        accum_nxt[t] = '0;
      end
      if (walk_clean || i_queue_clear[t]) begin
        filter_nxt[t] = '0;
      end
    end
  end


  // Push block updates, dropping those that find the queue full
  // A write slot in the same cycle does not make room for a push. Lane 1
  // finds one entry less when lane 0 pushed into the same queue.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      room_one[t] = 32'(queue_count[t]) < UPDATE_QUEUE_DEPTH;
      room_two[t] = 32'(queue_count[t]) < UPDATE_QUEUE_DEPTH - 1;
    end

    push[0] = lane_out[0].push && room_one[lane_tid[0]];
    push[1] = lane_out[1].push
        && (same_thread && lane_out[0].push ? room_two[lane_tid[1]] : room_one[lane_tid[1]]);
    for (int l = 0; l < RETIRE_LANES; l++) begin
      drop[l] = lane_out[l].push && !push[l];
      lane_update[l] = lane_out[l].update;
    end
  end

  // Mark the block-end records that train, the only ones that can push
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      fill[l] = lane_rec[l].valid && lane_rec[l].rec.block_end;
    end
  end

  // Update queues
  chj_train_queue u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_walk_clean   (walk_clean),
      .i_walk_hold    (i_walk_hold),
      .i_queue_clear  (i_queue_clear),
      .i_tid          (lane_tid),
      .i_fill         (fill),
      .i_push         (push),
      .i_update       (lane_update),
      .i_grant        (i_grant),
      .o_count        (queue_count),
      .o_busy         (queue_busy),
      .o_write_request(o_write_request),
      .o_write_two    (o_write_two),
      .o_head         (write_entry)
  );

  assign o_queue_busy = queue_busy;

  // Table writes in the write slots
  chj_train_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_mode         (i_mode),
      .i_walk         (i_walk),
      .i_ittage_rdata (i_ittage_rdata),
      .i_grant        (i_grant),
      .i_entry        (write_entry),
      .i_write_request(o_write_request),
      .i_write_two    (o_write_two),
      .i_tage_rdata   (i_tage_rdata),
      .o_btb_wr       (o_btb_wr),
      .o_bim_wr       (o_bim_wr),
      .o_tage_rd      (o_tage_rd),
      .o_tage_wr      (o_tage_wr),
      .o_ittage_rd    (o_ittage_rd),
      .o_ittage_wr    (o_ittage_wr)
  );

  // Step the use-alternate counters in the training stage
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      o_use_alt_upd[l] = '{
          valid: lane_rec[l].valid && lane_out[l].use_alt_valid,
          ctx: lane_rec[l].meta.ctx,
          up: lane_out[l].use_alt_up
      };
    end
  end


  // Accumulators, filters, victim counters and redirect stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accum_r <= '0;
      filter_r <= '0;
      victim_r <= '0;
      victim_part_r <= '0;
      start_clear_r <= '0;
    end else begin
      accum_r <= accum_nxt;
      filter_r <= filter_nxt;
      if (walk_clean_first) begin
        victim_r <= '0;
        victim_part_r <= '0;
      end else begin
        if (!partitioned) begin
          victim_r <= lane_out[RETIRE_LANES-1].state.victim;
        end
        victim_part_r <= victim_part_nxt;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        start_clear_r[t] <= i_redirect_ex.valid && i_redirect_ex.kind == REDIR_START
            && i_redirect_ex.tid == tid_t'(t);
      end
    end
  end

  // Hand the indirect jumps that train to the dependence predictor and the PBT
  // A jump updates the PBT confidence only when its own PC indexes the entry that the block
  // recorded, so a jump other than the block's predicted one leaves the entry alone.
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      logic      indirect;
      pc_t       jump_pc;
      dep_hash_t jump_hash;
      pbt_idx_t  jump_idx;
      indirect = lane_rec[l].valid && lane_rec[l].rec.br_type inside {BR_JALR, BR_ICALL};
      jump_pc = {pc_window(lane_rec[l].meta.start_pc), lane_rec[l].rec.slot};
      jump_hash = dep_hash(jump_pc);
      jump_idx = (i_mode == MODE_PART) ? {lane_tid[l], jump_hash[PBT_IDX_W-2:0]}
          : jump_hash[PBT_IDX_W-1:0];
      pce_correct[l] = lane_rec[l].rec.target == lane_rec[l].meta.pce.target;

      o_l2j_rec[l].valid = indirect;
      o_l2j_rec[l].tid = lane_tid[l];
      o_l2j_rec[l].ctx = lane_rec[l].meta.ctx;
      o_l2j_rec[l].pc = jump_pc;
      o_l2j_rec[l].target = lane_rec[l].rec.target;

      o_conf_upd[l].valid = indirect && lane_rec[l].meta.pce.usable
          && jump_idx == lane_rec[l].meta.pce.pbt_idx;
      o_conf_upd[l].idx = lane_rec[l].meta.pce.pbt_idx;
      o_conf_upd[l].tag = pbt_tag(jump_hash);
      o_conf_upd[l].ctx = lane_rec[l].meta.ctx;
      o_conf_upd[l].correct = pce_correct[l];

      pce_correct_event[l] = indirect && lane_rec[l].meta.pce.used && pce_correct[l];
    end
  end

  // Idle when nothing is queued, open or arriving
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      accum_busy[t] = accum_r[t].active;
    end
    o_idle = queue_busy == '0 && accum_busy == '0;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (i_rec[l].valid) begin
        o_idle = 1'b0;
      end
    end
  end


  // Errors and events
  always_comb begin
    o_err = '0;
    o_err.update_drop = drop != '0;
  end

  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].write_stolen = {1'b0, i_grant.write_valid && i_grant.write_tid == tid_t'(t)};
      for (int l = 0; l < RETIRE_LANES; l++) begin
        if (lane_rec[l].valid && lane_tid[l] == tid_t'(t)) begin
          o_events[t].retired_cond += {1'b0, lane_out[l].events.retired_cond};
          o_events[t].retired_ind += {1'b0, lane_out[l].events.retired_ind};
          o_events[t].retired_ret += {1'b0, lane_out[l].events.retired_ret};
          o_events[t].cond_mispredict += {1'b0, lane_out[l].events.cond_mispredict};
          o_events[t].ind_mispredict += {1'b0, lane_out[l].events.ind_mispredict};
          o_events[t].ret_mispredict += {1'b0, lane_out[l].events.ret_mispredict};
          o_events[t].ind_miss_jump += {1'b0, lane_out[l].events.ind_miss_jump};
          o_events[t].ind_miss_unpredicted += {1'b0, lane_out[l].events.ind_miss_unpredicted};
          o_events[t].ind_miss_no_entry += {1'b0, lane_out[l].events.ind_miss_no_entry};
          o_events[t].ind_miss_no_result += {1'b0, lane_out[l].events.ind_miss_no_result};
          o_events[t].ind_miss_fsn += {1'b0, lane_out[l].events.ind_miss_fsn};
          o_events[t].ind_miss_wait_limit += {1'b0, lane_out[l].events.ind_miss_wait_limit};
          o_events[t].ind_miss_low_conf += {1'b0, lane_out[l].events.ind_miss_low_conf};
          o_events[t].ind_miss_wrong += {1'b0, lane_out[l].events.ind_miss_wrong};
          o_events[t].updates_dropped += {1'b0, drop[l]};
          o_events[t].pce_correct += {1'b0, pce_correct_event[l]};
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_queue_clear_empties :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        i_queue_clear[t]
    ) || (!accum_r[t].active && filter_r[t] == '0));

    // The victim counter of the mode in use is the only one that moves.
    a_victim_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        walk_clean_first
    ) || (victim_r == '0 && victim_part_r[t] == '0));
    a_victim_part_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        !partitioned && !walk_clean_first
    ) || victim_part_r[t] == $past(
        victim_part_r[t]
    ));
  end

  a_victim_global_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || !$past(
      partitioned && !walk_clean_first
  ) || victim_r == $past(
      victim_r
  ));

  // The filter checks outside the lanes match a check against each lane's own input filter
  logic [RETIRE_LANES-1:0] held_direct;

  always_comb begin
    held_direct = '0;
    for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
      if (lane0_in.filter[f].valid && lane0_in.filter[f].pc == branch_pc[0]
          && lane0_in.filter[f].ctx == lane_rec[0].meta.ctx) begin
        held_direct[0] = 1'b1;
      end
      if (lane1_in.filter[f].valid && lane1_in.filter[f].pc == branch_pc[1]
          && lane1_in.filter[f].ctx == lane_rec[1].meta.ctx) begin
        held_direct[1] = 1'b1;
      end
    end
  end

  // The way masks outside the lanes match a check against both filters as each lane sees them
  filter_t [ NUM_THREADS-1:0]               filter_seen;
  logic    [RETIRE_LANES-1:0][BTB_WAYS-1:0] named_direct;

  always_comb begin
    named_direct = '0;
    filter_seen  = filter_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
        if (filter_r[t][f].valid && filter_r[t][f].set == lane_set[0]) begin
          named_direct[0][filter_r[t][f].way] = 1'b1;
        end
      end
    end
    filter_seen[lane_tid[0]] = lane0_out.state.filter;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
        if (filter_seen[t][f].valid && filter_seen[t][f].set == lane_set[1]) begin
          named_direct[1][filter_seen[t][f].way] = 1'b1;
        end
      end
    end
  end

  a_named_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lane_rec[0].valid || named_lane0 == named_direct[0])
      && (!lane_rec[1].valid || named_lane1 == named_direct[1]));

  a_held_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!lane_rec[0].valid || held[0] == held_direct[0])
      && (!lane_rec[1].valid || held[1] == held_direct[1]));

  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_lane_checks
    a_record_thread_matches_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_rec[l].valid || lane_rec[l].meta.ctx.tid == lane_rec[l].rec.tid);
    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(push[l] && drop[l]) && (push[l] || drop[l]) == lane_out[l].push);
    // Every indirect misprediction counts exactly one cause
    a_one_miss_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        $countones({lane_out[l].events.ind_miss_jump, lane_out[l].events.ind_miss_unpredicted,
                    lane_out[l].events.ind_miss_no_entry, lane_out[l].events.ind_miss_no_result,
                    lane_out[l].events.ind_miss_fsn, lane_out[l].events.ind_miss_wait_limit,
                    lane_out[l].events.ind_miss_low_conf, lane_out[l].events.ind_miss_wrong})
        == 32'(lane_out[l].events.ind_mispredict));
    a_hold_trains_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_rec[l].valid && i_walk_hold[i_rec[l].rec.tid])
        || (!o_rec_trains[l] && !lane_out[l].push && !o_use_alt_upd[l].valid
        && !o_l2j_rec[l].valid && !o_conf_upd[l].valid));
    a_rec_trains_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_rec_trains[l] == (i_rec[l].valid && i_rec[l].meta.epoch == i_epoch[i_rec[l].rec.tid]
        && !i_walk_hold[i_rec[l].rec.tid] && !walk_clean));
  end

endmodule
