// Dependence predictor snoop stage and producer windows

module chj_dep_window
  import chj_bpu_pkg::*;
  import chj_dep_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  redirect_t                                      i_redirect_pd,
    input  redirect_t                                      i_redirect_ex,
    input  fsn_t         [  NUM_THREADS-1:0]               i_tail_fsn,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk matters.
    input  walk_t                                          i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [  NUM_THREADS-1:0]               i_walk_hold,
    input  flop_clear_t  [  NUM_THREADS-1:0]               i_flop_clear,
    input  snoop_t       [  SNOOP_LANES-1:0]               i_snoop,
    input  snoop_chk_t   [  SNOOP_LANES-1:0]               i_snoop_chk,
    input  l2j_rec_t     [ RETIRE_LANES-1:0]               i_l2j_rec,
    input  dep_link_t    [  SNOOP_LANES-1:0][DEP_WAYS-1:0] i_launch_links,
    output logic         [  SNOOP_LANES-1:0]               o_p1_valid,
    output p1_snoop_t    [  SNOOP_LANES-1:0]               o_p1,
    output logic         [  SNOOP_LANES-1:0]               o_p1_live,
    output dep_request_t [LEARN_SOURCES-1:0]               o_request,
    output dep_count_t   [  NUM_THREADS-1:0]               o_snoops_dropped,
    output logic                                           o_idle
);

  if (SNOOP_LANES != 2) begin : g_lane_check
    $error("chj_dep_window inserts at most two producers a cycle and is written for two lanes");
  end

  typedef logic [PRODUCER_WINDOW-1:0] window_vec_t;

  // Producer window entry without its valid bit
  typedef struct packed {
    ctx_t           ctx;
    dep_hash_t      hash;
    logic           va_ok;
    xlen_t          value;
    saturated_set_t saturated;
  } producer_t;

  // A value that is a canonical Sv39 byte address of a halfword PC
  function automatic logic value_is_va(logic [XLEN-1:PC_W] upper, logic low);
    return !low && (&upper || ~|upper);
  endfunction

  // A redirect that drops a snoop of its thread at (fsn, slot), given the redirect's upper FSN
  // bits plus one and its span to the tail of its thread
  // verilator lint_off UNUSEDSIGNAL
  // The new PC, branch fields and new context of the redirect do not matter here.
  function automatic logic redirect_drops(redirect_t redirect, fsn_hi_t hi_next, fsn_low_t span,
                                          tid_t tid, fsn_t fsn, slot_t slot);
    logic at_base;
    at_base = redirect.kind == REDIR_REPLAY ? slot >= redirect.slot : slot > redirect.slot;
    return redirect.valid && redirect.tid == tid && (redirect.kind == REDIR_START
        || redirect.ctx_change || fsn_squashed(fsn, redirect.fsn, hi_next, span, at_base));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // P1 registers
  logic           [  SNOOP_LANES-1:0]                      p1_valid_r;
  p1_snoop_t      [  SNOOP_LANES-1:0]                      p1_r;

  // Producer windows, index 0 newest
  window_vec_t    [  NUM_THREADS-1:0]                      window_valid_r;
  producer_t      [  NUM_THREADS-1:0][PRODUCER_WINDOW-1:0] window_r;

  // Entries 0 and 1 inserted in the previous cycle, whose flags come from this cycle's launch data
  logic           [  NUM_THREADS-1:0][                1:0] pend_r;
  logic           [  NUM_THREADS-1:0][                1:0] pend_lane_r;

  // Learning requests of the lookups, taken in the next cycle
  dep_request_t   [LEARN_SOURCES-1:0]                      request_r;

  logic                                                    clear;
  fsn_hi_t                                                 pd_hi_next;
  fsn_hi_t                                                 ex_hi_next;
  fsn_low_t                                                pd_span;
  fsn_low_t                                                ex_span;
  logic           [  SNOOP_LANES-1:0]                      p0_valid;
  p1_snoop_t      [  SNOOP_LANES-1:0]                      p0_snoop;
  logic           [  SNOOP_LANES-1:0]                      p1_live;
  logic                                                    forward;
  window_vec_t    [  SNOOP_LANES-1:0]                      lane_match;
  logic                                                    forward_match;
  dep_hash_t      [  SNOOP_LANES-1:0]                      lane_producer;
  saturated_set_t [  SNOOP_LANES-1:0]                      lane_saturated;
  window_vec_t    [ RETIRE_LANES-1:0]                      jump_match;
  dep_hash_t      [ RETIRE_LANES-1:0]                      jump_producer;
  saturated_set_t [ RETIRE_LANES-1:0]                      jump_saturated;
  logic           [  NUM_THREADS-1:0][    SNOOP_LANES-1:0] window_insert;
  logic           [  SNOOP_LANES-1:0]                      lane_found;
  logic           [ RETIRE_LANES-1:0]                      jump_found;
  dep_request_t   [LEARN_SOURCES-1:0]                      request_nxt;
  window_vec_t    [  NUM_THREADS-1:0]                      window_valid_nxt;
  window_vec_t    [  NUM_THREADS-1:0]                      window_kept;
  producer_t      [  NUM_THREADS-1:0][PRODUCER_WINDOW-1:0] window_nxt;
  producer_t      [  NUM_THREADS-1:0][PRODUCER_WINDOW-1:0] window_now;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  // Form the P0 base and hash
  // The FTQ check arrives late, so it only gates the valid bit of the P1 register. A snoop of a
  // block predicted before a selective walk, or of a thread whose walk is pending or running,
  // goes no further.
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      p0_valid[l] = i_snoop[l].valid && i_snoop_chk[l].ok && !i_snoop_chk[l].stale
          && !i_walk_hold[i_snoop[l].tid] && i_snoop[l].size == 2'd3;
      p0_snoop[l].tid = i_snoop[l].tid;
      p0_snoop[l].ctx = i_snoop_chk[l].ctx;
      p0_snoop[l].fsn = i_snoop[l].fsn;
      p0_snoop[l].pc = i_snoop[l].pc;
      p0_snoop[l].hash = dep_hash(i_snoop[l].pc);
      p0_snoop[l].addr = i_snoop[l].addr;
      p0_snoop[l].base = i_snoop[l].addr - {{(XLEN - DEP_OFFSET_W) {i_snoop[l].imm[11]}},
                                            i_snoop[l].imm};
      p0_snoop[l].imm = i_snoop[l].imm;
      p0_snoop[l].aligned = i_snoop[l].addr[2:0] == 3'd0;
      p0_snoop[l].va_ok = value_is_va(i_snoop[l].value[XLEN-1:PC_W], i_snoop[l].value[0]);
      p0_snoop[l].value = i_snoop[l].value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_r <= p0_snoop;
  end

  // Count the snoops that the FTQ drops in P0
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      dep_count_t snoops;
      snoops = '0;
      for (int l = 0; l < SNOOP_LANES; l++) begin
        snoops = snoops + dep_count_t'(i_snoop[l].valid && i_snoop_chk[l].not_inflight
            && i_snoop[l].tid == tid_t'(t) && !i_walk_hold[t]);
      end
      o_snoops_dropped[t] = snoops;
    end
  end

  // Drop P1 snoops on this cycle's redirects, each redirect's age terms formed once
  assign pd_hi_next = fsn_hi_next(i_redirect_pd.fsn);
  assign ex_hi_next = fsn_hi_next(i_redirect_ex.fsn);
  assign pd_span = fsn_span(i_redirect_pd.fsn, i_tail_fsn[i_redirect_pd.tid]);
  assign ex_span = fsn_span(i_redirect_ex.fsn, i_tail_fsn[i_redirect_ex.tid]);

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      p1_live[l] = p1_valid_r[l] && !i_walk_hold[p1_r[l].tid]
          && !redirect_drops(i_redirect_pd, pd_hi_next, pd_span, p1_r[l].tid, p1_r[l].fsn,
                             p1_r[l].pc[SLOT_W-1:0])
          && !redirect_drops(i_redirect_ex, ex_hi_next, ex_span, p1_r[l].tid, p1_r[l].fsn,
                             p1_r[l].pc[SLOT_W-1:0]);
    end
  end

  assign o_p1_valid = p1_valid_r;
  assign o_p1 = p1_r;

  // Complete the flags of the entries inserted in the previous cycle from their launch data
  // The launch read of a load is addressed in its P1 and its data arrives in P2, after the insert.
  always_comb begin
    window_now = window_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < 2; i++) begin
        if (pend_r[t][i]) begin
          window_now[t][i].saturated = saturated_of(i_launch_links[pend_lane_r[t][i]]);
        end
      end
    end
  end
  assign o_p1_live = p1_live;

  // Look up the base of each P1 snoop
  // Lane 1 sees lane 0's insert of the same thread as its newest entry, and then only the 15
  // older entries that survive that insert.
  assign forward   = p1_live[0] && p1_r[0].tid == p1_r[1].tid;

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      window_vec_t candidates;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        candidates[i] = window_valid_r[p1_r[l].tid][i]
            && window_r[p1_r[l].tid][i].ctx == p1_r[l].ctx
            && window_r[p1_r[l].tid][i].value == p1_r[l].base;
      end
      lane_match[l] = candidates;
    end
    lane_match[1][PRODUCER_WINDOW-1] = lane_match[1][PRODUCER_WINDOW-1] && !forward;
  end

  assign forward_match = forward && p1_r[0].ctx == p1_r[1].ctx && p1_r[0].value == p1_r[1].base;

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      window_vec_t newest;
      newest = window_vec_t'(lowest_set(pick_vec_t'(lane_match[l])));
      lane_producer[l] = '0;
      lane_saturated[l] = '0;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        lane_producer[l] = lane_producer[l] | ({DEP_HASH_W{newest[i]}}
            & window_r[p1_r[l].tid][i].hash);
        lane_saturated[l] = lane_saturated[l] |
            ({$bits(saturated_set_t) {newest[i]}} & window_now[p1_r[l].tid][i].saturated);
      end
    end
    // Lane 0's launch data arrives only in its P2, so the request of lane 1 takes it from there.
    if (forward_match) begin
      lane_producer[1]  = p1_r[0].hash;
      lane_saturated[1] = '0;
    end
  end

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      lane_found[l] = lane_match[l] != '0 || (l == 1 && forward_match);
    end
  end

  // Look up the target of each training record
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      window_vec_t newest;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        jump_match[l][i] = window_valid_r[i_l2j_rec[l].tid][i]
            && window_r[i_l2j_rec[l].tid][i].ctx == i_l2j_rec[l].ctx
            && window_r[i_l2j_rec[l].tid][i].va_ok
            && window_r[i_l2j_rec[l].tid][i].value[PC_W:1] == i_l2j_rec[l].target;
      end
      newest = window_vec_t'(lowest_set(pick_vec_t'(jump_match[l])));
      jump_producer[l] = '0;
      jump_saturated[l] = '0;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        jump_producer[l] = jump_producer[l] | ({DEP_HASH_W{newest[i]}}
            & window_r[i_l2j_rec[l].tid][i].hash);
        jump_saturated[l] = jump_saturated[l] |
            ({$bits(saturated_set_t) {newest[i]}} & window_now[i_l2j_rec[l].tid][i].saturated);
      end
      jump_found[l] = jump_match[l] != '0;
    end
  end

  // Form the learning requests in push order
  // Training hands over no jump of a held thread, and the learning stage drops the requests of a
  // thread held in the next cycle, so the hold is not applied to the jumps here.
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      request_nxt[l].req.valid = p1_live[l] && p1_r[l].aligned && lane_found[l];
      request_nxt[l].req.kind = DEP_L2L;
      request_nxt[l].req.ctx = p1_r[l].ctx;
      request_nxt[l].req.phash = lane_producer[l];
      request_nxt[l].req.chash = p1_r[l].hash;
      request_nxt[l].req.offset = p1_r[l].imm;
      request_nxt[l].tid = p1_r[l].tid;
      request_nxt[l].launch_flags = l == FORWARD_LANE && forward_match;
      request_nxt[l].saturated = lane_saturated[l];
    end
    for (int l = 0; l < RETIRE_LANES; l++) begin
      request_nxt[SNOOP_LANES+l].req.valid = i_l2j_rec[l].valid && jump_found[l];
      request_nxt[SNOOP_LANES+l].req.kind = DEP_L2J;
      request_nxt[SNOOP_LANES+l].req.ctx = i_l2j_rec[l].ctx;
      request_nxt[SNOOP_LANES+l].req.phash = jump_producer[l];
      request_nxt[SNOOP_LANES+l].req.chash = dep_hash(i_l2j_rec[l].pc);
      request_nxt[SNOOP_LANES+l].req.offset = '0;
      request_nxt[SNOOP_LANES+l].tid = i_l2j_rec[l].tid;
      request_nxt[SNOOP_LANES+l].launch_flags = 1'b0;
      request_nxt[SNOOP_LANES+l].saturated = jump_saturated[l];
    end
  end

  // Register the requests, dropping those of the first cycle of a clean walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        request_r[k].req.valid <= 1'b0;
      end
    end else begin
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        request_r[k].req.valid <= request_nxt[k].req.valid && !clear;
      end
    end
    for (int k = 0; k < LEARN_SOURCES; k++) begin
      request_r[k].req.kind     <= request_nxt[k].req.kind;
      request_r[k].req.ctx      <= request_nxt[k].req.ctx;
      request_r[k].req.phash    <= request_nxt[k].req.phash;
      request_r[k].req.chash    <= request_nxt[k].req.chash;
      request_r[k].req.offset   <= request_nxt[k].req.offset;
      request_r[k].tid          <= request_nxt[k].tid;
      request_r[k].launch_flags <= request_nxt[k].launch_flags;
      request_r[k].saturated    <= request_nxt[k].saturated;
    end
  end

  assign o_request = request_r;

  // Insert the P1 snoops into their windows, lane 0 first
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      producer_t [SNOOP_LANES-1:0] incoming;
      for (int l = 0; l < SNOOP_LANES; l++) begin
        window_insert[t][l] = p1_live[l] && p1_r[l].tid == tid_t'(t);
        incoming[l].ctx = p1_r[l].ctx;
        incoming[l].hash = p1_r[l].hash;
        incoming[l].va_ok = p1_r[l].va_ok;
        incoming[l].value = p1_r[l].value;
        incoming[l].saturated = '0;
      end
      // Drop the selection of a flop clear, then shift in the inserts of the cycle
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        window_kept[t][i] = window_valid_r[t][i] &&
            !(i_flop_clear[t].valid &&
              sel_match(i_flop_clear[t].sel, window_valid_r[t][i], window_r[t][i].ctx));
      end
      window_valid_nxt[t] = window_kept[t];
      window_nxt[t] = window_now[t];
      if (window_insert[t] == 2'b11) begin
        window_valid_nxt[t] = {window_kept[t][PRODUCER_WINDOW-3:0], 2'b11};
        window_nxt[t] = {window_now[t][PRODUCER_WINDOW-3:0], incoming[0], incoming[1]};
      end else if (window_insert[t] != 2'b00) begin
        window_valid_nxt[t] = {window_kept[t][PRODUCER_WINDOW-2:0], 1'b1};
        window_nxt[t] = {
          window_now[t][PRODUCER_WINDOW-2:0], window_insert[t][0] ? incoming[0] : incoming[1]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid_r <= '0;
    end else if (clear) begin
      window_valid_r <= '0;
    end else begin
      window_valid_r <= window_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (window_insert[t] != '0 || pend_r[t] != '0) begin
        window_r[t] <= window_nxt[t];
      end
    end
  end

  // Mark the inserted entries, lane 1 newest when both lanes insert
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        pend_r[t] <= window_insert[t] == 2'b11 ? 2'b11 : {1'b0, window_insert[t] != 2'b00};
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      pend_lane_r[t] <= window_insert[t] == 2'b11 ? 2'b01 : {1'b0, !window_insert[t][0]};
    end
  end

  assign o_idle = p1_valid_r == '0;

  // Assertion helpers
  logic        [NUM_THREADS-1:0] holes_r;
  logic        [NUM_THREADS-1:0] clear_check_r;
  flush_sel_t  [NUM_THREADS-1:0] clear_sel_r;
  window_vec_t [NUM_THREADS-1:0] window_left;

  // Track flop clears, which leave holes in a window until the next clean walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holes_r <= '0;
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        holes_r[t] <= !clear && (holes_r[t] || i_flop_clear[t].valid);
        clear_check_r[t] <= i_flop_clear[t].valid && i_walk_hold[t];
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_sel_r[t] <= i_flop_clear[t].sel;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        window_left[t][i] = sel_match(clear_sel_r[t], window_valid_r[t][i], window_r[t][i].ctx);
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_window_checks
    a_window_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
        holes_r[t] || (window_valid_r[t] & (window_valid_r[t] + window_vec_t'(1))) == '0);
    a_held_no_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_walk_hold[t] || o_snoops_dropped[t] == '0);
    a_held_no_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(p1_live[0] && i_walk_hold[p1_r[0].tid]) && !(p1_live[1] && i_walk_hold[p1_r[1].tid]));
    a_clear_window :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || window_left[t] == '0);
    a_clear_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_flop_clear[t].valid || i_flop_clear[t].sel.tid == tid_t'(t));
    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_insert[t] == 2'b11 && !clear |=> window_r[t][1].value == $past(
        p1_r[0].value
    ) && window_r[t][0].value == $past(
        p1_r[1].value
    ));
  end

  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_jump_checks
    a_jump_not_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_l2j_rec[l].valid && i_walk_hold[i_l2j_rec[l].tid]));
  end

  for (genvar l = 0; l < SNOOP_LANES; l++) begin : g_p1_dword
    a_p1_dword :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && p1_valid_r[l] |-> $past(
        i_snoop[l].size
    ) == 2'd3);
  end

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {i_l2j_rec[0].valid, i_l2j_rec[1].valid, i_walk.active}
  ));
`endif

endmodule
