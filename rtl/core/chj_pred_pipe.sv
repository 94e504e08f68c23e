// Prediction pipeline

module chj_pred_pipe
  import chj_bpu_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  mode_e                               i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Write slots belong to the training unit and are not seen here.
    input  slot_grant_t                         i_grant,
    // Only the fields that move the thread PC are used.
    input  redirect_t                           i_redirect_pd,
    input  redirect_t                           i_redirect_ex,
    // verilator lint_on UNUSEDSIGNAL
    input  ctx_t         [NUM_THREADS-1:0]      i_thread_ctx,
    input  epoch_t       [NUM_THREADS-1:0]      i_epoch,
    // verilator lint_off UNUSEDSIGNAL
    // The walk is only checked, because the arbiter grants nothing while it runs.
    input  walk_t                               i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  fsn_t         [NUM_THREADS-1:0]      i_tail_fsn,
    output pc_t          [NUM_THREADS-1:0]      o_l0_lookup_pc,
    input  l0_resp_t     [NUM_THREADS-1:0]      i_l0_resp,
    output l0_wr_t                              o_l0_wr,
    output pred_req_t                           o_pred_req,
    input  btb_resp_t                           i_btb_resp,
    input  bim_resp_t                           i_bim_resp,
    input  tage_resp_t                          i_tage_resp,
    input  ittage_resp_t                        i_ittage_resp,
    // History state and updates
    input  hist_ckpt_t   [NUM_THREADS-1:0]      i_hist,
    output logic                                o_hist_s0_valid,
    output tid_t                                o_hist_s0_tid,
    output block_pred_t                         o_hist_s0_pred,
    output logic                                o_hist_override_valid,
    output tid_t                                o_hist_override_tid,
    output hist_ckpt_t                          o_hist_override_ckpt,
    output block_pred_t                         o_hist_override_pred,
    // Return stack in s2
    output logic                                o_ras_valid,
    output tid_t                                o_ras_tid,
    output ctx_t                                o_ras_ctx,
    output window_t                             o_ras_window,
    output block_pred_t                         o_ras_pred,
    input  ras_pred_t                           i_ras_pred,
    input  ras_ckpt_t    [NUM_THREADS-1:0]      i_ras_ckpt,
    // Correspondence unit
    output pce_s1_req_t                         o_pce_s1_req,
    input  pce_s2_resp_t                        i_pce_s2_resp,
    input  pc_t          [            1:0]      i_pce_s2_targets,
    output pce_s2_push_t                        o_pce_s2_push,
    output logic                                o_s2_wait,
    input  logic         [NUM_THREADS-1:0]      i_nowait,
    output ftq_wr_t                             o_ftq_wr,
    output logic         [NUM_THREADS-1:0]      o_started,
    output logic         [NUM_THREADS-1:0]      o_recovering,
    output logic         [NUM_THREADS-1:0][1:0] o_inflight,
    output events_t      [NUM_THREADS-1:0]      o_events
);

  localparam slot_t SLOT_LAST = slot_t'(WINDOW_HW - 1);

  // Thread state
  logic          [NUM_THREADS-1:0] started_r;
  logic          [NUM_THREADS-1:0] recovering_r;
  pc_t           [NUM_THREADS-1:0] pc_r;

  // Valid s1 and s2 blocks of each thread
  logic          [NUM_THREADS-1:0] s1_thread_r;
  logic          [NUM_THREADS-1:0] s2_thread_r;

  // Stage s1
  logic                            s1_valid_r;
  tid_t                            s1_tid_r;
  ctx_t                            s1_ctx_r;
  pc_t                             s1_pc_r;
  block_pred_t                     s1_pred_r;
  logic                            s1_l0_hit_r;
  logic          [   L0_IDX_W-1:0] s1_l0_idx_r;
  hist_ckpt_t                      s1_hist_r;
  logic                            s1_nowait_r;

  // Stage s2
  logic                            s2_valid_r;
  tid_t                            s2_tid_r;
  ctx_t                            s2_ctx_r;
  pc_t                             s2_pc_r;
  block_pred_t                     s2_pred_r;
  logic                            s2_l0_hit_r;
  logic          [   L0_IDX_W-1:0] s2_l0_idx_r;
  btb_hit_t      [   BTB_WAYS-1:0] s2_hits_r;
  btb_way_meta_t [   BTB_WAYS-1:0] s2_ways_r;
  logic          [  BIM_IDX_W-1:0] s2_bim_idx_r;
  bim_row_t                        s2_bim_row_r;
  hist_ckpt_t                      s2_hist_r;
  tage_resp_t                      s2_tage_r;
  ittage_resp_t                    s2_ittage_r;
  logic                            s2_nowait_r;
  logic                            s2_cand_valid_r;
  slot_t                           s2_cand_slot_r;

  // Redirects
  logic                            pd_redirect_take;
  logic                            ex_redirect_take;
  logic          [NUM_THREADS-1:0] redirect_hit;
  logic          [NUM_THREADS-1:0] start_hit;
  pc_t           [NUM_THREADS-1:0] redirect_pc;

  // Stage s0
  window_t       [NUM_THREADS-1:0] thread_window_next;
  block_pred_t   [NUM_THREADS-1:0] thread_pred;
  logic                            s0_valid;
  tid_t                            s0_tid;
  pc_t                             s0_pc;
  ctx_t                            s0_ctx;
  logic                            s0_l0_hit;
  logic          [   L0_IDX_W-1:0] s0_l0_idx;
  block_pred_t                     s0_pred;

  // Stage s2 result
  window_t                         s2_window;
  window_t                         s2_window_next;
  pc_t           [   BTB_WAYS-1:0] s2_sequential_pc;
  pc_t                             s2_fall_pc;
  logic          [   BTB_WAYS-1:0] s2_target_match;
  logic          [   BTB_WAYS-1:0] s2_sequential_match;
  logic                            s2_fall_match;
  block_pred_t                     s2_final;
  logic                            s2_next_match;
  block_pred_t                     s2_final_fields;
  block_pred_t                     s2_pred_fields;
  logic          [   BR_SLOTS-1:0] s2_cond_valid;
  slot_t         [   BR_SLOTS-1:0] s2_cond_slot;
  logic          [   BR_SLOTS-1:0] s2_cond_dir;
  ckpt_t                           s2_ckpt;
  logic                            s2_live;
  logic                            s2_redirected;
  logic                            s2_wait_req;
  logic                            s2_mismatch;
  logic                            s2_ends_at_cand;
  logic                            s2_wait;
  logic                            s2_write;
  logic                            override;
  logic          [NUM_THREADS-1:0] override_hit;
  logic          [NUM_THREADS-1:0] wait_hit;
  logic          [NUM_THREADS-1:0] squash;

  // Take the redirects that move the PC
  // The queue accepts at most one redirect per thread in a cycle, so the two inputs never name the
  // same thread (checked below), and a replay leaves the pipeline alone.
  assign pd_redirect_take = i_redirect_pd.valid && i_redirect_pd.kind != REDIR_REPLAY;
  assign ex_redirect_take = i_redirect_ex.valid && i_redirect_ex.kind != REDIR_REPLAY;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      redirect_hit[t] = (pd_redirect_take && i_redirect_pd.tid == tid_t'(t))
          || (ex_redirect_take && i_redirect_ex.tid == tid_t'(t));
      start_hit[t] = ex_redirect_take && i_redirect_ex.tid == tid_t'(t)
          && i_redirect_ex.kind == REDIR_START;
      redirect_pc[t] = (ex_redirect_take && i_redirect_ex.tid == tid_t'(t))
          ? i_redirect_ex.new_pc : i_redirect_pd.new_pc;
    end
  end

  // Look up the PC of every thread in the L0
  assign o_l0_lookup_pc = pc_r;

  // Take each thread's L0 entry or fall through to the next window
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_window_next[t] = pc_window(pc_r[t]) + window_t'(1);
      if (i_l0_resp[t].hit) begin
        thread_pred[t] = i_l0_resp[t].pred;
      end else begin
        thread_pred[t].end_slot = SLOT_LAST;
        thread_pred[t].end_rvc = 1'b0;
        thread_pred[t].end_type = BR_NONE;
        thread_pred[t].taken = 1'b0;
        thread_pred[t].next_pc = {thread_window_next[t], slot_t'(0)};
        thread_pred[t].hist_cnt = 2'd0;
        thread_pred[t].hist_dir = 2'b00;
      end
    end
  end

  // Select the granted thread last
  assign s0_valid = i_grant.pred_valid;
  assign s0_tid = i_grant.pred_tid;
  assign s0_pc = pc_r[s0_tid];
  assign s0_ctx = i_thread_ctx[s0_tid];
  assign s0_l0_hit = i_l0_resp[s0_tid].hit;
  assign s0_l0_idx = i_l0_resp[s0_tid].idx;
  assign s0_pred = thread_pred[s0_tid];

  // Read the SRAM tables
  always_comb begin
    o_pred_req.valid = s0_valid;
    o_pred_req.tid = s0_tid;
    o_pred_req.ctx = s0_ctx;
    o_pred_req.pc = s0_pc;
    o_pred_req.mode = i_mode;
    o_pred_req.hist = i_hist[s0_tid];
  end

  // Ask for the result of the jalr that can end the s1 block
  // Only the first unconditional hit of the sort can end the block, so the BTB gives it as the
  // one candidate.
  always_comb begin
    o_pce_s1_req.valid = s1_valid_r && i_btb_resp.jalr_valid;
    o_pce_s1_req.tid = s1_tid_r;
    o_pce_s1_req.ctx = s1_ctx_r;
    o_pce_s1_req.start_pc = s1_pc_r;
    o_pce_s1_req.jalr_slot = i_btb_resp.jalr_slot;
  end

  // Stage s2 address arithmetic
  assign s2_window = pc_window(s2_pc_r);
  assign s2_window_next = s2_window + window_t'(1);

  // Form the address past each hit from a 5-bit sum and the window increment
  always_comb begin
    for (int i = 0; i < BTB_WAYS; i++) begin
      logic [SLOT_W:0] end_sum;
      logic [SLOT_W:0] length;
      length = s2_hits_r[i].rvc ? (SLOT_W + 1)'(1'b1) : (SLOT_W + 1)'(2'b10);
      end_sum = {1'b0, s2_hits_r[i].slot} + length;
      s2_sequential_pc[i] = {end_sum[SLOT_W] ? s2_window_next : s2_window, end_sum[SLOT_W-1:0]};
    end
  end

  assign s2_fall_pc = {s2_window_next, slot_t'(0)};

  // Compare every candidate next PC with the s0 prediction
  // The compares run in parallel with the walk and the target choice, so that only a select of
  // their results lies on the path from s2 to the s0 PC mux.
  always_comb begin
    logic ras_match;
    logic ittage_match;
    logic pce_match;
    logic [1:0] pce_result_match;
    ras_match = i_ras_pred.pc == s2_pred_r.next_pc;
    ittage_match = s2_ittage_r.target == s2_pred_r.next_pc;

    // Compare both result targets from their flops, then pick one
    // The usable select of the correspondence unit settles late, so only its lookahead flag
    // reaches this path, through a select after the two compares.
    for (int r = 0; r < 2; r++) begin
      pce_result_match[r] = i_pce_s2_targets[r] == s2_pred_r.next_pc;
    end
    pce_match = pce_result_match[i_pce_s2_resp.lookahead];
    for (int i = 0; i < BTB_WAYS; i++) begin
      s2_sequential_match[i] = s2_sequential_pc[i] == s2_pred_r.next_pc;
      s2_target_match[i] = s2_hits_r[i].target == s2_pred_r.next_pc;
      if (s2_hits_r[i].br_type == BR_RET && i_ras_pred.valid) begin
        s2_target_match[i] = ras_match;
      end else if (s2_hits_r[i].br_type inside {BR_JALR, BR_ICALL}) begin
        if (i_pce_s2_resp.used) begin
          s2_target_match[i] = pce_match;
        end else if (s2_ittage_r.meta.provider_valid) begin
          s2_target_match[i] = ittage_match;
        end
      end
    end
  end
  assign s2_fall_match = s2_fall_pc == s2_pred_r.next_pc;

  // Walk the sorted hits to the block end
  // Each next PC choice also picks its precomputed compare result.
  always_comb begin
    logic [1:0] cond_index;
    logic       block_ended;
    logic       direction;
    pc_t        target;

    s2_final.end_slot = SLOT_LAST;
    s2_final.end_rvc = 1'b0;
    s2_final.end_type = BR_NONE;
    s2_final.taken = 1'b0;
    s2_final.next_pc = s2_fall_pc;
    s2_final.hist_cnt = 2'd0;
    s2_final.hist_dir = 2'b00;
    s2_next_match = s2_fall_match;
    cond_index = 2'd0;
    block_ended = 1'b0;
    direction = 1'b0;
    for (int i = 0; i < BTB_WAYS; i++) begin
      // Choose the target source by branch type
      // A jalr that ends the block is the s1 candidate, so a used result belongs to it.
      target = s2_hits_r[i].target;
      if (s2_hits_r[i].br_type == BR_RET && i_ras_pred.valid) begin
        target = i_ras_pred.pc;
      end else if (s2_hits_r[i].br_type inside {BR_JALR, BR_ICALL}) begin
        if (i_pce_s2_resp.used) begin
          target = i_pce_s2_resp.target;
        end else if (s2_ittage_r.meta.provider_valid) begin
          target = s2_ittage_r.target;
        end
      end

      if (s2_hits_r[i].valid && !block_ended) begin
        if (s2_hits_r[i].br_type == BR_COND) begin
          direction = s2_tage_r.dir[cond_index[0]];
          s2_final.hist_dir[cond_index[0]] = direction;
          s2_final.hist_cnt = cond_index + 2'd1;
          if (direction || cond_index[0]) begin
            block_ended = 1'b1;
            s2_final.end_slot = s2_hits_r[i].slot;
            s2_final.end_rvc = s2_hits_r[i].rvc;
            s2_final.end_type = BR_COND;
            s2_final.taken = direction;
            s2_final.next_pc = direction ? s2_hits_r[i].target : s2_sequential_pc[i];
            s2_next_match = direction ? s2_target_match[i] : s2_sequential_match[i];
          end
          cond_index = cond_index + 2'd1;
        end else if (br_is_taken_type(s2_hits_r[i].br_type)) begin
          block_ended = 1'b1;
          s2_final.end_slot = s2_hits_r[i].slot;
          s2_final.end_rvc = s2_hits_r[i].rvc;
          s2_final.end_type = s2_hits_r[i].br_type;
          s2_final.taken = 1'b1;
          s2_final.next_pc = target;
          s2_next_match = s2_target_match[i];
        end
      end
    end
  end

  // Record the first two conditionals, also those past the block end
  always_comb begin
    logic [1:0] cond_count;

    s2_cond_valid = '0;
    s2_cond_slot = '0;
    s2_cond_dir = '0;
    cond_count = 2'd0;
    for (int i = 0; i < BTB_WAYS; i++) begin
      if (s2_hits_r[i].valid && s2_hits_r[i].br_type == BR_COND && !cond_count[1]) begin
        s2_cond_valid[cond_count[0]] = 1'b1;
        s2_cond_slot[cond_count[0]] = s2_hits_r[i].slot;
        s2_cond_dir[cond_count[0]] = s2_tage_r.dir[cond_count[0]];
        cond_count = cond_count + 2'd1;
      end
    end
  end

  // Compare with the s0 prediction, next PC from the selected compare
  always_comb begin
    s2_final_fields = s2_final;
    s2_final_fields.next_pc = '0;
    s2_pred_fields = s2_pred_r;
    s2_pred_fields.next_pc = '0;
  end

  // Squash a block that waits for a chain, and write or override with every other live block
  // The redirect of the cycle arrives last from the ports, so it gates each result at the end.
  assign s2_redirected = redirect_hit[s2_tid_r];
  assign s2_live = s2_valid_r && !s2_redirected;

  // Only the candidate can end the block as a jalr, so its end type alone says that the block
  // ends there, and the slot compare stays in the assertions.
  assign s2_ends_at_cand = s2_cand_valid_r && s2_final.end_type inside {BR_JALR, BR_ICALL};
  assign s2_wait_req = s2_valid_r && i_pce_s2_resp.wait_req && !s2_nowait_r && s2_ends_at_cand;
  assign s2_mismatch = s2_final_fields != s2_pred_fields || !s2_next_match;
  assign s2_wait = s2_wait_req && !s2_redirected;
  assign s2_write = s2_valid_r && !s2_wait_req && !s2_redirected;
  assign override = s2_valid_r && !s2_wait_req && s2_mismatch && !s2_redirected;
  assign o_s2_wait = s2_wait;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      override_hit[t] = override && s2_tid_r == tid_t'(t);
      wait_hit[t] = s2_wait && s2_tid_r == tid_t'(t);
      squash[t] = redirect_hit[t] || override_hit[t] || wait_hit[t];
    end
  end

  // Train the L0 on an override
  always_comb begin
    o_l0_wr.valid = override;
    o_l0_wr.hit = s2_l0_hit_r;
    o_l0_wr.idx = s2_l0_idx_r;
    o_l0_wr.pc = s2_pc_r;
    o_l0_wr.ctx = s2_ctx_r;
    o_l0_wr.pred = s2_final;
  end

  // Update the history from s0, or reload it on an override
  // A waiting block reloads its checkpoint with nothing applied. Only a redirect gates the s0
  // update, because the histories let an override or a wait of the same thread win over it and
  // the squash would otherwise wait for the correspondence check.
  assign o_hist_s0_valid = s0_valid && !redirect_hit[s0_tid];
  assign o_hist_s0_tid = s0_tid;
  assign o_hist_s0_pred = s0_pred;
  assign o_hist_override_valid = override || s2_wait;
  assign o_hist_override_tid = s2_tid_r;
  assign o_hist_override_ckpt = s2_hist_r;
  assign o_hist_override_pred = s2_wait ? '0 : s2_final;

  // Move the return stack with every block written
  assign o_ras_valid = s2_write;
  assign o_ras_tid = s2_tid_r;
  assign o_ras_ctx = s2_ctx_r;
  assign o_ras_window = s2_window;
  assign o_ras_pred = s2_final;

  // Build the checkpoint from the conditionals that the block predicted
  always_comb begin
    s2_ckpt = '0;
    s2_ckpt.window = s2_window;
    s2_ckpt.cond_cnt = s2_final.hist_cnt;
    for (int i = 0; i < BR_SLOTS; i++) begin
      if (2'(i) < s2_final.hist_cnt) begin
        s2_ckpt.cond_slot[i] = s2_cond_slot[i];
        s2_ckpt.cond_dir[i]  = s2_cond_dir[i];
      end
    end
    s2_ckpt.hist = s2_hist_r;
    s2_ckpt.ras  = i_ras_ckpt[s2_tid_r];
  end

  // Push the written block into the POT
  always_comb begin
    o_pce_s2_push.valid = s2_write;
    o_pce_s2_push.tid = s2_tid_r;
    o_pce_s2_push.ctx = s2_ctx_r;
    o_pce_s2_push.fsn = i_tail_fsn[s2_tid_r];
    o_pce_s2_push.start_pc = s2_pc_r;
    o_pce_s2_push.end_slot = s2_final.end_slot;
  end

  // Write the block into the queue
  always_comb begin
    o_ftq_wr = '0;
    o_ftq_wr.valid = s2_write;
    o_ftq_wr.tid = s2_tid_r;
    o_ftq_wr.req.start_pc = s2_pc_r;
    o_ftq_wr.req.pred = s2_final;
    o_ftq_wr.ckpt = s2_ckpt;
    o_ftq_wr.meta.epoch = i_epoch[s2_tid_r];
    o_ftq_wr.meta.ctx = s2_ctx_r;
    o_ftq_wr.meta.start_pc = s2_pc_r;
    o_ftq_wr.meta.btb = s2_ways_r;
    o_ftq_wr.meta.bim_idx = s2_bim_idx_r;
    o_ftq_wr.meta.bim_row = s2_bim_row_r;
    o_ftq_wr.meta.cond_valid = s2_cond_valid;
    o_ftq_wr.meta.cond_slot = s2_cond_slot;
    o_ftq_wr.meta.cond_dir = s2_cond_dir;
    o_ftq_wr.meta.tage = s2_tage_r.meta;
    o_ftq_wr.meta.ittage = s2_ittage_r.meta;
    if (s2_ends_at_cand) begin
      o_ftq_wr.meta.pce.usable = i_pce_s2_resp.usable;
      o_ftq_wr.meta.pce.used = i_pce_s2_resp.used;
      o_ftq_wr.meta.pce.lookahead = i_pce_s2_resp.lookahead;
      o_ftq_wr.meta.pce.pbt_idx = i_pce_s2_resp.pbt_idx;
      o_ftq_wr.meta.pce.target = i_pce_s2_resp.target;
      o_ftq_wr.meta.pce.miss = i_pce_s2_resp.miss;
      o_ftq_wr.meta.pce.ittage_agree = s2_ittage_r.meta.provider_valid
          && s2_ittage_r.target == i_pce_s2_resp.target;
    end
  end

  // Thread state
  // A redirect wins over an override or a wait, and both win over the s0 block, which they
  // squash. A waiting block predicts again from its own start PC.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_r <= '0;
      recovering_r <= '0;
      pc_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (start_hit[t]) begin
          started_r[t] <= 1'b1;
        end
        recovering_r[t] <= redirect_hit[t];
        if (redirect_hit[t]) begin
          pc_r[t] <= redirect_pc[t];
        end else if (override_hit[t]) begin
          pc_r[t] <= s2_final.next_pc;
        end else if (wait_hit[t]) begin
          pc_r[t] <= s2_pc_r;
        end else if (s0_valid && s0_tid == tid_t'(t)) begin
          pc_r[t] <= thread_pred[t].next_pc;
        end
      end
    end
  end

  // Stage valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_r <= 1'b0;
      s1_tid_r   <= '0;
      s2_valid_r <= 1'b0;
      s2_tid_r   <= '0;
    end else begin
      s1_valid_r <= s0_valid && !squash[s0_tid];
      s1_tid_r   <= s0_tid;
      s2_valid_r <= s1_valid_r && !squash[s1_tid_r];
      s2_tid_r   <= s1_tid_r;
    end
  end

  // Keep each thread's valid stages apart
  // The arbiter adds these to the occupancy in the cycle of its grant, so they come from flops
  // rather than from a compare of the stage threads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_thread_r <= '0;
      s2_thread_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        s1_thread_r[t] <= s0_valid && s0_tid == tid_t'(t) && !squash[t];
        s2_thread_r[t] <= s1_thread_r[t] && !squash[t];
      end
    end
  end

  // Stage payloads
  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_ctx_r <= s0_ctx;
      s1_pc_r <= s0_pc;
      s1_pred_r <= s0_pred;
      s1_l0_hit_r <= s0_l0_hit;
      s1_l0_idx_r <= s0_l0_idx;
      s1_hist_r <= i_hist[s0_tid];
      s1_nowait_r <= i_nowait[s0_tid];
    end
    if (s1_valid_r) begin
      s2_ctx_r <= s1_ctx_r;
      s2_pc_r <= s1_pc_r;
      s2_pred_r <= s1_pred_r;
      s2_l0_hit_r <= s1_l0_hit_r;
      s2_l0_idx_r <= s1_l0_idx_r;
      s2_hits_r <= i_btb_resp.hits;
      s2_ways_r <= i_btb_resp.ways;
      s2_bim_idx_r <= i_bim_resp.idx;
      s2_bim_row_r <= i_bim_resp.row;
      s2_hist_r <= s1_hist_r;
      s2_tage_r <= i_tage_resp;
      s2_ittage_r <= i_ittage_resp;
      s2_nowait_r <= s1_nowait_r;
      s2_cand_valid_r <= i_btb_resp.jalr_valid;
      s2_cand_slot_r <= i_btb_resp.jalr_slot;
    end
  end

  // Status and events
  assign o_started = started_r;
  assign o_recovering = recovering_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_inflight[t] = 2'(s1_thread_r[t]) + 2'(s2_thread_r[t]);
      o_events[t] = '0;
      o_events[t].blocks = 2'(s2_write && s2_tid_r == tid_t'(t));
      o_events[t].l0_hits = 2'(s2_write && s2_l0_hit_r && s2_tid_r == tid_t'(t));
      o_events[t].overrides = 2'(override_hit[t]);
    end
  end

  // Assertions
  a_one_redirect_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_redirect_pd.valid && i_redirect_ex.valid && i_redirect_pd.tid == i_redirect_ex.tid));
  a_grant_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.pred_valid || started_r[i_grant.pred_tid]);
  a_grant_not_recovering :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.pred_valid || !recovering_r[i_grant.pred_tid]);
  a_grant_single_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.pred_valid || i_mode != MODE_SINGLE || i_grant.pred_tid == '0);
  a_no_grant_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_walk.active && i_grant.pred_valid));
  a_ftq_write_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_ftq_wr.valid || (s2_valid_r && !redirect_hit[s2_tid_r]));
  a_override_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      override == (s2_write && s2_final != s2_pred_r));
  a_wait_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_s2_wait || !(o_ftq_wr.valid || o_l0_wr.valid || o_ras_valid || o_pce_s2_push.valid));
  a_wait_unmarked_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_s2_wait || (!s2_nowait_r && s2_final.end_slot == s2_cand_slot_r
          && s2_final.end_type inside {BR_JALR, BR_ICALL}));
  a_jalr_end_is_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_live && s2_ends_at_cand) || s2_final.end_slot == s2_cand_slot_r);
  a_used_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_ftq_wr.valid && o_ftq_wr.meta.pce.used)
      || o_ftq_wr.req.pred.next_pc == i_pce_s2_resp.target);
  a_used_target_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s2_valid_r && i_pce_s2_resp.used)
      || i_pce_s2_targets[i_pce_s2_resp.lookahead] == i_pce_s2_resp.target);
  a_push_with_write :
  assert property (@(posedge clk) disable iff (!rst_n) o_pce_s2_push.valid == o_ftq_wr.valid);
  a_hist_s0_dropped_overridden :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_hist_s0_valid && squash[s0_tid])
      || (o_hist_override_valid && o_hist_override_tid == o_hist_s0_tid));
  a_ckpt_conds_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_ftq_wr.valid || s2_final.hist_cnt <= 2'(s2_cond_valid[0]) + 2'(s2_cond_valid[1]));
  a_l0_write_with_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_l0_wr.valid || (o_ftq_wr.valid && o_ftq_wr.req.pred != s2_pred_r));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_assert
    a_stage_threads :
    assert property (@(posedge clk) disable iff (!rst_n)
        s1_thread_r[t] == (s1_valid_r && s1_tid_r == tid_t'(t))
        && s2_thread_r[t] == (s2_valid_r && s2_tid_r == tid_t'(t)));
    a_override_not_with_redirect :
    assert property (@(posedge clk) disable iff (!rst_n) !(override_hit[t] && redirect_hit[t]));
    a_squash_empties_stages :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        squash[t]
    ) || o_inflight[t] == 2'd0);
    a_recover_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) !recovering_r[t] || $past(
        redirect_hit[t]
    ));
  end

  // The BTB hits arrive sorted by slot, packed to the front and at or after the start slot
  for (genvar i = 0; i < BTB_WAYS; i++) begin : g_hit_assert
    a_hit_after_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(s1_valid_r && i_btb_resp.hits[i].valid)
        || i_btb_resp.hits[i].slot >= pc_slot(
        s1_pc_r
    ));
    if (i > 0) begin : g_pair
      a_hits_sorted :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(s1_valid_r && i_btb_resp.hits[i].valid)
          || (i_btb_resp.hits[i-1].valid
              && i_btb_resp.hits[i-1].slot < i_btb_resp.hits[i].slot));
    end
  end

  // The bimodal match flags agree with the raw row
  a_bim_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s1_valid_r || i_bim_resp.ctr_hit
          == {BR_SLOTS{i_bim_resp.row.valid && i_bim_resp.row.ctx == s1_ctx_r}});

`ifndef SYNTHESIS
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        o_ftq_wr.valid,
        o_l0_wr.valid,
        o_hist_s0_valid,
        o_hist_override_valid,
        o_ras_valid,
        o_s2_wait,
        o_pce_s1_req.valid,
        o_pce_s2_push.valid,
        o_pred_req.valid,
        o_started,
        o_recovering,
        o_inflight,
        o_events
      }
  ));
`endif

endmodule
