// Training update queues

module chj_train_queue
  import chj_bpu_pkg::*;
  import chj_train_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            i_walk_clean,
    input  logic        [ NUM_THREADS-1:0]                  i_walk_hold,
    input  logic        [ NUM_THREADS-1:0]                  i_queue_clear,
    input  tid_t        [RETIRE_LANES-1:0]                  i_tid,
    input  logic        [RETIRE_LANES-1:0]                  i_fill,
    input  logic        [RETIRE_LANES-1:0]                  i_push,
    input  update_t     [RETIRE_LANES-1:0]                  i_update,
    // verilator lint_off UNUSEDSIGNAL
    // Prediction slots are read by the assertions only.
    input  slot_grant_t                                     i_grant,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [ NUM_THREADS-1:0][QUEUE_CNT_W-1:0] o_count,
    output logic        [ NUM_THREADS-1:0]                  o_busy,
    output logic        [ NUM_THREADS-1:0]                  o_write_request,
    output logic        [ NUM_THREADS-1:0]                  o_write_two,
    output update_t                                         o_head
);

  update_t [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] queue_r;
  logic    [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_head_r;
  logic    [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_tail_r;
  logic    [ NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] queue_count_r;
  logic                                               same_thread;
  logic    [RETIRE_LANES-1:0][       QUEUE_PTR_W-1:0] push_slot;
  logic    [ NUM_THREADS-1:0][                   1:0] push_count;
  logic    [ NUM_THREADS-1:0]                         pop;
  logic                                               write_now;
  logic    [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] slot_free;
  logic    [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] fill_first;
  logic    [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] fill_second;
  logic    [ NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] fill_lane0;
  logic    [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] tail_plus1;
  logic    [ NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] tail_plus2;
  logic    [ NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] count_up1;
  logic    [ NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] count_up2;
  logic    [ NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] count_down1;

  // Place the pushes of both lanes, lane 1 behind lane 0 in a shared queue
  assign same_thread = i_tid[1] == i_tid[0];

  always_comb begin
    push_slot[0] = queue_tail_r[i_tid[0]];
    push_slot[1] = queue_tail_r[i_tid[1]] + QUEUE_PTR_W'(same_thread && i_push[0]);

    for (int t = 0; t < NUM_THREADS; t++) begin
      push_count[t] = 2'(i_push[0] && i_tid[0] == tid_t'(t))
          + 2'(i_push[1] && i_tid[1] == tid_t'(t));
    end
  end

  // Pop the head in the writing cycle of a write slot
  // The first cycle of a two-cycle slot only reads. The entry is written and
  // popped in a one-cycle slot or in the second cycle.
  assign write_now = i_grant.write_valid && !i_grant.write_first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pop[t] = write_now && i_grant.write_tid == tid_t'(t);
      o_busy[t] = queue_count_r[t] != '0;
      o_write_request[t] = o_busy[t] && !i_walk_clean && !i_walk_hold[t];
      o_write_two[t] = o_busy[t] && queue_r[t][queue_head_r[t]].two;
    end
  end

  always_comb begin
    o_head = '0;
    if (i_grant.write_valid) begin
      o_head = queue_r[i_grant.write_tid][queue_head_r[i_grant.write_tid]];
    end
  end

  assign o_count = queue_count_r;

  // Queue pointers
  // Every sum is formed from the registers, so the late pushes only select one.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      tail_plus1[t]  = queue_tail_r[t] + QUEUE_PTR_W'(1);
      tail_plus2[t]  = queue_tail_r[t] + QUEUE_PTR_W'(2);
      count_up1[t]   = queue_count_r[t] + QUEUE_CNT_W'(1);
      count_up2[t]   = queue_count_r[t] + QUEUE_CNT_W'(2);
      count_down1[t] = queue_count_r[t] - QUEUE_CNT_W'(1);
    end
  end

  // A clean walk, or the queue clear of a selective walk of the thread, empties the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_walk_clean || i_queue_clear[t]) begin
          queue_head_r[t]  <= '0;
          queue_tail_r[t]  <= '0;
          queue_count_r[t] <= '0;
        end else begin
          queue_head_r[t] <= queue_head_r[t] + QUEUE_PTR_W'(pop[t]);
          case (push_count[t])
            2'd1: begin
              queue_tail_r[t]  <= tail_plus1[t];
              queue_count_r[t] <= pop[t] ? queue_count_r[t] : count_up1[t];
            end
            2'd2: begin
              queue_tail_r[t]  <= tail_plus2[t];
              queue_count_r[t] <= pop[t] ? count_up1[t] : count_up2[t];
            end
            default: begin
              queue_count_r[t] <= pop[t] ? count_down1[t] : queue_count_r[t];
            end
          endcase
        end
      end
    end
  end

  // Queue entries
  // A lane that closes a block writes its update into every free slot where its push can land,
  // before the push is known. The write enables then follow only the pointers and the block-end
  // records, and the late push selects the data of the shared tail slot. An update that is not
  // pushed leaves a free slot, which nothing reads.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int slot = 0; slot < UPDATE_QUEUE_DEPTH; slot++) begin
        slot_free[t][slot] = QUEUE_PTR_W'(slot) - queue_head_r[t] >= QUEUE_PTR_W'(queue_count_r[t])
            && 32'(queue_count_r[t]) < UPDATE_QUEUE_DEPTH;
        fill_lane0[t][slot] = i_fill[0] && i_tid[0] == tid_t'(t)
            && queue_tail_r[t] == QUEUE_PTR_W'(slot);
        fill_first[t][slot] = fill_lane0[t][slot]
            || (i_fill[1] && i_tid[1] == tid_t'(t) && queue_tail_r[t] == QUEUE_PTR_W'(slot));
        fill_second[t][slot] = i_fill[1] && i_tid[1] == tid_t'(t) && same_thread && i_fill[0]
            && tail_plus1[t] == QUEUE_PTR_W'(slot);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int slot = 0; slot < UPDATE_QUEUE_DEPTH; slot++) begin
        if (fill_second[t][slot] && slot_free[t][slot]) begin
          queue_r[t][slot] <= i_update[1];
        end else if (fill_first[t][slot] && slot_free[t][slot]) begin
          queue_r[t][slot] <= fill_lane0[t][slot] && (i_push[0] || !i_fill[1]
              || i_tid[1] != tid_t'(t)) ? i_update[0] : i_update[1];
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_r[t]) <= UPDATE_QUEUE_DEPTH);
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_r[t]) + 32'(push_count[t]) <= UPDATE_QUEUE_DEPTH);
    a_queue_pointer_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_tail_r[t] == queue_head_r[t] + QUEUE_PTR_W'(queue_count_r[t]));
    a_no_request_while_walking :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_walk_clean || i_walk_hold[t]) || !o_write_request[t]);
    a_queue_clear_empties :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        i_queue_clear[t]
    ) || queue_count_r[t] == '0);
  end

  // Each push lands in a free slot that its lane fills, and every fill comes from a block end
  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_lane_checks
    a_push_fills :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_push[l] || (i_fill[l] && slot_free[i_tid[l]][push_slot[l]]));
  end

  a_write_grant_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || queue_count_r[i_grant.write_tid] != '0);
  a_grant_one_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_grant.write_valid && i_grant.pred_valid) && (pop & (pop - NUM_THREADS'(1))) == '0);

endmodule
