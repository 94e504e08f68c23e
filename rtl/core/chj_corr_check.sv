// Correspondence check in s2 and the wait rule

module chj_corr_check
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the pre-computation fields of CTRL are read here.
    input  ctrl_t                          i_ctrl,
    // Write slots do not touch the marks.
    input  slot_grant_t                    i_grant,
    // verilator lint_on UNUSEDSIGNAL
    input  fsn_t         [NUM_THREADS-1:0] i_tail_fsn,
    input  logic                           i_walk_clear,
    input  corr_scrub_t  [NUM_THREADS-1:0] i_scrub,
    input  logic         [NUM_THREADS-1:0] i_red_sets_pc,
    input  pce_s1_req_t                    i_s1_req,
    input  pbt_idx_t                       i_s1_idx,
    input  logic                           i_s1_hit,
    input  logic         [     CONF_W-1:0] i_s1_conf,
    input  pbt_result_t  [    RESULTS-1:0] i_s1_res,
    input  logic         [    RESULTS-1:0] i_s1_comp,
    input  pc_t          [    RESULTS-1:0] i_s2_target,
    input  pot_lookup_t  [    RESULTS-1:0] i_pot_lookup,
    input  logic                           i_comp_pot_hit,
    input  pot_inst_t                      i_comp_head0,
    input  pot_inst_t                      i_comp_head1,
    output pce_s2_resp_t                   o_s2_resp,
    output pc_t          [    RESULTS-1:0] o_s2_targets,
    input  pce_s2_push_t                   i_s2_push,
    input  logic                           i_s2_wait,
    output logic         [NUM_THREADS-1:0] o_nowait,
    output logic         [NUM_THREADS-1:0] o_waiting,
    input  chain_info_t  [     CHAINS-1:0] i_chain_info,
    input  logic         [     CHAINS-1:0] i_chain_end,
    output events_t      [NUM_THREADS-1:0] o_events,
    // verilator lint_off UNUSEDSIGNAL
    // The tables as they stand at the start of the cycle are read by the assertions only.
    input  mode_e                          i_mode,
    input  pbt_entry_t   [PBT_ENTRIES-1:0] i_pbt_entries,
    input  logic         [POT_ENTRIES-1:0] i_pot_valid,
    input  pc_t          [POT_ENTRIES-1:0] i_pot_opc,
    input  ctx_t         [POT_ENTRIES-1:0] i_pot_ctx,
    input  pot_list_t    [POT_ENTRIES-1:0] i_pot_list
    // verilator lint_on UNUSEDSIGNAL
);

  // Wait state
  logic       [NUM_THREADS-1:0]                   waiting_r;
  logic       [NUM_THREADS-1:0][      CHAINS-1:0] wait_mask_r;
  logic       [NUM_THREADS-1:0][WAIT_LIMIT_W-1:0] wait_count_r;
  logic       [NUM_THREADS-1:0]                   nowait_r;
  logic       [NUM_THREADS-1:0]                   limit_mark_r;
  logic                                           limit_s1_r;
  logic                                           limit_s2_r;

  // Stage s2
  logic                                           s2_valid_r;
  tid_t                                           s2_tid_r;
  ctx_t                                           s2_ctx_r;
  pc_t                                            s2_pc_r;
  slot_t                                          s2_jalr_slot_r;
  pbt_idx_t                                       s2_idx_r;
  logic                                           s2_entry_hit_r;
  logic       [     CONF_W-1:0]                   s2_conf_r;
  s2_result_t [    RESULTS-1:0]                   s2_res_r;

  // Writes of the s1 cycle seen by s2
  logic                                           push_valid_r;
  ctx_t                                           push_ctx_r;
  window_t                                        push_window_r;
  slot_t                                          push_start_slot_r;
  slot_t                                          push_end_slot_r;
  fsn_t                                           push_fsn_r;
  logic       [NUM_THREADS-1:0]                   scrub_valid_r;
  logic       [NUM_THREADS-1:0][             1:0] scrub_quarter_r;

  // Stage s1
  s2_result_t [    RESULTS-1:0]                   s1_res;

  // Stage s2 check
  window_t                                        s2_window;
  fsn_t                                           s2_fsn;
  logic       [    RESULTS-1:0]                   s2_own;
  logic       [    RESULTS-1:0]                   s2_pushed;
  pot_inst_t  [    RESULTS-1:0]                   s2_l0;
  pot_inst_t  [    RESULTS-1:0]                   s2_l1;
  pot_inst_t  [    RESULTS-1:0]                   s2_list_l0;
  pot_inst_t  [    RESULTS-1:0]                   s2_list_l1;
  logic                                           s2_simple_ok;
  logic                                           s2_lookahead_ok;
  logic                                           s2_usable;
  logic                                           s2_confident;
  logic                                           s2_used;
  logic       [     CHAINS-1:0]                   s2_chain_match;
  logic                                           s2_written;
  logic                                           s2_any_result;
  ind_cause_e                                     s2_cause;
  logic       [NUM_THREADS-1:0]                   wait_start;
  logic       [NUM_THREADS-1:0]                   wait_end;
  logic       [NUM_THREADS-1:0]                   wait_mask_end;
  logic       [NUM_THREADS-1:0]                   wait_at_limit;

  // Stage s1: results with their POT lists
  // A completion in this cycle replaces its result and brings the list of its own POT search.
  // An allocation in this cycle leaves its entry with no instances.
  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      logic listed;
      s1_res[r].res = i_s1_res[r];
      listed = i_pot_lookup[r].hit && !i_pot_lookup[r].realloc;
      if (i_s1_comp[r]) begin
        s1_res[r].pot_hit = 1'b1;
        s1_res[r].list_valid = i_comp_pot_hit;
        s1_res[r].list0 = i_comp_pot_hit ? i_comp_head0 : '0;
        s1_res[r].list1 = i_comp_pot_hit ? i_comp_head1 : '0;
      end else begin
        s1_res[r].pot_hit = listed || i_pot_lookup[r].new_alloc;
        s1_res[r].list_valid = listed;
        s1_res[r].list0 = listed ? i_pot_lookup[r].list0 : '0;
        s1_res[r].list1 = listed ? i_pot_lookup[r].list1 : '0;
      end
    end
  end

  // Stage s1 to s2 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_r <= 1'b0;
      s2_entry_hit_r <= 1'b0;
      push_valid_r <= 1'b0;
      scrub_valid_r <= '0;
    end else begin
      s2_valid_r <= i_s1_req.valid;
      s2_entry_hit_r <= i_s1_req.valid && i_s1_hit && !i_walk_clear;
      push_valid_r <= i_s2_push.valid && !i_walk_clear;
      for (int t = 0; t < NUM_THREADS; t++) begin
        scrub_valid_r[t] <= i_scrub[t].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_tid_r <= i_s1_req.tid;
    s2_ctx_r <= i_s1_req.ctx;
    s2_pc_r <= i_s1_req.start_pc;
    s2_jalr_slot_r <= i_s1_req.jalr_slot;
    s2_idx_r <= i_s1_idx;
    s2_conf_r <= i_s1_conf;
    s2_res_r <= s1_res;
    push_ctx_r <= i_s2_push.ctx;
    push_window_r <= pc_window(i_s2_push.start_pc);
    push_start_slot_r <= pc_slot(i_s2_push.start_pc);
    push_end_slot_r <= i_s2_push.end_slot;
    push_fsn_r <= i_s2_push.fsn;
    for (int t = 0; t < NUM_THREADS; t++) begin
      scrub_quarter_r[t] <= i_scrub[t].quarter;
    end
  end

  // Stage s2: correct the lists for the writes of the s1 cycle and the block's own O loads
  assign s2_window = pc_window(s2_pc_r);
  assign s2_fsn = i_tail_fsn[s2_tid_r];

  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      pot_inst_t l0;
      pot_inst_t l1;
      pc_t       opc;
      opc = s2_res_r[r].res.opc;
      l0  = s2_res_r[r].list0;
      l1  = s2_res_r[r].list1;
      if (scrub_valid_r[s2_tid_r]) begin
        if (l0.fsn[FSN_W-1:FSN_W-2] == scrub_quarter_r[s2_tid_r]) begin
          l0.valid = 1'b0;
        end
        if (l1.fsn[FSN_W-1:FSN_W-2] == scrub_quarter_r[s2_tid_r]) begin
          l1.valid = 1'b0;
        end
      end
      s2_pushed[r] = push_valid_r && s2_res_r[r].list_valid && push_ctx_r == s2_ctx_r &&
          in_block(opc, push_window_r, push_start_slot_r, push_end_slot_r);
      s2_list_l0[r] = s2_pushed[r] ? pot_inst_t'({1'b1, push_fsn_r}) : l0;
      s2_list_l1[r] = s2_pushed[r] ? l0 : l1;
      s2_own[r] = in_block(opc, s2_window, pc_slot(s2_pc_r), s2_jalr_slot_r);
      s2_l0[r] = s2_own[r] ? pot_inst_t'({1'b1, s2_fsn}) : s2_list_l0[r];
      s2_l1[r] = s2_own[r] ? s2_list_l0[r] : s2_list_l1[r];
      if (!s2_res_r[r].pot_hit) begin
        s2_l0[r] = '0;
        s2_l1[r] = '0;
      end
    end
  end

  // Usable and used results
  assign s2_simple_ok = s2_entry_hit_r && s2_res_r[RES_SIMPLE].res.valid
      && s2_l0[RES_SIMPLE].valid && s2_l0[RES_SIMPLE].fsn == s2_res_r[RES_SIMPLE].res.ofsn;
  assign s2_lookahead_ok = s2_entry_hit_r && i_ctrl.lookahead_en
      && s2_res_r[RES_LOOKAHEAD].res.valid && s2_l1[RES_LOOKAHEAD].valid
      && s2_l1[RES_LOOKAHEAD].fsn == s2_res_r[RES_LOOKAHEAD].res.ofsn;
  assign s2_usable = s2_simple_ok || s2_lookahead_ok;
  assign s2_confident = s2_entry_hit_r && i_ctrl.pce_en && s2_conf_r >= i_ctrl.conf_threshold;
  assign s2_used = s2_usable && s2_confident;

  // Chains that the block can wait for
  always_comb begin
    for (int k = 0; k < CHAINS; k++) begin
      logic simple_match;
      logic lookahead_match;
      simple_match = !i_chain_info[k].lookahead && s2_res_r[RES_SIMPLE].res.valid
          && s2_l0[RES_SIMPLE].valid
          && i_chain_info[k].opc == s2_res_r[RES_SIMPLE].res.opc
          && i_chain_info[k].ofsn == s2_l0[RES_SIMPLE].fsn;
      lookahead_match = i_chain_info[k].lookahead && i_ctrl.lookahead_en
          && s2_res_r[RES_LOOKAHEAD].res.valid && s2_l1[RES_LOOKAHEAD].valid
          && i_chain_info[k].opc == s2_res_r[RES_LOOKAHEAD].res.opc
          && i_chain_info[k].ofsn == s2_l1[RES_LOOKAHEAD].fsn;
      s2_chain_match[k] = i_chain_info[k].valid && i_chain_info[k].tid == s2_tid_r
          && i_chain_info[k].ctx == s2_ctx_r && (simple_match || lookahead_match);
    end
  end

  // Decide the indirect-miss cause, first match in the specified order
  assign s2_any_result = s2_res_r[RES_SIMPLE].res.valid
      || (i_ctrl.lookahead_en && s2_res_r[RES_LOOKAHEAD].res.valid);

  always_comb begin
    if (s2_used) begin
      s2_cause = IND_CAUSE_WRONG;
    end else if (s2_usable) begin
      s2_cause = IND_CAUSE_LOW_CONF;
    end else if (limit_s2_r) begin
      s2_cause = IND_CAUSE_WAIT_LIMIT;
    end else if (!s2_entry_hit_r) begin
      s2_cause = IND_CAUSE_NO_ENTRY;
    end else if (!s2_any_result) begin
      s2_cause = IND_CAUSE_NO_RESULT;
    end else begin
      s2_cause = IND_CAUSE_FSN;
    end
  end

  // Drive the check result, all zero when nothing is usable
  always_comb begin
    o_s2_resp = '0;
    o_s2_resp.miss.cause = s2_cause;
    o_s2_resp.miss.end_slot = s2_jalr_slot_r;
    if (s2_valid_r && s2_usable) begin
      o_s2_resp.usable = 1'b1;
      o_s2_resp.used = s2_used;
      o_s2_resp.lookahead = !s2_simple_ok;
      o_s2_resp.pbt_idx = s2_idx_r;
      o_s2_resp.target = s2_simple_ok ? i_s2_target[RES_SIMPLE] : i_s2_target[RES_LOOKAHEAD];
    end
    o_s2_resp.wait_req = s2_valid_r && i_ctrl.wait_limit != '0 && s2_confident && !s2_used
        && |s2_chain_match;
  end

  // Give the pipe both result targets as the PBT reads them, index 0 simple and 1 lookahead
  // The pipe compares each with the s0 target before the usable select settles, so that only a
  // select lies on the override path.
  assign o_s2_targets = i_s2_target;

  // Wait and no-wait state
  assign s2_written = s2_valid_r && i_s2_push.valid && i_s2_push.tid == s2_tid_r
      && i_s2_push.end_slot == s2_jalr_slot_r;

  // End a wait whose mask is empty, whose chain ends, at its limit, or on a redirect
  // Chains that end in the squash cycle are left out of the mask, so an empty mask ends the wait
  // in the first waiting cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      wait_start[t] = s2_valid_r && i_s2_wait && s2_tid_r == tid_t'(t);
      wait_mask_end[t] = wait_mask_r[t] == '0 || |(wait_mask_r[t] & i_chain_end);
      wait_end[t] = waiting_r[t] && (wait_mask_end[t] || wait_count_r[t] == '0 || i_red_sets_pc[t]);
      wait_at_limit[t] = waiting_r[t] && wait_count_r[t] == '0 && !wait_mask_end[t]
          && !i_red_sets_pc[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_r <= '0;
      wait_mask_r <= '0;
      wait_count_r <= '0;
      nowait_r <= '0;
      limit_mark_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (wait_start[t]) begin
          waiting_r[t] <= 1'b1;
          wait_mask_r[t] <= s2_chain_match & ~i_chain_end;
          wait_count_r[t] <= i_ctrl.wait_limit - WAIT_LIMIT_W'(1);
        end else if (wait_end[t]) begin
          waiting_r[t]   <= 1'b0;
          wait_mask_r[t] <= '0;
        end else if (waiting_r[t]) begin
          wait_count_r[t] <= wait_count_r[t] - WAIT_LIMIT_W'(1);
        end

        // The mark set by a wait wins over a grant of the same cycle, whose block is squashed
        if (wait_start[t]) begin
          nowait_r[t] <= 1'b1;
        end else if ((i_grant.pred_valid && i_grant.pred_tid == tid_t'(t)) || i_red_sets_pc[t]) begin
          nowait_r[t] <= 1'b0;
        end

        // A waiting thread is never granted, and a redirect ends the wait before its limit
        if (wait_at_limit[t]) begin
          limit_mark_r[t] <= 1'b1;
        end else if ((i_grant.pred_valid && i_grant.pred_tid == tid_t'(t)) || i_red_sets_pc[t]) begin
          limit_mark_r[t] <= 1'b0;
        end
      end
    end
  end

  // Carry the wait-limit mark with the granted block to s2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_s1_r <= 1'b0;
      limit_s2_r <= 1'b0;
    end else begin
      limit_s1_r <= i_grant.pred_valid && limit_mark_r[i_grant.pred_tid];
      limit_s2_r <= limit_s1_r;
    end
  end

  assign o_nowait  = nowait_r;
  assign o_waiting = waiting_r;

  // Events
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t] = '0;
      o_events[t].pce_usable = 2'(s2_written && s2_tid_r == tid_t'(t) && o_s2_resp.usable);
      o_events[t].pce_used = 2'(s2_written && s2_tid_r == tid_t'(t) && o_s2_resp.used);
      o_events[t].pce_wait = 2'(wait_start[t]);
    end
  end

  // Assertions

`ifndef SYNTHESIS
  // Independent check of the s2 block from the tables as they stand at the start of s2
  logic       [RESULTS-1:0] ref_ok;
  logic                     ref_used;
  pc_t                      ref_target;
  pc_t        [RESULTS-1:0] ref_targets;
  logic                     ref_simple;
  logic                     ref_lookahead;
  ind_cause_e               ref_cause;
  logic                     s2_live;
  logic                     mark_s1_r;
  tid_t                     mark_s1_tid_r;
  logic                     mark_s2_r;
  tid_t                     mark_s2_tid_r;

  always_comb begin
    pbt_entry_t entry;
    logic       hit;
    dep_hash_t  hash;
    hash  = dep_hash({s2_window, s2_jalr_slot_r});
    entry = i_pbt_entries[pbt_index(hash[PBT_IDX_W-1:0], s2_tid_r, i_mode)];
    hit   = entry.valid && entry.tag == pbt_tag(hash) && entry.ctx == s2_ctx_r;
    for (int r = 0; r < RESULTS; r++) begin
      pbt_result_t res;
      pot_list_t   list;
      logic        found;
      pot_inst_t   nth;
      res   = (r == RES_SIMPLE) ? entry.simple : entry.lookahead;
      found = 1'b0;
      list  = '0;
      for (int p = 0; p < POT_ENTRIES; p++) begin
        if (i_pot_valid[p] && i_pot_opc[p] == res.opc && i_pot_ctx[p] == s2_ctx_r) begin
          found = 1'b1;
          list  = i_pot_list[p];
        end
      end
      if (in_block(res.opc, s2_window, pc_slot(s2_pc_r), s2_jalr_slot_r)) begin
        list = {list[POT_INSTANCES-2:0], pot_inst_t'({1'b1, s2_fsn})};
      end
      nth = list[r];
      ref_targets[r] = res.target;
      ref_ok[r] = hit && found && res.valid && nth.valid && nth.fsn == res.ofsn;
    end
    ref_simple = ref_ok[RES_SIMPLE];
    ref_lookahead = ref_ok[RES_LOOKAHEAD] && i_ctrl.lookahead_en;
    ref_used = (ref_simple || ref_lookahead) && i_ctrl.pce_en
        && entry.conf >= i_ctrl.conf_threshold;
    ref_target = ref_simple ? ref_targets[RES_SIMPLE] : ref_targets[RES_LOOKAHEAD];
    if (ref_used) begin
      ref_cause = IND_CAUSE_WRONG;
    end else if (ref_simple || ref_lookahead) begin
      ref_cause = IND_CAUSE_LOW_CONF;
    end else if (limit_s2_r) begin
      ref_cause = IND_CAUSE_WAIT_LIMIT;
    end else if (!hit) begin
      ref_cause = IND_CAUSE_NO_ENTRY;
    end else if (!entry.simple.valid && !(i_ctrl.lookahead_en && entry.lookahead.valid)) begin
      ref_cause = IND_CAUSE_NO_RESULT;
    end else begin
      ref_cause = IND_CAUSE_FSN;
    end
  end

  // A block is live in s2 when it is written or waits
  assign s2_live = s2_valid_r && ((i_s2_push.valid && i_s2_push.tid == s2_tid_r) || i_s2_wait);

  // Follow the no-wait mark of each granted block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_s1_r <= 1'b0;
      mark_s2_r <= 1'b0;
    end else begin
      mark_s1_r <= i_grant.pred_valid && nowait_r[i_grant.pred_tid];
      mark_s2_r <= mark_s1_r;
    end
    mark_s1_tid_r <= i_grant.pred_tid;
    mark_s2_tid_r <= mark_s1_tid_r;
  end

  // The forwarded check equals the one recomputed from the tables
  a_check_matches_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s2_live || (s2_simple_ok == ref_simple && s2_lookahead_ok == ref_lookahead
          && o_s2_resp.used == ref_used && (!ref_used || o_s2_resp.target == ref_target)));

  // A used result matches the newest launching instance, or the one before it for lookahead
  a_used_fsn_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_live && o_s2_resp.used)
      || (o_s2_resp.lookahead ? ref_lookahead && !ref_simple : ref_simple));
  a_used_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_live && o_s2_resp.used)
      || i_pbt_entries[o_s2_resp.pbt_idx].ctx == s2_ctx_r && s2_ctx_r.tid == s2_tid_r);

  // No wait on a marked block
  a_no_wait_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_s2_wait && mark_s2_r && mark_s2_tid_r == s2_tid_r));
  a_wait_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !i_s2_wait || o_s2_resp.wait_req);

  // The recorded cause equals the one decided from the tables
  a_cause_matches_tables :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s2_live || o_s2_resp.miss.cause == ref_cause);
`endif

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_assert
    // One wait per thread at a time
    a_one_wait :
    assert property (@(posedge clk) disable iff (!rst_n) !(wait_start[t] && waiting_r[t]));
    a_wait_blocks_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(waiting_r[t] && i_grant.pred_valid && i_grant.pred_tid == tid_t'(t)));

    // Every chain of a running wait is still in the chain table and not aborted
    for (genvar k = 0; k < CHAINS; k++) begin : g_mask_live
      a_mask_chain_live :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(waiting_r[t] && wait_mask_r[t][k]) || i_chain_info[k].valid);
    end
  end

endmodule
