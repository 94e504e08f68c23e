// Prediction ordering table

module chj_corr_pot
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  mode_e                           i_mode,
    input  corr_squash_t  [NUM_THREADS-1:0] i_squash,
    input  corr_scrub_t   [NUM_THREADS-1:0] i_scrub,
    input  logic                            i_walk_clear,
    input  flop_clear_t   [NUM_THREADS-1:0] i_flop_clear,
    // verilator lint_off UNUSEDSIGNAL
    // Only the key of a completion is read here, and the tail only by the assertions.
    input  pce_complete_t                   i_complete,
    input  fsn_t          [NUM_THREADS-1:0] i_tail_fsn,
    // The thread of a push is read from its context.
    input  pce_s2_push_t                    i_s2_push,
    // verilator lint_on UNUSEDSIGNAL
    input  ctx_t                            i_lookup_ctx,
    input  pc_t           [    RESULTS-1:0] i_lookup_opc,
    output pot_lookup_t   [    RESULTS-1:0] o_lookup,
    output logic                            o_comp_hit,
    output pot_inst_t                       o_comp_head0,
    output pot_inst_t                       o_comp_head1,
    output logic          [POT_ENTRIES-1:0] o_valid,
    output pc_t           [POT_ENTRIES-1:0] o_opc,
    output ctx_t          [POT_ENTRIES-1:0] o_ctx,
    output pot_list_t     [POT_ENTRIES-1:0] o_list
);

  localparam int POT_HALF = POT_ENTRIES / NUM_THREADS;
  localparam int POT_HALF_W = $clog2(POT_HALF);

  // Entries
  logic      [POT_ENTRIES-1:0]                    pot_valid_r;
  pc_t       [POT_ENTRIES-1:0]                    pot_opc_r;
  ctx_t      [POT_ENTRIES-1:0]                    pot_ctx_r;
  pot_list_t [POT_ENTRIES-1:0]                    pot_slot_r;
  pot_ptr_t  [POT_ENTRIES-1:0]                    pot_ptr_r;
  pot_idx_t                                       pot_rr_r;
  logic      [NUM_THREADS-1:0][   POT_HALF_W-1:0] pot_rr_part_r;

  // Next state
  logic      [POT_ENTRIES-1:0]                    pot_clear;
  logic      [POT_ENTRIES-1:0][POT_INSTANCES-1:0] pot_drop;
  pot_ptr_t  [POT_ENTRIES-1:0]                    pot_ptr_dropped;
  logic      [POT_ENTRIES-1:0]                    pot_push;
  pot_list_t [POT_ENTRIES-1:0]                    pot_slot_nxt;
  pot_ptr_t  [POT_ENTRIES-1:0]                    pot_ptr_nxt;
  pot_inst_t [POT_ENTRIES-1:0]                    pot_head0;
  pot_inst_t [POT_ENTRIES-1:0]                    pot_head1;
  pot_list_t [POT_ENTRIES-1:0]                    pot_list;

  // Completion
  logic                                           comp_valid;
  logic      [POT_ENTRIES-1:0]                    comp_pot_match;
  logic                                           comp_pot_hit;
  pot_inst_t                                      comp_pot_head0;
  pot_inst_t                                      comp_pot_head1;
  logic                                           pot_alloc;
  pot_idx_t                                       pot_alloc_idx;
  logic                                           pot_alloc_from_rr;

  // Find the entries that a flop clear removes
  // The writes of the same cycle (completion, push) land after the clear.
  always_comb begin
    pot_clear = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_flop_clear[t].valid) begin
        for (int p = 0; p < POT_ENTRIES; p++) begin
          pot_clear[p] = pot_clear[p] ||
              sel_match(i_flop_clear[t].sel, pot_valid_r[p], pot_ctx_r[p]);
        end
      end
    end
  end

  // Search the completion's O
  assign comp_valid = i_complete.valid && !i_walk_clear;

  always_comb begin
    comp_pot_head0 = '0;
    comp_pot_head1 = '0;
    for (int p = 0; p < POT_ENTRIES; p++) begin
      comp_pot_match[p] = pot_valid_r[p] && pot_opc_r[p] == i_complete.result.opc
          && pot_ctx_r[p] == i_complete.ctx;
      if (comp_pot_match[p]) begin
        comp_pot_head0 = comp_pot_head0 | pot_head0[p];
        comp_pot_head1 = comp_pot_head1 | pot_head1[p];
      end
    end
    comp_pot_hit = |comp_pot_match;
  end

  assign o_comp_hit   = comp_pot_hit;
  assign o_comp_head0 = comp_pot_head0;
  assign o_comp_head1 = comp_pot_head1;

  // Allocate an entry for a new O, lowest invalid first, then round robin
  // In partitioned mode each thread allocates in its own half with its own pointer.
  always_comb begin
    logic found;
    pot_alloc = comp_valid && !comp_pot_hit;
    found = 1'b0;
    pot_alloc_idx = '0;
    for (int p = POT_ENTRIES - 1; p >= 0; p--) begin
      if (!pot_valid_r[p]
          && (i_mode != MODE_PART || (p / POT_HALF) == int'(i_complete.ctx.tid))) begin
        found = 1'b1;
        pot_alloc_idx = pot_idx_t'(p);
      end
    end
    pot_alloc_from_rr = !found;
    if (!found) begin
      if (i_mode == MODE_PART) begin
        pot_alloc_idx = {i_complete.ctx.tid, pot_rr_part_r[i_complete.ctx.tid]};
      end else begin
        pot_alloc_idx = pot_rr_r;
      end
    end
  end

  // Read each list in order from its newest instance
  always_comb begin
    for (int p = 0; p < POT_ENTRIES; p++) begin
      for (int j = 0; j < POT_INSTANCES; j++) begin
        pot_list[p][j] = pot_slot_r[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j))];
      end
      pot_head0[p] = pot_list[p][0];
      pot_head1[p] = pot_list[p][1];
    end
  end

  // Apply squash drops, the scrub and the s2 push to every list
  // Each list is a ring whose pointer names the newest instance. Squashed instances are
  // always the newest ones, so the pointer skips them and the older ones move up unchanged. A
  // push writes the slot before the pointer, which held the oldest instance.
  always_comb begin
    for (int p = 0; p < POT_ENTRIES; p++) begin
      tid_t      owner;
      logic      at_base;
      pot_list_t slots;
      pot_ptr_t  push_ptr;

      owner = pot_ctx_r[p].tid;
      at_base = slot_squashed(
        pc_slot(
          pot_opc_r[p]
        ),
        i_squash[owner].start,
        1'b0,
        i_squash[owner].slot,
        i_squash[owner].span
      );
      for (int j = 0; j < POT_INSTANCES; j++) begin
        pot_drop[p][j] = i_squash[owner].pot && pot_slot_r[p][j].valid && fsn_squashed(
          pot_slot_r[p][j].fsn,
          i_squash[owner].base,
          i_squash[owner].base_hi_next,
          i_squash[owner].span[FSN_LOW_W-1:0],
          at_base
        );
      end

      // Move the pointer past the dropped run
      // The drops form one run that starts at the pointer, so the new newest instance is the
      // kept slot right after a dropped one. This avoids counting the drops and adding.
      pot_ptr_dropped[p] = pot_ptr_r[p];
      for (int j = 0; j < POT_INSTANCES; j++) begin
        if (!pot_drop[p][j] && pot_drop[p][pot_ptr_t'(j-1)]) begin
          pot_ptr_dropped[p] = pot_ptr_t'(j);
        end
      end

      // Drop and scrub
      slots = pot_slot_r[p];
      for (int j = 0; j < POT_INSTANCES; j++) begin
        slots[j].valid = slots[j].valid && !pot_drop[p][j] && !(i_scrub[owner].valid
            && slots[j].fsn[FSN_W-1:FSN_W-2] == i_scrub[owner].quarter);
      end

      // Push into the slot before the pointer
      // A push never meets a drop in the same list, so its slot follows the old pointer.
      pot_push[p] = pot_valid_r[p] && i_s2_push.valid && pot_ctx_r[p] == i_s2_push.ctx &&
          in_block(pot_opc_r[p], pc_window(i_s2_push.start_pc), pc_slot(i_s2_push.start_pc),
                   i_s2_push.end_slot);
      push_ptr = pot_ptr_r[p] - pot_ptr_t'(1);
      for (int j = 0; j < POT_INSTANCES; j++) begin
        if (pot_push[p] && push_ptr == pot_ptr_t'(j)) begin
          slots[j] = pot_inst_t'({1'b1, i_s2_push.fsn});
        end
      end
      pot_slot_nxt[p] = slots;
      pot_ptr_nxt[p]  = pot_push[p] ? push_ptr : pot_ptr_dropped[p];
    end
  end

  // Entry registers
  always_ff @(posedge clk) begin
    if (!rst_n || i_walk_clear) begin
      pot_valid_r <= '0;
      pot_slot_r <= '0;
      pot_ptr_r <= '0;
      pot_rr_r <= '0;
      pot_rr_part_r <= '0;
    end else begin
      pot_valid_r <= pot_valid_r & ~pot_clear;
      pot_slot_r  <= pot_slot_nxt;
      pot_ptr_r   <= pot_ptr_nxt;
      if (pot_alloc) begin
        pot_valid_r[pot_alloc_idx] <= 1'b1;
        pot_slot_r[pot_alloc_idx]  <= '0;
        pot_ptr_r[pot_alloc_idx]   <= '0;
        if (pot_alloc_from_rr) begin
          if (i_mode == MODE_PART) begin
            pot_rr_part_r[i_complete.ctx.tid] <= pot_rr_part_r[i_complete.ctx.tid] + POT_HALF_W'(1);
          end else begin
            pot_rr_r <= pot_rr_r + pot_idx_t'(1);
          end
        end
      end
    end
  end

  // Keys are not control state, and an entry is only read with its valid bit set
  always_ff @(posedge clk) begin
    if (pot_alloc) begin
      pot_opc_r[pot_alloc_idx] <= i_complete.result.opc;
      pot_ctx_r[pot_alloc_idx] <= i_complete.ctx;
    end
  end

  // Look up the results of the s1 block
  // An allocation in this cycle leaves its entry with no instances.
  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      logic [POT_ENTRIES-1:0] match;
      o_lookup[r].list0 = '0;
      o_lookup[r].list1 = '0;
      for (int p = 0; p < POT_ENTRIES; p++) begin
        match[p] = pot_valid_r[p] && !pot_clear[p] && pot_opc_r[p] == i_lookup_opc[r]
            && pot_ctx_r[p] == i_lookup_ctx;
        if (match[p]) begin
          o_lookup[r].list0 = o_lookup[r].list0 | pot_head0[p];
          o_lookup[r].list1 = o_lookup[r].list1 | pot_head1[p];
        end
      end
      o_lookup[r].hit = |match;
      o_lookup[r].realloc = pot_alloc && match[pot_alloc_idx];
      o_lookup[r].new_alloc = pot_alloc && i_complete.result.opc == i_lookup_opc[r]
          && i_complete.ctx == i_lookup_ctx;
    end
  end

  assign o_valid = pot_valid_r;
  assign o_opc   = pot_opc_r;
  assign o_ctx   = pot_ctx_r;
  assign o_list  = pot_list;

  // Assertions

  // Lists are newest first without duplicates, and a squash drops only the newest
  for (genvar p = 0; p < POT_ENTRIES; p++) begin : g_pot_assert
    for (genvar j = 0; j < POT_INSTANCES; j++) begin : g_inst
      for (genvar k = j + 1; k < POT_INSTANCES; k++) begin : g_pair
        a_newest_first :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(pot_valid_r[p] && pot_list[p][j].valid && pot_list[p][k].valid)
            || (fsn_t'(i_tail_fsn[pot_ctx_r[p].tid] - pot_list[p][j].fsn)
                < fsn_t'(i_tail_fsn[pot_ctx_r[p].tid] - pot_list[p][k].fsn)));
      end
      if (j > 0) begin : g_prefix
        a_drop_prefix :
        assert property (@(posedge clk) disable iff (!rst_n)
            !pot_drop[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j))]
            || pot_drop[p][pot_ptr_t'(pot_ptr_r[p]+pot_ptr_t'(j-1))]);
      end
    end
    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(pot_push[p] && |pot_drop[p]));
  end

  // The table never holds one key twice
  a_pot_key_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(comp_pot_match));

  // Partitioned mode: allocations stay in the owner's half
  a_part_pot_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && pot_alloc) || pot_alloc_idx[POT_IDX_W-1] == i_complete.ctx.tid);

  // A flop clear leaves no matching entry
`ifndef SYNTHESIS
  chj_clear_check #(
      .ENTRIES(POT_ENTRIES),
      .WRITES (1)
  ) u_clear_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flop_clear(i_flop_clear),
      .i_write     (comp_valid),
      .i_write_ctx (i_complete.ctx),
      .i_valid     (pot_valid_r),
      .i_ctx       (pot_ctx_r)
  );
`endif

endmodule
