// SMT slot arbiter

module chj_smt_arb
  import chj_bpu_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  mode_e                                         i_mode,
    input  logic        [NUM_THREADS-1:0]                 i_started,
    input  logic        [NUM_THREADS-1:0]                 i_recovering,
    input  logic        [NUM_THREADS-1:0]                 i_waiting,
    input  logic        [NUM_THREADS-1:0][           1:0] i_pipe_inflight,
    input  ftq_cnt_t    [NUM_THREADS-1:0]                 i_ftq_occupancy,
    input  logic        [NUM_THREADS-1:0]                 i_pred_enable,
    input  logic        [NUM_THREADS-1:0]                 i_walk_charge,
    input  logic        [NUM_THREADS-1:0]                 i_write_request,
    input  logic        [NUM_THREADS-1:0]                 i_write_two,
    input  logic        [NUM_THREADS-1:0][RAS_QPTR_W-1:0] i_ras_live,
    input  logic        [NUM_THREADS-1:0]                 i_icache_stall,
    input  logic        [NUM_THREADS-1:0]                 i_cache_ready,
    input  logic                                          i_fetch_slot_free,
    output slot_grant_t                                   o_grant,
    output logic                                          o_cache_grant_valid,
    output tid_t                                          o_cache_grant_tid,
    output events_t     [NUM_THREADS-1:0]                 o_events
);

  localparam int CREDIT_COUNT_W = $clog2(CREDIT_WINDOW + 1);
  localparam int RESERVE_W = FTQ_CNT_W + 1;
  localparam int RAS_SUM_W = RAS_QPTR_W + 1;
  // A two-cycle write slot may take two slots in a row from the other thread, so it starts only
  // while the other thread is above this count
  localparam int TWO_CYCLE_BOUND = CREDIT_MIN + 1;
  localparam tid_t T0 = tid_t'(0);
  localparam tid_t T1 = tid_t'(1);

  typedef logic [CREDIT_COUNT_W-1:0] credit_count_t;
  typedef logic [RESERVE_W-1:0] reserve_t;
  typedef logic [RAS_SUM_W-1:0] ras_sum_t;

  logic          [NUM_THREADS-1:0]                    considered;
  logic                                               walking;
  reserve_t      [NUM_THREADS-1:0]                    reserved;
  reserve_t      [NUM_THREADS-1:0]                    share;
  logic          [NUM_THREADS-1:0]                    below_share;
  logic          [NUM_THREADS-1:0]                    ras_room;
  logic          [NUM_THREADS-1:0]                    ready_but_share;
  logic          [NUM_THREADS-1:0]                    pred_ok;
  logic          [NUM_THREADS-1:0]                    write_ok;
  logic          [NUM_THREADS-1:0]                    want;
  logic          [NUM_THREADS-1:0]                    urgent;
  logic                                               contested;
  tid_t                                               winner;
  logic                                               slot_used;
  logic          [NUM_THREADS-1:0]                    charged;
  logic          [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] owner_history_r;
  credit_count_t [NUM_THREADS-1:0]                    credit_count_r;
  tid_t                                               last_winner_r;
  logic                                               second_r;
  tid_t                                               second_tid_r;
  logic                                               first_grant;
  logic          [NUM_THREADS-1:0]                    close;
  logic          [NUM_THREADS-1:0]                    pred_free;
  logic          [NUM_THREADS-1:0]                    holds;
  logic          [NUM_THREADS-1:0]                    held;

  logic          [NUM_THREADS-1:0]                    cache_ok;
  logic                                               cache_contested;
  tid_t                                               cache_winner;
  tid_t                                               cache_last_winner_r;

  // Qualify the threads
  assign walking = i_walk_charge != '0;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      considered[t] = rst_n && (i_mode != MODE_SINGLE || t == 0);
      share[t] = i_mode == MODE_SINGLE ? reserve_t'(FTQ_DEPTH) : reserve_t'(FTQ_SHARE_SMT);
      reserved[t] = reserve_t'(i_ftq_occupancy[t]) + reserve_t'(i_pipe_inflight[t]);
      below_share[t] = reserved[t] < share[t];
      ras_room[t] = ras_sum_t'(i_ras_live[t]) + ras_sum_t'(i_pipe_inflight[t])
          <= ras_sum_t'(RAS_PUSH_LIMIT);
      ready_but_share[t] = considered[t] && i_started[t] && i_pred_enable[t] && !i_recovering[t]
          && !i_waiting[t] && ras_room[t];
      pred_free[t] = ready_but_share[t] && below_share[t] && !walking;
      close[t] = considered[t] && (pred_free[t] || i_write_request[t])
          && 32'(credit_count_r[t]) <= TWO_CYCLE_BOUND;
    end

    // Hold an allocating update, and the thread's predictions, while the other thread is close
    // to its guarantee. Two threads that would hold each other are both let go.
    for (int t = 0; t < NUM_THREADS; t++) begin
      holds[t] = considered[t] && i_write_request[t] && i_write_two[t] && close[1-t];
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = holds[t] && !holds[1-t];
      pred_ok[t] = pred_free[t] && !held[t];
      write_ok[t] = considered[t] && i_write_request[t] && !walking && !held[t];
      want[t] = pred_ok[t] || write_ok[t];
      urgent[t] = want[t] && 32'(credit_count_r[t]) <= CREDIT_MIN;
    end
  end

  // Pick the prediction or write slot owner
  // The second cycle of a two-cycle write slot is not arbitrated.
  assign contested = want[0] && want[1] && !second_r;

  always_comb begin
    if (!contested) begin
      winner = want[1] ? T1 : T0;
    end else if (urgent[0] != urgent[1]) begin
      winner = urgent[1] ? T1 : T0;
    end else if (i_icache_stall[0] != i_icache_stall[1]) begin
      winner = i_icache_stall[0] ? T1 : T0;
    end else begin
      winner = ~last_winner_r;
    end
  end

  assign slot_used   = want != '0 && !second_r;
  assign first_grant = slot_used && write_ok[winner] && i_write_two[winner];

  always_comb begin
    o_grant = '0;
    if (second_r && rst_n) begin
      o_grant.write_valid = 1'b1;
      o_grant.write_tid   = second_tid_r;
    end else if (slot_used) begin
      if (write_ok[winner]) begin
        o_grant.write_valid = 1'b1;
        o_grant.write_tid   = winner;
        o_grant.write_first = i_write_two[winner];
      end else begin
        o_grant.pred_valid = 1'b1;
        o_grant.pred_tid   = winner;
      end
    end
  end

  // Hold the second cycle of a two-cycle write slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_r <= 1'b0;
      second_tid_r <= T0;
    end else begin
      second_r <= first_grant;
      second_tid_r <= winner;
    end
  end

  // A contest winner is remembered so that the next tie goes the other way.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_winner_r <= T1;
    end else if (contested) begin
      last_winner_r <= winner;
    end
  end

  // Charge the cycle and keep the windowed counts
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      charged[t] = i_walk_charge[t] || (slot_used && winner == tid_t'(t))
          || (second_r && second_tid_r == tid_t'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_history_r <= '0;
      credit_count_r  <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        owner_history_r[t] <= {owner_history_r[t][CREDIT_WINDOW-2:0], charged[t]};
        credit_count_r[t]  <= credit_count_r[t] + credit_count_t'(charged[t])
            - credit_count_t'(owner_history_r[t][CREDIT_WINDOW-1]);
      end
    end
  end

  // Pick the cache slot owner
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cache_ok[t] = considered[t] && i_cache_ready[t] && !i_icache_stall[t];
    end
  end

  assign cache_contested = i_fetch_slot_free && cache_ok[0] && cache_ok[1];
  assign cache_winner = cache_contested ? ~cache_last_winner_r : (cache_ok[1] ? T1 : T0);
  assign o_cache_grant_valid = i_fetch_slot_free && cache_ok != '0;
  assign o_cache_grant_tid = o_cache_grant_valid ? cache_winner : T0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cache_last_winner_r <= T1;
    end else if (cache_contested) begin
      cache_last_winner_r <= cache_winner;
    end
  end

  // Count granted prediction slots and cycles lost to the FTQ reservation
  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].ftq_full   = {1'b0, ready_but_share[t] && !below_share[t]};
      o_events[t].pred_slots = {1'b0, o_grant.pred_valid && o_grant.pred_tid == tid_t'(t)};
    end
  end

  // Assertions
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_grant.pred_valid && o_grant.write_valid));
  a_pred_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.pred_valid || pred_ok[o_grant.pred_tid]);
  a_no_grant_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.pred_valid || !i_waiting[o_grant.pred_tid]);
  // The second cycle of a two-cycle slot is given without arbitration, so only the first is
  // checked against the write rule
  a_write_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.write_valid || second_r || write_ok[o_grant.write_tid]);
  a_no_grant_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walking || (!o_grant.pred_valid && !o_grant.write_valid));
  a_no_walk_in_second :
  assert property (@(posedge clk) disable iff (!rst_n) !second_r || !walking);
  a_first_needs_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_grant.write_valid && o_grant.write_first) || i_write_two[o_grant.write_tid]);
  a_two_cycle_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_grant.write_valid && o_grant.write_first |=> o_grant.write_valid && !o_grant.write_first
      && o_grant.write_tid == $past(
      o_grant.write_tid
  ));
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) !second_r || $past(
      o_grant.write_valid && o_grant.write_first
  ));
  a_second_not_contested :
  assert property (@(posedge clk) disable iff (!rst_n)
      !second_r || (!contested && !slot_used && !o_grant.pred_valid));
  a_single_mode_thread0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_mode != MODE_SINGLE || ((!o_grant.pred_valid || o_grant.pred_tid == T0) &&
      (!o_grant.write_valid || o_grant.write_tid == T0) &&
      (!o_cache_grant_valid || o_cache_grant_tid == T0)));
  a_cache_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !o_cache_grant_valid || i_fetch_slot_free);
  a_cache_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_cache_grant_valid || cache_ok[o_cache_grant_tid]);

`ifndef SYNTHESIS
  // Run length of consecutive wanting cycles, for the share property only
  localparam int STREAK_W = $clog2(CREDIT_WINDOW + 1);

  logic [NUM_THREADS-1:0][STREAK_W-1:0] want_streak_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      want_streak_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (!want[t]) begin
          want_streak_r[t] <= '0;
        end else if (32'(want_streak_r[t]) < CREDIT_WINDOW) begin
          want_streak_r[t] <= want_streak_r[t] + STREAK_W'(1);
        end
      end
    end
  end

  // A thread that wanted every cycle of a window has had at least CREDIT_MIN of its slots
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_share
    a_count_matches_history :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_count_r[t]) == $countones(
        owner_history_r[t]
    ));
    a_minimum_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(want_streak_r[t]) < CREDIT_WINDOW || 32'(credit_count_r[t]) >= CREDIT_MIN);
  end
`endif

endmodule
