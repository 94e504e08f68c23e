// Correspondence unit

module chj_corr
  import chj_bpu_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  mode_e                                 i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Only the pre-computation fields of CTRL are read here.
    input  ctrl_t                                 i_ctrl,
    // Only the fields that locate a squash are read.
    input  redirect_t                             i_redirect_pd,
    input  redirect_t                             i_redirect_ex,
    // verilator lint_on UNUSEDSIGNAL
    input  fsn_t          [ NUM_THREADS-1:0]      i_head_fsn,
    input  fsn_t          [ NUM_THREADS-1:0]      i_tail_fsn,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk is used.
    input  walk_t                                 i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  tid_t                                  i_cycle_tid,
    input  logic          [ NUM_THREADS-1:0]      i_walk_hold,
    input  flop_clear_t   [ NUM_THREADS-1:0]      i_flop_clear,
    input  pce_s1_req_t                           i_s1_req,
    output pce_s2_resp_t                          o_s2_resp,
    output pc_t           [             1:0]      o_s2_targets,
    input  pce_s2_push_t                          i_s2_push,
    input  logic                                  i_s2_wait,
    // verilator lint_off UNUSEDSIGNAL
    // Write slots do not touch the no-wait flags.
    input  slot_grant_t                           i_grant,
    // verilator lint_on UNUSEDSIGNAL
    output logic          [ NUM_THREADS-1:0]      o_nowait,
    output logic          [ NUM_THREADS-1:0]      o_waiting,
    input  pce_complete_t                         i_complete,
    input  chain_info_t   [      CHAINS-1:0]      i_chain_info,
    input  logic          [      CHAINS-1:0]      i_chain_end,
    input  pbt_conf_upd_t [RETIRE_LANES-1:0]      i_conf_upd,
    output logic          [ NUM_THREADS-1:0]      o_scrub_valid,
    output logic          [ NUM_THREADS-1:0][1:0] o_scrub_quarter,
    output events_t       [ NUM_THREADS-1:0]      o_events
);

  localparam int RESULTS = 2;
  localparam int RES_SIMPLE = 0;
  localparam int RES_LOOKAHEAD = 1;
  localparam int POT_HALF = POT_ENTRIES / NUM_THREADS;
  localparam int POT_HALF_W = $clog2(POT_HALF);
  localparam int SHIFT_W = $clog2(POT_INSTANCES + 1);
  localparam logic [CONF_W-1:0] CONF_MAX = '1;
  localparam int FSN_LOW_W = $clog2(FTQ_DEPTH) + 1;

  typedef logic [FSN_W-FSN_LOW_W-1:0] fsn_hi_t;

  typedef struct packed {
    logic valid;
    fsn_t fsn;
  } pot_inst_t;

  typedef pot_inst_t [POT_INSTANCES-1:0] pot_list_t;
  typedef logic [$clog2(POT_INSTANCES)-1:0] pot_ptr_t;

  // One result of the s2 block as the state stands after the s1 cycle, with the first two
  // instances of its POT list as they were at the start of that cycle
  typedef struct packed {
    pbt_result_t res;
    logic        pot_hit;
    logic        list_valid;
    pot_inst_t   list0;
    pot_inst_t   list1;
  } s2_result_t;

  // POT and PBT
  logic        [POT_ENTRIES-1:0]                    pot_valid_r;
  pc_t         [POT_ENTRIES-1:0]                    pot_opc_r;
  ctx_t        [POT_ENTRIES-1:0]                    pot_ctx_r;
  pot_list_t   [POT_ENTRIES-1:0]                    pot_slot_r;
  pot_ptr_t    [POT_ENTRIES-1:0]                    pot_ptr_r;
  pot_idx_t                                         pot_rr_r;
  logic        [NUM_THREADS-1:0][   POT_HALF_W-1:0] pot_rr_part_r;
  pbt_entry_t  [PBT_ENTRIES-1:0]                    pbt_r;

  // Wait state
  logic        [NUM_THREADS-1:0]                    waiting_r;
  logic        [NUM_THREADS-1:0][       CHAINS-1:0] wait_mask_r;
  logic        [NUM_THREADS-1:0][ WAIT_LIMIT_W-1:0] wait_count_r;
  logic        [NUM_THREADS-1:0]                    nowait_r;
  logic        [NUM_THREADS-1:0]                    limit_mark_r;
  logic                                             limit_s1_r;
  logic                                             limit_s2_r;

  // Stage s2
  logic                                             s2_valid_r;
  tid_t                                             s2_tid_r;
  ctx_t                                             s2_ctx_r;
  pc_t                                              s2_pc_r;
  slot_t                                            s2_jalr_slot_r;
  pbt_idx_t                                         s2_idx_r;
  logic                                             s2_entry_hit_r;
  logic        [     CONF_W-1:0]                    s2_conf_r;
  s2_result_t  [    RESULTS-1:0]                    s2_res_r;

  // Writes of the s1 cycle seen by s2
  logic                                             push_valid_r;
  ctx_t                                             push_ctx_r;
  window_t                                          push_window_r;
  slot_t                                            push_start_slot_r;
  slot_t                                            push_end_slot_r;
  fsn_t                                             push_fsn_r;
  logic                                             scrub_valid_r;
  tid_t                                             scrub_tid_r;
  logic        [            1:0]                    scrub_quarter_r;

  // Redirects per thread
  logic        [NUM_THREADS-1:0]                    red_valid;
  logic        [NUM_THREADS-1:0]                    red_pot;
  logic        [NUM_THREADS-1:0]                    red_start;
  logic        [NUM_THREADS-1:0]                    red_replay;
  logic        [NUM_THREADS-1:0]                    red_sets_pc;
  slot_t       [NUM_THREADS-1:0]                    red_slot;
  fsn_t        [NUM_THREADS-1:0]                    red_base;
  fsn_t        [NUM_THREADS-1:0]                    red_span;
  fsn_hi_t     [NUM_THREADS-1:0]                    red_base_hi_next;

  // Scrub and walk
  logic                                             scrub_valid;
  tid_t                                             scrub_tid;
  logic        [            1:0]                    scrub_quarter;
  logic                                             walk_clear;
  logic        [POT_ENTRIES-1:0]                    pot_clear;
  logic        [PBT_ENTRIES-1:0]                    pbt_clear;

  // Completion
  logic                                             comp_valid;
  pbt_idx_t                                         comp_idx;
  logic        [  PBT_TAG_W-1:0]                    comp_tag;
  logic                                             comp_reset;
  pbt_result_t                                      comp_res;
  logic        [POT_ENTRIES-1:0]                    comp_pot_match;
  logic                                             comp_pot_hit;
  pot_inst_t                                        comp_pot_head0;
  pot_inst_t                                        comp_pot_head1;
  logic                                             pot_alloc;
  pot_idx_t                                         pot_alloc_idx;
  logic                                             pot_alloc_from_rr;

  // POT and PBT next state
  logic        [POT_ENTRIES-1:0][POT_INSTANCES-1:0] pot_drop;
  logic        [POT_ENTRIES-1:0]                    pot_push;
  pot_list_t   [POT_ENTRIES-1:0]                    pot_slot_nxt;
  pot_ptr_t    [POT_ENTRIES-1:0]                    pot_ptr_nxt;
  pot_inst_t   [POT_ENTRIES-1:0]                    pot_head0;
  pot_inst_t   [POT_ENTRIES-1:0]                    pot_head1;
  pot_list_t   [POT_ENTRIES-1:0]                    pot_list;
  logic        [PBT_ENTRIES-1:0][      RESULTS-1:0] pbt_mid_valid;
  logic        [PBT_ENTRIES-1:0][       CONF_W-1:0] pbt_mid_conf;
  pbt_entry_t  [PBT_ENTRIES-1:0]                    pbt_nxt;

  // Stage s1
  pc_t                                              s1_jalr_pc;
  dep_hash_t                                        s1_hash;
  pbt_idx_t                                         s1_idx;
  logic        [  PBT_TAG_W-1:0]                    s1_tag;
  pbt_entry_t                                       s1_entry;
  logic                                             s1_comp_to_idx;
  logic                                             s1_entry_hit;
  logic        [     CONF_W-1:0]                    s1_conf;
  s2_result_t  [    RESULTS-1:0]                    s1_res;

  // Stage s2 check
  window_t                                          s2_window;
  fsn_t                                             s2_fsn;
  logic        [    RESULTS-1:0]                    s2_own;
  logic        [    RESULTS-1:0]                    s2_pushed;
  pot_inst_t   [    RESULTS-1:0]                    s2_l0;
  pot_inst_t   [    RESULTS-1:0]                    s2_l1;
  pot_inst_t   [    RESULTS-1:0]                    s2_list_l0;
  pot_inst_t   [    RESULTS-1:0]                    s2_list_l1;
  logic                                             s2_simple_ok;
  logic                                             s2_lookahead_ok;
  logic                                             s2_usable;
  logic                                             s2_confident;
  logic                                             s2_used;
  logic        [     CHAINS-1:0]                    s2_chain_match;
  logic                                             s2_written;
  logic        [NUM_THREADS-1:0]                    wait_start;
  logic        [NUM_THREADS-1:0]                    wait_end;
  logic        [NUM_THREADS-1:0]                    wait_mask_end;
  logic        [NUM_THREADS-1:0]                    wait_at_limit;
  logic                                             s2_any_result;
  ind_cause_e                                       s2_cause;

  // Position of a sequence number against a squash point. The value counts when it lies past
  // the base and before the tail, or sits on the base itself and at_base holds. The span is at
  // most the queue depth, so the distance is formed on the low bits, and the high bits only
  // have to equal those of the base or of the base plus one when the low subtraction borrows.
  function automatic logic fsn_squashed(fsn_t value, fsn_t base, fsn_hi_t base_hi_next,
                                        logic [FSN_LOW_W-1:0] span, logic at_base);
    logic [FSN_LOW_W:0] low;
    logic               hi_ok;
    low = {1'b0, value[FSN_LOW_W-1:0]} - {1'b0, base[FSN_LOW_W-1:0]};
    hi_ok = low[FSN_LOW_W] ? value[FSN_W-1:FSN_LOW_W] == base_hi_next
                           : value[FSN_W-1:FSN_LOW_W] == base[FSN_W-1:FSN_LOW_W];
    if (low[FSN_LOW_W-1:0] == '0) begin
      return hi_ok && at_base;
    end
    return hi_ok && low[FSN_LOW_W-1:0] < span;
  endfunction

  // Slot test at the base block: past the slot for a mispredict, at or past it for a replay,
  // and any in-flight base for a start
  function automatic logic slot_squashed(slot_t slot, logic start, logic replay, slot_t red_at,
                                         fsn_t span);
    if (start) begin
      return span != '0;
    end
    return replay ? (slot >= red_at) : (slot > red_at);
  endfunction

  function automatic pbt_idx_t pbt_index(logic [PBT_IDX_W-1:0] hash, tid_t tid, mode_e mode);
    if (mode == MODE_PART) begin
      return {tid, hash[PBT_IDX_W-2:0]};
    end
    return hash;
  endfunction

  // Test whether an O at pc lies in a block window between two slots
  function automatic logic in_block(pc_t pc, window_t window, slot_t first, slot_t last);
    return pc_window(pc) == window && pc_slot(pc) >= first && pc_slot(pc) <= last;
  endfunction

  // Collect the redirects of each thread
  // The queue accepts at most one redirect per thread in a cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic        take_ex;
      redir_kind_e kind;
      take_ex = i_redirect_ex.valid && i_redirect_ex.tid == tid_t'(t);
      kind = take_ex ? i_redirect_ex.kind : i_redirect_pd.kind;
      red_valid[t] = take_ex || (i_redirect_pd.valid && i_redirect_pd.tid == tid_t'(t));
      red_start[t] = kind == REDIR_START;
      red_replay[t] = kind == REDIR_REPLAY;
      red_pot[t] = red_valid[t] && !red_replay[t];
      red_sets_pc[t] = red_pot[t];
      red_slot[t] = take_ex ? i_redirect_ex.slot : i_redirect_pd.slot;
      red_base[t] = red_start[t] ? i_head_fsn[t] : (take_ex ? i_redirect_ex.fsn : i_redirect_pd.fsn);
      red_span[t] = i_tail_fsn[t] - red_base[t];
      red_base_hi_next[t] = red_base[t][FSN_W-1:FSN_LOW_W] + fsn_hi_t'(1);
    end
  end

  // Scrub the quarter that the tail enters
  assign scrub_valid = i_s2_push.valid && i_s2_push.fsn[FSN_W-3:0] == FSN_QUARTER_LAST;
  assign scrub_tid = i_s2_push.tid;
  assign scrub_quarter = i_s2_push.fsn[FSN_W-1:FSN_W-2] + 2'd1;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_scrub_valid[t]   = scrub_valid && scrub_tid == tid_t'(t);
      o_scrub_quarter[t] = scrub_quarter;
    end
  end

  assign walk_clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  // Find the POT and PBT entries that a flop clear removes
  // The writes of the same cycle (completion, push, confidence) land after the clear.
  always_comb begin
    pot_clear = '0;
    pbt_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flop_clear[t].valid) begin
        for (int p = 0; p < POT_ENTRIES; p++) begin
          pot_clear[p] = pot_clear[p] ||
              sel_match(i_flop_clear[t].sel, pot_valid_r[p], pot_ctx_r[p]);
        end
        for (int e = 0; e < PBT_ENTRIES; e++) begin
          pbt_clear[e] = pbt_clear[e] ||
              sel_match(i_flop_clear[t].sel, pbt_r[e].valid, pbt_r[e].ctx);
        end
      end
    end
  end

  // Completion: PBT entry and POT search
  assign comp_valid = i_complete.valid && !walk_clear;
  assign comp_idx = pbt_index(i_complete.jalr_hash[PBT_IDX_W-1:0], i_complete.ctx.tid, i_mode);
  assign comp_tag = pbt_tag(i_complete.jalr_hash);
  assign comp_reset = !pbt_r[comp_idx].valid || pbt_clear[comp_idx] || pbt_r[comp_idx].tag != comp_tag
      || pbt_r[comp_idx].ctx != i_complete.ctx;

  always_comb begin
    comp_res = i_complete.result;
    comp_res.valid = 1'b1;
  end

  always_comb begin
    comp_pot_head0 = '0;
    comp_pot_head1 = '0;
    for (int p = 0; p < POT_ENTRIES; p++) begin
      comp_pot_match[p] = pot_valid_r[p] && pot_opc_r[p] == i_complete.result.opc
          && pot_ctx_r[p] == i_complete.ctx;
      if (comp_pot_match[p]) begin
        comp_pot_head0 = comp_pot_head0 | pot_head0[p];
        comp_pot_head1 = comp_pot_head1 | pot_head1[p];
      end
    end
    comp_pot_hit = |comp_pot_match;
  end

  // Allocate a POT entry for a new O, lowest invalid first, then round robin
  // In partitioned mode each thread allocates in its own half with its own pointer.
  always_comb begin
    logic found;
    pot_alloc = comp_valid && !comp_pot_hit;
    found = 1'b0;
    pot_alloc_idx = '0;
    for (int p = POT_ENTRIES - 1; p >= 0; p--) begin
      if (!pot_valid_r[p]
          && (i_mode != MODE_PART || (p / POT_HALF) == int'(i_complete.ctx.tid))) begin
        found = 1'b1;
        pot_alloc_idx = pot_idx_t'(p);
      end
    end
    pot_alloc_from_rr = !found;
    if (!found) begin
      if (i_mode == MODE_PART) begin
        pot_alloc_idx = {i_complete.ctx.tid, pot_rr_part_r[i_complete.ctx.tid]};
      end else begin
        pot_alloc_idx = pot_rr_r;
      end
    end
  end

  // Read each POT list in order from its newest instance
  always_comb begin
    for (int p = 0; p < POT_ENTRIES; p++) begin
      for (int j = 0; j < POT_INSTANCES; j++) begin
        pot_list[p][j] = pot_slot_r[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j))];
      end
      pot_head0[p] = pot_list[p][0];
      pot_head1[p] = pot_list[p][1];
    end
  end

  // Apply squash drops, the scrub and the s2 push to every POT list
  // Each list is a ring whose pointer names the newest instance. Squashed instances are
  // always the newest ones, so the pointer skips them and the older ones move up unchanged. A
  // push writes the slot before the pointer, which held the oldest instance.
  always_comb begin
    for (int p = 0; p < POT_ENTRIES; p++) begin
      tid_t                    owner;
      logic                    at_base;
      logic      [SHIFT_W-1:0] drops;
      pot_list_t               slots;
      pot_ptr_t                ptr;

      owner = pot_ctx_r[p].tid;
      at_base = slot_squashed(pc_slot(pot_opc_r[p]), red_start[owner], 1'b0, red_slot[owner],
                              red_span[owner]);
      drops = '0;
      for (int j = 0; j < POT_INSTANCES; j++) begin
        pot_drop[p][j] = red_pot[owner] && pot_slot_r[p][j].valid && fsn_squashed(
          pot_slot_r[p][j].fsn,
          red_base[owner],
          red_base_hi_next[owner],
          red_span[owner][FSN_LOW_W-1:0],
          at_base
        );
        drops = drops + SHIFT_W'(pot_drop[p][j]);
      end
      ptr   = pot_ptr_r[p] + pot_ptr_t'(drops);

      // Drop and scrub, then push
      slots = pot_slot_r[p];
      for (int j = 0; j < POT_INSTANCES; j++) begin
        slots[j].valid = slots[j].valid && !pot_drop[p][j] && !(scrub_valid && scrub_tid == owner
            && slots[j].fsn[FSN_W-1:FSN_W-2] == scrub_quarter);
      end

      pot_push[p] = pot_valid_r[p] && i_s2_push.valid && pot_ctx_r[p] == i_s2_push.ctx &&
          in_block(pot_opc_r[p], pc_window(i_s2_push.start_pc), pc_slot(i_s2_push.start_pc),
                   i_s2_push.end_slot);
      if (pot_push[p]) begin
        ptr = ptr - pot_ptr_t'(1);
      end
      for (int j = 0; j < POT_INSTANCES; j++) begin
        if (pot_push[p] && ptr == pot_ptr_t'(j)) begin
          slots[j] = pot_inst_t'({1'b1, i_s2_push.fsn});
        end
      end
      pot_slot_nxt[p] = slots;
      pot_ptr_nxt[p]  = ptr;
    end
  end

  // Invalidate PBT results, update confidence and write the completion
  always_comb begin
    for (int e = 0; e < PBT_ENTRIES; e++) begin
      tid_t                    owner;
      pbt_entry_t              entry;
      logic       [CONF_W-1:0] conf;

      owner = pbt_r[e].ctx.tid;
      entry = pbt_r[e];

      // Redirect and scrub invalidations
      for (int r = 0; r < RESULTS; r++) begin
        logic res_valid;
        pc_t  res_opc;
        fsn_t res_fsn;
        logic at_base;
        logic kill;
        res_valid = (r == RES_SIMPLE) ? pbt_r[e].simple.valid : pbt_r[e].lookahead.valid;
        res_opc = (r == RES_SIMPLE) ? pbt_r[e].simple.opc : pbt_r[e].lookahead.opc;
        res_fsn = (r == RES_SIMPLE) ? pbt_r[e].simple.ofsn : pbt_r[e].lookahead.ofsn;
        at_base = slot_squashed(pc_slot(res_opc), red_start[owner], red_replay[owner],
                                red_slot[owner], red_span[owner]);
        kill = (red_valid[owner] && fsn_squashed(res_fsn, red_base[owner], red_base_hi_next[owner],
                                                 red_span[owner][FSN_LOW_W-1:0], at_base)) ||
            (scrub_valid && scrub_tid == owner && res_fsn[FSN_W-1:FSN_W-2] == scrub_quarter);
        pbt_mid_valid[e][r] = res_valid && !kill;
      end
      entry.simple.valid = pbt_mid_valid[e][RES_SIMPLE];
      entry.lookahead.valid = pbt_mid_valid[e][RES_LOOKAHEAD];

      // Confidence, lane 0 first, on the tag and context held at the start of the cycle
      conf = pbt_r[e].conf;
      for (int l = 0; l < RETIRE_LANES; l++) begin
        if (i_conf_upd[l].valid && i_conf_upd[l].idx == pbt_idx_t'(e) && pbt_r[e].valid
            && !pbt_clear[e]
            && pbt_r[e].tag == i_conf_upd[l].tag && pbt_r[e].ctx == i_conf_upd[l].ctx) begin
          if (i_conf_upd[l].correct) begin
            conf = (conf == CONF_MAX) ? conf : conf + CONF_W'(1);
          end else begin
            conf = (conf == '0) ? conf : conf - CONF_W'(1);
          end
        end
      end
      pbt_mid_conf[e] = conf;
      entry.conf = conf;
      if (pbt_clear[e]) begin
        entry.valid = 1'b0;
      end

      // Completion writes after the invalidations, and its reset wins over the confidence
      if (comp_valid && comp_idx == pbt_idx_t'(e)) begin
        if (comp_reset) begin
          entry = '0;
          entry.valid = 1'b1;
          entry.tag = comp_tag;
          entry.ctx = i_complete.ctx;
        end
        if (i_complete.lookahead) begin
          entry.lookahead = comp_res;
        end else begin
          entry.simple = comp_res;
        end
      end
      pbt_nxt[e] = entry;
    end
  end

  // POT and PBT registers
  always_ff @(posedge clk) begin
    if (!rst_n || walk_clear) begin
      pot_valid_r <= '0;
      pot_slot_r <= '0;
      pot_ptr_r <= '0;
      pot_rr_r <= '0;
      pot_rr_part_r <= '0;
      pbt_r <= '0;
    end else begin
      pot_valid_r <= pot_valid_r & ~pot_clear;
      pot_slot_r <= pot_slot_nxt;
      pot_ptr_r <= pot_ptr_nxt;
      pbt_r <= pbt_nxt;
      if (pot_alloc) begin
        pot_valid_r[pot_alloc_idx] <= 1'b1;
        pot_slot_r[pot_alloc_idx]  <= '0;
        pot_ptr_r[pot_alloc_idx]   <= '0;
        if (pot_alloc_from_rr) begin
          if (i_mode == MODE_PART) begin
            pot_rr_part_r[i_complete.ctx.tid] <= pot_rr_part_r[i_complete.ctx.tid] + POT_HALF_W'(1);
          end else begin
            pot_rr_r <= pot_rr_r + pot_idx_t'(1);
          end
        end
      end
    end
  end

  // Keys are not control state, and an entry is only read with its valid bit set
  always_ff @(posedge clk) begin
    if (pot_alloc) begin
      pot_opc_r[pot_alloc_idx] <= i_complete.result.opc;
      pot_ctx_r[pot_alloc_idx] <= i_complete.ctx;
    end
  end

  // Stage s1: PBT read and POT search for the candidate jalr
  assign s1_jalr_pc = {pc_window(i_s1_req.start_pc), i_s1_req.jalr_slot};
  assign s1_hash = dep_hash(s1_jalr_pc);
  assign s1_idx = pbt_index(s1_hash[PBT_IDX_W-1:0], i_s1_req.tid, i_mode);
  assign s1_tag = pbt_tag(s1_hash);
  always_comb begin
    s1_entry = pbt_r[s1_idx];
    s1_entry.valid = pbt_r[s1_idx].valid && !pbt_clear[s1_idx];
    s1_entry.conf = pbt_mid_conf[s1_idx];
    s1_entry.simple.valid = pbt_mid_valid[s1_idx][RES_SIMPLE];
    s1_entry.lookahead.valid = pbt_mid_valid[s1_idx][RES_LOOKAHEAD];
  end
  assign s1_comp_to_idx = comp_valid && comp_idx == s1_idx;

  // Entry as it stands at the end of the s1 cycle
  always_comb begin
    if (s1_comp_to_idx) begin
      s1_entry_hit = comp_tag == s1_tag && i_complete.ctx == i_s1_req.ctx;
    end else begin
      s1_entry_hit = s1_entry.valid && s1_entry.tag == s1_tag && s1_entry.ctx == i_s1_req.ctx;
    end
    s1_conf = (s1_comp_to_idx && comp_reset) ? '0 : s1_entry.conf;
  end

  // Results with their POT lists
  // A completion in this cycle replaces its result and brings the list of its own POT search.
  // An allocation in this cycle leaves its entry with no instances.
  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      pbt_result_t                   res;
      logic        [POT_ENTRIES-1:0] match;
      pot_inst_t                     list0;
      pot_inst_t                     list1;
      logic                          hit_start;
      logic                          realloc;
      logic                          new_alloc;

      res   = (r == RES_SIMPLE) ? s1_entry.simple : s1_entry.lookahead;
      list0 = '0;
      list1 = '0;
      for (int p = 0; p < POT_ENTRIES; p++) begin
        match[p] = pot_valid_r[p] && !pot_clear[p] && pot_opc_r[p] == res.opc
            && pot_ctx_r[p] == i_s1_req.ctx;
        if (match[p]) begin
          list0 = list0 | pot_head0[p];
          list1 = list1 | pot_head1[p];
        end
      end
      hit_start = |match;
      realloc   = pot_alloc && match[pot_alloc_idx];
      new_alloc = pot_alloc && i_complete.result.opc == res.opc && i_complete.ctx == i_s1_req.ctx;

      if (s1_comp_to_idx && i_complete.lookahead == (r == RES_LOOKAHEAD)) begin
        s1_res[r].res = comp_res;
        s1_res[r].pot_hit = 1'b1;
        s1_res[r].list_valid = comp_pot_hit;
        s1_res[r].list0 = comp_pot_hit ? comp_pot_head0 : '0;
        s1_res[r].list1 = comp_pot_hit ? comp_pot_head1 : '0;
      end else begin
        s1_res[r].res = res;
        if (s1_comp_to_idx && comp_reset) begin
          s1_res[r].res.valid = 1'b0;
        end
        s1_res[r].pot_hit = (hit_start && !realloc) || new_alloc;
        s1_res[r].list_valid = hit_start && !realloc;
        s1_res[r].list0 = (hit_start && !realloc) ? list0 : '0;
        s1_res[r].list1 = (hit_start && !realloc) ? list1 : '0;
      end
    end
  end

  // Stage s1 to s2 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_r <= 1'b0;
      s2_entry_hit_r <= 1'b0;
      push_valid_r <= 1'b0;
      scrub_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_s1_req.valid;
      s2_entry_hit_r <= i_s1_req.valid && s1_entry_hit && !walk_clear;
      push_valid_r <= i_s2_push.valid && !walk_clear;
      scrub_valid_r <= scrub_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_tid_r <= i_s1_req.tid;
    s2_ctx_r <= i_s1_req.ctx;
    s2_pc_r <= i_s1_req.start_pc;
    s2_jalr_slot_r <= i_s1_req.jalr_slot;
    s2_idx_r <= s1_idx;
    s2_conf_r <= s1_conf;
    s2_res_r <= s1_res;
    push_ctx_r <= i_s2_push.ctx;
    push_window_r <= pc_window(i_s2_push.start_pc);
    push_start_slot_r <= pc_slot(i_s2_push.start_pc);
    push_end_slot_r <= i_s2_push.end_slot;
    push_fsn_r <= i_s2_push.fsn;
    scrub_tid_r <= scrub_tid;
    scrub_quarter_r <= scrub_quarter;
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
      if (scrub_valid_r && scrub_tid_r == s2_tid_r) begin
        if (l0.fsn[FSN_W-1:FSN_W-2] == scrub_quarter_r) begin
          l0.valid = 1'b0;
        end
        if (l1.fsn[FSN_W-1:FSN_W-2] == scrub_quarter_r) begin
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
      o_s2_resp.target = s2_simple_ok ? s2_res_r[RES_SIMPLE].res.target
          : s2_res_r[RES_LOOKAHEAD].res.target;
    end
    o_s2_resp.wait_req = s2_valid_r && i_ctrl.wait_limit != '0 && s2_confident && !s2_used
        && |s2_chain_match;
  end

  // Give the pipe both result targets straight from the flops, index 0 simple and 1 lookahead
  // The pipe compares each with the s0 target before the usable select settles, so that only a
  // select lies on the override path.
  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      o_s2_targets[r] = s2_res_r[r].res.target;
    end
  end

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
      wait_end[t] = waiting_r[t] && (wait_mask_end[t] || wait_count_r[t] == '0 || red_sets_pc[t]);
      wait_at_limit[t] = waiting_r[t] && wait_count_r[t] == '0 && !wait_mask_end[t]
          && !red_sets_pc[t];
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
        end else if ((i_grant.pred_valid && i_grant.pred_tid == tid_t'(t)) || red_sets_pc[t]) begin
          nowait_r[t] <= 1'b0;
        end

        // A waiting thread is never granted, and a redirect ends the wait before its limit
        if (wait_at_limit[t]) begin
          limit_mark_r[t] <= 1'b1;
        end else if ((i_grant.pred_valid && i_grant.pred_tid == tid_t'(t)) || red_sets_pc[t]) begin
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
  logic [RESULTS-1:0] ref_ok;
  logic               ref_used;
  pc_t                ref_target;
  pc_t  [RESULTS-1:0] ref_targets;
  logic               ref_simple;
  logic               ref_lookahead;
  ind_cause_e         ref_cause;
  logic               s2_live;
  logic               mark_s1_r;
  tid_t               mark_s1_tid_r;
  logic               mark_s2_r;
  tid_t               mark_s2_tid_r;

  always_comb begin
    pbt_entry_t entry;
    logic       hit;
    dep_hash_t  hash;
    hash  = dep_hash({s2_window, s2_jalr_slot_r});
    entry = pbt_r[pbt_index(hash[PBT_IDX_W-1:0], s2_tid_r, i_mode)];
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
        if (pot_valid_r[p] && pot_opc_r[p] == res.opc && pot_ctx_r[p] == s2_ctx_r) begin
          found = 1'b1;
          list  = pot_list[p];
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
      || pbt_r[o_s2_resp.pbt_idx].ctx == s2_ctx_r && s2_ctx_r.tid == s2_tid_r);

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

  // POT lists are newest first without duplicates, and a squash drops only the newest
  for (genvar p = 0; p < POT_ENTRIES; p++) begin : g_pot_assert
    for (genvar j = 0; j < POT_INSTANCES; j++) begin : g_inst
      for (genvar k = j + 1; k < POT_INSTANCES; k++) begin : g_pair
        a_newest_first :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(pot_valid_r[p] && pot_list[p][j].valid && pot_list[p][k].valid)
            || (fsn_t'(i_tail_fsn[pot_ctx_r[p].tid] - pot_list[p][j].fsn)
                < fsn_t'(i_tail_fsn[pot_ctx_r[p].tid] - pot_list[p][k].fsn)));
      end
      if (j > 0) begin : g_prefix
        a_drop_prefix :
        assert property (@(posedge clk) disable iff (!rst_n)
            !pot_drop[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j))]
            || pot_drop[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j-1))]);
      end
    end
    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(pot_push[p] && |pot_drop[p]));
  end

  // The squash compares rely on at most a queue's depth in flight
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_span_assert
    a_span_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !red_valid[t] || red_span[t] <= fsn_t'(FTQ_DEPTH));
  end

  // One redirect per thread, and the POT never holds one key twice
  a_one_redirect_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_redirect_pd.valid && i_redirect_ex.valid && i_redirect_pd.tid == i_redirect_ex.tid));
  a_pot_key_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(comp_pot_match));

  // Partitioned mode: completions and lookups stay in the owner's halves
  a_part_completion_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && i_complete.valid) || i_complete.ctx.tid == i_cycle_tid);
  a_part_pot_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && pot_alloc) || pot_alloc_idx[POT_IDX_W-1] == i_complete.ctx.tid);
  a_part_pbt_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && comp_valid) || comp_idx[PBT_IDX_W-1] == i_complete.ctx.tid);
  a_part_lookup_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && i_s1_req.valid) || s1_idx[PBT_IDX_W-1] == i_s1_req.tid);

  // A held thread completes nothing and trains no confidence
  a_held_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_complete.valid && i_walk_hold[i_complete.ctx.tid]));
  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_held_conf
    a_held_no_confidence :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_conf_upd[l].valid && i_walk_hold[i_conf_upd[l].ctx.tid]));
  end

  // A flop clear leaves no matching POT or PBT entry
  logic       [NUM_THREADS-1:0]                  clear_check_r;
  flush_sel_t [NUM_THREADS-1:0]                  clear_sel_r;
  logic       [NUM_THREADS-1:0][POT_ENTRIES-1:0] pot_left;
  logic       [NUM_THREADS-1:0][PBT_ENTRIES-1:0] pbt_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        clear_check_r[t] <= i_flop_clear[t].valid &&
            !sel_match(i_flop_clear[t].sel, comp_valid, i_complete.ctx);
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_sel_r[t] <= i_flop_clear[t].sel;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int p = 0; p < POT_ENTRIES; p++) begin
        pot_left[t][p] = sel_match(clear_sel_r[t], pot_valid_r[p], pot_ctx_r[p]);
      end
      for (int e = 0; e < PBT_ENTRIES; e++) begin
        pbt_left[t][e] = sel_match(clear_sel_r[t], pbt_r[e].valid, pbt_r[e].ctx);
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_clear_check
    a_clear_pot :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || pot_left[t] == '0);
    a_clear_pbt :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || pbt_left[t] == '0);
  end

endmodule
