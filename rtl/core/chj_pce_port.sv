// Pre-computation address generators and request port

module chj_pce_port
  import chj_bpu_pkg::*;
  import chj_pce_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            i_part,
    input  tid_t                            i_cycle_tid,
    input  logic       [   NUM_THREADS-1:0] i_walk_hold,
    input  chain_t     [        CHAINS-1:0] i_chain,
    input  logic       [        CHAINS-1:0] i_chain_owner,
    input  logic       [        CHAINS-1:0] i_abort_hit,
    input  logic       [        CHAINS-1:0] i_withdraw,
    input  logic                            i_rsp_step,
    input  logic                            i_rsp_owner,
    input  chain_idx_t                      i_rsp_idx,
    input  xlen_t                           i_rsp_data,
    output logic       [PCE_CANDIDATES-1:0] o_gen_grant,
    output pcl_cnt_t   [   NUM_THREADS-1:0] o_queue_cnt,
    output logic                            o_transfer,
    output chain_idx_t                      o_transfer_idx,
    output logic                            o_pcl_req_valid,
    input  logic                            i_pcl_req_ready,
    output pcl_req_t                        o_pcl_req
);

  pcl_req_t    [    NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0] queue_r;
  pcl_req_t    [    NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0] queue_nxt;
  pcl_cnt_t    [    NUM_THREADS-1:0]                      queue_cnt_r;
  pcl_cnt_t    [    NUM_THREADS-1:0]                      queue_cnt_nxt;
  // older_r[a][b]: entry a of thread 0 was pushed before entry b of thread 1
  logic        [PCL_QUEUE_DEPTH-1:0][PCL_QUEUE_DEPTH-1:0] older_r;
  logic        [PCL_QUEUE_DEPTH-1:0][PCL_QUEUE_DEPTH-1:0] older_nxt;
  logic                                                   pres_valid_r;
  logic                                                   pres_valid_nxt;
  pcl_req_t                                               pres_r;
  pcl_req_t                                               pres_nxt;
  tid_t                                                   pres_tid;

  tid_t                                                   rsp_tid;
  // The request names a doubleword, so the low three bits of the sum are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  xlen_t                                                  rsp_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  dword_addr_t                                            rsp_addr;
  xlen_t       [         CHAINS-1:0]                      chain_sum;
  logic        [ PCE_CANDIDATES-1:0]                      gen_want;
  logic        [      ADDR_GENS-1:0]                      gen_valid;
  logic        [      ADDR_GENS-1:0][     PCE_CAND_W-1:0] gen_cand;
  pcl_req_t    [      ADDR_GENS-1:0]                      gen_req;
  logic        [      ADDR_GENS-1:0]                      gen_push;

  assign rsp_tid  = i_chain[i_rsp_idx].tid;

  // Form every candidate address from flops
  // Each chain adds its own offset so that the 64-bit add runs in parallel with the grant
  // instead of behind it. The two generators then only select finished sums.
  assign rsp_sum  = i_rsp_data + sext_offset(i_chain[i_rsp_idx].next.offset);
  assign rsp_addr = rsp_sum[XLEN-1:3];
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_sum[i] = i_chain[i].value + sext_stride(i_chain[i].offset);
    end
  end

  // Grant the address generators
  // The grants are formed for both ownership rules from flops, and the mode picks one of them
  // at the end, because the mode input arrives late at the unit's edge.
  typedef struct packed {
    logic [PCE_CANDIDATES-1:0]            grant;
    logic [ADDR_GENS-1:0]                 valid;
    logic [ADDR_GENS-1:0][PCE_CAND_W-1:0] cand;
  } gen_pick_t;

  function automatic gen_pick_t pick_gens(logic [PCE_CANDIDATES-1:0] want,
                                          tid_t [PCE_CANDIDATES-1:0] tid,
                                          pcl_cnt_t [NUM_THREADS-1:0] queue_cnt);
    gen_pick_t                        pick;
    logic      [NUM_THREADS-1:0][1:0] pushes;
    logic      [            1:0]      used;
    pick   = '0;
    pushes = '0;
    used   = '0;
    for (int c = 0; c < PCE_CANDIDATES; c++) begin
      if (want[c] && used < 2'(ADDR_GENS)
          && 32'(pushes[tid[c]]) + 32'(queue_cnt[tid[c]]) < PCL_QUEUE_DEPTH) begin
        pick.grant[c] = 1'b1;
        pick.valid[used[0]] = 1'b1;
        pick.cand[used[0]] = PCE_CAND_W'(c);
        pushes[tid[c]] = pushes[tid[c]] + 2'd1;
        used = used + 2'd1;
      end
    end
    return pick;
  endfunction

  always_comb begin
    logic      [PCE_CANDIDATES-1:0] want_own;
    tid_t      [PCE_CANDIDATES-1:0] cand_tid;
    gen_pick_t                      pick_all;
    gen_pick_t                      pick_own;
    gen_want = '0;
    want_own = '0;
    gen_want[0] = i_rsp_step;
    want_own[0] = i_rsp_step && rsp_tid == i_cycle_tid;
    cand_tid[0] = rsp_tid;
    for (int i = 0; i < CHAINS; i++) begin
      gen_want[i+1] = i_chain[i].valid && !i_chain[i].aborted && i_chain[i].state == ST_LOAD;
      want_own[i+1] = gen_want[i+1] && i_chain[i].tid == i_cycle_tid;
      cand_tid[i+1] = i_chain[i].tid;
    end
    pick_all = pick_gens(gen_want, cand_tid, queue_cnt_r);
    pick_own = pick_gens(want_own, cand_tid, queue_cnt_r);
    o_gen_grant = i_part ? pick_own.grant : pick_all.grant;
    gen_valid = i_part ? pick_own.valid : pick_all.valid;
    gen_cand = i_part ? pick_own.cand : pick_all.cand;
  end

  // Build the generator requests
  always_comb begin
    chain_idx_t  idx;
    dword_addr_t addr;
    for (int g = 0; g < ADDR_GENS; g++) begin
      idx = gen_cand[g] == '0 ? i_rsp_idx : chain_idx_t'(gen_cand[g] - 1'b1);
      addr = gen_cand[g] == '0 ? rsp_addr : chain_sum[idx][XLEN-1:3];
      gen_req[g].tag = {1'b0, idx};
      gen_req[g].tid = i_chain[idx].tid;
      gen_req[g].priv = i_chain[idx].ctx.priv;
      gen_req[g].asid = i_chain[idx].asid;
      gen_req[g].addr = addr;
      gen_push[g] = gen_valid[g] && !i_abort_hit[idx];
    end
  end

  assign o_transfer = pres_valid_r && i_pcl_req_ready;
  assign o_transfer_idx = pres_valid_r ? pres_r.tag[CHAIN_IDX_W-1:0] : '0;

  // Next state of the request queues and the presented request
  always_comb begin
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0]                              keep;
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0]                              is_new;
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0][$clog2(PCL_QUEUE_DEPTH)-1:0] from;
    pcl_cnt_t                                                                     count;
    tid_t                                                                         pop_tid;

    queue_nxt = queue_r;
    older_nxt = '0;
    is_new = '0;
    from = '0;
    pop_tid = pres_r.tid;

    for (int t = 0; t < NUM_THREADS; t++) begin
      // Drop the transferred head and withdrawn requests
      for (int p = 0; p < PCL_QUEUE_DEPTH; p++) begin
        keep[t][p] = queue_cnt_r[t] > pcl_cnt_t'(p)
            && !(o_transfer && p == 0 && pop_tid == tid_t'(t))
            && !i_withdraw[queue_r[t][p].tag[CHAIN_IDX_W-1:0]];
      end
      count = '0;
      for (int p = 0; p < PCL_QUEUE_DEPTH; p++) begin
        if (keep[t][p]) begin
          queue_nxt[t][count[0]] = queue_r[t][p];
          from[t][count[0]] = ($clog2(PCL_QUEUE_DEPTH))'(p);
          count = count + 1'b1;
        end
      end

      // Append the pushes in grant order
      for (int g = 0; g < ADDR_GENS; g++) begin
        if (gen_push[g] && gen_req[g].tid == tid_t'(t)) begin
          queue_nxt[t][count[0]] = gen_req[g];
          is_new[t][count[0]] = 1'b1;
          count = count + 1'b1;
        end
      end
      queue_cnt_nxt[t] = count;
    end

    // Order thread 0 entries against thread 1 entries
    // Pushes of one cycle are younger than every kept entry, and thread 0 wins a tie.
    for (int a = 0; a < PCL_QUEUE_DEPTH; a++) begin
      for (int b = 0; b < PCL_QUEUE_DEPTH; b++) begin
        if (!is_new[0][a] && !is_new[1][b]) begin
          older_nxt[a][b] = older_r[from[0][a]][from[1][b]];
        end else if (!is_new[0][a]) begin
          older_nxt[a][b] = 1'b1;
        end else if (!is_new[1][b]) begin
          older_nxt[a][b] = 1'b0;
        end else begin
          older_nxt[a][b] = 1'b1;
        end
      end
    end

    // Present the oldest request, or in partitioned mode that of the next cycle's owner
    if (i_part) begin
      pres_tid = ~i_cycle_tid;
      pres_valid_nxt = queue_cnt_nxt[pres_tid] != '0;
    end else begin
      pres_tid = (queue_cnt_nxt[0] != '0 && (queue_cnt_nxt[1] == '0 || older_nxt[0][0]))
          ? tid_t'(0) : tid_t'(1);
      pres_valid_nxt = queue_cnt_nxt[0] != '0 || queue_cnt_nxt[1] != '0;
    end
    pres_nxt = queue_nxt[pres_tid][0];
  end

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_cnt_r  <= '0;
      older_r      <= '0;
      pres_valid_r <= 1'b0;
    end else begin
      queue_cnt_r  <= queue_cnt_nxt;
      older_r      <= older_nxt;
      pres_valid_r <= pres_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    queue_r <= queue_nxt;
    pres_r  <= pres_nxt;
  end

  // Outputs
  // Hold the port quiet in reset, because the register only clears at the first reset edge. The
  // payload and the queue carry no reset, so an idle port drives zeros rather than unknown bits.
  assign o_pcl_req_valid = rst_n && pres_valid_r;
  assign o_pcl_req = pres_valid_r ? pres_r : '0;
  assign o_queue_cnt = queue_cnt_r;

  // Assertion helpers
  logic     [CHAINS-1:0] chain_queued;
  logic                  held_part_r;
  logic                  held_part2_r;
  pcl_req_t              held_req_r;
  pcl_req_t              held_req2_r;

  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_queued[i] = i_chain[i].valid && i_chain[i].state == ST_QUEUED;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_part_r  <= 1'b0;
      held_part2_r <= 1'b0;
    end else begin
      held_part_r  <= i_part && o_pcl_req_valid && !i_pcl_req_ready && !i_withdraw[o_transfer_idx];
      held_part2_r <= held_part_r && i_part && !i_withdraw[held_req_r.tag[CHAIN_IDX_W-1:0]];
    end
    held_req_r  <= o_pcl_req;
    held_req2_r <= held_req_r;
  end

  // Assertions
  // verilog_format: off
  a_tag_below_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_pcl_req_valid -> !o_pcl_req.tag[PCL_TAG_W-1]);
  a_one_outstanding_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_transfer -> i_chain[o_transfer_idx].valid && i_chain[o_transfer_idx].state == ST_QUEUED);
  a_queued_matches_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'($countones(chain_queued)) == 32'(queue_cnt_r[0]) + 32'(queue_cnt_r[1]));
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_part && o_pcl_req_valid && !i_pcl_req_ready && !i_withdraw[o_transfer_idx]
      |=> i_part || (o_pcl_req_valid && o_pcl_req == $past(o_pcl_req)));
  a_request_held_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held_part2_r || (o_pcl_req_valid && o_pcl_req == held_req2_r));
  a_presented_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_part || (pres_valid_r == (queue_cnt_r[0] != '0 || queue_cnt_r[1] != '0)
      && (!pres_valid_r || pres_r == ((queue_cnt_r[0] != '0
          && (queue_cnt_r[1] == '0 || older_r[0][0])) ? queue_r[0][0] : queue_r[1][0]))));
  a_presented_is_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_part || (pres_valid_r == (queue_cnt_r[i_cycle_tid] != '0)
      && (!pres_valid_r || pres_r == queue_r[i_cycle_tid][0])));
  a_part_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_part && o_pcl_req_valid) || o_pcl_req.tid == i_cycle_tid);
  a_part_generators_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_part || ((o_gen_grant[CHAINS:1] & ~i_chain_owner) == '0
      && !(o_gen_grant[0] && !i_rsp_owner)));
  a_held_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(gen_push[0] && i_walk_hold[gen_req[0].tid]) && !(gen_push[1] && i_walk_hold[gen_req[1].tid]));
  a_two_generators :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(o_gen_grant) <= ADDR_GENS);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_cnt_r[0]) <= PCL_QUEUE_DEPTH && 32'(queue_cnt_r[1]) <= PCL_QUEUE_DEPTH);
  // verilog_format: on

endmodule
