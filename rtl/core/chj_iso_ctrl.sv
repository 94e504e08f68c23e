// Isolation, modes and table walker

module chj_iso_ctrl
  import chj_bpu_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Only mode_req is read here, the pre-computation fields go to their own units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                               i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                i_mode_write,
    // Flush commands and selective walks are not built in this version, and
    // the register block rejects every flush write, so these stay unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                i_flush_valid,
    input  flush_sel_t                                          i_flush_sel,
    input  asid_t                                               i_flush_asid,
    /* verilator lint_on UNUSEDSIGNAL */
    // The map lookup needs thread, kind, privilege and ASID of the port
    // redirect, and the context update needs thread and context of the
    // accepted one. Their other fields belong to the queue.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_in_t                                        i_ex_redirect,
    input  redirect_t                                           i_redirect_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                i_ftq_empty,
    input  logic         [NUM_THREADS-1:0][                1:0] i_pipe_inflight,
    input  logic                                                i_train_idle,
    input  logic                                                i_pcl_idle,
    output mode_e                                               o_mode,
    output walk_t                                               o_walk,
    output logic         [NUM_THREADS-1:0]                      o_pred_enable,
    output logic         [NUM_THREADS-1:0]                      o_walk_charge,
    output ctx_t         [NUM_THREADS-1:0]                      o_thread_ctx,
    output asid_t        [NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] o_asid_map,
    output epoch_t       [NUM_THREADS-1:0]                      o_epoch,
    output cid_t                                                o_ex_redirect_cid,
    output logic                                                o_ex_ctx_change,
    output status_t                                             o_status
);

  typedef enum logic [1:0] {
    CHANGE_IDLE,
    CHANGE_QUIESCE,
    CHANGE_WALK
  } change_state_e;

  change_state_e                                            change_r;
  mode_e                                                    mode_r;
  logic                                                     walk_active_r;
  walk_row_t                                                walk_row_r;
  logic                                                     init_done_r;
  epoch_t        [    NUM_THREADS-1:0]                      epoch_r;
  ctx_t          [    NUM_THREADS-1:0]                      ctx_r;
  logic          [    NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] map_valid_r;
  asid_t         [    NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] map_asid_r;
  cid_t          [    NUM_THREADS-1:0]                      victim_r;

  logic                                                     walk_active;
  logic                                                     walk_last;
  logic                                                     drained;
  logic                                                     walk_start;
  logic                                                     quiesce;

  tid_t                                                     lookup_tid;
  logic          [CIDS_PER_THREAD-1:0]                      lookup_hit;
  logic          [CIDS_PER_THREAD-1:0]                      lookup_free;
  logic                                                     lookup_any_hit;
  logic                                                     lookup_any_free;
  cid_t                                                     lookup_hit_cid;
  cid_t                                                     lookup_free_cid;
  cid_t                                                     lookup_cid;
  logic                                                     lookup_reuse;
  logic                                                     map_update;

  // Walk state
  // Nothing is walked while reset is held, so no array is written then.
  assign walk_active = walk_active_r && rst_n;
  assign walk_last = walk_row_r == walk_row_t'(WALK_ROWS - 1);

  // Start the mode change walk once the queue, the pipeline and training are drained
  // A change requested during the initialization walk waits for its end.
  assign drained = i_ftq_empty && i_pipe_inflight == '0 && i_train_idle && i_pcl_idle;
  assign walk_start = change_r == CHANGE_QUIESCE && drained && !walk_active_r;

  assign quiesce = change_r != CHANGE_IDLE;

  // Mode change sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_r <= CHANGE_IDLE;
      mode_r   <= MODE_SINGLE;
    end else begin
      case (change_r)
        CHANGE_IDLE: begin
          if (i_mode_write) begin
            change_r <= CHANGE_QUIESCE;
          end
        end
        CHANGE_QUIESCE: begin
          if (walk_start) begin
            change_r <= CHANGE_WALK;
          end
        end
        CHANGE_WALK: begin
          if (walk_last) begin
            change_r <= CHANGE_IDLE;
            mode_r   <= i_ctrl.mode_req;
          end
        end
        default: begin
          change_r <= CHANGE_IDLE;
        end
      endcase
    end
  end

  // Walker
  // Reset starts the initialization walk at row 0 in the first cycle out of reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_r <= 1'b1;
      walk_row_r <= '0;
      init_done_r <= 1'b0;
    end else if (walk_active_r) begin
      walk_row_r <= walk_row_r + walk_row_t'(1);
      if (walk_last) begin
        walk_active_r <= 1'b0;
        init_done_r   <= 1'b1;
      end
    end else if (walk_start) begin
      walk_active_r <= 1'b1;
      walk_row_r <= '0;
    end
  end

  // Drive the walk step
  always_comb begin
    o_walk = '0;
    o_walk.active = walk_active;
    o_walk.clean = walk_active;
    o_walk.rd = 1'b0;
    o_walk.wr = walk_active;
    o_walk.row = walk_row_r;
    o_walk.sel.kind = walk_active ? FLUSH_ALL : FLUSH_NONE;
  end

  // Count the walks that cover each thread
  // The new epoch is visible in the first cycle of the walk. The
  // initialization walk does not count, so both epochs leave reset at zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_r <= '0;
    end else if (walk_start) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        epoch_r[t] <= epoch_r[t] + epoch_t'(1);
      end
    end
  end

  // Look up the ASID of the port redirect
  assign lookup_tid = i_ex_redirect.tid;

  always_comb begin
    for (int e = 0; e < CIDS_PER_THREAD; e++) begin
      lookup_hit[e] = map_valid_r[lookup_tid][e] && map_asid_r[lookup_tid][e] == i_ex_redirect.asid;
      lookup_free[e] = !map_valid_r[lookup_tid][e];
    end
  end

  // Pick the lowest hit and the lowest free entry
  always_comb begin
    lookup_hit_cid  = '0;
    lookup_free_cid = '0;
    for (int e = CIDS_PER_THREAD - 1; e >= 0; e--) begin
      if (lookup_hit[e]) begin
        lookup_hit_cid = cid_t'(e);
      end
      if (lookup_free[e]) begin
        lookup_free_cid = cid_t'(e);
      end
    end
  end

  assign lookup_any_hit  = lookup_hit != '0;
  assign lookup_any_free = lookup_free != '0;

  always_comb begin
    if (lookup_any_hit) begin
      lookup_cid = lookup_hit_cid;
    end else if (lookup_any_free) begin
      lookup_cid = lookup_free_cid;
    end else begin
      lookup_cid = victim_r[lookup_tid];
    end
  end

  assign lookup_reuse = !lookup_any_hit && !lookup_any_free;
  assign map_update = i_redirect_ex.valid && !lookup_any_hit;

  assign o_ex_redirect_cid = lookup_cid;
  assign o_ex_ctx_change = i_ex_redirect.valid && (i_ex_redirect.kind == REDIR_START
      || i_ex_redirect.priv != ctx_r[lookup_tid].priv || lookup_cid != ctx_r[lookup_tid].cid);

  // Update the map on an accepted execute redirect
  // A reused context ID is reassigned without a flush, because selective
  // walks are not built in this version.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_valid_r <= '0;
      victim_r <= '0;
    end else if (map_update) begin
      map_valid_r[lookup_tid][lookup_cid] <= 1'b1;
      if (lookup_reuse) begin
        victim_r[lookup_tid] <= victim_r[lookup_tid] + cid_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (map_update) begin
      map_asid_r[lookup_tid][lookup_cid] <= i_ex_redirect.asid;
    end
  end

  // Give the engine the ASID of each context ID
  // An entry is read only for the context of a snooped block, which a redirect mapped first.
  assign o_asid_map = map_asid_r;

  // Track the context of each thread
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        ctx_r[t] <= '{tid: tid_t'(t), priv: PRIV_U, cid: '0};
      end
    end else if (i_redirect_ex.valid) begin
      ctx_r[i_redirect_ex.tid].priv <= i_redirect_ex.ctx.priv;
      ctx_r[i_redirect_ex.tid].cid  <= i_redirect_ex.ctx.cid;
    end
  end

  // Outputs
  assign o_mode = mode_r;
  assign o_thread_ctx = ctx_r;
  assign o_epoch = epoch_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_pred_enable[t] = rst_n && !quiesce && !walk_active;
      o_walk_charge[t] = walk_active;
    end
  end

  always_comb begin
    o_status = '0;
    o_status.mode = mode_r;
    o_status.quiesce = quiesce;
    o_status.walk_busy = walk_active;
    o_status.init_done = init_done_r;
    o_status.mode_pending = change_r != CHANGE_IDLE;
    o_status.flush_busy = 1'b0;
  end

  // Assertions
  a_walk_row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(walk_row_r) < WALK_ROWS);
  a_no_prediction_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_active || o_pred_enable == '0);
  a_walk_only_when_idle_or_changing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walk_active_r || !init_done_r || change_r == CHANGE_WALK);
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      mode_r == MODE_SINGLE || mode_r == MODE_SHARED);
  a_mode_write_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !i_mode_write || change_r == CHANGE_IDLE);
  a_accepted_redirect_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_redirect_ex.valid || (i_ex_redirect.valid && i_redirect_ex.tid == i_ex_redirect.tid
      && i_redirect_ex.ctx.cid == lookup_cid && i_redirect_ex.ctx.priv == i_ex_redirect.priv));
  a_map_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_hit & (lookup_hit - CIDS_PER_THREAD'(1))) == '0);
  a_no_flush_command :
  assert property (@(posedge clk) disable iff (!rst_n) !i_flush_valid);

`ifndef SYNTHESIS
  a_walk_row_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_r && !walk_last |=> walk_active_r && walk_row_r == $past(
      walk_row_r
  ) + 1'b1);
  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_active_r && walk_last |=> !walk_active_r);
  a_mode_write_changes_mode :
  assert property (@(posedge clk) disable iff (!rst_n) i_mode_write |=> i_ctrl.mode_req != mode_r);
  a_mode_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) change_r == CHANGE_WALK |-> $stable(
      i_ctrl.mode_req
  ));
`endif

endmodule
