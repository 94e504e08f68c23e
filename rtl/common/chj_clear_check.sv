// Flop clear check

module chj_clear_check
  import chj_bpu_pkg::*;
#(
    parameter int ENTRIES = 32,
    parameter int WRITES  = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input flop_clear_t [NUM_THREADS-1:0] i_flop_clear,
    input logic        [     WRITES-1:0] i_write,
    input ctx_t        [     WRITES-1:0] i_write_ctx,
    input logic        [    ENTRIES-1:0] i_valid,
    input ctx_t        [    ENTRIES-1:0] i_ctx
);

  // The checker holds only assertion code.
`ifndef SYNTHESIS
  logic       [NUM_THREADS-1:0]              check_r;
  flush_sel_t [NUM_THREADS-1:0]              sel_r;
  logic       [NUM_THREADS-1:0][ENTRIES-1:0] left;

  // Check on the cycle after the clear
  // A write of the clear cycle lands after the clear, so a clear that a write of its selection
  // meets is not checked.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        check_r[t] <= i_flop_clear[t].valid;
        for (int w = 0; w < WRITES; w++) begin
          if (sel_match(i_flop_clear[t].sel, i_write[w], i_write_ctx[w])) begin
            check_r[t] <= 1'b0;
          end
        end
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      sel_r[t] <= i_flop_clear[t].sel;
    end
  end

  // Find the entries of the selection left after the clear
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        left[t][e] = sel_match(sel_r[t], i_valid[e], i_ctx[e]);
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_check
    a_flop_clear_removes :
    assert property (@(posedge clk) disable iff (!rst_n) !check_r[t] || left[t] == '0);
  end

`endif

endmodule
