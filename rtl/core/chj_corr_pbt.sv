// Prediction buffering table

module chj_corr_pbt
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  mode_e                            i_mode,
    input  corr_squash_t  [ NUM_THREADS-1:0] i_squash,
    input  corr_scrub_t   [ NUM_THREADS-1:0] i_scrub,
    input  logic                             i_walk_clear,
    input  flop_clear_t   [ NUM_THREADS-1:0] i_flop_clear,
    input  pce_complete_t                    i_complete,
    input  pbt_conf_upd_t [RETIRE_LANES-1:0] i_conf_upd,
    input  pce_s1_req_t                      i_s1_req,
    output pbt_idx_t                         o_s1_idx,
    output logic                             o_s1_hit,
    output logic          [      CONF_W-1:0] o_s1_conf,
    output pbt_result_t   [     RESULTS-1:0] o_s1_res,
    output logic          [     RESULTS-1:0] o_s1_comp,
    output pc_t           [     RESULTS-1:0] o_s2_target,
    output pbt_entry_t    [ PBT_ENTRIES-1:0] o_entries
);

  localparam logic [CONF_W-1:0] CONF_MAX = '1;

  // Result fields held in flops, all but the target
  typedef struct packed {
    logic valid;
    pc_t  opc;
    fsn_t ofsn;
  } result_key_t;

  // Entry fields held in flops
  typedef struct packed {
    logic                 valid;
    logic [PBT_TAG_W-1:0] tag;
    ctx_t                 ctx;
    logic [CONF_W-1:0]    conf;
    result_key_t          simple;
    result_key_t          lookahead;
  } entry_key_t;

  function automatic pbt_result_t key_result(result_key_t key, pc_t target);
    return '{valid: key.valid, target: target, opc: key.opc, ofsn: key.ofsn};
  endfunction

  entry_key_t  [PBT_ENTRIES-1:0]              pbt_r;
  logic        [PBT_ENTRIES-1:0]              pbt_clear;
  logic        [PBT_ENTRIES-1:0][RESULTS-1:0] pbt_mid_valid;
  logic        [PBT_ENTRIES-1:0][ CONF_W-1:0] pbt_mid_conf;
  entry_key_t  [PBT_ENTRIES-1:0]              pbt_nxt;

  // Target arrays, one per result
  logic        [    RESULTS-1:0]              target_we;
  pc_t         [    RESULTS-1:0]              target_rdata;
  logic        [    RESULTS-1:0]              forward_r;
  pc_t         [    RESULTS-1:0]              forward_target_r;

  // Completion
  logic                                       comp_valid;
  pbt_idx_t                                   comp_idx;
  logic        [  PBT_TAG_W-1:0]              comp_tag;
  logic                                       comp_reset;
  pbt_result_t                                comp_res;

  // Stage s1
  pc_t                                        s1_jalr_pc;
  dep_hash_t                                  s1_hash;
  pbt_idx_t                                   s1_idx;
  logic        [  PBT_TAG_W-1:0]              s1_tag;
  entry_key_t                                 s1_entry;
  logic                                       s1_comp_to_idx;

  // Find the entries that a flop clear removes
  // The writes of the same cycle (completion, confidence) land after the clear.
  always_comb begin
    pbt_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flop_clear[t].valid) begin
        for (int e = 0; e < PBT_ENTRIES; e++) begin
          pbt_clear[e] = pbt_clear[e] ||
              sel_match(i_flop_clear[t].sel, pbt_r[e].valid, pbt_r[e].ctx);
        end
      end
    end
  end

  // Locate the completion's entry
  assign comp_valid = i_complete.valid && !i_walk_clear;
  assign comp_idx = pbt_index(i_complete.jalr_hash[PBT_IDX_W-1:0], i_complete.ctx.tid, i_mode);
  assign comp_tag = pbt_tag(i_complete.jalr_hash);
  assign comp_reset = !pbt_r[comp_idx].valid || pbt_clear[comp_idx] || pbt_r[comp_idx].tag != comp_tag
      || pbt_r[comp_idx].ctx != i_complete.ctx;

  always_comb begin
    comp_res = i_complete.result;
    comp_res.valid = 1'b1;
  end

  // Invalidate results, update confidence and write the completion
  always_comb begin
    for (int e = 0; e < PBT_ENTRIES; e++) begin
      tid_t                    owner;
      entry_key_t              entry;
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
        at_base = slot_squashed(
          pc_slot(
            res_opc
          ),
          i_squash[owner].start,
          i_squash[owner].replay,
          i_squash[owner].slot,
          i_squash[owner].span
        );
        kill = (i_squash[owner].valid && fsn_squashed(
          res_fsn,
          i_squash[owner].base,
          i_squash[owner].base_hi_next,
          i_squash[owner].span[FSN_LOW_W-1:0],
          at_base
        )) || (i_scrub[owner].valid && res_fsn[FSN_W-1:FSN_W-2] == i_scrub[owner].quarter);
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
      // Its target goes to the target arrays.
      if (comp_valid && comp_idx == pbt_idx_t'(e)) begin
        if (comp_reset) begin
          entry = '0;
          entry.valid = 1'b1;
          entry.tag = comp_tag;
          entry.ctx = i_complete.ctx;
        end
        if (i_complete.lookahead) begin
          entry.lookahead = '{valid: 1'b1, opc: comp_res.opc, ofsn: comp_res.ofsn};
        end else begin
          entry.simple = '{valid: 1'b1, opc: comp_res.opc, ofsn: comp_res.ofsn};
        end
      end
      pbt_nxt[e] = entry;
    end
  end

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n || i_walk_clear) begin
      pbt_r <= '0;
    end else begin
      pbt_r <= pbt_nxt;
    end
  end

  // Read the entry of the s1 candidate jalr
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

  // Give the entry as it stands at the end of the s1 cycle
  // A completion in this cycle replaces its result, and its reset leaves the other invalid.
  always_comb begin
    if (s1_comp_to_idx) begin
      o_s1_hit = comp_tag == s1_tag && i_complete.ctx == i_s1_req.ctx;
    end else begin
      o_s1_hit = s1_entry.valid && s1_entry.tag == s1_tag && s1_entry.ctx == i_s1_req.ctx;
    end
    o_s1_conf = (s1_comp_to_idx && comp_reset) ? '0 : s1_entry.conf;
    for (int r = 0; r < RESULTS; r++) begin
      o_s1_comp[r] = s1_comp_to_idx && i_complete.lookahead == (r == RES_LOOKAHEAD);
      o_s1_res[r]  = key_result((r == RES_SIMPLE) ? s1_entry.simple : s1_entry.lookahead, '0);
      if (o_s1_comp[r]) begin
        o_s1_res[r] = comp_res;
      end else if (s1_comp_to_idx && comp_reset) begin
        o_s1_res[r].valid = 1'b0;
      end
      o_s1_res[r].target = '0;
    end
  end

  // Write each completion's target and read both targets of the s1 candidate
  // The arrays hold no valid bit, so a target is used only with its result valid in the flops.
  for (genvar r = 0; r < RESULTS; r++) begin : g_target
    assign target_we[r] = comp_valid && i_complete.lookahead == (r == RES_LOOKAHEAD);

    chj_ram_1r1w #(
        .DEPTH(PBT_ENTRIES),
        .WIDTH(PC_W)
    ) u_target_ram (
        .clk    (clk),
        .i_re   (i_s1_req.valid),
        .i_raddr(s1_idx),
        .o_rdata(target_rdata[r]),
        .i_we   (target_we[r]),
        .i_waddr(comp_idx),
        .i_wdata(i_complete.result.target)
    );
  end

  // Forward a completion to the s1 entry into s2
  // The array returns the old target when a completion writes the row that s1 reads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forward_r <= '0;
    end else begin
      forward_r <= o_s1_comp;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RESULTS; r++) begin
      if (o_s1_comp[r]) begin
        forward_target_r[r] <= i_complete.result.target;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      o_s2_target[r] = forward_r[r] ? forward_target_r[r] : target_rdata[r];
    end
  end

  assign o_s1_idx = s1_idx;

  // Assertions

  // Give the entries with their targets to the checks of the s2 block
  // Simulation keeps a copy of the targets in flops, written apart from the arrays.
