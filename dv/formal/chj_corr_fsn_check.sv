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
    input pot_list_t    [POT_ENTRIES-1:0]    i_pot_list,
    input logic                              i_s2_valid,
    input tid_t                              i_s2_tid,
    input ctx_t                              i_s2_ctx,
    input pc_t                               i_s2_pc,
    input slot_t                             i_s2_jalr_slot,
    input logic                              i_s2_hit,
    input logic         [CONF_W-1:0]         i_s2_conf,
    input s2_result_t   [RESULTS-1:0]        i_s2_res,
    input pot_inst_t    [RESULTS-1:0]        i_s2_list_l0,
    input pot_inst_t    [RESULTS-1:0]        i_s2_list_l1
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

  // Compare the s2 registers, corrected for the writes of the s1 cycle, with the tables at the
  // start of s2
  function automatic logic inst_equal(pot_inst_t a, pot_inst_t b);
    return a.valid == b.valid && (!a.valid || a.fsn == b.fsn);
  endfunction

  pbt_result_t [RESULTS-1:0] ref_res;
  logic        [RESULTS-1:0] ref_found;
  pot_list_t   [RESULTS-1:0] ref_list;
  always_comb begin
    ref_res[RES_SIMPLE] = entry.simple;
    ref_res[RES_LOOKAHEAD] = entry.lookahead;
    for (int r = 0; r < RESULTS; r++) begin
      ref_found[r] = 1'b0;
      ref_list[r]  = '0;
      for (int i = 0; i < POT_ENTRIES; i++) begin
        if (i_pot_valid[i] && i_pot_opc[i] == ref_res[r].opc && i_pot_ctx[i] == s1_req_r.ctx) begin
          ref_found[r] = 1'b1;
          ref_list[r]  = i_pot_list[i];
        end
      end
    end
  end

  logic s2_req_ok;
  logic s2_hit_ok;
  logic s2_conf_ok;
  logic s2_result_ok;
  logic s2_pot_ok;
  logic s2_list_ok;
  assign s2_req_ok = i_s2_valid == s1_req_r.valid && (!s1_req_r.valid || (i_s2_tid == s1_req_r.tid
      && i_s2_ctx == s1_req_r.ctx && i_s2_pc == s1_req_r.start_pc
      && i_s2_jalr_slot == s1_req_r.jalr_slot));
  assign s2_hit_ok = !checked || i_s2_hit == entry_hit;
  assign s2_conf_ok = !(checked && entry_hit) || i_s2_conf == entry.conf;
  always_comb begin
    s2_result_ok = 1'b1;
    s2_pot_ok = 1'b1;
    s2_list_ok = 1'b1;
    for (int r = 0; r < RESULTS; r++) begin
      if (checked && entry_hit) begin
        if (i_s2_res[r].res.valid != ref_res[r].valid || (ref_res[r].valid
            && (i_s2_res[r].res.opc != ref_res[r].opc
            || i_s2_res[r].res.ofsn != ref_res[r].ofsn))) begin
          s2_result_ok = 1'b0;
        end
        if (ref_res[r].valid && i_s2_res[r].pot_hit != ref_found[r]) begin
          s2_pot_ok = 1'b0;
        end
        if (ref_res[r].valid && ref_found[r] && !(inst_equal(i_s2_list_l0[r], ref_list[r][0])
            && inst_equal(i_s2_list_l1[r], ref_list[r][1]))) begin
          s2_list_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  ap_s2_req: assert property (@(posedge clk) !rst_n || s2_req_ok);
  ap_s2_hit: assert property (@(posedge clk) !rst_n || s2_hit_ok);
  ap_s2_conf: assert property (@(posedge clk) !rst_n || s2_conf_ok);
  ap_s2_result: assert property (@(posedge clk) !rst_n || s2_result_ok);
  ap_s2_pot: assert property (@(posedge clk) !rst_n || s2_pot_ok);
  ap_s2_list: assert property (@(posedge clk) !rst_n || s2_list_ok);
  ap_pot_unique: assert property (@(posedge clk) !rst_n || pot_ok);
  ap_use: assert property (@(posedge clk) !rst_n || use_ok);
  // A proof that cuts out the PBT target arrays leaves the targets free
`ifndef CHJ_FORMAL_CUT_TARGETS
  ap_target: assert property (@(posedge clk) !rst_n || target_ok);
`endif
`else
  ap_s2_req: assert property (@(posedge clk) disable iff (!rst_n) s2_req_ok);
  ap_s2_hit: assert property (@(posedge clk) disable iff (!rst_n) s2_hit_ok);
  ap_s2_conf: assert property (@(posedge clk) disable iff (!rst_n) s2_conf_ok);
  ap_s2_result: assert property (@(posedge clk) disable iff (!rst_n) s2_result_ok);
  ap_s2_pot: assert property (@(posedge clk) disable iff (!rst_n) s2_pot_ok);
  ap_s2_list: assert property (@(posedge clk) disable iff (!rst_n) s2_list_ok);
  ap_pot_unique: assert property (@(posedge clk) disable iff (!rst_n) pot_ok);
  ap_use: assert property (@(posedge clk) disable iff (!rst_n) use_ok);
  ap_target: assert property (@(posedge clk) disable iff (!rst_n) target_ok);
`endif

endmodule
