// L0 block predictor

module chj_l0_btb
  import chj_bpu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  mode_e                         i_mode,
    input  pc_t         [NUM_THREADS-1:0] i_lookup_pc,
    input  ctx_t        [NUM_THREADS-1:0] i_lookup_ctx,
    output l0_resp_t    [NUM_THREADS-1:0] o_resp,
    input  l0_wr_t                        i_wr,
    // verilator lint_off UNUSEDSIGNAL
    // Only active and clean matter, because every flop is cleared in one cycle.
    input  walk_t                         i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  flop_clear_t [NUM_THREADS-1:0] i_flop_clear
);

  localparam int HALF_ENTRIES = L0_ENTRIES / NUM_THREADS;
  localparam int HALF_IDX_W = $clog2(HALF_ENTRIES);

  typedef logic [L0_IDX_W-1:0] l0_idx_t;
  typedef logic [HALF_IDX_W-1:0] half_idx_t;
  typedef logic [L0_TAG_W-1:0] l0_tag_t;
  typedef logic [L0_ENTRIES-1:0] l0_vec_t;

  function automatic l0_vec_t decode(l0_idx_t index);
    return l0_vec_t'(1) << index;
  endfunction

  // Entries of one thread's half in partitioned mode
  function automatic l0_vec_t half_mask(tid_t tid);
    return l0_vec_t'({HALF_ENTRIES{1'b1}}) << (int'(tid) * HALF_ENTRIES);
  endfunction

  // Entry storage
  l0_vec_t                                       valid_r;
  ctx_t        [ L0_ENTRIES-1:0]                 ctx_r;
  l0_tag_t     [ L0_ENTRIES-1:0]                 tag_r;
  block_pred_t [ L0_ENTRIES-1:0]                 pred_r;
  l0_idx_t                                       pointer_r;
  half_idx_t   [NUM_THREADS-1:0]                 half_pointer_r;

  logic                                          partitioned;
  l0_vec_t     [NUM_THREADS-1:0]                 lookup_mask;
  l0_vec_t                                       write_mask;
  tid_t                                          write_tid;
  l0_tag_t     [NUM_THREADS-1:0]                 lookup_tag;
  l0_vec_t     [NUM_THREADS-1:0]                 match;
  logic                                          clear;
  logic                                          table_full;
  l0_vec_t                                       free_select;
  l0_vec_t                                       write_target;
  l0_vec_t                                       write_select;
  l0_idx_t                                       victim;
  logic                                          pointer_used;
  logic                                          half_pointer_used;
  l0_vec_t                                       flop_clear;
  logic        [NUM_THREADS-1:0][L0_ENTRIES-1:0] thread_clear;

  // Limit lookup and allocation to the thread's half when partitioned
  assign partitioned = i_mode == MODE_PART;
  assign write_tid   = i_wr.ctx.tid;
  assign write_mask  = partitioned ? half_mask(write_tid) : '1;

  // Compare every entry with the PC of each thread
  // Both threads are looked up in every cycle, so the slot arbiter's choice of thread reaches
  // only the select of a finished result in the pipeline.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      lookup_mask[t] = partitioned ? half_mask(tid_t'(t)) : '1;
      lookup_tag[t]  = l0_tag(i_lookup_pc[t]);
      for (int i = 0; i < L0_ENTRIES; i++) begin
        match[t][i] = valid_r[i] && lookup_mask[t][i] && ctx_r[i] == i_lookup_ctx[t]
            && tag_r[i] == lookup_tag[t];
      end
    end
  end

  // Select the hitting entry
  // At most one entry matches a lookup (checked below), so the hit vector selects the entry
  // without a priority chain.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_resp[t].hit  = |match[t];
      o_resp[t].idx  = l0_idx_t'(onehot_index(pick_vec_t'(match[t])));
      o_resp[t].pred = '0;
      for (int i = 0; i < L0_ENTRIES; i++) begin
        if (match[t][i]) begin
          o_resp[t].pred = o_resp[t].pred | pred_r[i];
        end
      end
    end
  end

  // Choose the entry to write
  assign clear = i_walk.active && i_walk.clean;
  assign table_full = (valid_r & write_mask) == write_mask;
  assign free_select = l0_vec_t'(lowest_set(pick_vec_t'(~valid_r & write_mask)));
  assign pointer_used = i_wr.valid && !i_wr.hit && table_full && !partitioned;
  assign half_pointer_used = i_wr.valid && !i_wr.hit && table_full && partitioned;
  assign victim = partitioned ? {write_tid, half_pointer_r[write_tid]} : pointer_r;

  // Choose the entry from registered s2 state and gate it last with the write, which a redirect
  // of the same cycle can still cancel
  always_comb begin
    if (i_wr.hit) begin
      write_target = decode(i_wr.idx);
    end else if (table_full) begin
      write_target = decode(victim);
    end else begin
      write_target = free_select;
    end
  end

  assign write_select = i_wr.valid ? write_target : '0;

  // Select the entries of each thread's flop clear
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < L0_ENTRIES; i++) begin
        thread_clear[t][i] = i_flop_clear[t].valid &&
            sel_match(i_flop_clear[t].sel, valid_r[i], ctx_r[i]);
      end
    end
  end

  always_comb begin
    flop_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      flop_clear = flop_clear | thread_clear[t];
    end
  end

  // Update valid bits and the replacement pointers
  // A clean walk clears in every walk cycle, so a late s2 write during the walk is dropped too.
  // A write in the cycle of a flop clear lands after the clear.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_r        <= '0;
      pointer_r      <= '0;
      half_pointer_r <= '0;
    end else begin
      valid_r <= (valid_r & ~flop_clear) | write_select;
      if (pointer_used) begin
        pointer_r <= pointer_r + l0_idx_t'(1);
      end
      if (half_pointer_used) begin
        half_pointer_r[write_tid] <= half_pointer_r[write_tid] + half_idx_t'(1);
      end
    end
  end

  // Write entry payload
  always_ff @(posedge clk) begin
    for (int i = 0; i < L0_ENTRIES; i++) begin
      if (write_select[i]) begin
        ctx_r[i]  <= i_wr.ctx;
        tag_r[i]  <= l0_tag(i_wr.pc);
        pred_r[i] <= i_wr.pred;
      end
    end
  end

  // Assertions
  // An entry is allocated only for a block whose own lookup missed. Until its write, the
  // thread's later blocks are squashed by the override and the other thread looks up another
  // context, so no second entry of the same context and tag can be allocated meanwhile.
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_lookup_assert
    a_one_match :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[t]));
    // Each thread looks up with its own context, which the partitioned half relies on
    a_lookup_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n) i_lookup_ctx[t].tid == tid_t'(t));
    a_hit_consistent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !o_resp[t].hit || (match[t][o_resp[t].idx] && (match[t] & (decode(
        o_resp[t].idx
    ) - l0_vec_t'(1))) == '0));
    a_part_hit_own_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        partitioned && o_resp[t].hit |-> o_resp[t].idx[L0_IDX_W-1] == tid_t'(t));
  end
  a_write_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_select & (write_select - l0_vec_t'(1))) == '0);
  a_allocate_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_wr.valid && !i_wr.hit && !table_full) || (write_select & valid_r) == '0);
  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || $past(
      clear
  ) || (valid_r & $past(
      write_select
  )) == $past(
      write_select
  ));
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      clear
  ) || (valid_r == '0 && pointer_r == '0 && half_pointer_r == '0));
  a_pointer_moves_on_full_allocate :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || $past(
      pointer_used
  ) || $past(
      clear
  ) || pointer_r == $past(
      pointer_r
  ));
  a_half_pointer_moves_on_full_allocate :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || $past(
      half_pointer_used
  ) || $past(
      clear
  ) || half_pointer_r == $past(
      half_pointer_r
  ));
  a_flop_clear_removes :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || $past(
      clear
  ) || (valid_r & $past(
      flop_clear & ~write_select
  )) == '0);

  a_part_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) partitioned |-> (write_select & ~half_mask(
      write_tid
  )) == '0);

`ifndef SYNTHESIS
  // Flag a flop clear that reaches an entry of another thread
  logic [NUM_THREADS-1:0] clear_foreign;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_foreign[t] = 1'b0;
      for (int i = 0; i < L0_ENTRIES; i++) begin
        if (thread_clear[t][i] && ctx_r[i].tid != tid_t'(t)) begin
          clear_foreign[t] = 1'b1;
        end
      end
    end
  end

  a_flop_clear_in_thread :
  assert property (@(posedge clk) disable iff (!rst_n) clear_foreign == '0);

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(i_wr.valid));
  a_flop_clear_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(i_flop_clear));
  a_hit_known :
  assert property (@(posedge clk) disable iff (!rst_n) $isunknown(
      {i_lookup_pc, i_lookup_ctx}
  ) || !$isunknown(
      o_resp
  ));
`endif

endmodule
