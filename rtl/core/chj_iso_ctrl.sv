// Isolation, modes and table walkers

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
    input  logic                                                i_flush_valid,
    // The context ID of a kind 4 command is looked up here from its ASID.
    /* verilator lint_off UNUSEDSIGNAL */
    input  flush_sel_t                                          i_flush_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  asid_t                                               i_flush_asid,
    // The map lookup needs thread, kind, privilege and ASID of the port
    // redirect, and the context update needs thread, kind and context of the
    // accepted one. Their other fields belong to the queue.
    /* verilator lint_off UNUSEDSIGNAL */
    input  redirect_in_t                                        i_ex_redirect,
    input  redirect_t                                           i_redirect_ex,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                i_ftq_empty,
    input  logic         [NUM_THREADS-1:0][                1:0] i_pipe_inflight,
    input  logic                                                i_train_idle,
    input  logic                                                i_pcl_idle,
    input  logic                                                i_fetch_stage_empty,
    // Prediction and write fields of the grant belong to the pipe and training.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_grant_t                                         i_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    output mode_e                                               o_mode,
    output walk_t                                               o_walk,
    output logic         [NUM_THREADS-1:0]                      o_pred_enable,
    output logic         [NUM_THREADS-1:0]                      o_walk_charge,
    output logic         [NUM_THREADS-1:0]                      o_walk_request,
    output logic         [NUM_THREADS-1:0]                      o_walk_hold,
    output logic         [NUM_THREADS-1:0]                      o_queue_clear,
    output flop_clear_t  [NUM_THREADS-1:0]                      o_flop_clear,
    output tid_t                                                o_cycle_tid,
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

  typedef enum logic [1:0] {
    WALKER_IDLE,
    WALKER_HOLD,
    WALKER_RUN
  } walker_state_e;

  // Selective walk steps per mode
  localparam walk_row_t LAST_STEP_SINGLE = walk_row_t'(BIM_ROWS - 1);
  localparam walk_row_t LAST_STEP_SPLIT = walk_row_t'(BIM_ROWS / 2 - 1);

  change_state_e                                            change_r;
  logic                                                     change_flush_r;
  mode_e                                                    mode_r;
  logic                                                     walk_active_r;
  walk_row_t                                                walk_row_r;
  logic                                                     init_done_r;
  epoch_t        [    NUM_THREADS-1:0]                      epoch_r;
  ctx_t          [    NUM_THREADS-1:0]                      ctx_r;
  logic          [    NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] map_valid_r;
  asid_t         [    NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] map_asid_r;
  cid_t          [    NUM_THREADS-1:0]                      victim_r;
  tid_t                                                     cycle_tid_r;

  // Per-thread selective walker
  walker_state_e [    NUM_THREADS-1:0]                      walker_r;
  logic          [    NUM_THREADS-1:0]                      hold_count_r;
  logic          [    NUM_THREADS-1:0]                      flop_clear_r;
  flush_sel_t    [    NUM_THREADS-1:0]                      sel_r;
  walk_row_t     [    NUM_THREADS-1:0]                      step_r;
  logic          [    NUM_THREADS-1:0]                      reads_done_r;
  logic          [    NUM_THREADS-1:0]                      write_pending_r;
  walk_row_t     [    NUM_THREADS-1:0]                      write_row_r;
  flush_sel_t    [    NUM_THREADS-1:0]                      write_sel_r;
  logic          [    NUM_THREADS-1:0]                      command_r;
  logic          [    NUM_THREADS-1:0]                      epoch_stepped_r;

  logic                                                     walk_active;
  logic                                                     walk_last;
  logic                                                     walkers_idle;
  logic                                                     drained;
  logic                                                     walk_start;
  logic                                                     quiesce;
  logic                                                     flush_all;
  walk_row_t                                                last_step;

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
  logic                                                     reuse;

  tid_t                                                     flush_tid;
  logic          [CIDS_PER_THREAD-1:0]                      flush_hit;
  logic                                                     flush_any_hit;
  cid_t                                                     flush_hit_cid;
  logic                                                     flush_mapped;

  logic                                                     step_read;
  logic                                                     step_write;
  logic          [    NUM_THREADS-1:0]                      reuse_request;
  logic          [    NUM_THREADS-1:0]                      flush_request;
  logic          [    NUM_THREADS-1:0]                      selective_request;
  flush_sel_t    [    NUM_THREADS-1:0]                      request_sel;
  logic          [    NUM_THREADS-1:0]                      thread_read;
  logic          [    NUM_THREADS-1:0]                      thread_write;
  logic          [    NUM_THREADS-1:0]                      walk_end;
  logic          [    NUM_THREADS-1:0]                      walker_busy;
  logic          [    NUM_THREADS-1:0]                      walker_command;
  logic          [    NUM_THREADS-1:0]                      epoch_step;

  // Clean walk state
  // Nothing is walked while reset is held, so no array is written then.
  assign walk_active = walk_active_r && rst_n;
  assign walk_last = walk_row_r == walk_row_t'(WALK_ROWS - 1);

  // Start the clean walk once the queue, the pipeline, training and the walkers are drained
  // A change requested during the initialization walk waits for its end.
  assign walkers_idle = walker_busy == '0;
  assign drained = i_ftq_empty && i_pipe_inflight == '0 && i_train_idle && i_pcl_idle
      && i_fetch_stage_empty && walkers_idle;
  assign walk_start = change_r == CHANGE_QUIESCE && drained && !walk_active_r;

  assign quiesce = change_r != CHANGE_IDLE;
  assign flush_all = i_flush_valid && i_flush_sel.kind == FLUSH_ALL;

  // Mode change and flush-all sequence
  // A flush-all keeps the mode, because CTRL.mode_req equals the mode whenever no change runs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      change_r <= CHANGE_IDLE;
      change_flush_r <= 1'b0;
      mode_r <= MODE_SINGLE;
    end else begin
      case (change_r)
        CHANGE_IDLE: begin
          if (i_mode_write || flush_all) begin
            change_r <= CHANGE_QUIESCE;
            change_flush_r <= flush_all;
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
            change_flush_r <= 1'b0;
            mode_r <= i_ctrl.mode_req;
          end
        end
        default: begin
          change_r <= CHANGE_IDLE;
        end
      endcase
    end
  end

  // Clean walker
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

  // Cycle parity
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_tid_r <= '0;
    end else begin
      cycle_tid_r <= cycle_tid_r + tid_t'(1);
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

  // Keep replays out of the map and the context
  // A replayed block keeps the context it was predicted in, so a replay's privilege and ASID are
  // ignored. An ASID that misses the map is a context change even when the reused context ID is
  // the current one, so the new ASID never predicts from the old one's histories.
  assign lookup_reuse = !lookup_any_hit && !lookup_any_free;
  assign map_update = i_redirect_ex.valid && i_redirect_ex.kind != REDIR_REPLAY && !lookup_any_hit;
  assign reuse = map_update && lookup_reuse;

  assign o_ex_redirect_cid = lookup_cid;
  assign o_ex_ctx_change = i_ex_redirect.valid && i_ex_redirect.kind != REDIR_REPLAY
      && (i_ex_redirect.kind == REDIR_START || !lookup_any_hit
      || i_ex_redirect.priv != ctx_r[lookup_tid].priv || lookup_cid != ctx_r[lookup_tid].cid);

  // Look up the ASID of a kind 4 flush command
  assign flush_tid = i_flush_sel.tid;

  always_comb begin
    flush_hit_cid = '0;
    for (int e = CIDS_PER_THREAD - 1; e >= 0; e--) begin
      flush_hit[e] = map_valid_r[flush_tid][e] && map_asid_r[flush_tid][e] == i_flush_asid;
      if (flush_hit[e]) begin
        flush_hit_cid = cid_t'(e);
      end
    end
  end

  assign flush_any_hit = flush_hit != '0;
  assign flush_mapped  = i_flush_valid && i_flush_sel.kind == FLUSH_THREAD_ASID && flush_any_hit;

  // Update the map on an accepted execute redirect
  // A kind 4 flush keeps its map entry, because the thread may still run that ASID.
  // The ASIDs are reset too, so that the map that the engine sees is known from reset on.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_valid_r <= '0;
      map_asid_r <= '0;
      victim_r <= '0;
    end else begin
      if (map_update) begin
        map_valid_r[lookup_tid][lookup_cid] <= 1'b1;
        map_asid_r[lookup_tid][lookup_cid]  <= i_ex_redirect.asid;
        if (lookup_reuse) begin
          victim_r[lookup_tid] <= victim_r[lookup_tid] + cid_t'(1);
        end
      end
    end
  end

  // Give the engine the ASID of each context ID
  assign o_asid_map = map_asid_r;

  // Track the context of each thread
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        ctx_r[t] <= '{tid: tid_t'(t), priv: PRIV_U, cid: '0};
      end
    end else if (i_redirect_ex.valid && i_redirect_ex.kind != REDIR_REPLAY) begin
      ctx_r[i_redirect_ex.tid].priv <= i_redirect_ex.ctx.priv;
      ctx_r[i_redirect_ex.tid].cid  <= i_redirect_ex.ctx.cid;
    end
  end

  // Selective walk requests of the cycle
  // A reuse in the drain cycle or in a clean walk needs no walk, because the thread has nothing
  // in flight then and the clean walk clears every table before it predicts again. A reuse
  // earlier in a quiesce walks as usual, so its hold drops the old ASID's snoops and chains.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      reuse_request[t] = reuse && lookup_tid == tid_t'(t) && !walk_start && !walk_active_r;
      flush_request[t] = i_flush_valid && flush_tid == tid_t'(t)
          && (i_flush_sel.kind == FLUSH_THREAD || i_flush_sel.kind == FLUSH_THREAD_PRIV
          || flush_mapped);
      selective_request[t] = rst_n && (reuse_request[t] || flush_request[t]);
    end
  end

  // Pick the selection of each request
  // Two requests of one thread, or a request during the thread's own walk, walk the whole thread.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      request_sel[t] = '{kind: FLUSH_THREAD, tid: tid_t'(t), priv: PRIV_U, cid: '0};
      if (walker_r[t] == WALKER_IDLE && !(reuse_request[t] && flush_request[t])) begin
        if (reuse_request[t]) begin
          request_sel[t].kind = FLUSH_THREAD_ASID;
          request_sel[t].cid  = lookup_cid;
        end else if (i_flush_sel.kind == FLUSH_THREAD_PRIV) begin
          request_sel[t].kind = FLUSH_THREAD_PRIV;
          request_sel[t].priv = i_flush_sel.priv;
        end else if (i_flush_sel.kind == FLUSH_THREAD_ASID) begin
          request_sel[t].kind = FLUSH_THREAD_ASID;
          request_sel[t].cid  = flush_hit_cid;
        end
      end
    end
  end

  // Decode the walk grants of the cycle
  assign last_step  = mode_r == MODE_SINGLE ? LAST_STEP_SINGLE : LAST_STEP_SPLIT;
  assign step_read  = rst_n && i_grant.walk_valid && i_grant.walk_first;
  assign step_write = rst_n && i_grant.walk_valid && !i_grant.walk_first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_read[t] = step_read && i_grant.walk_tid == tid_t'(t);
      thread_write[t] = step_write && i_grant.walk_tid == tid_t'(t);
      walk_end[t] = thread_write[t] && reads_done_r[t] && walker_r[t] == WALKER_RUN;
      walker_busy[t] = walker_r[t] != WALKER_IDLE;
      walker_command[t] = walker_busy[t] && command_r[t];
    end
  end

  // Selective walkers
  // A request restarts the sequence from its next cycle. A step whose read was done still
  // writes with the selection it read with.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        walker_r[t] <= WALKER_IDLE;
      end
      hold_count_r <= '0;
      flop_clear_r <= '0;
      sel_r <= '0;
      step_r <= '0;
      reads_done_r <= '0;
      write_pending_r <= '0;
      write_row_r <= '0;
      write_sel_r <= '0;
      command_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        flop_clear_r[t] <= walker_r[t] == WALKER_HOLD && hold_count_r[t] && !selective_request[t];

        if (thread_read[t]) begin
          write_pending_r[t] <= 1'b1;
          write_row_r[t] <= step_r[t];
          write_sel_r[t] <= sel_r[t];
        end else if (thread_write[t]) begin
          write_pending_r[t] <= 1'b0;
        end

        if (selective_request[t]) begin
          walker_r[t] <= WALKER_HOLD;
          hold_count_r[t] <= 1'b0;
          sel_r[t] <= request_sel[t];
          step_r[t] <= '0;
          reads_done_r[t] <= 1'b0;
          command_r[t] <= walker_command[t] || flush_request[t];
        end else begin
          case (walker_r[t])
            WALKER_HOLD: begin
              hold_count_r[t] <= 1'b1;
              if (hold_count_r[t]) begin
                walker_r[t] <= WALKER_RUN;
              end
            end
            WALKER_RUN: begin
              if (thread_read[t]) begin
                step_r[t] <= step_r[t] + walk_row_t'(1);
                reads_done_r[t] <= step_r[t] == last_step;
              end
              if (walk_end[t]) begin
                walker_r[t]  <= WALKER_IDLE;
                command_r[t] <= 1'b0;
              end
            end
            default: begin
              walker_r[t] <= WALKER_IDLE;
            end
          endcase
        end
      end
    end
  end

  // Mark the first queue clear of each selective walk
  // A restart clears the queue again but keeps the epoch, because the thread has predicted
  // nothing since the first request. Counting restarts would let 256 of them wrap the epoch.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_stepped_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (walker_r[t] == WALKER_IDLE) begin
          epoch_stepped_r[t] <= 1'b0;
        end else if (o_queue_clear[t]) begin
          epoch_stepped_r[t] <= 1'b1;
        end
      end
    end
  end

  // Count the walks that cover each thread
  // A clean walk counts in its drain cycle and a selective walk at its first queue clear. The
  // initialization walk does not count, so both epochs leave reset at zero.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      epoch_step[t] = walk_start || (o_queue_clear[t] && !epoch_stepped_r[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (epoch_step[t]) begin
          epoch_r[t] <= epoch_r[t] + epoch_t'(1);
        end
      end
    end
  end

  // Drive the walk step
  // A clean walk cycle and a granted selective step never meet, because the drain waits for
  // every selective walk and no selective walk is requested in the drain cycle or a clean walk.
  always_comb begin
    o_walk = '0;
    o_walk.mode = mode_r;
    if (walk_active) begin
      o_walk.active = 1'b1;
      o_walk.clean = 1'b1;
      o_walk.wr = 1'b1;
      o_walk.row = walk_row_r;
      o_walk.sel.kind = FLUSH_ALL;
    end else if (step_read) begin
      o_walk.active = 1'b1;
      o_walk.rd = 1'b1;
      o_walk.late = mode_r == MODE_PART;
      o_walk.row = step_r[i_grant.walk_tid];
      o_walk.sel = sel_r[i_grant.walk_tid];
    end else if (step_write) begin
      o_walk.active = 1'b1;
      o_walk.wr = 1'b1;
      o_walk.late = mode_r == MODE_PART;
      o_walk.row = write_row_r[i_grant.walk_tid];
      o_walk.sel = write_sel_r[i_grant.walk_tid];
    end
  end

  // Outputs
  assign o_mode = mode_r;
  assign o_thread_ctx = ctx_r;
  assign o_epoch = epoch_r;
  assign o_cycle_tid = cycle_tid_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_walk_hold[t] = walker_busy[t];
      o_walk_request[t] = rst_n && walker_r[t] == WALKER_RUN && !write_pending_r[t] && !reads_done_r[t];
      o_queue_clear[t] = rst_n && walker_r[t] == WALKER_HOLD && hold_count_r[t];
      o_flop_clear[t].valid = rst_n && flop_clear_r[t];
      o_flop_clear[t].sel = sel_r[t];
      o_pred_enable[t] = rst_n && !quiesce && !walk_active && !walker_busy[t];
      o_walk_charge[t] = walk_active;
    end
  end

  always_comb begin
    o_status = '0;
    o_status.thread_walk = walker_busy;
    o_status.mode = mode_r;
    o_status.quiesce = quiesce;
    o_status.walk_busy = walk_active;
    o_status.init_done = init_done_r;
    o_status.mode_pending = quiesce && !change_flush_r;
    o_status.flush_busy = (quiesce && change_flush_r) || walker_command != '0;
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
      mode_r inside {MODE_SINGLE, MODE_SHARED, MODE_PART});
  a_mode_write_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !i_mode_write || change_r == CHANGE_IDLE);
  a_mode_req_matches_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      change_r != CHANGE_IDLE || i_mode_write || i_ctrl.mode_req == mode_r);
  a_accepted_redirect_matches_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_redirect_ex.valid || (i_ex_redirect.valid && i_redirect_ex.tid == i_ex_redirect.tid
      && i_redirect_ex.ctx.cid == lookup_cid && i_redirect_ex.ctx.priv == i_ex_redirect.priv));
  a_map_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_hit & (lookup_hit - CIDS_PER_THREAD'(1))) == '0);
  a_flush_map_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flush_hit & (flush_hit - CIDS_PER_THREAD'(1))) == '0);
  a_flush_command_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_flush_valid || (!quiesce && !i_mode_write && i_flush_sel.kind inside {FLUSH_ALL,
      FLUSH_THREAD, FLUSH_THREAD_PRIV, FLUSH_THREAD_ASID}));
  a_flush_selective_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_flush_valid || i_flush_sel.kind == FLUSH_ALL || (init_done_r
      && !walker_busy[flush_tid] && (mode_r != MODE_SINGLE || flush_tid == '0)
      && !(i_flush_sel.kind == FLUSH_THREAD_PRIV && i_flush_sel.priv == 2'd2)));
  a_no_selective_step_in_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_active_r && i_grant.walk_valid));
  a_no_walker_in_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_active_r || walkers_idle);
  a_one_step_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_walk.rd && o_walk.wr));
  a_read_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !step_read || o_walk_request[i_grant.walk_tid]);
  a_write_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !step_write || write_pending_r[i_grant.walk_tid]);
  a_steps_in_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_grant.walk_valid && mode_r == MODE_PART) || i_grant.walk_tid == cycle_tid_r);
  a_hold_stops_prediction :
  assert property (@(posedge clk) disable iff (!rst_n) (o_walk_hold & o_pred_enable) == '0);
  a_no_request_in_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_start || walk_active_r) || selective_request == '0);
  a_replay_keeps_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_ex_redirect.valid && i_ex_redirect.kind == REDIR_REPLAY) || (!o_ex_ctx_change
      && !map_update));
  a_map_miss_changes_context :
  assert property (@(posedge clk) disable iff (!rst_n) !map_update || o_ex_ctx_change);

