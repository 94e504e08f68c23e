// Retire training

module chj_train
  import chj_bpu_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mode_e                          i_mode,
    // The queue fills in the record fields that training does not read
    // (TAGE, ITTAGE and pre-computation metadata of units not built yet).
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_rec_t  [RETIRE_LANES-1:0] i_rec,
    input  redirect_t                      i_redirect_ex,
    input  walk_t                          i_walk,
    input  slot_grant_t                    i_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  epoch_t      [ NUM_THREADS-1:0] i_epoch,
    output logic        [ NUM_THREADS-1:0] o_write_request,
    output btb_wr_t                        o_btb_wr,
    output bim_wr_t                        o_bim_wr,
    output logic                           o_idle,
    output err_t                           o_err,
    output events_t     [ NUM_THREADS-1:0] o_events
);

  localparam int QUEUE_PTR_W = $clog2(UPDATE_QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = $clog2(UPDATE_QUEUE_DEPTH + 1);

  // Pending write of one BTB way, completed with the block tag at the block end
  typedef struct packed {
    slot_t    slot;
    logic     rvc;
    br_type_e br_type;
    pc_t      target;
  } way_write_t;

  // Block in progress
  typedef struct packed {
    logic                      active;
    logic [BTB_WAYS-1:0]       way_we;
    way_write_t [BTB_WAYS-1:0] way;
    bim_row_t                  bim_row;
    logic                      bim_trained;
    logic [WINDOW_HW-1:0]      retired;
  } accum_t;

  typedef struct packed {
    logic valid;
    pc_t  pc;
    ctx_t ctx;
  } filter_entry_t;

  // Entry 0 is the newest allocation
  typedef filter_entry_t [ALLOC_FILTER_DEPTH-1:0] filter_t;

  typedef struct packed {
    btb_wr_t btb;
    bim_wr_t bim;
  } update_t;

  // State that one lane reads and the next lane sees updated
  typedef struct packed {
    accum_t               accum;
    filter_t              filter;
    logic [BTB_WAY_W-1:0] victim;
  } lane_state_t;

  typedef struct packed {
    logic retired_cond;
    logic retired_ind;
    logic retired_ret;
    logic cond_mispredict;
    logic ind_mispredict;
    logic ret_mispredict;
  } lane_events_t;

  typedef struct packed {
    lane_state_t  state;
    logic         push;
    update_t      update;
    lane_events_t events;
  } lane_result_t;

  // Saturating 2-bit counter step
  function automatic logic [1:0] counter_step(logic [1:0] ctr, logic taken);
    if (taken) begin
      return ctr == 2'b11 ? ctr : ctr + 2'b01;
    end
    return ctr == 2'b00 ? ctr : ctr - 2'b01;
  endfunction

  // Bimodal row that a block update starts from
  function automatic bim_row_t base_row(bim_row_t read_row, ctx_t ctx);
    bim_row_t row;
    if (read_row.valid && read_row.ctx == ctx) begin
      row = read_row;
    end else begin
      row.valid = 1'b1;
      row.ctx   = ctx;
      for (int i = 0; i < BR_SLOTS; i++) begin
        row.ctr[i] = BIM_CTR_RESET;
      end
    end
    return row;
  endfunction

  // Train with one retire record
  // A record that must not train (not valid, stale epoch, walk) arrives here
  // with valid clear and leaves the state untouched.
  function automatic lane_result_t train_lane(lane_state_t state, train_rec_t rec, mode_e mode);
    lane_result_t                 result;
    accum_t                       accum;
    // The TAGE, ITTAGE and pre-computation fields train units not built yet.
    /* verilator lint_off UNUSEDSIGNAL */
    meta_t                        meta;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_t                        slot;
    br_type_e                     br_type;
    logic                         mispredict;
    logic                         hit;
    logic         [BTB_WAY_W-1:0] hit_way;
    logic                         held;
    logic                         free;
    logic         [BTB_WAY_W-1:0] free_way;
    logic         [BTB_WAY_W-1:0] alloc_way;
    pc_t                          branch_pc;
    way_write_t                   way_write;
    logic         [ BTB_WAYS-1:0] invalidate;
    slot_t                        way_slot;

    result = '0;
    result.state = state;
    if (!rec.valid) begin
      return result;
    end

    meta = rec.meta;
    slot = rec.rec.slot;
    br_type = rec.rec.br_type;
    mispredict = rec.redirected && rec.redirect_slot == slot;
    branch_pc = {pc_window(meta.start_pc), slot};
    way_write = '{slot: slot, rvc: rec.rec.rvc, br_type: br_type, target: rec.rec.target};

    // Open the block on its first record
    accum = state.accum;
    if (!accum.active) begin
      accum = '0;
      accum.active = 1'b1;
      accum.bim_row = base_row(meta.bim_row, meta.ctx);
    end

    if (br_type != BR_NONE) begin
      accum.retired[slot] = 1'b1;

      // Train the bimodal counter of this conditional
      if (br_type == BR_COND) begin
        for (int i = 0; i < BR_SLOTS; i++) begin
          if (meta.cond_valid[i] && meta.cond_slot[i] == slot) begin
            accum.bim_trained = 1'b1;
            accum.bim_row.ctr[i] = counter_step(accum.bim_row.ctr[i], rec.rec.taken);
          end
        end
      end

      // Find the way that holds this slot
      hit = 1'b0;
      hit_way = '0;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (meta.btb[w].hit && meta.btb[w].slot == slot) begin
          hit = 1'b1;
          hit_way = BTB_WAY_W'(w);
        end
      end

      // Correct a hit way
      if (hit) begin
        if (br_type != meta.btb[hit_way].br_type || rec.rec.rvc != meta.btb[hit_way].rvc
            || (rec.rec.taken && mispredict)) begin
          accum.way_we[hit_way] = 1'b1;
          accum.way[hit_way] = way_write;
        end
      end else if (rec.rec.taken) begin
        // Skip a branch allocated recently
        held = 1'b0;
        for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
          if (state.filter[f].valid && state.filter[f].pc == branch_pc
              && state.filter[f].ctx == meta.ctx) begin
            held = 1'b1;
          end
        end

        // Allocate a taken branch that missed
        if (!held) begin
          free = 1'b0;
          free_way = '0;
          for (int w = BTB_WAYS - 1; w >= 0; w--) begin
            if (!meta.btb[w].valid && !accum.way_we[w]) begin
              free = 1'b1;
              free_way = BTB_WAY_W'(w);
            end
          end
          if (free) begin
            alloc_way = free_way;
          end else begin
            alloc_way = state.victim;
            result.state.victim = state.victim + BTB_WAY_W'(1);
          end
          accum.way_we[alloc_way] = 1'b1;
          accum.way[alloc_way] = way_write;

          for (int f = ALLOC_FILTER_DEPTH - 1; f > 0; f--) begin
            result.state.filter[f] = state.filter[f-1];
          end
          result.state.filter[0] = '{valid: 1'b1, pc: branch_pc, ctx: meta.ctx};
        end
      end

      // Count retired branches and their mispredictions
      result.events.retired_cond = br_type == BR_COND;
      result.events.retired_ind = br_type inside {BR_JALR, BR_ICALL};
      result.events.retired_ret = br_type == BR_RET;
      result.events.cond_mispredict = mispredict && br_type == BR_COND;
      result.events.ind_mispredict = mispredict && br_type inside {BR_JALR, BR_ICALL};
      result.events.ret_mispredict = mispredict && br_type == BR_RET;
    end

    // Close the block into one update
    if (rec.rec.block_end) begin
      // Invalidate hit ways between the start and the end that did not retire
      // A way already written by this block keeps that write.
      for (int w = 0; w < BTB_WAYS; w++) begin
        way_slot = meta.btb[w].slot;
        invalidate[w] = meta.btb[w].hit && !accum.way_we[w] && way_slot >= rec.start_slot
            && way_slot <= slot && !accum.retired[way_slot];
      end

      result.update.btb.set = btb_set(meta.start_pc, meta.ctx.tid, mode);
      for (int w = 0; w < BTB_WAYS; w++) begin
        result.update.btb.way_we[w] = accum.way_we[w] || invalidate[w];
        if (accum.way_we[w]) begin
          result.update.btb.data[w] = '{
              valid: 1'b1,
              tag: btb_tag(meta.start_pc),
              ctx: meta.ctx,
              slot: accum.way[w].slot,
              rvc: accum.way[w].rvc,
              br_type: accum.way[w].br_type,
              target: accum.way[w].target
          };
        end
      end

      // Write the row only when a retired conditional trained it
      result.update.bim.we = accum.bim_trained && accum.bim_row != meta.bim_row;
      result.update.bim.idx = meta.bim_idx;
      result.update.bim.row = accum.bim_row;

      result.push = result.update.btb.way_we != '0 || result.update.bim.we;
      accum = '0;
    end

    result.state.accum = accum;
    return result;
  endfunction

  accum_t       [ NUM_THREADS-1:0]                         accum_r;
  filter_t      [ NUM_THREADS-1:0]                         filter_r;
  logic         [   BTB_WAY_W-1:0]                         victim_r;
  logic         [ NUM_THREADS-1:0]                         start_clear_r;
  update_t      [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] queue_r;
  logic         [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_head_r;
  logic         [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_tail_r;
  logic         [ NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] queue_count_r;

  logic         [ NUM_THREADS-1:0]                         walk_cover;
  train_rec_t   [RETIRE_LANES-1:0]                         lane_rec;
  tid_t         [RETIRE_LANES-1:0]                         lane_tid;
  lane_state_t  [RETIRE_LANES-1:0]                         lane_in;
  lane_result_t [RETIRE_LANES-1:0]                         lane_out;
  logic                                                    same_thread;
  logic         [ NUM_THREADS-1:0]                         room_one;
  logic         [ NUM_THREADS-1:0]                         room_two;
  logic         [RETIRE_LANES-1:0]                         push;
  logic         [RETIRE_LANES-1:0]                         drop;
  logic         [RETIRE_LANES-1:0][       QUEUE_PTR_W-1:0] push_slot;
  logic         [ NUM_THREADS-1:0]                         pop;
  logic         [ NUM_THREADS-1:0][                   1:0] push_count;
  accum_t       [ NUM_THREADS-1:0]                         accum_nxt;
  filter_t      [ NUM_THREADS-1:0]                         filter_nxt;
  logic         [ NUM_THREADS-1:0]                         accum_busy;
  logic         [ NUM_THREADS-1:0]                         queue_busy;
  update_t                                                 write_entry;

  // Threads covered by the walk in this cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      walk_cover[t] = i_walk.active
          && (i_walk.clean || i_walk.sel.kind == FLUSH_ALL || i_walk.sel.tid == tid_t'(t));
    end
  end

  // Keep the records that train
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      lane_tid[l] = i_rec[l].rec.tid;
      lane_rec[l] = i_rec[l];
      lane_rec[l].valid = i_rec[l].valid && i_rec[l].meta.epoch == i_epoch[lane_tid[l]]
          && !walk_cover[lane_tid[l]];
    end
  end

  // Run lane 0, then lane 1 on the state lane 0 left
  // The victim counter is global, the accumulator and filter are per thread.
  assign same_thread = lane_tid[1] == lane_tid[0];

  always_comb begin
    lane_in[0].accum = accum_r[lane_tid[0]];
    lane_in[0].filter = filter_r[lane_tid[0]];
    lane_in[0].victim = victim_r;
    lane_out[0] = train_lane(lane_in[0], lane_rec[0], i_mode);

    lane_in[1].accum = same_thread ? lane_out[0].state.accum : accum_r[lane_tid[1]];
    lane_in[1].filter = same_thread ? lane_out[0].state.filter : filter_r[lane_tid[1]];
    lane_in[1].victim = lane_out[0].state.victim;
    lane_out[1] = train_lane(lane_in[1], lane_rec[1], i_mode);
  end

  // Next accumulator and filter per thread
  // A start redirect registered last cycle clears the block after this
  // cycle's records, because the squashed block never sends its end.
  always_comb begin
    accum_nxt  = accum_r;
    filter_nxt = filter_r;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (lane_rec[l].valid) begin
        accum_nxt[lane_tid[l]]  = lane_out[l].state.accum;
        filter_nxt[lane_tid[l]] = lane_out[l].state.filter;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (start_clear_r[t] || walk_cover[t]) begin
        accum_nxt[t] = '0;
      end
      if (walk_cover[t]) begin
        filter_nxt[t] = '0;
      end
    end
  end

  // Push block updates, dropping those that find the queue full
  // A write slot in the same cycle does not make room for a push. Lane 1
  // finds one entry less when lane 0 pushed into the same queue.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      room_one[t] = 32'(queue_count_r[t]) < UPDATE_QUEUE_DEPTH;
      room_two[t] = 32'(queue_count_r[t]) < UPDATE_QUEUE_DEPTH - 1;
    end

    push[0] = lane_out[0].push && room_one[lane_tid[0]];
    push[1] = lane_out[1].push
        && (same_thread && lane_out[0].push ? room_two[lane_tid[1]] : room_one[lane_tid[1]]);
    for (int l = 0; l < RETIRE_LANES; l++) begin
      drop[l] = lane_out[l].push && !push[l];
    end

    push_slot[0] = queue_tail_r[lane_tid[0]];
    push_slot[1] = queue_tail_r[lane_tid[1]] + QUEUE_PTR_W'(same_thread && push[0]);

    for (int t = 0; t < NUM_THREADS; t++) begin
      push_count[t] = 2'(push[0] && lane_tid[0] == tid_t'(t))
          + 2'(push[1] && lane_tid[1] == tid_t'(t));
    end
  end

  // Write the queue head in the granted write slot
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pop[t] = i_grant.write_valid && i_grant.write_tid == tid_t'(t);
      queue_busy[t] = queue_count_r[t] != '0;
      accum_busy[t] = accum_r[t].active;
      o_write_request[t] = queue_busy[t] && !walk_cover[t];
    end
  end

  always_comb begin
    write_entry = '0;
    if (i_grant.write_valid) begin
      write_entry = queue_r[i_grant.write_tid][queue_head_r[i_grant.write_tid]];
    end
  end

  assign o_btb_wr = write_entry.btb;
  assign o_bim_wr = write_entry.bim;

  // Accumulators, filters and redirect stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accum_r <= '0;
      filter_r <= '0;
      victim_r <= '0;
      start_clear_r <= '0;
    end else begin
      accum_r  <= accum_nxt;
      filter_r <= filter_nxt;
      victim_r <= lane_out[RETIRE_LANES-1].state.victim;
      for (int t = 0; t < NUM_THREADS; t++) begin
        start_clear_r[t] <= i_redirect_ex.valid && i_redirect_ex.kind == REDIR_START
            && i_redirect_ex.tid == tid_t'(t);
      end
    end
  end

  // Queue pointers
  // A walk that covers the thread empties its queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (walk_cover[t]) begin
          queue_head_r[t]  <= '0;
          queue_tail_r[t]  <= '0;
          queue_count_r[t] <= '0;
        end else begin
          queue_head_r[t] <= queue_head_r[t] + QUEUE_PTR_W'(pop[t]);
          queue_tail_r[t] <= queue_tail_r[t] + QUEUE_PTR_W'(push_count[t]);
          queue_count_r[t] <= queue_count_r[t] - QUEUE_CNT_W'(pop[t]) + QUEUE_CNT_W'(push_count[t]);
        end
      end
    end
  end

  // Queue entries
  always_ff @(posedge clk) begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (push[l]) begin
        queue_r[lane_tid[l]][push_slot[l]] <= lane_out[l].update;
      end
    end
  end

  // Idle when nothing is queued, open or arriving
  always_comb begin
    o_idle = queue_busy == '0 && accum_busy == '0;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (i_rec[l].valid) begin
        o_idle = 1'b0;
      end
    end
  end

  // Errors and events
  always_comb begin
    o_err = '0;
    o_err.update_drop = drop != '0;
  end

  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].write_stolen = {1'b0, pop[t]};
      for (int l = 0; l < RETIRE_LANES; l++) begin
        if (lane_rec[l].valid && lane_tid[l] == tid_t'(t)) begin
          o_events[t].retired_cond += {1'b0, lane_out[l].events.retired_cond};
          o_events[t].retired_ind += {1'b0, lane_out[l].events.retired_ind};
          o_events[t].retired_ret += {1'b0, lane_out[l].events.retired_ret};
          o_events[t].cond_mispredict += {1'b0, lane_out[l].events.cond_mispredict};
          o_events[t].ind_mispredict += {1'b0, lane_out[l].events.ind_mispredict};
          o_events[t].ret_mispredict += {1'b0, lane_out[l].events.ret_mispredict};
          o_events[t].updates_dropped += {1'b0, drop[l]};
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_r[t]) <= UPDATE_QUEUE_DEPTH);
    a_queue_pointer_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_tail_r[t] == queue_head_r[t] + QUEUE_PTR_W'(queue_count_r[t]));
    a_no_request_while_walking :
    assert property (@(posedge clk) disable iff (!rst_n) !walk_cover[t] || !o_write_request[t]);
  end

  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_lane_checks
    a_record_thread_matches_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_rec[l].valid || lane_rec[l].meta.ctx.tid == lane_rec[l].rec.tid);
    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(push[l] && drop[l]) && (push[l] || drop[l]) == lane_out[l].push);
  end

  a_write_grant_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || queue_count_r[i_grant.write_tid] != '0);
  a_write_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || o_write_request[i_grant.write_tid]);
  a_grant_one_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_grant.write_valid && i_grant.pred_valid) && (pop & (pop - NUM_THREADS'(1))) == '0);
  a_no_write_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) !i_walk.active || !i_grant.write_valid);
  a_write_has_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || o_btb_wr.way_we != '0 || o_bim_wr.we);

endmodule
