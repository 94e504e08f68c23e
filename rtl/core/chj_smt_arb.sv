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
    input  logic        [NUM_THREADS-1:0]                 i_queue_busy,
    input  logic        [NUM_THREADS-1:0]                 i_write_two,
    input  logic        [NUM_THREADS-1:0][RAS_QPTR_W-1:0] i_ras_live,
    input  logic        [NUM_THREADS-1:0]                 i_icache_stall,
    input  logic        [NUM_THREADS-1:0]                 i_cache_ready,
    input  logic                                          i_fetch_slot_free,
    input  tid_t                                          i_cycle_tid,
    input  logic        [NUM_THREADS-1:0]                 i_walk_request,
    input  logic        [NUM_THREADS-1:0]                 i_stage_free,
    output slot_grant_t                                   o_grant,
    output logic                                          o_cache_grant_valid,
    output tid_t                                          o_cache_grant_tid,
    output events_t     [NUM_THREADS-1:0]                 o_events
);

  localparam int CREDIT_COUNT_W = $clog2(CREDIT_WINDOW + 1);
  localparam int RESERVE_W = FTQ_CNT_W + 1;
  localparam int RAS_SUM_W = RAS_QPTR_W + 1;
  // A two-cycle slot may take two slots in a row from the other thread, so it starts only while
  // the other thread is above this count
  localparam int TWO_CYCLE_BOUND = CREDIT_MIN + 1;
  localparam tid_t T0 = tid_t'(0);
  localparam tid_t T1 = tid_t'(1);

  typedef logic [CREDIT_COUNT_W-1:0] credit_count_t;
  typedef logic [RESERVE_W-1:0] reserve_t;
  typedef logic [RAS_SUM_W-1:0] ras_sum_t;

  logic                                               partitioned;
  logic          [NUM_THREADS-1:0]                    considered;
  logic                                               walking;
  reserve_t      [NUM_THREADS-1:0]                    reserved;
  reserve_t      [NUM_THREADS-1:0]                    share;
  logic          [NUM_THREADS-1:0]                    below_share;
  logic          [NUM_THREADS-1:0][              3:0] ras_room_by_count;
  logic          [NUM_THREADS-1:0]                    ras_room;
  logic          [NUM_THREADS-1:0]                    ready_but_share;
  logic          [NUM_THREADS-1:0]                    pred_ok;
  logic          [NUM_THREADS-1:0]                    write_ok;
  logic          [NUM_THREADS-1:0]                    walk_ok;
  logic          [NUM_THREADS-1:0]                    want;
  logic          [NUM_THREADS-1:0]                    low_count;
  logic          [NUM_THREADS-1:0]                    close_ready;
  logic          [NUM_THREADS-1:0]                    other_busy;
  logic          [NUM_THREADS-1:0]                    may_hold;
  logic          [NUM_THREADS-1:0]                    pred_hold;
  logic                                               contested;
  tid_t                                               tie_winner;
  tid_t                                               winner;
  tid_t                                               lookup_tid;
  logic                                               slot_used;
  logic          [NUM_THREADS-1:0]                    charged;
  logic          [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] owner_history_r;
  credit_count_t [NUM_THREADS-1:0]                    credit_count_r;
  tid_t                                               last_winner_r;
  logic                                               second_r;
  logic                                               second_walk_r;
  tid_t                                               second_tid_r;
  logic                                               first_grant;
  logic          [NUM_THREADS-1:0]                    two;
  logic          [NUM_THREADS-1:0]                    close;
  logic          [NUM_THREADS-1:0]                    pred_free;
  logic          [NUM_THREADS-1:0]                    holds;
  logic                                               mutual;
  tid_t                                               released;
  logic          [NUM_THREADS-1:0]                    held;
  logic          [NUM_THREADS-1:0]                    stall_r;

  // Partitioned slots of the cycle's owner
  tid_t                                               owner;
  logic          [NUM_THREADS-1:0]                    own_second_r;
  logic          [NUM_THREADS-1:0]                    own_second_walk_r;
  logic                                               own_walk_second;
  logic                                               own_walk_first;
  logic                                               own_write_second;
  logic                                               own_write;
  logic                                               own_pred;
  logic                                               own_first;
  slot_grant_t                                        shared_grant;
  slot_grant_t                                        own_grant;

  logic          [NUM_THREADS-1:0]                    cache_ok;
  logic                                               cache_contested;
  tid_t                                               cache_winner;
  tid_t                                               cache_last_winner_r;
  tid_t                                               cache_other;

  // Qualify the threads
  assign walking = i_walk_charge != '0;
  assign partitioned = i_mode == MODE_PART;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      considered[t] = rst_n && (i_mode != MODE_SINGLE || t == 0);
      share[t] = i_mode == MODE_SINGLE ? reserve_t'(FTQ_DEPTH) : reserve_t'(FTQ_SHARE_SMT);
      reserved[t] = reserve_t'(i_ftq_occupancy[t]) + reserve_t'(i_pipe_inflight[t]);
      below_share[t] = reserved[t] < share[t];
      // Compare the live count with each bound first, so the blocks in flight only select
      for (int k = 0; k < 4; k++) begin
        ras_room_by_count[t][k] = ras_sum_t'(i_ras_live[t]) <= ras_sum_t'(RAS_PUSH_LIMIT - k);
      end
      ras_room[t] = ras_room_by_count[t][i_pipe_inflight[t]];
      ready_but_share[t] = considered[t] && i_started[t] && i_pred_enable[t] && !i_recovering[t]
          && !i_waiting[t] && ras_room[t];
      pred_free[t] = ready_but_share[t] && below_share[t] && !walking;
      two[t] = i_walk_request[t] || (i_write_request[t] && i_write_two[t]);
    end
  end

  // Hold a two-cycle request, and the thread's predictions, while the other thread is close to
  // its guarantee. Of two threads that would hold each other, only the one that would win the
  // next tie is let go, and the other wants nothing until its partner's count passes the bound.
  // Partitioned mode has no hold.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      close_ready[t] = considered[t] && 32'(credit_count_r[t]) <= TWO_CYCLE_BOUND;
      // A thread held by its own walk keeps its update queue and still counts as close
      other_busy[t] = i_queue_busy[t] || i_walk_request[t];
      close[t] = close_ready[t] && (pred_free[t] || other_busy[t]);
      may_hold[t] = considered[t] && two[t] && !partitioned;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      holds[t] = may_hold[t] && close[1-t];
    end
    mutual   = holds[0] && holds[1];
    released = ~last_winner_r;
    for (int t = 0; t < NUM_THREADS; t++) begin
      held[t] = holds[t] && !(mutual && released == tid_t'(t));
    end
  end

  // Form pred_ok with the pred_free flags last
  // The flags wait for the FTQ occupancy and the blocks in flight, and pred_ok picks the L0
  // lookup in the same cycle. With its own flag set, a thread closes exactly when its count
  // allows, so only the partner's flag is left inside the hold term.
  // The write and walk grants keep held. A thread with a two-cycle write request, an empty queue
  // and no walk is close only through its own flag. The arbiter does not require a write request
  // to come with a busy queue, so the form without that flag is exact for pred_ok alone.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pred_hold[t] = may_hold[t] && close_ready[1-t]
          && !(may_hold[1-t] && close_ready[t] && last_winner_r != tid_t'(t));
      pred_ok[t] = pred_free[t] && !(pred_hold[t] && (pred_free[1-t] || other_busy[1-t]));
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      write_ok[t] = considered[t] && i_write_request[t] && !walking && !held[t];
      walk_ok[t] = considered[t] && i_walk_request[t] && !walking && !held[t];
      want[t] = pred_ok[t] || write_ok[t] || walk_ok[t];
    end
  end

  // Pick the slot owner in the single and shared modes
  // The second cycle of a two-cycle slot is not arbitrated. Both threads want in a contested
  // cycle, so a thread is urgent there exactly when its count is low, and the tie needs no
  // request.
  assign contested = want[0] && want[1] && !second_r && !partitioned;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      low_count[t] = 32'(credit_count_r[t]) <= CREDIT_MIN;
    end
    if (low_count[0] != low_count[1]) begin
      tie_winner = low_count[1] ? T1 : T0;
    end else if (stall_r[0] != stall_r[1]) begin
      tie_winner = stall_r[0] ? T1 : T0;
    end else begin
      tie_winner = ~last_winner_r;
    end
  end

  assign winner = contested ? tie_winner : (want[1] ? T1 : T0);

  // Name the predicting thread from pred_ok and the tie alone
  // A thread that predicts has pred_ok, and it wins over a partner with pred_ok only on the tie.
  // The pipeline selects its lookup PC with this thread, so pred_tid leaves out the slot type and
  // the valid, and it is left unqualified in a cycle without a prediction.
  always_comb begin
    if (partitioned) begin
      lookup_tid = owner;
    end else if (pred_ok[1] && (!pred_ok[0] || tie_winner == T1)) begin
      lookup_tid = T1;
    end else begin
      lookup_tid = T0;
    end
  end

  assign slot_used   = want != '0 && !second_r && !partitioned;
  assign first_grant = slot_used && (walk_ok[winner] || (write_ok[winner] && i_write_two[winner]));

  always_comb begin
    shared_grant = '0;
    if (second_r && rst_n) begin
      if (second_walk_r) begin
        shared_grant.walk_valid = 1'b1;
        shared_grant.walk_tid   = second_tid_r;
      end else begin
        shared_grant.write_valid = 1'b1;
        shared_grant.write_tid   = second_tid_r;
      end
    end else if (slot_used) begin
      if (walk_ok[winner]) begin
        shared_grant.walk_valid = 1'b1;
        shared_grant.walk_tid   = winner;
        shared_grant.walk_first = 1'b1;
      end else if (write_ok[winner]) begin
        shared_grant.write_valid = 1'b1;
        shared_grant.write_tid   = winner;
        shared_grant.write_first = i_write_two[winner];
      end else begin
        shared_grant.pred_valid = 1'b1;
        shared_grant.pred_tid   = winner;
      end
    end
  end

  // Hold the second cycle of a two-cycle slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_r      <= 1'b0;
      second_walk_r <= 1'b0;
      second_tid_r  <= T0;
    end else begin
      second_r      <= first_grant;
      second_walk_r <= first_grant && walk_ok[winner];
      second_tid_r  <= winner;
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

  // Serve the owner of a partitioned cycle in fixed order
  assign owner = i_cycle_tid;
  assign own_walk_second = own_second_r[owner] && own_second_walk_r[owner];
  assign own_walk_first = !own_walk_second && walk_ok[owner];
  assign own_write_second = !own_walk_second && !own_walk_first && own_second_r[owner];
  assign own_write = !own_second_r[owner] && !own_walk_first && write_ok[owner];
  assign own_pred = !own_second_r[owner] && !own_walk_first && !own_write && pred_ok[owner];
  assign own_first = partitioned && (own_walk_first || (own_write && i_write_two[owner]));

  always_comb begin
    own_grant = '0;
    if (partitioned && rst_n) begin
      own_grant.walk_valid  = own_walk_second || own_walk_first;
      own_grant.walk_tid    = owner;
      own_grant.walk_first  = own_walk_first;
      own_grant.write_valid = own_write_second || own_write;
      own_grant.write_tid   = owner;
      own_grant.write_first = own_write && i_write_two[owner];
      own_grant.pred_valid  = own_pred;
      own_grant.pred_tid    = owner;
    end
  end

  // Keep the second cycle of each thread for its next own cycle, two cycles on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_second_r      <= '0;
      own_second_walk_r <= '0;
    end else if (partitioned) begin
      if (own_walk_second || own_write_second) begin
        own_second_r[owner] <= 1'b0;
      end
      if (own_first) begin
        own_second_r[owner]      <= 1'b1;
        own_second_walk_r[owner] <= own_walk_first;
      end
    end
  end

  always_comb begin
    o_grant = partitioned ? own_grant : shared_grant;
    o_grant.pred_tid = lookup_tid;
    if (!o_grant.write_valid) begin
      o_grant.write_tid = T0;
    end
    if (!o_grant.walk_valid) begin
      o_grant.walk_tid = T0;
    end
  end

  // Charge the cycle and keep the windowed counts
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      charged[t] = i_walk_charge[t] || (o_grant.pred_valid && o_grant.pred_tid == tid_t'(t))
          || (o_grant.write_valid && o_grant.write_tid == tid_t'(t))
          || (o_grant.walk_valid && o_grant.walk_tid == tid_t'(t));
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

  // Register the stall hints
  // Every choice uses the hints of the cycle before, so no input steers the slot owner, the
  // prediction pipeline or the table addresses in its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_r <= '0;
    end else begin
      stall_r <= i_icache_stall;
    end
  end

  // Pick the cache slot owner
  // In partitioned mode the thread that does not own this cycle may fill its own stage, which
  // the port shows from the next cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      cache_ok[t] = considered[t] && i_cache_ready[t] && !stall_r[t];
    end
  end

  assign cache_other = ~i_cycle_tid;
  assign cache_contested = !partitioned && i_fetch_slot_free && cache_ok[0] && cache_ok[1];
  assign cache_winner = cache_contested ? ~cache_last_winner_r : (cache_ok[1] ? T1 : T0);

  always_comb begin
    if (partitioned) begin
      o_cache_grant_valid = i_stage_free[cache_other] && cache_ok[cache_other];
      o_cache_grant_tid   = o_cache_grant_valid ? cache_other : T0;
    end else begin
      o_cache_grant_valid = i_fetch_slot_free && cache_ok != '0;
      o_cache_grant_tid   = o_cache_grant_valid ? cache_winner : T0;
    end
  end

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
  // Registered first cycles of the last two cycles for the pairing checks
  logic [1:0] past_write_first_r;
  logic [1:0] past_walk_first_r;
  tid_t [1:0] past_first_tid_r;
  logic [1:0] past_part_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_write_first_r <= '0;
      past_walk_first_r  <= '0;
      past_first_tid_r   <= '0;
      past_part_r        <= '0;
    end else begin
      past_write_first_r <= {past_write_first_r[0], o_grant.write_valid && o_grant.write_first};
      past_walk_first_r <= {past_walk_first_r[0], o_grant.walk_valid && o_grant.walk_first};
      past_first_tid_r <= {
        past_first_tid_r[0], o_grant.walk_valid ? o_grant.walk_tid : o_grant.write_tid
      };
      past_part_r <= {past_part_r[0], partitioned};
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {o_grant.pred_valid, o_grant.write_valid, o_grant.walk_valid}
  ));
  a_walk_write_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_grant.walk_valid && o_grant.write_valid));
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_room
    a_ras_room_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        ras_room[t] == (ras_sum_t'(i_ras_live[t]) + ras_sum_t'(i_pipe_inflight[t])
        <= ras_sum_t'(RAS_PUSH_LIMIT)));
  end
  a_pred_ok_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pred_ok == (pred_free & ~held));
  a_lookup_tid_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.pred_valid || o_grant.pred_tid == (partitioned ? own_grant.pred_tid
      : shared_grant.pred_tid));
  a_pred_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.pred_valid || pred_ok[o_grant.pred_tid]);
  a_no_grant_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.pred_valid || !i_waiting[o_grant.pred_tid]);
  // The second cycle of a two-cycle slot is given without arbitration, so only the first is
  // checked against the request rule
  a_write_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_grant.write_valid || second_r || own_write_second || write_ok[o_grant.write_tid]);
  a_walk_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_grant.walk_valid && o_grant.walk_first) || walk_ok[o_grant.walk_tid]);
  a_no_grant_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      !walking || (!o_grant.pred_valid && !o_grant.write_valid && !o_grant.walk_valid));
  a_no_walk_in_second :
  assert property (@(posedge clk) disable iff (!rst_n) !second_r || !walking);
  a_no_clean_walk_in_own_second :
  assert property (@(posedge clk) disable iff (!rst_n) own_second_r == '0 || !walking);
  a_first_needs_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_grant.write_valid && o_grant.write_first) || i_write_two[o_grant.write_tid]);
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) !second_r || $past(
      (o_grant.write_valid && o_grant.write_first) || (o_grant.walk_valid && o_grant.walk_first)
  ));
  a_second_not_contested :
  assert property (@(posedge clk) disable iff (!rst_n)
      !second_r || (!contested && !slot_used && !o_grant.pred_valid));
  a_single_mode_thread0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_mode != MODE_SINGLE || ((!o_grant.pred_valid || o_grant.pred_tid == T0) &&
      (!o_grant.write_valid || o_grant.write_tid == T0) &&
      (!o_grant.walk_valid || o_grant.walk_tid == T0) &&
      (!o_cache_grant_valid || o_cache_grant_tid == T0)));
  a_cache_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_cache_grant_valid || (partitioned ? i_stage_free[o_cache_grant_tid] : i_fetch_slot_free));
  a_cache_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_cache_grant_valid || cache_ok[o_cache_grant_tid]);

  // Pair each first cycle with its second, one cycle on or one own cycle on
  a_two_cycle_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past_write_first_r[0] && !past_part_r[0]) || (o_grant.write_valid && !o_grant.write_first
      && o_grant.write_tid == past_first_tid_r[0]));
  a_walk_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past_walk_first_r[0] && !past_part_r[0]) || (o_grant.walk_valid && !o_grant.walk_first
      && o_grant.walk_tid == past_first_tid_r[0]));
  a_part_two_cycle_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past_write_first_r[1] && past_part_r[1] && partitioned) || (o_grant.write_valid
      && !o_grant.write_first && o_grant.write_tid == past_first_tid_r[1]));
  a_part_walk_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(past_walk_first_r[1] && past_part_r[1] && partitioned) || (o_grant.walk_valid
      && !o_grant.walk_first && o_grant.walk_tid == past_first_tid_r[1]));

  // Partitioned grants go to the owner of the cycle, and cache choices to the other thread
  a_part_owner_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !partitioned || ((!o_grant.pred_valid || o_grant.pred_tid == i_cycle_tid) &&
      (!o_grant.write_valid || o_grant.write_tid == i_cycle_tid) &&
      (!o_grant.walk_valid || o_grant.walk_tid == i_cycle_tid)));
  a_part_cache_other :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(partitioned && o_cache_grant_valid) || o_cache_grant_tid != i_cycle_tid);
  // A walk read never delays the second cycle of a write slot, which training forms two cycles
  // after its read
  a_part_second_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(partitioned && own_second_r[owner]) || own_walk_second || own_write_second);
  a_no_second_outside_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(second_r && partitioned) && (own_second_r == '0 || partitioned));

  // The hold lets at least one thread go, and the released one can start its slot
  a_one_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(held[0] && held[1]));
  a_mutual_release_wants :
  assert property (@(posedge clk) disable iff (!rst_n) !mutual || walking || want[released]);
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_hold
    // A thread is held only behind a partner that wants, or that waits for a walk of its own
    a_held_partner_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held[t] || want[1-t] || walking || (i_queue_busy[1-t] && !i_write_request[1-t]));
  end

