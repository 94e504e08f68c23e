// Correspondence recent-instance checker

module chj_corr_recent_check
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input mode_e                          i_mode,
    input redirect_t                      i_redirect_pd,
    input redirect_t                      i_redirect_ex,
    input fsn_t         [NUM_THREADS-1:0] i_head_fsn,
    input fsn_t         [NUM_THREADS-1:0] i_tail_fsn,
    input logic                           i_walk_clear,
    input pce_s1_req_t                    i_s1_req,
    input pce_s2_resp_t                   o_s2_resp,
    input pce_s2_push_t                   i_s2_push,
    input logic                           i_pot_alloc,
    input pot_idx_t                       i_pot_alloc_idx,
    input logic         [POT_ENTRIES-1:0] i_pot_valid,
    input pc_t          [POT_ENTRIES-1:0] i_pot_opc,
    input ctx_t         [POT_ENTRIES-1:0] i_pot_ctx,
    input pot_list_t    [POT_ENTRIES-1:0] i_pot_list,
    input pbt_entry_t   [PBT_ENTRIES-1:0] i_pbt_entries
);

  pot_idx_t        track;
  pot_list_t       shadow_r;
  pot_list_t       shadow_nxt;
  pc_t             opc;
  ctx_t            ctx;
  tid_t            owner;
  redirect_t [1:0] red;

  // Pick the tracked POT entry in reset, freely in formal and at random in simulation
  pot_idx_t        track_r;
`ifdef FORMAL
  (* anyseq *) pot_idx_t track_free;
  always_ff @(posedge clk) if (!rst_n) track_r <= track_free;
`else
  always_ff @(posedge clk) if (!rst_n) track_r <= pot_idx_t'($urandom_range(POT_ENTRIES - 1));
