// Return stacks

module chj_ras
  import chj_bpu_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           i_s2_valid,
    input  tid_t                                           i_s2_tid,
    input  ctx_t                                           i_s2_ctx,
    input  window_t                                        i_s2_window,
    // verilator lint_off UNUSEDSIGNAL
    // Only the end slot, end rvc and end type decide a push or a pop.
    input  block_pred_t                                    i_s2_pred,
    // verilator lint_on UNUSEDSIGNAL
    output ras_pred_t                                      o_s2_pred,
    output ras_ckpt_t   [ NUM_THREADS-1:0]                 o_ckpt,
    // verilator lint_off UNUSEDSIGNAL
    // The history part of the checkpoint and the redirect target belong to other units.
    input  repair_t     [ NUM_THREADS-1:0]                 i_repair,
    // verilator lint_on UNUSEDSIGNAL
    input  ctx_t        [ NUM_THREADS-1:0]                 i_thread_ctx,
    // verilator lint_off UNUSEDSIGNAL
    // A retired call needs only its type, slot, rvc, window and context.
    input  train_rec_t  [RETIRE_LANES-1:0]                 i_train_rec,
    // Only the first cycle of a clean walk matters.
    input  walk_t                                          i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [RETIRE_LANES-1:0]                 i_rec_trains,
    input  flop_clear_t [ NUM_THREADS-1:0]                 i_flop_clear,
    output logic        [ NUM_THREADS-1:0][RAS_QPTR_W-1:0] o_live
);

  typedef logic [RAS_PTR_W-1:0] ras_idx_t;
  typedef logic [RAS_QPTR_W-1:0] ras_qptr_t;
  typedef logic [RAS_DEPTH_W-1:0] ras_depth_t;
  typedef logic [RAS_DEPTH-1:0] ras_vec_t;

  typedef struct packed {
    pc_t  addr;
    ctx_t ctx;
  } ras_data_t;

  typedef struct packed {
    logic      valid;
    ras_qptr_t top;
  } ras_link_t;

  // Entry that the next return would read, before the context compare
  typedef struct packed {
    logic      hit;
    ras_data_t data;
  } ras_read_t;

  localparam ras_depth_t CVALID_MAX = ras_depth_t'(RAS_DEPTH);

  // Increment a window with a log-depth carry prefix
  // The window comes late with the repair checkpoint and the retire metadata, so the carry is
  // not left to a ripple chain.
  function automatic window_t window_increment(window_t window);
    window_t ones_below;
    ones_below = window;
    for (int step = 1; step < WINDOW_W; step = step * 2) begin
      ones_below = ones_below & ((ones_below << step) | window_t'((1 << step) - 1));
    end
    return window ^ {ones_below[WINDOW_W-2:0], 1'b1};
  endfunction

  function automatic pc_t return_addr(window_t window, slot_t slot, logic rvc);
    logic [SLOT_W:0] sum;
    sum = {1'b0, slot} + (rvc ? (SLOT_W + 1)'(1) : (SLOT_W + 1)'(2));
    return {sum[SLOT_W] ? window_increment(window) : window, sum[SLOT_W-1:0]};
  endfunction

  function automatic logic is_live(ras_qptr_t index, ras_qptr_t bottom, ras_qptr_t alloc);
    return ras_qptr_t'(index - bottom) < ras_qptr_t'(alloc - bottom);
  endfunction

  function automatic logic is_push(br_type_e br_type);
    return br_type == BR_CALL || br_type == BR_ICALL;
  endfunction

  // Committed stacks
  ras_vec_t   [ NUM_THREADS-1:0]                   cstack_valid_r;
  ras_data_t  [ NUM_THREADS-1:0][   RAS_DEPTH-1:0] cstack_r;
  ras_depth_t [ NUM_THREADS-1:0]                   cdepth_r;
  ras_depth_t [ NUM_THREADS-1:0]                   cvalid_r;

  // Speculative queues
  ras_vec_t   [ NUM_THREADS-1:0]                   queue_valid_r;
  ras_data_t  [ NUM_THREADS-1:0][   RAS_DEPTH-1:0] queue_data_r;
  ras_link_t  [ NUM_THREADS-1:0][   RAS_DEPTH-1:0] queue_link_r;
  ras_ckpt_t  [ NUM_THREADS-1:0]                   spec_r;
  ras_qptr_t  [ NUM_THREADS-1:0]                   bottom_r;

  // Registered copy of each thread's next read
  ras_read_t  [ NUM_THREADS-1:0]                   pred_r;

  logic                                            clear;
  pc_t                                             s2_push_addr;
  pc_t        [RETIRE_LANES-1:0]                   retire_addr;
  logic       [ NUM_THREADS-1:0][RETIRE_LANES-1:0] cwrite_en;
  ras_idx_t   [ NUM_THREADS-1:0][RETIRE_LANES-1:0] cwrite_idx;
  ras_vec_t   [ NUM_THREADS-1:0]                   cstack_we;
  ras_vec_t   [ NUM_THREADS-1:0]                   cstack_wvalid;
  ras_vec_t   [ NUM_THREADS-1:0]                   cstack_kill;
  ras_vec_t   [ NUM_THREADS-1:0]                   queue_kill;
  ras_vec_t   [ NUM_THREADS-1:0]                   cstack_valid_nxt;
  ras_vec_t   [ NUM_THREADS-1:0]                   queue_valid_nxt;
  ras_data_t  [ NUM_THREADS-1:0][             1:0] cstack_wdata;
  ras_depth_t [ NUM_THREADS-1:0]                   cdepth_nxt;
  ras_depth_t [ NUM_THREADS-1:0]                   cvalid_nxt;
  ras_qptr_t  [ NUM_THREADS-1:0]                   bottom_nxt;
  ras_ckpt_t  [ NUM_THREADS-1:0]                   base;
  logic       [ NUM_THREADS-1:0][             1:0] push_choice;
  logic       [ NUM_THREADS-1:0][             1:0] pop_choice;
  ras_ckpt_t  [ NUM_THREADS-1:0][             1:0] spec_choice;
  ras_read_t  [ NUM_THREADS-1:0][             1:0] pred_choice;
  logic       [ NUM_THREADS-1:0]                   push;
  ras_data_t  [ NUM_THREADS-1:0]                   push_data;
  ras_link_t  [ NUM_THREADS-1:0]                   base_link;
  ras_ckpt_t  [ NUM_THREADS-1:0]                   spec_nxt;
  ras_read_t  [ NUM_THREADS-1:0]                   pred_nxt;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  // Find the entries that a selective walk's flop clear removes
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < RAS_DEPTH; i++) begin
        cstack_kill[t][i] = i_flop_clear[t].valid &&
            sel_match(i_flop_clear[t].sel, cstack_valid_r[t][i], cstack_r[t][i].ctx);
        queue_kill[t][i] = i_flop_clear[t].valid &&
            sel_match(i_flop_clear[t].sel, queue_valid_r[t][i], queue_data_r[t][i].ctx);
      end
    end
  end

  // Form the return addresses of the s2 block and the retired calls
  assign s2_push_addr = return_addr(i_s2_window, i_s2_pred.end_slot, i_s2_pred.end_rvc);

  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      retire_addr[l] = return_addr(pc_window(i_train_rec[l].meta.start_pc), i_train_rec[l].rec.slot,
                                   i_train_rec[l].rec.rvc);
    end
  end

  // Apply retired calls and returns, lane 0 first
  // Retire goes before the repair and the s2 update of the same cycle, so their live tests see
  // the new bottom. The bottom follows the blocks that pushed, not the retired call types.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ras_depth_t cdepth;
      ras_depth_t cvalid;
      ras_qptr_t  bottom;
      cdepth = cdepth_r[t];
      cvalid = cvalid_r[t];
      bottom = bottom_r[t];
      for (int l = 0; l < RETIRE_LANES; l++) begin
        cwrite_en[t][l]  = 1'b0;
        cwrite_idx[t][l] = ras_idx_t'(cdepth);
        if (i_train_rec[l].valid && i_train_rec[l].rec.tid == tid_t'(t)) begin
          if (is_push(i_train_rec[l].rec.br_type)) begin
            cwrite_en[t][l] = 1'b1;
            cdepth = cdepth + ras_depth_t'(1);
            if (cvalid != CVALID_MAX) begin
              cvalid = cvalid + ras_depth_t'(1);
            end
          end else if (i_train_rec[l].rec.br_type == BR_RET) begin
            cdepth = cdepth - ras_depth_t'(1);
            if (cvalid != '0) begin
              cvalid = cvalid - ras_depth_t'(1);
            end
          end
          if (i_train_rec[l].rec.block_end && i_train_rec[l].ras_push) begin
            bottom = bottom + ras_qptr_t'(1);
          end
        end
      end
      cdepth_nxt[t] = cdepth;
      cvalid_nxt[t] = clear ? '0 : cvalid;
      bottom_nxt[t] = bottom;
    end
  end

  // Steer the retired calls to even and odd entries
  // Two calls of one thread in one cycle land on consecutive entries, so each parity has one
  // writer and no entry needs a per-lane data mux. A call whose record trains nothing writes
  // its entry invalid, so a block from before a walk cannot bring back what the walk removed.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cstack_we[t] = '0;
      cstack_wvalid[t] = '0;
      for (int l = 0; l < RETIRE_LANES; l++) begin
        if (cwrite_en[t][l]) begin
          cstack_we[t][cwrite_idx[t][l]] = 1'b1;
          cstack_wvalid[t][cwrite_idx[t][l]] = i_rec_trains[l];
        end
      end
      for (int p = 0; p < 2; p++) begin
        cstack_wdata[t][p] = '{addr: retire_addr[0], ctx: i_train_rec[0].meta.ctx};
        for (int l = 1; l < RETIRE_LANES; l++) begin
          if (cwrite_en[t][l] && cwrite_idx[t][l][0] == p[0]) begin
            cstack_wdata[t][p] = '{addr: retire_addr[l], ctx: i_train_rec[l].meta.ctx};
          end
        end
      end
    end
  end

  // Choose the speculative operation of each thread for both s2 outcomes
  // Index 1 assumes that the s2 block is written and index 0 that it is not. The write decision
  // comes late with the redirect range checks, so it only selects between the two at the end.
  // A repair and an s2 update of one thread never meet, and the repair wins if they do.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      br_type_e repair_type;
      br_type_e s2_type;
      base[t] = spec_r[t];
      repair_type = BR_NONE;
      s2_type = BR_NONE;
      push_data[t].addr = s2_push_addr;
      push_data[t].ctx = i_s2_ctx;
      if (i_repair[t].valid) begin
        if (i_repair[t].restore) begin
          base[t] = i_repair[t].ckpt.ras;
          base[t].top_valid = i_repair[t].ckpt.ras.top_valid &&
              is_live(i_repair[t].ckpt.ras.top, bottom_nxt[t], i_repair[t].ckpt.ras.alloc);
        end
        if (i_repair[t].apply) begin
          repair_type = i_repair[t].br_type;
        end
        s2_type = repair_type;
        push_data[t].addr = return_addr(i_repair[t].ckpt.window, i_repair[t].slot, i_repair[t].rvc);
        push_data[t].ctx = i_thread_ctx[t];
      end else if (i_s2_tid == tid_t'(t)) begin
        s2_type = i_s2_pred.end_type;
      end
      push_choice[t][0] = is_push(repair_type);
      pop_choice[t][0] = repair_type == BR_RET;
      push_choice[t][1] = is_push(s2_type);
      pop_choice[t][1] = s2_type == BR_RET;
      base_link[t] = queue_link_r[t][ras_idx_t'(base[t].top)];
    end
  end

  // Move the pointers
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int w = 0; w < 2; w++) begin
        spec_choice[t][w] = base[t];
        if (push_choice[t][w]) begin
          spec_choice[t][w].top_valid = 1'b1;
          spec_choice[t][w].top = base[t].alloc;
          spec_choice[t][w].alloc = base[t].alloc + ras_qptr_t'(1);
          spec_choice[t][w].depth = base[t].depth + ras_depth_t'(1);
        end else if (pop_choice[t][w]) begin
          if (base[t].top_valid) begin
            spec_choice[t][w].top = base_link[t].top;
            spec_choice[t][w].top_valid = base_link[t].valid;
          end
          spec_choice[t][w].depth = base[t].depth - ras_depth_t'(1);
        end

        // Drop a top that is no longer live
        spec_choice[t][w].top_valid = spec_choice[t][w].top_valid &&
            is_live(spec_choice[t][w].top, bottom_nxt[t], spec_choice[t][w].alloc);
      end
    end
  end

  // Form the next valid bits
  // The flop clear acts on the state at the start of the cycle, and the writes of the cycle land
  // after it. The clean walk clear goes last, so an entry written in its first cycle ends invalid.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cstack_valid_nxt[t] = (cstack_valid_r[t] & ~cstack_kill[t] & ~cstack_we[t])
          | (cstack_we[t] & cstack_wvalid[t]);
      queue_valid_nxt[t] = queue_valid_r[t] & ~queue_kill[t];
      if (push[t]) begin
        queue_valid_nxt[t][ras_idx_t'(base[t].alloc)] = 1'b1;
      end
      if (clear) begin
        cstack_valid_nxt[t] = '0;
        queue_valid_nxt[t]  = '0;
      end
    end
  end

  // Form the read that the next cycle would make
  // A push makes its own entry the top, so its data bypasses the queue and the late s2 fields
  // never pass through the 32-way read mux.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int w = 0; w < 2; w++) begin
        ras_idx_t  cindex;
        logic      centry_valid;
        ras_data_t centry;
        logic      cin_range;
        cindex = ras_idx_t'(spec_choice[t][w].depth - ras_depth_t'(1));
        centry_valid = cstack_valid_r[t][cindex] && !cstack_kill[t][cindex];
        centry = cstack_r[t][cindex];
        for (int l = 0; l < RETIRE_LANES; l++) begin
          if (cwrite_en[t][l] && cwrite_idx[t][l] == cindex) begin
            centry_valid = i_rec_trains[l];
            centry.addr  = retire_addr[l];
            centry.ctx   = i_train_rec[l].meta.ctx;
          end
        end
        cin_range = ras_depth_t'(cdepth_nxt[t] - spec_choice[t][w].depth) < cvalid_nxt[t];

        if (spec_choice[t][w].top_valid) begin
          if (push_choice[t][w]) begin
            pred_choice[t][w].hit  = 1'b1;
            pred_choice[t][w].data = push_data[t];
          end else begin
            pred_choice[t][w].hit  = queue_valid_r[t][ras_idx_t'(spec_choice[t][w].top)]
                && !queue_kill[t][ras_idx_t'(spec_choice[t][w].top)];
            pred_choice[t][w].data = queue_data_r[t][ras_idx_t'(spec_choice[t][w].top)];
          end
        end else begin
          pred_choice[t][w].hit  = cin_range && centry_valid;
          pred_choice[t][w].data = centry;
        end
        pred_choice[t][w].hit = pred_choice[t][w].hit && !clear;
        if (!pred_choice[t][w].hit) begin
          pred_choice[t][w].data = '0;
        end
      end
    end
  end

  // Select the outcome of the s2 write
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      push[t] = push_choice[t][i_s2_valid];
      spec_nxt[t] = spec_choice[t][i_s2_valid];
      pred_nxt[t] = pred_choice[t][i_s2_valid];
    end
  end

  // Update pointers, counters and valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cstack_valid_r <= '0;
      cdepth_r       <= '0;
      cvalid_r       <= '0;
      queue_valid_r  <= '0;
      spec_r         <= '0;
      bottom_r       <= '0;
      pred_r         <= '0;
    end else begin
      cstack_valid_r <= cstack_valid_nxt;
      queue_valid_r <= queue_valid_nxt;
      cdepth_r <= cdepth_nxt;
      cvalid_r <= cvalid_nxt;
      spec_r <= spec_nxt;
      bottom_r <= bottom_nxt;
      pred_r <= pred_nxt;
    end
  end

  // Write entry payloads
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < RAS_DEPTH; i++) begin
        if (cstack_we[t][i]) begin
          cstack_r[t][i] <= cstack_wdata[t][i%2];
        end
      end
      if (push[t]) begin
        queue_data_r[t][ras_idx_t'(base[t].alloc)] <= push_data[t];
        queue_link_r[t][ras_idx_t'(base[t].alloc)] <= '{
            valid: base[t].top_valid,
            top: base[t].top
        };
      end
    end
  end

  // Drive the outputs
  assign o_s2_pred.valid = pred_r[i_s2_tid].hit && pred_r[i_s2_tid].data.ctx == i_s2_ctx;
  assign o_s2_pred.pc = pred_r[i_s2_tid].data.addr;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_ckpt[t] = spec_r[t];
      o_live[t] = spec_r[t].alloc - bottom_r[t];
    end
  end

  // Assertions
  ras_read_t [NUM_THREADS-1:0] direct_read;
  ras_ckpt_t [NUM_THREADS-1:0] repair_base;
  ras_link_t [NUM_THREADS-1:0] repair_link;
  br_type_e  [NUM_THREADS-1:0] repair_type;

  // Expected pointers after a repair, written apart from the update logic above
  function automatic ras_ckpt_t repair_expect(ras_ckpt_t from, logic restored, ras_link_t link,
                                              br_type_e br_type, ras_qptr_t bottom);
    ras_ckpt_t expect_ptr;
    logic      start_valid;
    start_valid = from.top_valid
        && (!restored || ras_qptr_t'(from.top - bottom) < ras_qptr_t'(from.alloc - bottom));
    expect_ptr = from;
    case (br_type)
      BR_CALL, BR_ICALL: begin
        expect_ptr = '{
            top_valid: 1'b1,
            top: from.alloc,
            alloc: from.alloc + ras_qptr_t'(1),
            depth: from.depth + ras_depth_t'(1)
        };
      end
      BR_RET: begin
        expect_ptr.depth = from.depth - ras_depth_t'(1);
        expect_ptr.top = start_valid ? link.top : from.top;
        expect_ptr.top_valid = start_valid && link.valid;
      end
      default: expect_ptr.top_valid = start_valid;
    endcase
    expect_ptr.top_valid = expect_ptr.top_valid
        && ras_qptr_t'(expect_ptr.top - bottom) < ras_qptr_t'(expect_ptr.alloc - bottom);
    return expect_ptr;
  endfunction

  // Read the state directly, as s2 would without the registered copy
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ras_idx_t cindex;
      direct_read[t] = '0;
      cindex = ras_idx_t'(spec_r[t].depth - ras_depth_t'(1));
      if (spec_r[t].top_valid) begin
        direct_read[t].hit  = queue_valid_r[t][ras_idx_t'(spec_r[t].top)];
        direct_read[t].data = queue_data_r[t][ras_idx_t'(spec_r[t].top)];
      end else if (ras_depth_t'(cdepth_r[t] - spec_r[t].depth) < cvalid_r[t]) begin
        direct_read[t].hit  = cstack_valid_r[t][cindex];
        direct_read[t].data = cstack_r[t][cindex];
      end
    end
  end

  // Capture what each repair starts from, for the check in the next cycle
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_base[t] = i_repair[t].restore ? i_repair[t].ckpt.ras : spec_r[t];
      repair_link[t] = queue_link_r[t][ras_idx_t'(repair_base[t].top)];
      repair_type[t] = i_repair[t].apply ? i_repair[t].br_type : BR_NONE;
    end
  end

  a_one_update_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n) !(i_s2_valid && i_repair[i_s2_tid].valid));
  a_s2_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_s2_pred.valid == (direct_read[i_s2_tid].hit
          && direct_read[i_s2_tid].data.ctx == i_s2_ctx)
      && (!o_s2_pred.valid || o_s2_pred.pc == direct_read[i_s2_tid].data.addr));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_assert
    a_live_bound :
    assert property (@(posedge clk) disable iff (!rst_n) o_live[t] <= RAS_QPTR_W'(RAS_DEPTH));
    a_bottom_behind_alloc :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || ras_qptr_t'(bottom_r[t] - $past(
        bottom_r[t]
    )) <= $past(
        o_live[t]
    ));
    a_retire_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(cwrite_en[t][0] && cwrite_en[t][1]) || cwrite_idx[t][0][0] != cwrite_idx[t][1][0]);
    a_cvalid_bound :
    assert property (@(posedge clk) disable iff (!rst_n) cvalid_r[t] <= CVALID_MAX);
    a_prediction_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        pred_r[t].hit == direct_read[t].hit
        && (!direct_read[t].hit || pred_r[t].data == direct_read[t].data));
    a_repair_exact :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        i_repair[t].valid
    ) || spec_r[t] == repair_expect(
        $past(
            repair_base[t]
        ),
        $past(
            i_repair[t].restore
        ),
        $past(
            repair_link[t]
        ),
        $past(
            repair_type[t]
        ),
        bottom_r[t]
    ));
  end

  // Flop clear and records that train nothing
  ras_vec_t [NUM_THREADS-1:0] queue_written;
  ras_vec_t [NUM_THREADS-1:0] queue_kept;
  ras_vec_t [NUM_THREADS-1:0] cstack_kept;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      queue_written[t] = '0;
      if (push[t]) begin
        queue_written[t][ras_idx_t'(base[t].alloc)] = 1'b1;
      end
      queue_kept[t]  = queue_valid_r[t] & ~queue_written[t];
      cstack_kept[t] = cstack_valid_r[t] & ~cstack_we[t];
      for (int i = 0; i < RAS_DEPTH; i++) begin
        if (i_flop_clear[t].valid && i_flop_clear[t].sel.tid == tid_t'(t)) begin
          queue_kept[t][i] = queue_kept[t][i] &&
              !sel_match(i_flop_clear[t].sel, 1'b1, queue_data_r[t][i].ctx);
          cstack_kept[t][i] = cstack_kept[t][i] &&
              !sel_match(i_flop_clear[t].sel, 1'b1, cstack_r[t][i].ctx);
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_clear_assert
    a_flop_clear_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_flop_clear[t].valid || i_flop_clear[t].sel.tid == tid_t'(t));
    // An entry that was neither cleared nor written keeps its valid bit.
    a_flop_clear_exact :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || $past(
        clear
    ) || ((queue_valid_r[t] & ~$past(
        queue_written[t]
    )) == $past(
        queue_kept[t]
    ) && (cstack_valid_r[t] & ~$past(
        cstack_we[t]
    )) == $past(
        cstack_kept[t]
    )));
    for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_lane_assert
      a_committed_write_valid :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          rst_n
      ) || !$past(
          cwrite_en[t][l]
      ) || $past(
          clear
      ) || cstack_valid_r[t][$past(
          cwrite_idx[t][l]
      )] == $past(
          i_rec_trains[l]
      ));
    end
  end

`ifndef SYNTHESIS
  // Keep each queue entry's depth for the top check
  ras_depth_t [NUM_THREADS-1:0][RAS_DEPTH-1:0] queue_depth_r;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (push[t]) begin
        queue_depth_r[t][ras_idx_t'(base[t].alloc)] <= base[t].depth;
      end
    end
  end

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_depth_check
    a_top_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        !spec_r[t].top_valid
        || queue_depth_r[t][ras_idx_t'(spec_r[t].top)] + ras_depth_t'(1) == spec_r[t].depth);
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {i_s2_valid, i_walk.active, i_flop_clear[0].valid, i_flop_clear[1].valid}
  ));
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {o_s2_pred.valid, o_ckpt, o_live}
  ));
`endif

endmodule
