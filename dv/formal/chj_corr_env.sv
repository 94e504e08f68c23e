// Correspondence unit input contracts

module chj_corr_env
  import chj_bpu_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input mode_e                         i_mode,
    input fsn_t         [NUM_THREADS-1:0] i_head_fsn,
    input fsn_t         [NUM_THREADS-1:0] i_tail_fsn,
    input redirect_t                     i_redirect_pd,
    input redirect_t                     i_redirect_ex,
    input walk_t                         i_walk,
    input flop_clear_t  [NUM_THREADS-1:0] i_flop_clear,
    input pce_s1_req_t                   i_s1_req,
    input pce_s2_push_t                  i_s2_push
);

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  pce_s1_req_t s1_req_r;
  always_ff @(posedge clk) s1_req_r <= i_s1_req;

  // Modes, quiesce and walks: the mode is one of three and is held, because a mode change takes
  // effect only at the end of a clean walk, with the pipeline empty and every table cleared
  mode_e mode_r;
  always_ff @(posedge clk) mode_r <= i_mode;
  always_comb assume (i_mode != mode_e'(2'd3));
  always_comb if (!init_r) assume (i_mode == mode_r);

  // Threads and contexts: the context of a thread's block carries the thread
  always_comb assume (i_s1_req.ctx.tid == i_s1_req.tid);
  always_comb assume (i_s2_push.ctx.tid == i_s2_push.tid);

  // FTQ: a thread holds at most the whole queue
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (fsn_t'(i_tail_fsn[t] - i_head_fsn[t]) <= fsn_t'(FTQ_DEPTH));
    end
  end

  // Redirects: a mispredict or replay is accepted only at an in-flight FSN, the thread's blocks in
  // the pipeline are discarded by its mispredict or start, and the tail then moves as the FTQ
  // moves it: to f+1 for a mispredict at f, to the head for a start, and by one for a write
  redirect_t [1:0] red;
  fsn_t      [NUM_THREADS-1:0] tail_nxt_r;
  logic      [NUM_THREADS-1:0] start_r;
  fsn_t      [NUM_THREADS-1:0] head_r;
  fsn_t      [NUM_THREADS-1:0] tail_r;
  assign red[0] = i_redirect_pd;
  assign red[1] = i_redirect_ex;
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (red[r].valid) begin
        assume (red[r].kind != redir_kind_e'(2'd3));
        assume (i_mode != MODE_SINGLE || red[r].tid == '0);
      end
      if (red[r].valid && red[r].kind != REDIR_START) begin
        assume (fsn_t'(red[r].fsn - i_head_fsn[red[r].tid])
            < fsn_t'(i_tail_fsn[red[r].tid] - i_head_fsn[red[r].tid]));
      end
      if (red[r].valid && red[r].kind != REDIR_REPLAY) begin
        assume (!(i_s2_push.valid && i_s2_push.tid == red[r].tid));
      end
    end
    if (red[0].valid && red[1].valid) assume (red[0].tid != red[1].tid);
  end
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_r[t]     <= i_head_fsn[t];
      tail_r[t]     <= i_tail_fsn[t];
      start_r[t]    <= 1'b0;
      tail_nxt_r[t] <= i_tail_fsn[t];
      if (i_s2_push.valid && i_s2_push.tid == tid_t'(t)) begin
        tail_nxt_r[t] <= i_tail_fsn[t] + fsn_t'(1);
      end
      for (int r = 0; r < 2; r++) begin
        if (red[r].valid && red[r].tid == tid_t'(t) && red[r].kind == REDIR_MISPREDICT) begin
          tail_nxt_r[t] <= red[r].fsn + fsn_t'(1);
        end
        if (red[r].valid && red[r].tid == tid_t'(t) && red[r].kind == REDIR_START) begin
          start_r[t] <= 1'b1;
        end
      end
    end
  end
  // Cycle rules: a mispredict or start of T in c discards T's blocks in s0 to s2, and T is granted
  // again in c+2 at the earliest
  logic [1:0][NUM_THREADS-1:0] discard_r;
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      discard_r[0][t] <= 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (red[r].valid && red[r].tid == tid_t'(t) && red[r].kind != REDIR_REPLAY) begin
          discard_r[0][t] <= 1'b1;
        end
      end
      discard_r[1][t] <= discard_r[0][t];
    end
  end
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!init_r && discard_r[0][t]) begin
        assume (!(i_s1_req.valid && i_s1_req.tid == tid_t'(t)));
      end
      if (!init_r && (discard_r[0][t] || discard_r[1][t])) begin
        assume (!(i_s2_push.valid && i_s2_push.tid == tid_t'(t)));
      end
    end
  end

  // Retire: the head moves by at most one block per lane and only over blocks in flight, so it
  // never passes the tail
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!init_r && rst_n) begin
        assume (fsn_t'(i_head_fsn[t] - head_r[t]) <= fsn_t'(RETIRE_LANES));
        assume (fsn_t'(i_head_fsn[t] - head_r[t]) <= fsn_t'(tail_r[t] - head_r[t]));
        assume (i_tail_fsn[t] == (start_r[t] ? i_head_fsn[t] : tail_nxt_r[t]));
      end
    end
  end

  // Slot arbitration: only thread 0 predicts in single-thread mode
  always_comb begin
    if (i_mode == MODE_SINGLE) begin
      assume (!(i_s1_req.valid && i_s1_req.tid != '0));
      assume (!(i_s2_push.valid && i_s2_push.tid != '0));
    end
  end

  // Check in s2: the block written into the FTQ takes the tail FSN of its thread
  always_comb if (i_s2_push.valid) assume (i_s2_push.fsn == i_tail_fsn[i_s2_push.tid]);

  // Clean walk: it starts with no valid block in s1 or s2 and grants no slot, so its first cycle
  // has no block in s1 or s2 and the cycle after it none in s1
  logic clean_r;
  always_ff @(posedge clk) clean_r <= i_walk.active && i_walk.clean;
  always_comb begin
    if (i_walk.active && i_walk.clean) begin
      assume (!i_s1_req.valid && !s1_req_r.valid && !i_s2_push.valid);
    end
    if (!init_r && clean_r) assume (!i_s1_req.valid);
  end

  // Selective walk: the flop clear of T in w = a+3 selects T, and T predicts nothing from a+1
  // until the walk ends, so T has no block in s1 in w-1, w and w+1 and none in s2 in w
  logic [NUM_THREADS-1:0] clear_r;
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) clear_r[t] <= i_flop_clear[t].valid;
  end
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flop_clear[t].valid) begin
        assume (i_flop_clear[t].sel.tid == tid_t'(t));
        assume (i_flop_clear[t].sel.kind inside {FLUSH_THREAD, FLUSH_THREAD_PRIV, FLUSH_THREAD_ASID});
        assume (!(i_s1_req.valid && i_s1_req.tid == tid_t'(t)));
        assume (!(s1_req_r.valid && s1_req_r.tid == tid_t'(t)));
        assume (!(i_s2_push.valid && i_s2_push.tid == tid_t'(t)));
      end
      if (!init_r && clear_r[t]) assume (!(i_s1_req.valid && i_s1_req.tid == tid_t'(t)));
    end
  end

  // Prediction pipeline: the block in s2 is the block that was in s1 one cycle earlier
  always_comb begin
    if (!init_r && i_s2_push.valid && s1_req_r.valid) begin
      assume (i_s2_push.tid == s1_req_r.tid && i_s2_push.ctx == s1_req_r.ctx
          && i_s2_push.start_pc == s1_req_r.start_pc);
    end
  end
`endif

endmodule
