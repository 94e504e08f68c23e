// FTQ per-entry state

module chj_ftq_entries
  import chj_bpu_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input mode_e i_mode,

    // s2 write at the tail entry of its thread
    input logic                       i_wr_valid,
    input tid_t                       i_wr_tid,
    input ftq_idx_t [NUM_THREADS-1:0] i_tail_next,
    input ftq_idx_t                   i_wr_entry,
    input slot_t                      i_wr_start_slot,
    input slot_t                      i_wr_end_slot,
    input br_type_e                   i_wr_end_type,
    input ctx_t                       i_wr_ctx,

    // Truncation by each thread's accepted mispredict, and selective walk clears
    input logic         [NUM_THREADS-1:0] i_trunc,
    input ftq_idx_t     [NUM_THREADS-1:0] i_trunc_entry,
    input redirect_in_t [NUM_THREADS-1:0] i_trunc_src,
    input logic         [NUM_THREADS-1:0] i_queue_clear,
    input logic         [NUM_THREADS-1:0] i_hist_clear,

    // Redirect range checks
    input  ftq_idx_t i_pd_entry,
    output slot_t    o_pd_start_slot,
    output slot_t    o_pd_end_slot,
    input  ftq_idx_t i_ex_entry,
    output slot_t    o_ex_start_slot,
    output slot_t    o_ex_end_slot,

    // History clear mark of each thread's held truncation
    output logic [NUM_THREADS-1:0] o_trunc_mark,

    // Retire lanes
    input  ftq_idx_t [RETIRE_LANES-1:0] i_lane_entry,
    output slot_t    [RETIRE_LANES-1:0] o_lane_start_slot,
    output logic     [RETIRE_LANES-1:0] o_lane_redirected,
    output slot_t    [RETIRE_LANES-1:0] o_lane_end_slot,
    output logic     [RETIRE_LANES-1:0] o_lane_push,

    // Cache-slot choice and the presented block
    input  logic       i_choose,
    input  ftq_idx_t   i_choose_entry,
    input  ftq_idx_t   i_pres_entry,
    output logic       o_pres_redirected,
    output slot_t      o_pres_end_slot,
    output ftq_trunc_t o_pres_trunc,

    // Snoops
    input  ftq_idx_t [SNOOP_LANES-1:0] i_snoop_entry,
    output ctx_t     [SNOOP_LANES-1:0] o_snoop_ctx,
    output logic     [SNOOP_LANES-1:0] o_snoop_stale
);

  localparam int HALVES = 2;
  localparam int HALF_ROWS = FTQ_DEPTH / HALVES;
  localparam int HALF_ROW_W = FTQ_IDX_W - 1;
  localparam int TRUNC_W = $bits(ftq_trunc_t);

  typedef logic [HALF_ROW_W-1:0] half_row_t;

  // Pending truncations that target entry, one bit per thread
  function automatic logic [NUM_THREADS-1:0] pending_hit(
      ftq_idx_t entry, logic [NUM_THREADS-1:0] valid, ftq_idx_t [NUM_THREADS-1:0] entries);
    logic [NUM_THREADS-1:0] hit;
    for (int t = 0; t < NUM_THREADS; t++) begin
      hit[t] = valid[t] && entries[t] == entry;
    end
    return hit;
  endfunction

  // Block end that pushes a return address
  function automatic logic ends_in_push(br_type_e end_type);
    return end_type inside {BR_CALL, BR_ICALL};
  endfunction

  slot_t      [  FTQ_DEPTH-1:0]                entry_start_slot_r;
  slot_t      [  FTQ_DEPTH-1:0]                entry_end_slot_r;
  logic       [  FTQ_DEPTH-1:0]                entry_redirected_r;
  logic       [  FTQ_DEPTH-1:0]                entry_push_r;
  ctx_t       [  FTQ_DEPTH-1:0]                entry_ctx_r;
  logic       [  FTQ_DEPTH-1:0]                entry_stale_r;
  logic       [  FTQ_DEPTH-1:0]                stale_set;
  logic       [  FTQ_DEPTH-1:0]                entry_mark_r;
  logic       [     HALVES-1:0]                mark_half;
  logic       [  FTQ_DEPTH-1:0]                mark_set;
  logic       [NUM_THREADS-1:0][HALF_ROWS-1:0] tail_row_r;
  logic       [NUM_THREADS-1:0]                tail_high_r;
  logic       [NUM_THREADS-1:0][          1:0] tail_half;
  logic       [  FTQ_DEPTH-1:0]                wr_select;

  logic       [NUM_THREADS-1:0]                trunc_pend_r;
  ftq_idx_t   [NUM_THREADS-1:0]                trunc_pend_entry_r;
  slot_t      [NUM_THREADS-1:0]                trunc_pend_slot_r;
  ftq_trunc_t [NUM_THREADS-1:0]                trunc_pend_end_r;

  logic       [     HALVES-1:0]                trunc_we;
  half_row_t  [     HALVES-1:0]                trunc_waddr;
  ftq_trunc_t [     HALVES-1:0]                trunc_wdata;
  logic       [     HALVES-1:0]                trunc_re;
  ftq_trunc_t [     HALVES-1:0]                trunc_rdata;
  logic                                        choose_half;
  half_row_t                                   choose_row;
  logic                                        pres_half_r;
  logic                                        pres_forward_r;
  ftq_trunc_t                                  pres_forward_end_r;

  // Keep each thread's tail row decoded in flops, loaded from the next tail
  // The s2 write index also drives the address pins of every FTQ macro, and a decode from that
  // index or from the tail registers is merged with it in synthesis. The decoded flops keep the
  // 64 entry enables off that net, so the s2 thread and valid only gate them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        tail_row_r[t] <= HALF_ROWS'(1);
      end
      tail_high_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        tail_row_r[t]  <= HALF_ROWS'(1) << i_tail_next[t][FTQ_IDX_W-2:0];
        tail_high_r[t] <= i_tail_next[t][FTQ_IDX_W-1];
      end
    end
  end

  // Select the half of each thread's tail by mode, then the entry
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int half = 0; half < 2; half++) begin
        if (i_mode == MODE_SINGLE) begin
          tail_half[t][half] = tail_high_r[t] == 1'(half);
        end else begin
          tail_half[t][half] = t == half;
        end
      end
    end
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      wr_select[entry] = 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_wr_valid && i_wr_tid == tid_t'(t) && tail_half[t][entry/HALF_ROWS]
            && tail_row_r[t][entry%HALF_ROWS]) begin
          wr_select[entry] = 1'b1;
        end
      end
    end
  end

  // Hold each accepted mispredict for one cycle before it truncates the entry flops
  // This keeps the redirect acceptance off the 64-entry write enables. Every reader of the
  // entry flops bypasses the held truncation, so it is visible from the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trunc_pend_r <= '0;
    end else begin
      trunc_pend_r <= i_trunc;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      trunc_pend_entry_r[t]        <= i_trunc_entry[t];
      trunc_pend_slot_r[t]         <= i_trunc_src[t].slot;
      trunc_pend_end_r[t].end_rvc  <= i_trunc_src[t].rvc;
      trunc_pend_end_r[t].end_type <= i_trunc_src[t].br_type;
      trunc_pend_end_r[t].taken    <= i_trunc_src[t].taken;
      trunc_pend_end_r[t].next_pc  <= i_trunc_src[t].new_pc;
    end
  end

  // Update entry flops on truncation, then on s2 write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_start_slot_r <= '0;
      entry_end_slot_r   <= '0;
      entry_redirected_r <= '0;
      entry_push_r       <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (trunc_pend_r[t]) begin
          entry_end_slot_r[trunc_pend_entry_r[t]]   <= trunc_pend_slot_r[t];
          entry_redirected_r[trunc_pend_entry_r[t]] <= 1'b1;
          entry_push_r[trunc_pend_entry_r[t]]       <= ends_in_push(trunc_pend_end_r[t].end_type);
        end
      end
      for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
        if (wr_select[entry]) begin
          entry_start_slot_r[entry] <= i_wr_start_slot;
          entry_end_slot_r[entry]   <= i_wr_end_slot;
          entry_redirected_r[entry] <= 1'b0;
          entry_push_r[entry]       <= ends_in_push(i_wr_end_type);
        end
      end
    end
  end

  // Write each held truncation into the truncated-end array of its FTQ half
  // In the SMT modes thread 1 truncates only in the upper half, and in single-thread mode it never
  // truncates, so each half takes at most one write per cycle.
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      trunc_we[half]    = 1'b0;
      trunc_waddr[half] = '0;
      trunc_wdata[half] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (trunc_pend_r[t] && trunc_pend_entry_r[t][FTQ_IDX_W-1] == 1'(half)) begin
          trunc_we[half]    = 1'b1;
          trunc_waddr[half] = half_row_t'(trunc_pend_entry_r[t]);
          trunc_wdata[half] = trunc_pend_end_r[t];
        end
      end
    end
  end

  // Read the chosen block's half with the request array
  assign choose_half = i_choose_entry[FTQ_IDX_W-1];
  assign choose_row  = half_row_t'(i_choose_entry);

  for (genvar half = 0; half < HALVES; half++) begin : g_trunc
    assign trunc_re[half] = i_choose && choose_half == 1'(half);

    chj_ram_1r1w #(
        .DEPTH(HALF_ROWS),
        .WIDTH(TRUNC_W)
    ) u_trunc_ram (
        .clk    (clk),
        .i_re   (trunc_re[half]),
        .i_raddr(choose_row),
        .o_rdata(trunc_rdata[half]),
        .i_we   (trunc_we[half]),
        .i_waddr(trunc_waddr[half]),
        .i_wdata(trunc_wdata[half])
    );
  end

  // Forward a truncation written in the choice cycle
  // The array returns the old row for a read of the row being written, while the presented
  // block must carry every truncation accepted before its choice.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pres_half_r    <= 1'b0;
      pres_forward_r <= 1'b0;
    end else if (i_choose) begin
      pres_half_r    <= choose_half;
      pres_forward_r <= trunc_we[choose_half] && trunc_waddr[choose_half] == choose_row;
    end
  end

  always_ff @(posedge clk) begin
    if (i_choose) begin
      pres_forward_end_r <= trunc_wdata[choose_half];
    end
  end

  // Keep the context of every written block for the snoops of its loads
  // An entry is read only while its block is in flight, so the flops need no reset.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (wr_select[entry]) begin
        entry_ctx_r[entry] <= i_wr_ctx;
      end
    end
  end

  // Mark the blocks of a thread predicted before its selective walk
  // A block written in the clear cycle was predicted before the walk too, so the set wins over
  // the clear of its s2 write.
  always_comb begin
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      if (i_mode == MODE_SINGLE) begin
        stale_set[entry] = i_queue_clear[0];
      end else begin
        stale_set[entry] = i_queue_clear[entry/HALF_ROWS];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_stale_r <= '0;
    end else begin
      for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
        if (wr_select[entry]) begin
          entry_stale_r[entry] <= 1'b0;
        end
        if (stale_set[entry]) begin
          entry_stale_r[entry] <= 1'b1;
        end
      end
    end
  end

  // Mark the blocks of a thread predicted before its history clear
  // The mark goes on every entry of the thread's half, because an entry out of flight is
  // written before it is read again. No block of the thread is written in the clear cycle.
  // The mode picks the clear of each half once, so that the mode input drives two selects and
  // not one per entry.
  always_comb begin
    for (int half = 0; half < HALVES; half++) begin
      if (i_mode == MODE_SINGLE) begin
        mark_half[half] = i_hist_clear[0];
      end else begin
        mark_half[half] = i_hist_clear[half];
      end
    end
    for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
      mark_set[entry] = mark_half[entry/HALF_ROWS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_mark_r <= '0;
    end else begin
      for (int entry = 0; entry < FTQ_DEPTH; entry++) begin
        if (wr_select[entry]) begin
          entry_mark_r[entry] <= 1'b0;
        end
        if (mark_set[entry]) begin
          entry_mark_r[entry] <= 1'b1;
        end
      end
    end
  end

  // Read the mark of each held truncation's block
  // The held entry is the registered mispredict, so the mark read waits for no redirect decode.
  // The marks already hold a clear presented in the acceptance cycle, and the block is in flight,
  // so no write has removed its mark.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_trunc_mark[t] = trunc_pend_r[t] && entry_mark_r[trunc_pend_entry_r[t]];
    end
  end

  // Read the block ends for the redirect range checks
  always_comb begin
    logic [NUM_THREADS-1:0] pd_hit;
    logic [NUM_THREADS-1:0] ex_hit;
    pd_hit          = pending_hit(i_pd_entry, trunc_pend_r, trunc_pend_entry_r);
    ex_hit          = pending_hit(i_ex_entry, trunc_pend_r, trunc_pend_entry_r);
    o_pd_start_slot = entry_start_slot_r[i_pd_entry];
    o_ex_start_slot = entry_start_slot_r[i_ex_entry];
    o_pd_end_slot   = entry_end_slot_r[i_pd_entry];
    o_ex_end_slot   = entry_end_slot_r[i_ex_entry];
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (pd_hit[t]) begin
        o_pd_end_slot = trunc_pend_slot_r[t];
      end
      if (ex_hit[t]) begin
        o_ex_end_slot = trunc_pend_slot_r[t];
      end
    end
  end

  // Read the redirect state of each lane's block
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      logic [NUM_THREADS-1:0] hit;
      hit                     = pending_hit(i_lane_entry[lane], trunc_pend_r, trunc_pend_entry_r);
      o_lane_start_slot[lane] = entry_start_slot_r[i_lane_entry[lane]];
      o_lane_redirected[lane] = entry_redirected_r[i_lane_entry[lane]];
      o_lane_end_slot[lane]   = entry_end_slot_r[i_lane_entry[lane]];
      o_lane_push[lane]       = entry_push_r[i_lane_entry[lane]];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (hit[t]) begin
          o_lane_redirected[lane] = 1'b1;
          o_lane_end_slot[lane]   = trunc_pend_slot_r[t];
          o_lane_push[lane]       = ends_in_push(trunc_pend_end_r[t].end_type);
        end
      end
    end
  end

  // Read the truncated end of the presented block
  // The presented request is built only in the cycle after the choice. The entry flops and the
  // array then hold every truncation accepted before the choice, and a truncation of the choice
  // cycle itself must not apply, so the held truncation is not bypassed here.
  assign o_pres_redirected = entry_redirected_r[i_pres_entry];
  assign o_pres_end_slot   = entry_end_slot_r[i_pres_entry];
  assign o_pres_trunc      = pres_forward_r ? pres_forward_end_r : trunc_rdata[pres_half_r];

  // Read the context and stale bit of each snoop's block
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      o_snoop_ctx[l]   = entry_ctx_r[i_snoop_entry[l]];
      o_snoop_stale[l] = entry_stale_r[i_snoop_entry[l]];
    end
  end

  // Assertions
  logic                     stale_check_r;
  ftq_idx_t                 stale_check_entry_r;
  logic     [FTQ_DEPTH-1:0] stale_set_r;
  logic                     mark_check_r;
  logic     [FTQ_DEPTH-1:0] mark_set_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_check_r <= 1'b0;
      stale_set_r   <= '0;
      mark_check_r  <= 1'b0;
      mark_set_r    <= '0;
    end else begin
      stale_check_r <= i_wr_valid && !stale_set[i_wr_entry];
      stale_set_r   <= stale_set;
      mark_check_r  <= i_wr_valid && !mark_set[i_wr_entry];
      mark_set_r    <= mark_set;
    end
  end

  always_ff @(posedge clk) begin
    stale_check_entry_r <= i_wr_entry;
  end

  a_stale_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stale_check_r || !entry_stale_r[stale_check_entry_r]);

  a_stale_set_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      (entry_stale_r & stale_set_r) == stale_set_r);

  // A history clear never meets a write of its own thread
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_mark_assert
    a_hist_clear_without_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_hist_clear[t] && i_wr_valid && i_wr_tid == tid_t'(t)));
  end

  a_mark_set_by_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_mark_r & mark_set_r) == mark_set_r);

  a_mark_cleared_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mark_check_r || !entry_mark_r[stale_check_entry_r]);

  // The decoded write selects exactly the s2 write entry
  a_write_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_select == (i_wr_valid ? FTQ_DEPTH'(1) << i_wr_entry : '0));

  // Two threads never hold a truncation for one FTQ half
  a_pending_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trunc_pend_r == '1
      && trunc_pend_entry_r[0][FTQ_IDX_W-1] == trunc_pend_entry_r[1][FTQ_IDX_W-1]));

endmodule
