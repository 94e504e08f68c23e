// FTQ request array and fetch output stages

module chj_ftq_issue
  import chj_bpu_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input mode_e i_mode,
    input tid_t  i_cycle_tid,

    // s2 write of the request fields
    input logic     i_wr_valid,
    input ftq_idx_t i_wr_entry,
    input ftq_req_t i_wr_req,

    // Cache-slot choice and the issue state of each thread
    input  logic                       i_cache_grant_valid,
    input  tid_t                       i_cache_grant_tid,
    input  ftq_idx_t                   i_issue_entry,
    input  fsn_t     [NUM_THREADS-1:0] i_issue,
    input  logic     [NUM_THREADS-1:0] i_issue_cancel,
    input  logic     [NUM_THREADS-1:0] i_replay_pending,
    input  slot_t    [NUM_THREADS-1:0] i_replay_slot,
    input  logic     [NUM_THREADS-1:0] i_withdraw,
    input  logic     [NUM_THREADS-1:0] i_cache_ready,
    output logic                       o_choose_valid,
    output logic     [NUM_THREADS-1:0] o_pres_valid,
    output fsn_t     [NUM_THREADS-1:0] o_pres_fsn,

    // Truncated end of the presented block
    output ftq_idx_t   o_pres_entry,
    input  logic       i_pres_redirected,
    input  slot_t      i_pres_end_slot,
    input  ftq_trunc_t i_pres_trunc,

    // Fetch port
    output logic                         o_fetch_slot_free,
    output logic       [NUM_THREADS-1:0] o_stage_free,
    output logic                         o_fetch_stage_empty,
    output logic                         o_fetch_valid,
    input  logic                         i_fetch_ready,
    output fetch_req_t                   o_fetch_req
);

  localparam int REQ_W = $bits(ftq_req_t);
  localparam int STAGES = NUM_THREADS;

  typedef logic [TID_W-1:0] stage_t;

  // Partitioned mode keeps one stage per thread, the other modes use stage 0 for both threads.
  logic                     partitioned;
  stage_t                   show_stage;
  stage_t                   choice_stage;
  logic                     choose;
  ftq_req_t                 req_rdata;
  logic        [STAGES-1:0] pres_valid_r;
  logic                     pres_fresh_r;
  tid_t        [STAGES-1:0] pres_tid_r;
  fsn_t        [STAGES-1:0] pres_fsn_r;
  ftq_idx_t    [STAGES-1:0] pres_entry_r;
  logic        [STAGES-1:0] pres_replay_r;
  slot_t       [STAGES-1:0] pres_replay_slot_r;
  fetch_req_t  [STAGES-1:0] pres_hold_r;
  fetch_req_t               pres_built;
  block_pred_t              pres_pred;
  slot_t                    pres_start_slot;
  logic                     fetch_accept;
  logic        [STAGES-1:0] withdraw_now;

  // Request array, read by the issue choice
  assign choose = rst_n && i_cache_grant_valid;

  chj_ram_1r1w #(
      .DEPTH(FTQ_DEPTH),
      .WIDTH(REQ_W)
  ) u_req_ram (
      .clk    (clk),
      .i_re   (choose),
      .i_raddr(i_issue_entry),
      .o_rdata(req_rdata),
      .i_we   (i_wr_valid),
      .i_waddr(i_wr_entry),
      .i_wdata(i_wr_req)
  );

  // Fetch output stages
  // The request array data is only valid in the cycle after the read, so the first cycle
  // presents it directly and later cycles present the held copy. A partitioned choice is made
  // in the cycle before the chosen thread's own cycle, so the fresh request always belongs to
  // the stage shown in the next cycle.
  assign partitioned = i_mode == MODE_PART;
  assign show_stage = partitioned ? stage_t'(i_cycle_tid) : '0;
  assign choice_stage = partitioned ? stage_t'(i_cache_grant_tid) : '0;
  assign fetch_accept = o_fetch_valid && i_fetch_ready;
  assign o_choose_valid = choose && !i_issue_cancel[i_cache_grant_tid];
  assign o_fetch_valid = rst_n && pres_valid_r[show_stage];
  assign o_fetch_slot_free = rst_n && (!pres_valid_r[0] || i_fetch_ready);
  assign o_fetch_stage_empty = pres_valid_r == '0;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      withdraw_now[stage] = pres_valid_r[stage] && i_withdraw[pres_tid_r[stage]];
      o_stage_free[stage] = rst_n && !pres_valid_r[stage];
    end
  end

  // Present each thread's block to its pointers
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_pres_valid[t] = partitioned ? pres_valid_r[t]
          : pres_valid_r[0] && pres_tid_r[0] == tid_t'(t);
      o_pres_fsn[t] = partitioned ? pres_fsn_r[t] : pres_fsn_r[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pres_valid_r       <= '0;
      pres_fresh_r       <= 1'b0;
      pres_tid_r         <= '0;
      pres_fsn_r         <= '0;
      pres_entry_r       <= '0;
      pres_replay_r      <= '0;
      pres_replay_slot_r <= '0;
    end else begin
      pres_fresh_r <= o_choose_valid;
      for (int stage = 0; stage < STAGES; stage++) begin
        if (o_choose_valid && choice_stage == stage_t'(stage)) begin
          pres_valid_r[stage]       <= 1'b1;
          pres_tid_r[stage]         <= i_cache_grant_tid;
          pres_fsn_r[stage]         <= i_issue[i_cache_grant_tid];
          pres_entry_r[stage]       <= i_issue_entry;
          pres_replay_r[stage]      <= i_replay_pending[i_cache_grant_tid];
          pres_replay_slot_r[stage] <= i_replay_slot[i_cache_grant_tid];
        end else if ((fetch_accept && show_stage == stage_t'(stage)) || withdraw_now[stage]) begin
          pres_valid_r[stage] <= 1'b0;
        end
      end
    end
  end

  assign o_pres_entry = pres_entry_r[show_stage];

  // Build the request from the array and the truncated end
  always_comb begin
    pres_pred          = req_rdata.pred;
    pres_pred.end_slot = i_pres_end_slot;
    if (i_pres_redirected) begin
      pres_pred.end_rvc  = i_pres_trunc.end_rvc;
      pres_pred.end_type = i_pres_trunc.end_type;
      pres_pred.taken    = i_pres_trunc.taken;
      pres_pred.next_pc  = i_pres_trunc.next_pc;
    end
    pres_start_slot = pres_replay_r[show_stage] ? pres_replay_slot_r[show_stage] :
        pc_slot(req_rdata.start_pc);

    pres_built = '0;
    pres_built.tid = pres_tid_r[show_stage];
    pres_built.fsn = pres_fsn_r[show_stage];
    pres_built.start_pc = {pc_window(req_rdata.start_pc), pres_start_slot};
    pres_built.len = req_length(pres_start_slot, pres_pred);
    pres_built.taken = pres_pred.taken;
    pres_built.end_slot = pres_pred.end_slot;
    pres_built.end_type = pres_pred.end_type;
    pres_built.next_pc = pres_pred.next_pc;
  end

  assign o_fetch_req = pres_fresh_r ? pres_built : pres_hold_r[show_stage];

  // Hold the shown request in its own stage
  // The hold is reset so that the request fields are known before the first block is chosen,
  // also in the stage of a thread that never presents one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pres_hold_r <= '0;
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (show_stage == stage_t'(stage)) begin
          pres_hold_r[stage] <= o_fetch_req;
        end
      end
    end
  end

  // Assertions
  logic       [STAGES-1:0] past_fetch_hold_r;
  fetch_req_t [STAGES-1:0] past_fetch_req_r;
  logic                    past_choose_r;
  stage_t                  past_choice_stage_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_fetch_hold_r <= '0;
      past_choose_r     <= 1'b0;
    end else begin
      past_choose_r <= o_choose_valid;

      // Follow each stage's presented request until its next shown cycle
      for (int stage = 0; stage < STAGES; stage++) begin
        if (show_stage == stage_t'(stage)) begin
          past_fetch_hold_r[stage] <= o_fetch_valid && !i_fetch_ready && !withdraw_now[stage];
        end else if (withdraw_now[stage]) begin
          past_fetch_hold_r[stage] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int stage = 0; stage < STAGES; stage++) begin
      if (show_stage == stage_t'(stage)) begin
        past_fetch_req_r[stage] <= o_fetch_req;
      end
    end
    past_choice_stage_r <= choice_stage;
  end

  // A presented request stays until transferred or withdrawn, in every shown cycle of its stage
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage_assert
    a_fetch_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(show_stage == stage_t'(stage) && past_fetch_hold_r[stage])
        || (o_fetch_valid && o_fetch_req == past_fetch_req_r[stage]));

    a_stage_of_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(partitioned && pres_valid_r[stage]) || pres_tid_r[stage] == tid_t'(stage));
  end

  a_second_stage_partitioned :
  assert property (@(posedge clk) disable iff (!rst_n) partitioned || !pres_valid_r[1]);

  a_port_shows_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(partitioned && o_fetch_valid) || o_fetch_req.tid == i_cycle_tid);

  a_fresh_is_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      !past_choose_r || (past_choice_stage_r == show_stage && pres_valid_r[show_stage]));

  a_grant_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_cache_grant_valid || (i_cache_ready[i_cache_grant_tid] && (partitioned
      ? o_stage_free[i_cache_grant_tid] && i_cache_grant_tid != i_cycle_tid
      : o_fetch_slot_free)));

  a_fetch_len_positive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_fetch_valid || (o_fetch_req.len != '0 && o_fetch_req.len <= len_t'(WINDOW_HW + 1)));

endmodule
