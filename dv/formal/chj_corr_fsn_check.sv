// Correspondence FSN rule checker

module chj_corr_fsn_check
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input ctrl_t                             i_ctrl,
    input mode_e                             i_mode,
    input pce_s1_req_t                       i_s1_req,
    input pce_s2_push_t                      i_s2_push,
    input pce_s2_resp_t                      o_s2_resp,
    input pbt_entry_t   [PBT_ENTRIES-1:0]    i_pbt_entries,
    input logic         [POT_ENTRIES-1:0]    i_pot_valid,
    input pc_t          [POT_ENTRIES-1:0]    i_pot_opc,
    input ctx_t         [POT_ENTRIES-1:0]    i_pot_ctx,
    input pot_list_t    [POT_ENTRIES-1:0]    i_pot_list
);

  pce_s1_req_t s1_req_r;
  logic        checked;
  pc_t         jalr_pc;
  dep_hash_t   jalr_hash;
  pbt_entry_t  entry;
  pbt_result_t result;
  logic        entry_hit;
  logic        simple_match;
  logic        lookahead_match;
  logic        match;

  // Hold the s1 request of the block now in s2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_req_r.valid <= 1'b0;
    end else begin
      s1_req_r <= i_s1_req;
    end
  end

  // Test an instance list against the FSN of a result, after the block's own push
  function automatic logic list_match(pot_list_t list, logic own, fsn_t own_fsn, fsn_t ofsn,
                                      int place);
    pot_inst_t inst;
    if (own) begin
      inst = (place == 0) ? pot_inst_t'{valid: 1'b1, fsn: own_fsn} : list[place-1];
    end else begin
      inst = list[place];
    end
    return inst.valid && inst.fsn == ofsn;
  endfunction

  // Test a result against the POT entries of its O and the block's context
  function automatic logic result_match(pbt_result_t res, int place, ctx_t ctx, window_t window,
                                        slot_t first, slot_t last, fsn_t own_fsn,
                                        logic [POT_ENTRIES-1:0] pot_valid,
                                        pc_t [POT_ENTRIES-1:0] pot_opc,
                                        ctx_t [POT_ENTRIES-1:0] pot_ctx,
                                        pot_list_t [POT_ENTRIES-1:0] pot_list);
    logic own;
    logic found;
    own   = in_block(res.opc, window, first, last);
    found = 1'b0;
    for (int i = 0; i < POT_ENTRIES; i++) begin
      if (pot_valid[i] && pot_opc[i] == res.opc && pot_ctx[i] == ctx
          && list_match(pot_list[i], own, own_fsn, res.ofsn, place)) begin
        found = 1'b1;
      end
    end
    return res.valid && found;
  endfunction

  // Check the block in s2 that ends in its candidate jalr and is written into the FTQ
  assign checked = s1_req_r.valid && i_s2_push.valid && i_s2_push.tid == s1_req_r.tid
      && i_s2_push.end_slot == s1_req_r.jalr_slot;
  assign jalr_pc = {pc_window(s1_req_r.start_pc), s1_req_r.jalr_slot};
  assign jalr_hash = dep_hash(jalr_pc);
  assign entry = i_pbt_entries[pbt_index(jalr_hash[PBT_IDX_W-1:0], s1_req_r.tid, i_mode)];
  assign entry_hit = entry.valid && entry.tag == pbt_tag(jalr_hash) && entry.ctx == s1_req_r.ctx;
  assign simple_match = result_match(
      entry.simple, 0, s1_req_r.ctx, pc_window(s1_req_r.start_pc), pc_slot(s1_req_r.start_pc),
      s1_req_r.jalr_slot, i_s2_push.fsn, i_pot_valid, i_pot_opc, i_pot_ctx, i_pot_list);
  assign lookahead_match = i_ctrl.lookahead_en && result_match(
      entry.lookahead, 1, s1_req_r.ctx, pc_window(s1_req_r.start_pc), pc_slot(s1_req_r.start_pc),
      s1_req_r.jalr_slot, i_s2_push.fsn, i_pot_valid, i_pot_opc, i_pot_ctx, i_pot_list);
  assign result = o_s2_resp.lookahead ? entry.lookahead : entry.simple;
  assign match = entry_hit && i_ctrl.pce_en && entry.conf >= i_ctrl.conf_threshold
      && (o_s2_resp.lookahead ? lookahead_match && !simple_match : simple_match);

  logic use_ok;
  logic target_ok;
  assign use_ok = !checked || !o_s2_resp.used || match;
  assign target_ok = !checked || !o_s2_resp.used || o_s2_resp.target == result.target;

  // Keep the POT keys unique, so that each O has one instance list
  logic pot_ok;
  always_comb begin
    pot_ok = 1'b1;
    for (int i = 0; i < POT_ENTRIES; i++) begin
      for (int j = i + 1; j < POT_ENTRIES; j++) begin
        if (i_pot_valid[i] && i_pot_valid[j] && i_pot_opc[i] == i_pot_opc[j]
            && i_pot_ctx[i] == i_pot_ctx[j]) begin
          pot_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  ap_pot_unique: assert property (@(posedge clk) !rst_n || pot_ok);
  ap_use: assert property (@(posedge clk) !rst_n || use_ok);
  // A proof that cuts out the PBT target arrays leaves the targets free
`ifndef CHJ_FORMAL_CUT_TARGETS
  ap_target: assert property (@(posedge clk) !rst_n || target_ok);
`endif
`else
  ap_pot_unique: assert property (@(posedge clk) disable iff (!rst_n) pot_ok);
  ap_use: assert property (@(posedge clk) disable iff (!rst_n) use_ok);
  ap_target: assert property (@(posedge clk) disable iff (!rst_n) target_ok);
`endif

endmodule