`ifndef SYNTHESIS
  pc_t      [PBT_ENTRIES-1:0][RESULTS-1:0] shadow_target_r;
  logic                                    s2_check_r;
  pbt_idx_t                                s2_idx_r;
  logic     [    RESULTS-1:0]              s2_valid_r;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RESULTS; r++) begin
      if (target_we[r]) begin
        shadow_target_r[comp_idx][r] <= i_complete.result.target;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < PBT_ENTRIES; e++) begin
      o_entries[e].valid = pbt_r[e].valid;
      o_entries[e].tag = pbt_r[e].tag;
      o_entries[e].ctx = pbt_r[e].ctx;
      o_entries[e].conf = pbt_r[e].conf;
      o_entries[e].simple = key_result(pbt_r[e].simple, shadow_target_r[e][RES_SIMPLE]);
      o_entries[e].lookahead = key_result(pbt_r[e].lookahead, shadow_target_r[e][RES_LOOKAHEAD]);
    end
  end

  // A target read for s2 equals the copy when its result is valid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_check_r <= 1'b0;
    end else begin
      s2_check_r <= i_s1_req.valid;
    end
    s2_idx_r <= s1_idx;
    for (int r = 0; r < RESULTS; r++) begin
      s2_valid_r[r] <= o_s1_res[r].valid;
    end
  end

  for (genvar r = 0; r < RESULTS; r++) begin : g_target_check
    a_target_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(s2_check_r && s2_valid_r[r]) || o_s2_target[r] == shadow_target_r[s2_idx_r][r]);
  end
`else
  assign o_entries = '0;
`endif

  // Partitioned mode: completions and lookups stay in the owner's half
  a_part_pbt_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && comp_valid) || comp_idx[PBT_IDX_W-1] == i_complete.ctx.tid);
  a_part_lookup_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && i_s1_req.valid) || s1_idx[PBT_IDX_W-1] == i_s1_req.tid);

  // A flop clear leaves no matching entry
`ifndef SYNTHESIS
  logic [PBT_ENTRIES-1:0] clear_valid;
  ctx_t [PBT_ENTRIES-1:0] clear_ctx;

  always_comb begin
    for (int e = 0; e < PBT_ENTRIES; e++) begin
      clear_valid[e] = pbt_r[e].valid;
      clear_ctx[e]   = pbt_r[e].ctx;
    end
  end

  chj_clear_check #(
      .ENTRIES(PBT_ENTRIES),
      .WRITES (1)
  ) u_clear_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flop_clear(i_flop_clear),
      .i_write     (comp_valid),
      .i_write_ctx (i_complete.ctx),
      .i_valid     (clear_valid),
      .i_ctx       (clear_ctx)
  );
`endif

endmodule