`ifndef SYNTHESIS
  // Window charge counters for the share property, kept apart from the arbiter's own credits
  localparam int STREAK_W = $clog2(CREDIT_WINDOW + 1);

  logic [NUM_THREADS-1:0]                    check_charge;
  logic [NUM_THREADS-1:0][CREDIT_WINDOW-1:0] check_history_r;
  logic [NUM_THREADS-1:0][     STREAK_W-1:0] check_count_r;
  logic [NUM_THREADS-1:0][     STREAK_W-1:0] want_streak_r;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      check_charge[t] = i_walk_charge[t]
          || (o_grant.pred_valid && o_grant.pred_tid == tid_t'(t))
          || (o_grant.write_valid && o_grant.write_tid == tid_t'(t))
          || (o_grant.walk_valid && o_grant.walk_tid == tid_t'(t));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_history_r <= '0;
      check_count_r   <= '0;
      want_streak_r   <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        check_history_r[t] <= {check_history_r[t][CREDIT_WINDOW-2:0], check_charge[t]};
        check_count_r[t] <= check_count_r[t] + STREAK_W'(check_charge[t])
            - STREAK_W'(check_history_r[t][CREDIT_WINDOW-1]);
        if (!want[t] || partitioned) begin
          want_streak_r[t] <= '0;
        end else if (32'(want_streak_r[t]) < CREDIT_WINDOW) begin
          want_streak_r[t] <= want_streak_r[t] + STREAK_W'(1);
        end
      end
    end
  end

  // A thread that wanted every cycle of the last window was charged at least CREDIT_MIN of them
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_share
    a_count_matches_history :
    assert property (@(posedge clk) disable iff (!rst_n) credit_count_r[t] == check_count_r[t]);
    a_check_count_popcount :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(check_count_r[t]) == $countones(
        check_history_r[t]
    ));
    a_minimum_share :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(want_streak_r[t]) < CREDIT_WINDOW || 32'(check_count_r[t]) >= CREDIT_MIN);
  end
`endif

endmodule
