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
    input  logic       [        CHAINS-1:0] i_abort_hit,
    input  logic       [        CHAINS-1:0] i_withdraw,
    input  logic                            i_rsp_step,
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
  tid_t                                                   pres_tid_r;
  tid_t                                                   pres_tid_nxt;
  pcl_req_t                                               pres;

  tid_t                                                   rsp_tid;
  dword_addr_t                                            rsp_addr;
  xlen_t       [         CHAINS-1:0]                      chain_sum;
  logic        [ PCE_CANDIDATES-1:0]                      gen_want;
  cand_vec_t   [      ADDR_GENS-1:0]                      gen_sel;
  pcl_req_t    [ PCE_CANDIDATES-1:0]                      cand_req;
  cand_vec_t                                              cand_abort;
  cand_vec_t   [    NUM_THREADS-1:0]                      cand_thread;
  pcl_req_t    [      ADDR_GENS-1:0]                      gen_req;
  logic        [      ADDR_GENS-1:0]                      gen_push;
  logic        [    NUM_THREADS-1:0][      ADDR_GENS-1:0] thread_push;

  if (ADDR_GENS != 2 || PCL_QUEUE_DEPTH != 2) begin : g_size_check
    $error("chj_pce_port is written for two address generators and two queue entries");
  end

  assign rsp_tid = i_chain[i_rsp_idx].tid;

  // Form every candidate address from flops
  // Each chain adds its own offset so that the 64-bit add runs in parallel with the grant
  // instead of behind it. The two generators then only select finished sums.
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_sum[i] = i_chain[i].value + sext_stride(i_chain[i].offset);
    end
  end

  // Add the response's link offset
  // The offset is picked by the response index, so only its 12 bits are added behind the pick.
  // The upper part of the value is incremented and decremented beforehand, and the carry and the
  // sign of the offset choose one of the three.
  always_comb begin
    logic [     DEP_OFFSET_W-1:0] offset;
    logic [       DEP_OFFSET_W:0] low;
    logic [XLEN-DEP_OFFSET_W-1:0] high;
    offset = i_chain[i_rsp_idx].next.offset;
    low = {1'b0, i_rsp_data[DEP_OFFSET_W-1:0]} + {1'b0, offset};
    high = i_rsp_data[XLEN-1:DEP_OFFSET_W];
    if (low[DEP_OFFSET_W] && !offset[DEP_OFFSET_W-1]) begin
      high = high + 1'b1;
    end else if (!low[DEP_OFFSET_W] && offset[DEP_OFFSET_W-1]) begin
      high = high - 1'b1;
    end
    rsp_addr = {high, low[DEP_OFFSET_W-1:3]};
  end

  // Grant the address generators
  // A candidate is granted when it is among the first two of the candidates that fit in their
  // thread's queue, and it fits when fewer earlier candidates of its thread want a load than the
  // queue has free entries. Every test is a flat OR over the earlier candidates, so the grant
  // does not ripple through the candidates. In partitioned mode only the candidates of the
  // cycle's owner want a generator.
  function automatic cand_vec_t gen_pick(cand_vec_t want, cand_vec_t [NUM_THREADS-1:0] thread,
                                         pcl_cnt_t [NUM_THREADS-1:0] queue_cnt, int gen);
    cand_vec_t fits;
    cand_vec_t fits_one;
    cand_vec_t fits_two;
    cand_vec_t own;
    cand_vec_t own_one;
    cand_vec_t own_two;
    fits = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      own = want & thread[t];
      own_one = before_one(own);
      own_two = before_two(own);
      if (queue_cnt[t] == '0) begin
        fits = fits | (own & ~own_two);
      end else if (queue_cnt[t] == pcl_cnt_t'(1)) begin
        fits = fits | (own & ~own_one);
      end
    end
    fits_one = before_one(fits);
    fits_two = before_two(fits);
    return gen == 0 ? fits & ~fits_one : fits & fits_one & ~fits_two;
  endfunction

  always_comb begin
    cand_vec_t want_mode;
    gen_want[0]   = i_rsp_step;
    cand_abort[0] = i_abort_hit[i_rsp_idx];
    for (int t = 0; t < NUM_THREADS; t++) begin
      cand_thread[t][0] = rsp_tid == tid_t'(t);
    end
    for (int i = 0; i < CHAINS; i++) begin
      gen_want[i+1]   = i_chain[i].valid && !i_chain[i].aborted && i_chain[i].state == ST_LOAD;
      cand_abort[i+1] = i_abort_hit[i];
      for (int t = 0; t < NUM_THREADS; t++) begin
        cand_thread[t][i+1] = i_chain[i].tid == tid_t'(t);
      end
    end
    want_mode = i_part ? gen_want & cand_thread[i_cycle_tid] : gen_want;
    for (int g = 0; g < ADDR_GENS; g++) begin
      gen_sel[g] = gen_pick(want_mode, cand_thread, queue_cnt_r, g);
    end
    o_gen_grant = gen_sel[0] | gen_sel[1];
  end

  // Build the generator requests
  // A granted candidate whose chain is aborted in this cycle keeps its generator but is not
  // pushed.
  always_comb begin
    cand_req[0].tag  = {1'b0, i_rsp_idx};
    cand_req[0].tid  = rsp_tid;
    cand_req[0].priv = i_chain[i_rsp_idx].ctx.priv;
    cand_req[0].asid = i_chain[i_rsp_idx].asid;
    cand_req[0].addr = rsp_addr;
    for (int i = 0; i < CHAINS; i++) begin
      cand_req[i+1].tag  = {1'b0, chain_idx_t'(i)};
      cand_req[i+1].tid  = i_chain[i].tid;
      cand_req[i+1].priv = i_chain[i].ctx.priv;
      cand_req[i+1].asid = i_chain[i].asid;
      cand_req[i+1].addr = chain_sum[i][XLEN-1:3];
    end
    for (int g = 0; g < ADDR_GENS; g++) begin
      gen_req[g] = '0;
      for (int c = 0; c < PCE_CANDIDATES; c++) begin
        if (gen_sel[g][c]) begin
          gen_req[g] = gen_req[g] | cand_req[c];
        end
      end
      gen_push[g] = (gen_sel[g] & ~cand_abort) != '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        thread_push[t][g] = (gen_sel[g] & ~cand_abort & cand_thread[t]) != '0;
      end
    end
  end

  // Present the head of the chosen queue
  assign pres = queue_r[pres_tid_r][0];
  assign o_transfer = pres_valid_r && i_pcl_req_ready;
  assign o_transfer_idx = pres_valid_r ? pres.tag[CHAIN_IDX_W-1:0] : '0;

  // Next state of the request queues and the presented request
  // The kept entries move to the front and the pushes of the thread follow in grant order. The
  // slot muxes are written out for two entries, so that the pushes select late.
  always_comb begin
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0] keep;
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0] is_new;
    logic     [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0] from;
    pcl_req_t                                        first_push;

    queue_nxt = queue_r;
    older_nxt = '0;

    for (int t = 0; t < NUM_THREADS; t++) begin
      // Drop the transferred head and withdrawn requests
      for (int p = 0; p < PCL_QUEUE_DEPTH; p++) begin
        keep[t][p] = queue_cnt_r[t] > pcl_cnt_t'(p)
            && !(o_transfer && p == 0 && pres_tid_r == tid_t'(t))
            && !i_withdraw[queue_r[t][p].tag[CHAIN_IDX_W-1:0]];
      end

      // Append the pushes in grant order
      first_push = thread_push[t][0] ? gen_req[0] : gen_req[1];
      if (keep[t][0]) begin
        queue_nxt[t][0] = queue_r[t][0];
      end else if (keep[t][1]) begin
        queue_nxt[t][0] = queue_r[t][1];
      end else if (thread_push[t] != '0) begin
        queue_nxt[t][0] = first_push;
      end
      if (keep[t][0] && keep[t][1]) begin
        queue_nxt[t][1] = queue_r[t][1];
      end else if (keep[t][0] || keep[t][1]) begin
        if (thread_push[t] != '0) begin
          queue_nxt[t][1] = first_push;
        end
      end else if (thread_push[t] == '1) begin
        queue_nxt[t][1] = gen_req[1];
      end
      queue_cnt_nxt[t] = pcl_cnt_t'(keep[t][0]) + pcl_cnt_t'(keep[t][1])
          + pcl_cnt_t'(thread_push[t][0]) + pcl_cnt_t'(thread_push[t][1]);

      is_new[t][0] = !keep[t][0] && !keep[t][1];
      is_new[t][1] = !(keep[t][0] && keep[t][1]);
      from[t][0] = !keep[t][0];
      from[t][1] = 1'b1;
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

    // Choose the queue presented next, or in partitioned mode that of the next cycle's owner
    if (i_part) begin
      pres_tid_nxt   = ~i_cycle_tid;
      pres_valid_nxt = queue_cnt_nxt[pres_tid_nxt] != '0;
    end else begin
      pres_tid_nxt = (queue_cnt_nxt[0] != '0 && (queue_cnt_nxt[1] == '0 || older_nxt[0][0]))
          ? tid_t'(0) : tid_t'(1);
      pres_valid_nxt = queue_cnt_nxt[0] != '0 || queue_cnt_nxt[1] != '0;
    end
  end

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_cnt_r  <= '0;
      older_r      <= '0;
      pres_valid_r <= 1'b0;
      pres_tid_r   <= '0;
    end else begin
      queue_cnt_r  <= queue_cnt_nxt;
      older_r      <= older_nxt;
      pres_valid_r <= pres_valid_nxt;
      pres_tid_r   <= pres_tid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    queue_r <= queue_nxt;
  end

  // Outputs
  // Hold the port quiet in reset, because the register only clears at the first reset edge. The
  // payload and the queue carry no reset, so an idle port drives zeros rather than unknown bits.
  assign o_pcl_req_valid = rst_n && pres_valid_r;
  assign o_pcl_req = pres_valid_r ? pres : '0;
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

  // Candidates of the thread that owns the cycle
  cand_vec_t cand_own;

  always_comb begin
    cand_own[0] = i_chain[i_rsp_idx].tid == i_cycle_tid;
    for (int i = 0; i < CHAINS; i++) begin
      cand_own[i+1] = i_chain[i].tid == i_cycle_tid;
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
      && (!pres_valid_r || pres == ((queue_cnt_r[0] != '0
          && (queue_cnt_r[1] == '0 || older_r[0][0])) ? queue_r[0][0] : queue_r[1][0]))));
  a_presented_is_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_part || (pres_valid_r == (queue_cnt_r[i_cycle_tid] != '0)
      && (!pres_valid_r || pres == queue_r[i_cycle_tid][0])));
  a_part_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_part && o_pcl_req_valid) || o_pcl_req.tid == i_cycle_tid);
  a_part_generators_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_part || (o_gen_grant & ~cand_own) == '0);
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
