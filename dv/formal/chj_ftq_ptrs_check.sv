// FTQ pointer, retire and redirect checker of one thread

module chj_ftq_ptrs_check
  import chj_bpu_pkg::*;
#(
    parameter int TID = 0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             i_enable,
    input ftq_cnt_t                         i_share,
    input retire_t      [RETIRE_LANES-1:0]  i_retire,
    input logic         [RETIRE_LANES-1:0]  o_retire_accept,
    input redirect_in_t                     i_pd_redirect,
    input slot_t                            i_pd_start_slot,
    input slot_t                            i_pd_end_slot,
    input redirect_in_t                     i_ex_redirect,
    input slot_t                            i_ex_start_slot,
    input slot_t                            i_ex_end_slot,
    input logic                             o_pd_accept,
    input logic                             o_ex_accept,
    input logic                             o_mispredict,
    input logic                             o_replay,
    input logic                             o_start,
    input logic                             i_issue_choose,
    input logic                             o_cache_ready,
    input logic                             i_wr,
    input fsn_t                             o_head,
    input fsn_t                             o_issue,
    input fsn_t                             o_tail,
    input ftq_cnt_t                         o_occupancy,

    // Pointer state for the lemmas
    input logic                             i_retired_valid,
    input slot_t                            i_retired_slot,
    input logic                             i_pending,
    input fsn_t                             i_pending_fsn,
    input logic                             i_pending_skip
);

  fsn_t                    head_r;
  fsn_t                    tail_r;
  logic                    open_r;  // a record of the head block was accepted
  slot_t                   open_slot_r;
  fsn_t                    head_nxt;
  fsn_t                    tail_nxt;
  logic                    open_nxt;
  slot_t                   open_slot_nxt;
  logic [RETIRE_LANES-1:0] accept;
  logic                    pd_mine;
  logic                    ex_mine;
  logic                    pd_in;
  logic                    ex_in;
  logic                    ex_is_start;
  logic                    pd_wins;
  logic                    pd_accept;
  logic                    ex_accept;
  logic                    mispredict;
  logic                    replay;
  logic                    start;
  fsn_t                    redirect_fsn;

  // Test that an FSN is in flight
  function automatic logic in_flight(fsn_t fsn, fsn_t head, fsn_t tail);
    return fsn_t'(fsn - head) < fsn_t'(tail - head);
  endfunction

  // Apply the retire records in lane order
  always_comb begin
    head_nxt      = head_r;
    open_nxt      = open_r;
    open_slot_nxt = open_slot_r;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      accept[lane] = i_enable && i_retire[lane].valid && i_retire[lane].tid == tid_t'(TID)
          && in_flight(i_retire[lane].fsn, head_nxt, tail_r) && i_retire[lane].fsn == head_nxt
          && (!open_nxt || i_retire[lane].slot > open_slot_nxt);
      if (accept[lane]) begin
        if (i_retire[lane].block_end) begin
          head_nxt = head_nxt + fsn_t'(1);
          open_nxt = 1'b0;
        end else begin
          open_nxt      = 1'b1;
          open_slot_nxt = i_retire[lane].slot;
        end
      end
    end
  end

  // Range-check each redirect alone, then pick the winner
  assign pd_mine = i_enable && i_pd_redirect.valid && i_pd_redirect.tid == tid_t'(TID);
  assign ex_mine = i_enable && i_ex_redirect.valid && i_ex_redirect.tid == tid_t'(TID);
  assign ex_is_start = i_ex_redirect.kind == REDIR_START;
  assign pd_in = pd_mine && in_flight(i_pd_redirect.fsn, head_nxt, tail_r)
      && i_pd_start_slot <= i_pd_redirect.slot && i_pd_redirect.slot <= i_pd_end_slot;
  assign ex_in = ex_mine && (ex_is_start || (in_flight(i_ex_redirect.fsn, head_nxt, tail_r)
      && i_ex_start_slot <= i_ex_redirect.slot && i_ex_redirect.slot <= i_ex_end_slot));
  always_comb begin
    fsn_t pd_age;
    fsn_t ex_age;
    pd_age  = i_pd_redirect.fsn - head_nxt;
    ex_age  = i_ex_redirect.fsn - head_nxt;
    pd_wins = pd_in && (!ex_in || (!ex_is_start && (pd_age < ex_age
        || (pd_age == ex_age && i_pd_redirect.slot < i_ex_redirect.slot))));
  end
  assign pd_accept = pd_wins;
  assign ex_accept = ex_in && !pd_wins;
  assign mispredict = pd_accept || (ex_accept && i_ex_redirect.kind == REDIR_MISPREDICT);
  assign replay = ex_accept && i_ex_redirect.kind == REDIR_REPLAY;
  assign start = ex_accept && ex_is_start;
  assign redirect_fsn = pd_accept ? i_pd_redirect.fsn : i_ex_redirect.fsn;

  // Move the tail for a write, a mispredict or a start
  always_comb begin
    tail_nxt = tail_r;
    if (start) begin
      tail_nxt = head_nxt;
    end else if (mispredict) begin
      tail_nxt = redirect_fsn + fsn_t'(1);
    end else if (i_wr) begin
      tail_nxt = tail_r + fsn_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      open_r <= 1'b0;
    end else begin
      head_r      <= head_nxt;
      tail_r      <= tail_nxt;
      open_r      <= open_nxt && !start;
      open_slot_r <= open_slot_nxt;
    end
  end

  logic pointers_ok;
  logic retire_ok;
  logic redirect_ok;
  logic issue_ok;
  assign pointers_ok = o_head == head_r && o_tail == tail_r
      && o_occupancy == ftq_cnt_t'(tail_r - head_r) && fsn_t'(tail_r - head_r) <= fsn_t'(i_share);
  assign retire_ok = o_retire_accept == accept;
  assign redirect_ok = o_pd_accept == pd_accept && o_ex_accept == ex_accept
      && o_mispredict == mispredict && o_replay == replay && o_start == start;
  assign issue_ok = fsn_t'(o_issue - head_r) <= fsn_t'(tail_r - head_r);

  // Follow the open head block and the pending replay inside the pointers
  logic open_ok;
  logic pending_ok;
  assign open_ok = i_retired_valid == open_r && (!open_r || i_retired_slot == open_slot_r);
  assign pending_ok = (!i_pending_skip || i_pending)
      && (!i_pending || fsn_t'(i_pending_fsn - o_issue) < fsn_t'(tail_r - o_issue));

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  // FTQ storage: the share is 64 in single-thread mode and 32 otherwise, and changes only with
  // the queue empty (a mode change runs with the FTQ empty)
  ftq_cnt_t share_r;
  always_ff @(posedge clk) share_r <= i_share;
  always_comb assume (i_share == ftq_cnt_t'(FTQ_DEPTH) || i_share == ftq_cnt_t'(FTQ_SHARE_SMT));
  always_comb if (!init_r && i_share != share_r) assume (head_r == tail_r);

  // Slot arbitration: a block is written only while the thread is below its share, and thread 0
  // takes part in every mode
  always_comb if (i_wr) assume (fsn_t'(tail_r - head_r) < fsn_t'(i_share));
  always_comb assume (i_enable || TID != 0);

  // Execute redirect: the kind is mispredict, replay or start
  always_comb assume (!i_ex_redirect.valid || i_ex_redirect.kind != redir_kind_e'(2'd3));

  // Issue to the instruction cache: the cache-slot arbiter chooses only a cache-ready thread
  always_comb assume (!i_issue_choose || o_cache_ready);

  ap_pointers: assert property (@(posedge clk) !rst_n || pointers_ok);
  ap_retire: assert property (@(posedge clk) !rst_n || retire_ok);
  ap_redirect: assert property (@(posedge clk) !rst_n || redirect_ok);
  ap_issue: assert property (@(posedge clk) !rst_n || issue_ok);
  ap_open: assert property (@(posedge clk) !rst_n || open_ok);
  ap_pending: assert property (@(posedge clk) !rst_n || pending_ok);
`else
  ap_pointers: assert property (@(posedge clk) disable iff (!rst_n)
      o_head == head_r && o_tail == tail_r && o_occupancy == ftq_cnt_t'(tail_r - head_r));
  ap_retire: assert property (@(posedge clk) disable iff (!rst_n) o_retire_accept == accept);
  ap_redirect: assert property (@(posedge clk) disable iff (!rst_n)
      o_pd_accept == pd_accept && o_ex_accept == ex_accept && o_mispredict == mispredict
      && o_replay == replay && o_start == start);
  ap_issue: assert property (@(posedge clk) disable iff (!rst_n)
      fsn_t'(o_issue - head_r) <= fsn_t'(tail_r - head_r));
  ap_open: assert property (@(posedge clk) disable iff (!rst_n) open_ok);
  ap_pending: assert property (@(posedge clk) disable iff (!rst_n) pending_ok);
`endif

endmodule
