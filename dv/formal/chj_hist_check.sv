// History repair checker

module chj_hist_check
  import chj_bpu_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          i_s0_valid,
    input tid_t                          i_s0_tid,
    // verilator lint_off UNUSEDSIGNAL
    input block_pred_t                   i_s0_pred,
    // verilator lint_on UNUSEDSIGNAL
    input logic                          i_override_valid,
    input tid_t                          i_override_tid,
    input repair_t    [NUM_THREADS-1:0]  i_repair,
    input hist_ckpt_t [NUM_THREADS-1:0]  o_hist
);

  logic       [NUM_THREADS-1:0] due_r;
  logic       [NUM_THREADS-1:0] folds_due_r;
  hist_ckpt_t [NUM_THREADS-1:0] expected_r;
  logic       [NUM_THREADS-1:0] repair_ok;

  // Work out the state that each repair must leave
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [GHR_PTR_W-1:0] bits;
      bits = '0;
      for (int i = 0; i < BR_SLOTS; i++) begin
        if (2'(i) < i_repair[t].ckpt.cond_cnt && i_repair[t].ckpt.cond_slot[i] < i_repair[t].slot) begin
          bits = bits + GHR_PTR_W'(1);
        end
      end
      if (i_repair[t].br_type == BR_COND) begin
        bits = bits + GHR_PTR_W'(1);
      end
      due_r[t] <= rst_n && i_repair[t].valid;
      folds_due_r[t] <= i_repair[t].clear || !i_repair[t].restore || !i_repair[t].apply
          || bits == '0;
      if (i_repair[t].clear) begin
        expected_r[t] <= '0;
      end else if (!i_repair[t].restore) begin
        expected_r[t] <= o_hist[t];
      end else if (!i_repair[t].apply) begin
        expected_r[t] <= i_repair[t].ckpt.hist;
      end else begin
        expected_r[t]         <= i_repair[t].ckpt.hist;
        expected_r[t].ghr_ptr <= i_repair[t].ckpt.hist.ghr_ptr + bits;
        if (i_repair[t].taken) begin
          expected_r[t].phr <= {i_repair[t].ckpt.hist.phr[PHR_W-3:0],
                                i_repair[t].slot[1:0] ^ i_repair[t].new_pc[1:0]};
        end
      end
    end
  end

  // Work out the state that the first s0 update after a clear must leave
  // Every bit that leaves a window must then be 0, so this sees a buffer that was not cleared.
  logic       [NUM_THREADS-1:0] cleared_r;
  logic       [NUM_THREADS-1:0] first_due_r;
  hist_ckpt_t [NUM_THREADS-1:0] first_r;
  logic       [NUM_THREADS-1:0] first_ok;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic [1:0] bits;
      bits = i_s0_pred.hist_cnt == 2'd2 ? {i_s0_pred.hist_dir[0], i_s0_pred.hist_dir[1]}
           : i_s0_pred.hist_cnt == 2'd1 ? {1'b0, i_s0_pred.hist_dir[0]} : 2'b00;
      cleared_r[t] <= rst_n && i_repair[t].valid && i_repair[t].clear;
      first_due_r[t] <= rst_n && cleared_r[t] && i_s0_valid && i_s0_tid == tid_t'(t)
          && i_s0_pred.hist_cnt != 2'd3 && !i_repair[t].valid
          && !(i_override_valid && i_override_tid == tid_t'(t));
      first_r[t] <= '0;
      first_r[t].ghr_ptr <= GHR_PTR_W'(i_s0_pred.hist_cnt);
      for (int j = 0; j < TAGE_TABLES; j++) begin
        first_r[t].fold[j].idx  <= TAGE_IDX_W'(bits);
        first_r[t].fold[j].tag  <= TAGE_TAG_W'(bits);
        first_r[t].fold[j].tag2 <= TAGE_TAG2_W'(bits);
      end
      if (i_s0_pred.taken) begin
        first_r[t].phr <= PHR_W'(i_s0_pred.end_slot[1:0] ^ i_s0_pred.next_pc[1:0]);
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      first_ok[t] = !first_due_r[t] || o_hist[t] == first_r[t];
    end
  end

  // Compare the repaired state, the folds only where no bit was added
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_ok[t] = !due_r[t] || (o_hist[t].ghr_ptr == expected_r[t].ghr_ptr
          && o_hist[t].phr == expected_r[t].phr
          && (!folds_due_r[t] || o_hist[t].fold == expected_r[t].fold));
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  // Histories and repair: the repaired thread is not granted in the repair cycle, and its s2
  // block was squashed by the redirect
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_repair[t].valid) begin
        assume (!(i_s0_valid && i_s0_tid == tid_t'(t)));
        assume (!(i_override_valid && i_override_tid == tid_t'(t)));
      end
    end
  end

  // Histories and repair: only a mispredict applies its slot, and it always restores
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (!i_repair[t].valid || !i_repair[t].apply || i_repair[t].restore);
    end
  end

  // Final prediction in s2 and FTQ redirects: a block ends at its second conditional, so its
  // checkpoint holds at most two conditionals in slot order and a repair is never past the second
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_repair[t].valid) begin
        assume (i_repair[t].ckpt.cond_cnt <= 2'(BR_SLOTS));
        if (i_repair[t].ckpt.cond_cnt == 2'(BR_SLOTS)) begin
          assume (i_repair[t].ckpt.cond_slot[0] < i_repair[t].ckpt.cond_slot[1]);
          assume (i_repair[t].slot <= i_repair[t].ckpt.cond_slot[1]);
        end
      end
    end
  end

  ap_repair_0: assert property (@(posedge clk) !rst_n || repair_ok[0]);
  ap_repair_1: assert property (@(posedge clk) !rst_n || repair_ok[1]);
  ap_first_after_clear_0: assert property (@(posedge clk) !rst_n || first_ok[0]);
  ap_first_after_clear_1: assert property (@(posedge clk) !rst_n || first_ok[1]);
`else
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ap_repair: assert property (@(posedge clk) disable iff (!rst_n)
        $past(i_repair[t].valid) && $past(rst_n) |-> repair_ok[t]);
    ap_first_after_clear: assert property (@(posedge clk) disable iff (!rst_n) first_ok[t]);
  end
`endif

endmodule