`endif
  assign track = track_r;

  assign opc = i_pot_opc[track];
  assign ctx = i_pot_ctx[track];
  assign owner = ctx.tid;
  assign red[0] = i_redirect_pd;
  assign red[1] = i_redirect_ex;

  // Test whether a squash of the owner removes an instance, by the rules of the redirect table:
  // a start removes every FSN in flight, and a mispredict at (f, k) every instance younger than
  // (f, k), which for an instance of O at FSN f means O's slot lies past k
  function automatic logic squashed(redirect_t redirect, fsn_t fsn, fsn_t head, fsn_t tail,
                                    slot_t slot);
    fsn_t distance;
    if (redirect.kind == REDIR_START) begin
      return fsn_t'(fsn - head) < fsn_t'(tail - head);
    end
    distance = fsn - redirect.fsn;
    if (distance == '0) begin
      return slot > redirect.slot;
    end
    return distance < fsn_t'(tail - redirect.fsn);
  endfunction

  // Keep the instances of the tracked O in a shift list, newest first
  // Squashed instances leave the list and the older ones move up, the scrub clears instances in
  // place, and a push enters at the front, in this order.
  always_comb begin
    pot_list_t kept;
    int        count;
    logic      scrub;
    logic      push;

    kept  = '0;
    count = 0;
    for (int j = 0; j < POT_INSTANCES; j++) begin
      logic drop;
      drop = 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (red[r].valid && red[r].tid == owner && red[r].kind != REDIR_REPLAY
            && shadow_r[j].valid && squashed(
                red[r], shadow_r[j].fsn, i_head_fsn[owner], i_tail_fsn[owner], pc_slot(opc)
            )) begin
          drop = 1'b1;
        end
      end
      if (!drop) begin
        kept[count] = shadow_r[j];
        count = count + 1;
      end
    end

    scrub = i_tail_fsn[owner][FSN_W-3:0] == '1;
    for (int j = 0; j < POT_INSTANCES; j++) begin
      if (scrub && kept[j].fsn[FSN_W-1:FSN_W-2] == i_tail_fsn[owner][FSN_W-1:FSN_W-2] + 2'd1) begin
        kept[j].valid = 1'b0;
      end
    end

    push = i_s2_push.valid && i_s2_push.ctx == ctx && in_block(
        opc, pc_window(i_s2_push.start_pc), pc_slot(i_s2_push.start_pc), i_s2_push.end_slot);
    shadow_nxt = push ? {kept[POT_INSTANCES-2:0], pot_inst_t'({1'b1, i_s2_push.fsn})} : kept;
  end

  // Start the list empty when the entry is allocated
  always_ff @(posedge clk) begin
    if (!rst_n || i_walk_clear || (i_pot_alloc && i_pot_alloc_idx == track)) begin
      shadow_r <= '0;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // Lemma: every valid instance of the tracked entry is the shadow's instance at its place
  logic shadow_ok;
  always_comb begin
    shadow_ok = 1'b1;
    for (int j = 0; j < POT_INSTANCES; j++) begin
      if (i_pot_valid[track] && i_pot_list[track][j].valid
          && !(shadow_r[j].valid && shadow_r[j].fsn == i_pot_list[track][j].fsn)) begin
        shadow_ok = 1'b0;
      end
    end
  end

  // Check a used result of the tracked O against the newest fetched instances, the block's own
  // instance first when O lies in the block before its jalr
  pce_s1_req_t s1_req_r;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_req_r.valid <= 1'b0;
    end else begin
      s1_req_r <= i_s1_req;
    end
  end

  logic        checked;
  dep_hash_t   jalr_hash;
  pbt_entry_t  entry;
  pbt_result_t result;
  pot_list_t   recent;
  pot_inst_t   expected;
  logic        recent_ok;
  assign checked = s1_req_r.valid && i_s2_push.valid && i_s2_push.tid == s1_req_r.tid
      && i_s2_push.end_slot == s1_req_r.jalr_slot;
  assign jalr_hash = dep_hash({pc_window(s1_req_r.start_pc), s1_req_r.jalr_slot});
  assign entry = i_pbt_entries[pbt_index(jalr_hash[PBT_IDX_W-1:0], s1_req_r.tid, i_mode)];
  assign result = o_s2_resp.lookahead ? entry.lookahead : entry.simple;
  assign recent = in_block(
      opc, pc_window(s1_req_r.start_pc), pc_slot(s1_req_r.start_pc), s1_req_r.jalr_slot
  ) ? {shadow_r[POT_INSTANCES-2:0], pot_inst_t'({1'b1, i_s2_push.fsn})} : shadow_r;
  assign expected = o_s2_resp.lookahead ? recent[1] : recent[0];
  assign recent_ok = !(checked && o_s2_resp.used && i_pot_valid[track] && result.opc == opc
      && s1_req_r.ctx == ctx) || (entry.valid && entry.ctx == ctx && ctx.tid == s1_req_r.tid
      && result.valid && expected.valid && expected.fsn == result.ofsn);

`ifdef FORMAL
  ap_shadow :
  assert property (@(posedge clk) !rst_n || shadow_ok);
  ap_recent :
  assert property (@(posedge clk) !rst_n || recent_ok);

  // Reach a use of each result of the tracked O, so that the proofs are not vacuous
  logic tracked_use;
  assign tracked_use = rst_n && checked && o_s2_resp.used && i_pot_valid[track]
      && result.opc == opc && s1_req_r.ctx == ctx;
  cp_simple :
  cover property (@(posedge clk) tracked_use && !o_s2_resp.lookahead);
  cp_lookahead :
  cover property (@(posedge clk) tracked_use && o_s2_resp.lookahead);
  cp_own :
  cover property (@(posedge clk) tracked_use && in_block(
      opc, pc_window(s1_req_r.start_pc), pc_slot(s1_req_r.start_pc), s1_req_r.jalr_slot
  ));
  cp_full :
  cover property (@(posedge clk) rst_n && i_pot_valid[track]
      && i_pot_list[track][POT_INSTANCES-1].valid);
`else
  ap_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_ok);
  ap_recent :
  assert property (@(posedge clk) disable iff (!rst_n) recent_ok);
`endif

endmodule
