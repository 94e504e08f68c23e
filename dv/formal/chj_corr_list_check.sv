// POT instance list checker

module chj_corr_list_check
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input fsn_t      [NUM_THREADS-1:0]          i_tail_fsn,
    input logic      [POT_ENTRIES-1:0]          o_valid,
    input ctx_t      [POT_ENTRIES-1:0]          o_ctx,
    input pot_list_t [POT_ENTRIES-1:0]          o_list
);

  // Test every list of a valid entry: its valid instances lead the list, newest first, each
  // before the tail of the entry's thread and outside the part of the tail's quarter that the
  // tail has not reached, which the scrub cleared when the tail entered the quarter
  logic lists_ok;
  always_comb begin
    lists_ok = 1'b1;
    for (int p = 0; p < POT_ENTRIES; p++) begin
      fsn_t tail;
      fsn_t limit;
      tail  = i_tail_fsn[o_ctx[p].tid];
      limit = fsn_t'(3 << (FSN_W - 2)) + fsn_t'(tail[FSN_W-3:0]);
      for (int j = 0; j < POT_INSTANCES; j++) begin
        fsn_t age;
        age = tail - o_list[p][j].fsn;
        if (o_valid[p] && o_list[p][j].valid && (age == '0 || age > limit)) begin
          lists_ok = 1'b0;
        end
        if (j > 0 && o_valid[p] && o_list[p][j].valid && !o_list[p][j-1].valid) begin
          lists_ok = 1'b0;
        end
        for (int k = j + 1; k < POT_INSTANCES; k++) begin
          if (o_valid[p] && o_list[p][j].valid && o_list[p][k].valid
              && !(age < fsn_t'(tail - o_list[p][k].fsn))) begin
            lists_ok = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  ap_lists: assert property (@(posedge clk) !rst_n || lists_ok);
`else
  ap_lists: assert property (@(posedge clk) disable iff (!rst_n) lists_ok);
`endif

endmodule