`ifndef SYNTHESIS
  // Count the epoch steps of each selective walk sequence, saturating at two
  // A clean walk starts only with every walker idle, so a step seen while busy is selective.
  logic [NUM_THREADS-1:0][1:0] walk_epoch_steps_r;
  epoch_t [NUM_THREADS-1:0] epoch_past_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_epoch_steps_r <= '0;
      epoch_past_r <= '0;
    end else begin
      epoch_past_r <= epoch_r;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!walker_busy[t]) begin
          walk_epoch_steps_r[t] <= '0;
        end else if (epoch_r[t] != epoch_past_r[t] && walk_epoch_steps_r[t] != 2'd2) begin
          walk_epoch_steps_r[t] <= walk_epoch_steps_r[t] + 2'd1;
        end
      end
    end
  end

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

  // A step's write follows its read by one cycle, or two in partitioned mode
  a_step_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_walk.rd && mode_r != MODE_PART |=> o_walk.wr && !o_walk.clean && o_walk.row == $past(
      o_walk.row
  ) && o_walk.sel == $past(
      o_walk.sel
  ));
  a_step_write_follows_read_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_walk.rd && mode_r == MODE_PART |=> ##1 o_walk.wr && !o_walk.clean && o_walk.row == $past(
      o_walk.row, 2
  ) && o_walk.sel == $past(
      o_walk.sel, 2
  ));
  a_step_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_walk.wr && !o_walk.clean && mode_r != MODE_PART |-> $past(
      o_walk.rd
  ));
  a_step_write_after_read_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_walk.wr && !o_walk.clean && mode_r == MODE_PART |-> $past(
      o_walk.rd, 2
  ));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_walker_checks
    a_walker_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        walker_r[t] inside {WALKER_IDLE, WALKER_HOLD, WALKER_RUN});

    // Queue clear exactly two cycles after the last request
    a_queue_clear_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) o_queue_clear[t] |-> $past(
        selective_request[t], 2
    ) && !$past(
        selective_request[t]
    ));
    a_request_gives_queue_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        selective_request[t] ##1 !selective_request[t] |=> o_queue_clear[t]);

    // Flop clear exactly three cycles after the last request
    a_flop_clear_after_request :
    assert property (@(posedge clk) disable iff (!rst_n) o_flop_clear[t].valid |-> $past(
        selective_request[t], 3
    ) && !$past(
        selective_request[t], 2
    ) && !$past(
        selective_request[t]
    ));
    a_request_gives_flop_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        selective_request[t] ##1 !selective_request[t] ##1 !selective_request[t] |=> o_flop_clear[t].valid);

    // A reuse keeps its thread from predicting until its walk, or the clean walk, has ended
    a_reuse_stops_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        reuse && lookup_tid == tid_t'(t) && !(walk_active_r && walk_last) |=> !o_pred_enable[t]);

    // A replay leaves the context register alone
    a_replay_keeps_ctx_r :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_redirect_ex.valid && i_redirect_ex.tid == tid_t'(t)
        && i_redirect_ex.kind == REDIR_REPLAY |=> $stable(
        ctx_r[t]
    ));

    // A reuse holds its thread from the next cycle unless a clean walk runs then, because the
    // map entry already names the new ASID for the old ASID's snoops and chains
    a_reuse_holds_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        reuse && lookup_tid == tid_t'(t) && !(walk_active_r && walk_last)
        |=> o_walk_hold[t] || walk_active_r);

    // The epoch steps by one, exactly once in each selective walk sequence
    a_epoch_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        epoch_t'(epoch_r[t] - epoch_past_r[t]) <= epoch_t'(1));
    a_epoch_once_per_walk :
    assert property (@(posedge clk) disable iff (!rst_n) walk_epoch_steps_r[t] <= 2'd1);
    a_walk_stepped_epoch :
    assert property (@(posedge clk) disable iff (!rst_n)
        walk_end[t] |-> walk_epoch_steps_r[t] == 2'd1);
    a_walker_runs_to_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        walker_busy[t] && !walk_end[t] |=> walker_busy[t]);
    a_walk_end_after_last_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        walker_busy[t] && !selective_request[t] ##1 !walker_busy[t] |-> $past(
        reads_done_r[t] && thread_write[t]
    ));
  end
`endif

endmodule
