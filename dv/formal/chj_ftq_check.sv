// FTQ payload checker of one tracked block

module chj_ftq_check
  import chj_bpu_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input mode_e                                i_mode,
    input tid_t                                 i_cycle_tid,
    input ftq_wr_t                              i_wr,
    input fsn_t       [ NUM_THREADS-1:0]        o_tail_fsn,
    input fsn_t       [ NUM_THREADS-1:0]        o_head_fsn,
    input ftq_cnt_t   [ NUM_THREADS-1:0]        o_occupancy,
    input redirect_in_t                         i_ex_redirect,
    input redirect_t                            o_redirect_pd,
    input redirect_t                            o_redirect_ex,
    input train_rec_t [RETIRE_LANES-1:0]        o_train_rec,
    input logic                                 i_cache_grant_valid,
    input tid_t                                 i_cache_grant_tid,
    input logic       [ NUM_THREADS-1:0]        o_cache_ready,
    input logic                                 o_fetch_slot_free,
    input logic       [ NUM_THREADS-1:0]        o_stage_free,
    input logic                                 o_fetch_valid,
    input logic                                 i_fetch_ready,
    input fetch_req_t                           o_fetch_req
);

  // Block end as a mispredict leaves it
  typedef struct packed {
    logic     valid;
    slot_t    end_slot;
    logic     end_rvc;
    br_type_e end_type;
    logic     taken;
    pc_t      next_pc;
  } block_end_t;

  logic                    pick;  // free choice of the block to track
  logic                    track_r;
  tid_t                    tid_r;
  fsn_t                    fsn_r;
  ftq_req_t                req_r;
  meta_t                   meta_r;
  block_end_t              end_r;  // end held now
  block_end_t              end_q;  // end held at the start of the previous cycle
  logic                    shown_r;  // presented and not transferred or withdrawn
  block_end_t              shown_end_r;
  logic                    replayed_r;
  logic                    sent_r;
  logic                    rewound_r;
  fsn_t                    rewind_fsn_r;
  logic                    retired_r;
  logic                    redirected_r;
  slot_t                   redirect_slot_r;
  logic                    redirected_q;
  slot_t                   redirect_slot_q;
  logic                    track_start;
  logic                    squash;
  logic                    transfer;
  logic                    mine;
  logic                    shown;
  slot_t                   start_slot;
  block_end_t              expected_end;
  redirect_t               red [2];

  assign red[0] = o_redirect_pd;
  assign red[1] = o_redirect_ex;
  assign track_start = rst_n && pick && !track_r && i_wr.valid;
  assign transfer = o_fetch_valid && i_fetch_ready;
  assign mine = transfer && o_fetch_req.tid == tid_r;

  // Find the squash of the tracked block
  always_comb begin
    squash = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (red[r].valid && red[r].tid == tid_r) begin
        if (red[r].kind == REDIR_START) begin
          squash = 1'b1;
        end
        if (red[r].kind == REDIR_MISPREDICT && fsn_older(red[r].fsn, fsn_r)) begin
          squash = 1'b1;
        end
      end
    end
  end

  // Test a presented end against an end that the block held
  function automatic logic end_match(fetch_req_t req, block_end_t held, slot_t start_slot);
    block_pred_t pred;
    pred          = '0;
    pred.end_slot = held.end_slot;
    pred.end_rvc  = held.end_rvc;
    pred.end_type = held.end_type;
    return held.valid && req.end_slot == held.end_slot && req.end_type == held.end_type
        && req.taken == held.taken && req.next_pc == held.next_pc
        && req.len == req_length(start_slot, pred);
  endfunction

  // Follow the tracked block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_r <= 1'b0;
    end else if (track_start) begin
      track_r         <= 1'b1;
      tid_r           <= i_wr.tid;
      fsn_r           <= o_tail_fsn[i_wr.tid];
      req_r           <= i_wr.req;
      meta_r          <= i_wr.meta;
      end_r           <= block_end_t'{
          valid: 1'b1, end_slot: i_wr.req.pred.end_slot, end_rvc: i_wr.req.pred.end_rvc,
          end_type: i_wr.req.pred.end_type, taken: i_wr.req.pred.taken,
          next_pc: i_wr.req.pred.next_pc};
      shown_r         <= 1'b0;
      replayed_r      <= 1'b0;
      sent_r          <= 1'b0;
      rewound_r       <= 1'b0;
      retired_r       <= 1'b0;
      redirected_r    <= 1'b0;
      redirect_slot_r <= '0;
    end else if (track_r) begin
      if (shown) begin
        shown_r     <= 1'b1;
        shown_end_r <= expected_end;
      end
      if (mine && o_fetch_req.fsn == fsn_r) begin
        sent_r    <= 1'b1;
        rewound_r <= 1'b0;
        shown_r   <= 1'b0;
      end
      for (int r = 0; r < 2; r++) begin
        if (red[r].valid && red[r].tid == tid_r && red[r].fsn == fsn_r
            && red[r].kind == REDIR_MISPREDICT) begin
          end_r           <= block_end_t'{
              valid: 1'b1, end_slot: red[r].slot, end_rvc: red[r].rvc, end_type: red[r].br_type,
              taken: red[r].taken, next_pc: red[r].new_pc};
          redirected_r    <= 1'b1;
          redirect_slot_r <= red[r].slot;
        end
        if (red[r].valid && red[r].tid == tid_r && red[r].kind == REDIR_REPLAY) begin
          if (red[r].fsn == fsn_r) begin
            replayed_r <= 1'b1;
          end
          // A replay at or before the block empties its stage
          if (!fsn_older(fsn_r, red[r].fsn)) begin
            shown_r <= 1'b0;
          end
          // A replay acts after a transfer of the same cycle
          if ((sent_r || (mine && o_fetch_req.fsn == fsn_r)) && !fsn_older(fsn_r, red[r].fsn)
              && (!rewound_r || (mine && o_fetch_req.fsn == fsn_r)
                  || fsn_older(red[r].fsn, rewind_fsn_r))) begin
            rewound_r    <= 1'b1;
            rewind_fsn_r <= red[r].fsn;
          end
        end
      end
      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        if (o_train_rec[lane].valid && o_train_rec[lane].rec.tid == tid_r
            && o_train_rec[lane].rec.fsn == fsn_r && o_train_rec[lane].rec.block_end) begin
          retired_r <= 1'b1;
        end
      end
      // Release the block when it is squashed, or retired and older than every block in flight
      if (squash || (retired_r && fsn_t'(o_tail_fsn[tid_r] - fsn_r) > fsn_t'(FTQ_DEPTH))) begin
        track_r <= 1'b0;
      end
    end
    end_q           <= end_r;
    redirected_q    <= redirected_r;
    redirect_slot_q <= redirect_slot_r;
  end

  // Check the presented tracked block and the transfers of the other blocks of its thread. A
  // request is read in the cycle of its choice, the cycle before it is first presented, and then
  // stays unchanged until it is transferred.
  logic fetch_ok;
  logic order_ok;
  assign start_slot = pc_slot(o_fetch_req.start_pc);
  assign shown = track_r && o_fetch_valid && o_fetch_req.tid == tid_r && o_fetch_req.fsn == fsn_r;
  assign expected_end = shown_r ? shown_end_r : end_q;
  always_comb begin
    fetch_ok = 1'b1;
    order_ok = 1'b1;
    if (shown) begin
      fetch_ok = pc_window(o_fetch_req.start_pc) == pc_window(req_r.start_pc)
          && (start_slot == pc_slot(req_r.start_pc)
              || (replayed_r && start_slot > pc_slot(req_r.start_pc)))
          && end_match(o_fetch_req, expected_end, start_slot);
    end
    if (track_r && mine && o_fetch_req.fsn == fsn_r) begin
      order_ok = !sent_r || (rewound_r && !fsn_older(fsn_r, rewind_fsn_r));
    end
    if (track_r && mine && fsn_older(o_fetch_req.fsn, fsn_r)) begin
      order_ok = !sent_r || (rewound_r && !fsn_older(o_fetch_req.fsn, rewind_fsn_r));
    end
    if (track_r && mine && fsn_older(fsn_r, o_fetch_req.fsn)) begin
      order_ok = sent_r || retired_r || redirected_r || replayed_r;
    end
  end

  // Check each training record of the tracked block
  logic retire_ok;
  always_comb begin
    retire_ok = 1'b1;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (track_r && o_train_rec[lane].valid && o_train_rec[lane].rec.tid == tid_r
          && o_train_rec[lane].rec.fsn == fsn_r) begin
        if (retired_r || o_train_rec[lane].meta != meta_r
            || o_train_rec[lane].start_slot != pc_slot(req_r.start_pc)) begin
          retire_ok = 1'b0;
        end
        if (!(o_train_rec[lane].redirected == redirected_r
              && (!redirected_r || o_train_rec[lane].redirect_slot == redirect_slot_r))
            && !(o_train_rec[lane].redirected == redirected_q
              && (!redirected_q || o_train_rec[lane].redirect_slot == redirect_slot_q))) begin
          retire_ok = 1'b0;
        end
      end
    end
    if (o_train_rec[0].valid && o_train_rec[1].valid && o_train_rec[0].rec.block_end
        && o_train_rec[1].rec.block_end && o_train_rec[0].rec.tid == o_train_rec[1].rec.tid
        && o_train_rec[0].rec.fsn == o_train_rec[1].rec.fsn) begin
      retire_ok = 1'b0;
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);
  (* anyseq *) logic pick_free;
  assign pick = pick_free;

  // Modes, quiesce and walks: the mode is one of three and changes only with the FTQ empty, which
  // the proof does not reach, so it is held
  mode_e mode_r;
  always_ff @(posedge clk) mode_r <= i_mode;
  always_comb assume (i_mode != mode_e'(2'd3));
  always_comb if (!init_r) assume (i_mode == mode_r);

  // Slot arbitration: the cycle owner toggles every cycle from 0 after reset
  tid_t cycle_tid_r;
  always_ff @(posedge clk) cycle_tid_r <= rst_n ? !cycle_tid_r : 1'b0;
  always_comb if (!init_r) assume (i_cycle_tid == cycle_tid_r);

  // Slot arbitration: a block is written only while its thread is below its share, only thread 0
  // predicts in single-thread mode, and only the owner of the cycle in partitioned mode
  always_comb begin
    if (i_wr.valid) begin
      assume (o_occupancy[i_wr.tid] < ((i_mode == MODE_SINGLE) ? ftq_cnt_t'(FTQ_DEPTH)
                                                              : ftq_cnt_t'(FTQ_SHARE_SMT)));
      assume (i_mode != MODE_SINGLE || i_wr.tid == '0);
      assume (pc_slot(i_wr.req.start_pc) <= i_wr.req.pred.end_slot);
    end
  end

  // Cycle rules: blocks of the thread in the pipeline are discarded by its mispredict or start
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      if (i_wr.valid && red[r].valid && red[r].tid == i_wr.tid && red[r].kind != REDIR_REPLAY) begin
        assume (1'b0);
      end
    end
  end

  // Execute redirect: the kind is mispredict, replay or start
  always_comb assume (!i_ex_redirect.valid || i_ex_redirect.kind != redir_kind_e'(2'd3));

  // Issue to the instruction cache: the cache-slot arbiter chooses a cache-ready thread with a free
  // stage, thread 0 in single-thread mode, and in partitioned mode the thread that does not own
  // the cycle
  always_comb begin
    if (i_cache_grant_valid) begin
      assume (o_cache_ready[i_cache_grant_tid]);
      assume (i_mode != MODE_SINGLE || i_cache_grant_tid == '0);
      if (i_mode == MODE_PART) begin
        assume (i_cache_grant_tid != i_cycle_tid && o_stage_free[i_cache_grant_tid]);
      end else begin
        assume (o_fetch_slot_free);
      end
    end
  end

  ap_fetch: assert property (@(posedge clk) !rst_n || fetch_ok);
  ap_order: assert property (@(posedge clk) !rst_n || order_ok);
  ap_retire: assert property (@(posedge clk) !rst_n || retire_ok);
`else
  // Track one block in eight in simulation
  always_comb pick = i_wr.tid == tid_t'(i_wr.req.start_pc[5]) && i_wr.req.start_pc[4:3] == 2'd0;

  ap_fetch: assert property (@(posedge clk) disable iff (!rst_n) fetch_ok);
  ap_order: assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  ap_retire: assert property (@(posedge clk) disable iff (!rst_n) retire_ok);
`endif

endmodule
