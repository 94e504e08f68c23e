// Dependence predictor learning requests and queues

module chj_dep_learn
  import chj_bpu_pkg::*;
  import chj_dep_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk matters.
    input  walk_t                            i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [  NUM_THREADS-1:0] i_walk_hold,
    // verilator lint_off UNUSEDSIGNAL
    // A flop clear empties the whole queue of its thread.
    input  flop_clear_t  [  NUM_THREADS-1:0] i_flop_clear,
    // verilator lint_on UNUSEDSIGNAL
    input  dep_request_t [LEARN_SOURCES-1:0] i_request,
    input  dep_link_t    [     DEP_WAYS-1:0] i_lane0_links,
    input  logic         [  NUM_THREADS-1:0] i_pop,
    output learn_req_t   [  NUM_THREADS-1:0] o_head,
    output logic         [  NUM_THREADS-1:0] o_busy,
    output logic         [  NUM_THREADS-1:0] o_urgent,
    output dep_count_t   [  NUM_THREADS-1:0] o_dropped,
    output dep_count_t   [  NUM_THREADS-1:0] o_filtered
);

  localparam int LEARN_CNT_W = $clog2(LEARN_QUEUE_DEPTH + 1);
  localparam int LEARN_SLOT_W = $clog2(LEARN_QUEUE_DEPTH);

  typedef logic [LEARN_CNT_W-1:0] learn_cnt_t;

  // A request that the producer's saturated links already hold
  function automatic logic request_saturated(saturated_set_t links, dep_kind_e kind,
                                             dep_hash_t chash, logic [DEP_OFFSET_W-1:0] offset);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < DEP_WAYS; w++) begin
      hit = hit || (links[w].valid && links[w].kind == kind && links[w].chash == chash
          && links[w].offset == offset);
    end
    return hit;
  endfunction

  // Learning queues, entry 0 oldest
  learn_req_t     [  NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0]                   queue_r;

  logic                                                                        clear;
  saturated_set_t                                                              lane0_saturated;
  logic           [LEARN_SOURCES-1:0]                                          taken;
  logic           [LEARN_SOURCES-1:0]                                          filtered;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   push;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   drop;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   filter;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0][LEARN_SLOT_W-1:0] push_slot;
  learn_req_t     [  NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0]                   queue_nxt;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  // Take the registered requests and filter those that would only raise a link at full confidence
  // A held thread takes nothing.
  assign lane0_saturated = saturated_of(i_lane0_links);

  always_comb begin
    for (int k = 0; k < LEARN_SOURCES; k++) begin
      saturated_set_t flags;
      flags = i_request[k].launch_flags ? lane0_saturated : i_request[k].saturated;
      taken[k] = i_request[k].req.valid && !i_walk_hold[i_request[k].tid];
      filtered[k] = taken[k] && request_saturated(flags, i_request[k].req.kind,
                                                  i_request[k].req.chash, i_request[k].req.offset);
    end
  end

  // Push into the learning queues
  // Room is judged before this cycle's pop, and a request of a thread takes the next free entry
  // after the earlier requests of that thread.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      learn_cnt_t used;
      used = '0;
      for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
        used = used + learn_cnt_t'(queue_r[t][e].valid);
      end
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        logic mine;
        mine = taken[k] && !filtered[k] && i_request[k].tid == tid_t'(t);
        filter[t][k] = filtered[k] && i_request[k].tid == tid_t'(t);
        push[t][k] = mine && used < learn_cnt_t'(LEARN_QUEUE_DEPTH);
        drop[t][k] = mine && !push[t][k];
        push_slot[t][k] = used[LEARN_SLOT_W-1:0];
        if (push[t][k]) begin
          used = used + learn_cnt_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      learn_req_t [LEARN_QUEUE_DEPTH-1:0] filled;
      filled = queue_r[t];
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        if (push[t][k]) begin
          filled[push_slot[t][k]] = i_request[k].req;
        end
      end
      queue_nxt[t] = filled;
      if (i_pop[t]) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH - 1; e++) begin
          queue_nxt[t][e] = filled[e+1];
        end
        queue_nxt[t][LEARN_QUEUE_DEPTH-1] = '0;
      end
      if (i_walk_hold[t] || i_flop_clear[t].valid) begin
        queue_nxt[t] = '0;
      end
    end
  end

  // Count the learning drops and the filtered requests
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      dep_count_t dropped;
      dep_count_t skipped;
      dropped = '0;
      skipped = '0;
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        dropped = dropped + dep_count_t'(drop[t][k]);
        skipped = skipped + dep_count_t'(filter[t][k]);
      end
      o_dropped[t]  = dropped;
      o_filtered[t] = skipped;
    end
  end

  // Present the heads and the urgency, from the queue flops only
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_head[t]   = queue_r[t][0];
      o_busy[t]   = queue_r[t][0].valid && !i_walk_hold[t];
      o_urgent[t] = queue_r[t][LEARN_URGENT-1].valid && !i_walk_hold[t];
    end
  end

  // Advance the learning queues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
          queue_r[t][e].valid <= 1'b0;
        end
      end
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
          queue_r[t][e] <= queue_nxt[t][e];
          if (clear) begin
            queue_r[t][e].valid <= 1'b0;
          end
        end
      end
    end
  end

  // Assertion helpers
  logic [NUM_THREADS-1:0]                        clear_check_r;
  logic [NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0] queue_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        clear_check_r[t] <= i_flop_clear[t].valid && i_walk_hold[t];
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
        queue_valid[t][e] = queue_r[t][e].valid;
      end
    end
  end

  // Assertions
  for (genvar k = 0; k < LEARN_SOURCES; k++) begin : g_request_checks
    if (k != FORWARD_LANE) begin : g_own_flags
      a_launch_flags_forward_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(i_request[k].req.valid && i_request[k].launch_flags));
    end
  end
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_queue_checks
    for (genvar e = 1; e < LEARN_QUEUE_DEPTH; e++) begin : g_compact
      a_queue_compact :
      assert property (@(posedge clk) disable iff (!rst_n)
          !queue_r[t][e].valid || queue_r[t][e-1].valid);
    end
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        push[t]
    ) + $countones(
        queue_valid[t]
    ) <= LEARN_QUEUE_DEPTH);
    a_filtered_not_queued :
    assert property (@(posedge clk) disable iff (!rst_n) (filter[t] & (push[t] | drop[t])) == '0);
    a_drop_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n) drop[t] == '0 || $countones(
        push[t]
    ) + $countones(
        queue_valid[t]
    ) == LEARN_QUEUE_DEPTH);
    a_held_no_push :
    assert property (@(posedge clk) disable iff (!rst_n) !i_walk_hold[t] || push[t] == '0);
    a_held_no_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_walk_hold[t] || (o_dropped[t] == '0 && o_filtered[t] == '0));
    a_pop_from_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !i_pop[t] || queue_r[t][0].valid);
    a_clear_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || queue_valid[t] == '0);
  end

endmodule
