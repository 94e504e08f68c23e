// Return-stack repair checker

module chj_ras_check
  import chj_bpu_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         i_s2_valid,
    input tid_t                         i_s2_tid,
    input ras_ckpt_t [NUM_THREADS-1:0]  o_ckpt,
    input repair_t   [NUM_THREADS-1:0]  i_repair
);

  logic      [NUM_THREADS-1:0] due_r;
  logic      [NUM_THREADS-1:0] top_due_r;
  ras_ckpt_t [NUM_THREADS-1:0] expected_r;
  logic      [NUM_THREADS-1:0] repair_ok;

  // Work out the pointers that each repair must leave
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      ras_ckpt_t base;
      logic      push;
      logic      pop;
      base = i_repair[t].restore ? i_repair[t].ckpt.ras : o_ckpt[t];
      push = i_repair[t].restore && i_repair[t].apply
          && i_repair[t].br_type inside {BR_CALL, BR_ICALL};
      pop = i_repair[t].restore && i_repair[t].apply && i_repair[t].br_type == BR_RET;
      due_r[t] <= rst_n && i_repair[t].valid;
      top_due_r[t] <= !pop;
      expected_r[t] <= base;
      if (push) begin
        expected_r[t].top_valid <= 1'b1;
        expected_r[t].top       <= base.alloc;
        expected_r[t].alloc     <= base.alloc + RAS_QPTR_W'(1);
        expected_r[t].depth     <= base.depth + RAS_DEPTH_W'(1);
      end else if (pop) begin
        expected_r[t].depth <= base.depth - RAS_DEPTH_W'(1);
      end
    end
  end

  // Compare the pointers, and the top where no pop followed its link; a top can lose its flag
  // only by the live test
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_ok[t] = !due_r[t] || (o_ckpt[t].alloc == expected_r[t].alloc
          && o_ckpt[t].depth == expected_r[t].depth && (!top_due_r[t]
          || (o_ckpt[t].top == expected_r[t].top
          && (!o_ckpt[t].top_valid || expected_r[t].top_valid))));
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  // Histories and repair: the redirect squashed the repaired thread's s2 block
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (i_repair[t].valid) begin
        assume (!(i_s2_valid && i_s2_tid == tid_t'(t)));
      end
    end
  end

  // Histories and repair: only a mispredict applies its slot, and it always restores
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      assume (!i_repair[t].valid || !i_repair[t].apply || i_repair[t].restore);
    end
  end

  ap_repair_0: assert property (@(posedge clk) !rst_n || repair_ok[0]);
  ap_repair_1: assert property (@(posedge clk) !rst_n || repair_ok[1]);
`else
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
    ap_repair: assert property (@(posedge clk) disable iff (!rst_n)
        $past(i_repair[t].valid) && $past(rst_n) |-> repair_ok[t]);
  end
`endif

endmodule
