// SMT arbiter credit floor and progress checker

module chj_smt_arb_check
  import chj_bpu_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input mode_e                                         i_mode,
    input logic        [NUM_THREADS-1:0]                 i_started,
    input logic        [NUM_THREADS-1:0]                 i_recovering,
    input logic        [NUM_THREADS-1:0]                 i_waiting,
    input logic        [NUM_THREADS-1:0][           1:0] i_pipe_inflight,
    input ftq_cnt_t    [NUM_THREADS-1:0]                 i_ftq_occupancy,
    input logic        [NUM_THREADS-1:0]                 i_pred_enable,
    input logic        [NUM_THREADS-1:0]                 i_walk_charge,
    input logic        [NUM_THREADS-1:0]                 i_write_request,
    input logic        [NUM_THREADS-1:0]                 i_queue_busy,
    input logic        [NUM_THREADS-1:0]                 i_write_two,
    input logic        [NUM_THREADS-1:0][RAS_QPTR_W-1:0] i_ras_live,
    input tid_t                                          i_cycle_tid,
    input logic        [NUM_THREADS-1:0]                 i_walk_request,
    input slot_grant_t                                   o_grant,

    // Arbiter state for the lemmas
    input logic        [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] i_owner_history,
    input logic        [NUM_THREADS-1:0][$clog2(CREDIT_WINDOW+1)-1:0] i_credit_count,
    input logic                                          i_second,
    input tid_t                                          i_second_tid,
    input tid_t                                          i_last_winner
);

  localparam int COUNT_W = $clog2(CREDIT_WINDOW + 1);
  localparam int HOLD_BOUND = CREDIT_MIN + 1;
  localparam int MISS_BOUND = CREDIT_WINDOW - CREDIT_MIN;

  logic [NUM_THREADS-1:0]                    considered;
  logic [NUM_THREADS-1:0]                    pred_ok;
  logic [NUM_THREADS-1:0]                    close;
  logic [NUM_THREADS-1:0]                    two;
  logic [NUM_THREADS-1:0]                    blocked;
  logic [NUM_THREADS-1:0]                    held;
  logic [NUM_THREADS-1:0]                    want;
  logic [NUM_THREADS-1:0]                    charged;
  logic [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] window_r;
  logic [NUM_THREADS-1:0][      COUNT_W-1:0] count;
  logic [NUM_THREADS-1:0][      COUNT_W-1:0] run_r;
  logic [NUM_THREADS-1:0][      COUNT_W-1:0] starve_r;
  logic                                      part;
  logic                                      cycle_tid_r;
  mode_e                                     mode_r;
  logic                                      quiet_r;  // a clean walk cycle
  logic                                      second_r;
  tid_t                                      last_winner_r;
  logic                                      contested;

  assign part = i_mode == MODE_PART;

  // Count each thread's charged cycles of the last window
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      count[t] = '0;
      for (int b = 0; b < CREDIT_WINDOW; b++) begin
        count[t] = count[t] + COUNT_W'(window_r[t][b]);
      end
    end
  end

  // Form want from the architecture's rules
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [FTQ_CNT_W:0] blocks;
      logic [FTQ_CNT_W:0] share;
      logic [RAS_QPTR_W:0] live;
      considered[t] = i_mode != MODE_SINGLE || t == 0;
      share = (i_mode == MODE_SINGLE) ? (FTQ_CNT_W + 1)'(FTQ_DEPTH)
                                      : (FTQ_CNT_W + 1)'(FTQ_SHARE_SMT);
      blocks = (FTQ_CNT_W + 1)'(i_ftq_occupancy[t]) + (FTQ_CNT_W + 1)'(i_pipe_inflight[t]);
      live = (RAS_QPTR_W + 1)'(i_ras_live[t]) + (RAS_QPTR_W + 1)'(i_pipe_inflight[t]);
      pred_ok[t] = i_started[t] && i_pred_enable[t] && !i_recovering[t] && !i_waiting[t]
          && blocks < share && live <= (RAS_QPTR_W + 1)'(RAS_PUSH_LIMIT);
      close[t] = considered[t] && (pred_ok[t] || i_queue_busy[t] || i_walk_request[t])
          && count[t] <= COUNT_W'(HOLD_BOUND);
      two[t] = i_walk_request[t] || (i_write_request[t] && i_write_two[t]);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      blocked[t] = !part && considered[t] && two[t] && close[1-t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = blocked[t] && (!blocked[1-t] || last_winner_r == tid_t'(t));
      want[t] = considered[t] && !held[t]
          && (pred_ok[t] || i_write_request[t] || i_walk_request[t]);
    end
  end

  // Follow the alternation over the contested cycles, skipping the second cycles of two-cycle slots
  assign contested = !part && !second_r && want == '1;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_r      <= 1'b0;
      last_winner_r <= tid_t'(1);
    end else begin
      second_r <= !part && !second_r
          && ((o_grant.write_valid && o_grant.write_first) || (o_grant.walk_valid && o_grant.walk_first));
      if (contested) begin
        last_winner_r <= charged[1] ? tid_t'(1) : tid_t'(0);
      end
    end
  end

  // Charge each cycle that a thread was granted, and both threads in a clean walk
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      charged[t] = (o_grant.pred_valid && o_grant.pred_tid == tid_t'(t))
          || (o_grant.write_valid && o_grant.write_tid == tid_t'(t))
          || (o_grant.walk_valid && o_grant.walk_tid == tid_t'(t)) || i_walk_charge[t];
    end
  end

  // Keep the window, the run of wanting cycles and the run of wanting cycles without a charge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_r <= '0;
      run_r    <= '0;
      starve_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        window_r[t] <= {window_r[t][CREDIT_WINDOW-2:0], charged[t]};
        if (!want[t] || part) begin
          run_r[t] <= '0;
        end else if (run_r[t] != COUNT_W'(CREDIT_WINDOW)) begin
          run_r[t] <= run_r[t] + COUNT_W'(1);
        end
        if (!want[t] || charged[t]) begin
          starve_r[t] <= '0;
        end else if (starve_r[t] != COUNT_W'(CREDIT_WINDOW)) begin
          starve_r[t] <= starve_r[t] + COUNT_W'(1);
        end
      end
    end
  end

  // Track the cycle owner, the mode and an idle cycle for the contracts
  always_ff @(posedge clk) begin
    cycle_tid_r <= rst_n ? !cycle_tid_r : 1'b0;
    mode_r      <= i_mode;
    quiet_r     <= i_walk_charge == '1;
  end

  // Count the charges of each thread's run and the cycles of the run that it missed
  logic [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] run_mask;
  logic [NUM_THREADS-1:0][      COUNT_W-1:0] run_charges;
  logic [NUM_THREADS-1:0][      COUNT_W-1:0] run_missed;
  tid_t                                      second_tid_r;
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      run_charges[t] = '0;
      for (int b = 0; b < CREDIT_WINDOW; b++) begin
        run_mask[t][b] = COUNT_W'(b) < run_r[t];
        run_charges[t] = run_charges[t] + COUNT_W'(window_r[t][b] && run_mask[t][b]);
      end
      run_missed[t] = run_r[t] - run_charges[t];
    end
  end

  // Remember whose two-cycle slot takes the next cycle
  always_ff @(posedge clk) begin
    if (o_grant.walk_valid && o_grant.walk_first) begin
      second_tid_r <= o_grant.walk_tid;
    end else begin
      second_tid_r <= o_grant.write_tid;
    end
  end

  logic [NUM_THREADS-1:0] history_ok;
  logic                   state_ok;
  logic [NUM_THREADS-1:0] starve_ok;
  logic [NUM_THREADS-1:0] charged_ok;
  logic [NUM_THREADS-1:0] missed_ok;
  logic [NUM_THREADS-1:0] second_ok;
  logic [NUM_THREADS-1:0] floor_ok;
  logic [NUM_THREADS-1:0] progress_ok;
  always_comb begin
    state_ok = i_second == second_r && (!second_r || i_second_tid == second_tid_r)
        && i_last_winner == last_winner_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [CREDIT_WINDOW-1:0] starve_mask;
      history_ok[t] = i_owner_history[t] == window_r[t] && i_credit_count[t] == count[t]
          && run_r[t] <= COUNT_W'(CREDIT_WINDOW) && starve_r[t] <= COUNT_W'(CREDIT_WINDOW);
      starve_mask = '0;
      for (int b = 0; b < CREDIT_WINDOW; b++) begin
        starve_mask[b] = COUNT_W'(b) < starve_r[t];
      end
      starve_ok[t] = (part ? starve_r[t] <= COUNT_W'(1) : starve_r[t] <= run_missed[t])
          && (window_r[t] & starve_mask) == '0
          && !(quiet_r && (run_r[t] != '0 || starve_r[t] != '0));
      charged_ok[t] = ((window_r[0] | window_r[1]) & run_mask[t]) == run_mask[t];
      missed_ok[t] = run_missed[t] <= COUNT_W'(MISS_BOUND);
      second_ok[t] = !(second_r && second_tid_r != tid_t'(t))
          || run_missed[t] <= COUNT_W'(MISS_BOUND - 1);
      floor_ok[t] = run_r[t] != COUNT_W'(CREDIT_WINDOW) || count[t] >= COUNT_W'(CREDIT_MIN);
      progress_ok[t] = starve_r[t] != COUNT_W'(CREDIT_WINDOW);
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  // Slot arbitration: the cycle owner toggles every cycle from 0 after reset
  always_comb if (!init_r) assume (i_cycle_tid == cycle_tid_r);

  // Modes, quiesce and walks: a mode change takes effect at the end of a clean walk, the mode
  // register holds one of the three modes, and a clean walk is charged to both threads while
  // neither predicts nor has a write or walk request
  always_comb if (!init_r && i_mode != mode_r) assume (quiet_r);
  always_comb assume (i_mode != mode_e'(2'd3));
  always_comb assume (i_walk_charge == '0 || i_walk_charge == '1);
  always_comb begin
    if (i_walk_charge != '0) begin
      assume (i_pred_enable == '0 && i_write_request == '0 && i_walk_request == '0);
    end
  end

  // Slot arbitration: a thread has at most two valid blocks in s1 and s2
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (i_pipe_inflight[t] <= 2'd2);
    end
  end

  // Two-cycle write slots: the slot length belongs to the head update, so it holds while the
  // queue keeps its head, that is until a write slot of the thread ends or a walk clears the queue
  logic [NUM_THREADS-1:0] head_kept_r;
  logic [NUM_THREADS-1:0] write_two_r;
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      head_kept_r[t] <= rst_n && i_queue_busy[t] && i_walk_charge == '0 && !i_walk_request[t]
          && !(o_grant.write_valid && o_grant.write_tid == tid_t'(t) && !o_grant.write_first);
      write_two_r[t] <= i_write_two[t];
    end
  end
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!init_r && head_kept_r[t]) begin
        assume (i_queue_busy[t] && i_write_two[t] == write_two_r[t]);
      end
    end
  end

  // Slot arbitration: a write request needs a non-empty queue and no selective walk of the thread,
  // and a selective walk disables the thread's predictions
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (!i_write_request[t] || i_queue_busy[t]);
      assume (!(i_write_request[t] && i_walk_request[t]));
      assume (!i_walk_request[t] || !i_pred_enable[t]);
    end
  end

  // Strengthen the floor for induction with the charges of the current run. The run's cycles are
  // the newest run_r bits of the window. Each of them was charged to one thread or both, a thread
  // misses at most MISS_BOUND (17 of 32) of the first window of its run, and one fewer before the
  // second cycle of the other thread's two-cycle slot, because that slot starts only while the
  // thread is above the hold bound. A run of cycles without a charge lies at the end of the
  // current run and is all missed, and none is left over a clean walk. The arbiter's window,
  // credit counts, two-cycle slot and tie state are the checker's own, and the run counts stop at
  // the window.
  ap_history_0: assert property (@(posedge clk) !rst_n || history_ok[0]);
  ap_history_1: assert property (@(posedge clk) !rst_n || history_ok[1]);
  ap_state: assert property (@(posedge clk) !rst_n || state_ok);
  ap_starve_0: assert property (@(posedge clk) !rst_n || starve_ok[0]);
  ap_starve_1: assert property (@(posedge clk) !rst_n || starve_ok[1]);
  ap_charged_0: assert property (@(posedge clk) !rst_n || charged_ok[0]);
  ap_charged_1: assert property (@(posedge clk) !rst_n || charged_ok[1]);
  ap_missed_0: assert property (@(posedge clk) !rst_n || missed_ok[0]);
  ap_missed_1: assert property (@(posedge clk) !rst_n || missed_ok[1]);
  ap_second_0: assert property (@(posedge clk) !rst_n || second_ok[0]);
  ap_second_1: assert property (@(posedge clk) !rst_n || second_ok[1]);

  ap_floor_0: assert property (@(posedge clk) !rst_n || floor_ok[0]);
  ap_floor_1: assert property (@(posedge clk) !rst_n || floor_ok[1]);
  ap_progress_0: assert property (@(posedge clk) !rst_n || progress_ok[0]);
  ap_progress_1: assert property (@(posedge clk) !rst_n || progress_ok[1]);
`else
  ap_state: assert property (@(posedge clk) disable iff (!rst_n) state_ok);
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ap_history: assert property (@(posedge clk) disable iff (!rst_n) history_ok[t]);
    ap_starve: assert property (@(posedge clk) disable iff (!rst_n) starve_ok[t]);
    ap_charged: assert property (@(posedge clk) disable iff (!rst_n) charged_ok[t]);
    ap_missed: assert property (@(posedge clk) disable iff (!rst_n) missed_ok[t]);
    ap_second: assert property (@(posedge clk) disable iff (!rst_n) second_ok[t]);
    ap_floor: assert property (@(posedge clk) disable iff (!rst_n)
        run_r[t] == COUNT_W'(CREDIT_WINDOW) |-> count[t] >= COUNT_W'(CREDIT_MIN));
    ap_progress: assert property (@(posedge clk) disable iff (!rst_n)
        want[t] && !charged[t] [* CREDIT_WINDOW] |=> 0);
  end
`endif

endmodule
