// Correspondence unit

module chj_corr
  import chj_bpu_pkg::*;
  import chj_corr_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  mode_e                                 i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Only the pre-computation fields of CTRL are read here.
    input  ctrl_t                                 i_ctrl,
    // Only the fields that locate a squash are read.
    input  redirect_t                             i_redirect_pd,
    input  redirect_t                             i_redirect_ex,
    // verilator lint_on UNUSEDSIGNAL
    input  fsn_t          [ NUM_THREADS-1:0]      i_head_fsn,
    input  fsn_t          [ NUM_THREADS-1:0]      i_tail_fsn,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk is used.
    input  walk_t                                 i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  tid_t                                  i_cycle_tid,
    input  logic          [ NUM_THREADS-1:0]      i_walk_hold,
    input  flop_clear_t   [ NUM_THREADS-1:0]      i_flop_clear,
    input  pce_s1_req_t                           i_s1_req,
    output pce_s2_resp_t                          o_s2_resp,
    output pc_t           [             1:0]      o_s2_targets,
    input  pce_s2_push_t                          i_s2_push,
    input  logic                                  i_s2_wait,
    input  slot_grant_t                           i_grant,
    output logic          [ NUM_THREADS-1:0]      o_nowait,
    output logic          [ NUM_THREADS-1:0]      o_waiting,
    input  pce_complete_t                         i_complete,
    input  chain_info_t   [      CHAINS-1:0]      i_chain_info,
    input  logic          [      CHAINS-1:0]      i_chain_end,
    input  pbt_conf_upd_t [RETIRE_LANES-1:0]      i_conf_upd,
    output logic          [ NUM_THREADS-1:0]      o_scrub_valid,
    output logic          [ NUM_THREADS-1:0][1:0] o_scrub_quarter,
    output events_t       [ NUM_THREADS-1:0]      o_events
);

  corr_squash_t [NUM_THREADS-1:0] squash;
  logic         [NUM_THREADS-1:0] red_sets_pc;
  corr_scrub_t  [NUM_THREADS-1:0] scrub;
  logic                           walk_clear;

  // POT
  pot_lookup_t  [    RESULTS-1:0] pot_lookup;
  logic                           comp_pot_hit;
  pot_inst_t                      comp_pot_head0;
  pot_inst_t                      comp_pot_head1;
  logic         [POT_ENTRIES-1:0] pot_valid;
  pc_t          [POT_ENTRIES-1:0] pot_opc;
  ctx_t         [POT_ENTRIES-1:0] pot_ctx;
  pot_list_t    [POT_ENTRIES-1:0] pot_list;

  // PBT
  pbt_idx_t                       s1_idx;
  logic                           s1_hit;
  logic         [     CONF_W-1:0] s1_conf;
  pbt_result_t  [    RESULTS-1:0] s1_res;
  logic         [    RESULTS-1:0] s1_comp;
  pc_t          [    RESULTS-1:0] s2_target;
  pc_t          [    RESULTS-1:0] s1_opc;
  pbt_entry_t   [PBT_ENTRIES-1:0] pbt_entries;

  // Candidate squash bases
  localparam int SQUASH_BASES = 3;
  localparam int SQUASH_HEAD = 0;
  localparam int SQUASH_EX = 1;
  localparam int SQUASH_PD = 2;

  fsn_t    [NUM_THREADS-1:0][SQUASH_BASES-1:0] cand_span;
  fsn_hi_t [NUM_THREADS-1:0][SQUASH_BASES-1:0] cand_hi_next;

  // Collect the redirects of each thread
  // The queue accepts at most one redirect per thread in a cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      logic        take_ex;
      redir_kind_e kind;
      int          pick;
      take_ex = i_redirect_ex.valid && i_redirect_ex.tid == tid_t'(t);
      kind = take_ex ? i_redirect_ex.kind : i_redirect_pd.kind;
      squash[t].valid = take_ex || (i_redirect_pd.valid && i_redirect_pd.tid == tid_t'(t));
      squash[t].start = kind == REDIR_START;
      squash[t].replay = kind == REDIR_REPLAY;
      squash[t].pot = squash[t].valid && !squash[t].replay;
      squash[t].slot = take_ex ? i_redirect_ex.slot : i_redirect_pd.slot;

      // Take the span and the next high part of every candidate base before choosing one
      for (int b = 0; b < SQUASH_BASES; b++) begin
        fsn_t cand;
        cand = b == SQUASH_HEAD ? i_head_fsn[t] : (b == SQUASH_EX ? i_redirect_ex.fsn
            : i_redirect_pd.fsn);
        cand_span[t][b] = i_tail_fsn[t] - cand;
        cand_hi_next[t][b] = fsn_hi_next(cand);
      end
      pick = squash[t].start ? SQUASH_HEAD : (take_ex ? SQUASH_EX : SQUASH_PD);
      squash[t].base = squash[t].start ? i_head_fsn[t]
          : (take_ex ? i_redirect_ex.fsn : i_redirect_pd.fsn);
      squash[t].span = cand_span[t][pick];
      squash[t].base_hi_next = cand_hi_next[t][pick];
      red_sets_pc[t] = squash[t].pot;
    end
  end

  // Scrub the next quarter while the tail sits on the last FSN of a quarter
  // The trigger is taken from the tail register rather than from the s2 write, so that the
  // pipeline's squash logic does not reach the engine's aborts through it.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      scrub[t].valid = i_tail_fsn[t][FSN_W-3:0] == FSN_QUARTER_LAST;
      scrub[t].quarter = i_tail_fsn[t][FSN_W-1:FSN_W-2] + 2'd1;
      o_scrub_valid[t] = scrub[t].valid;
      o_scrub_quarter[t] = scrub[t].quarter;
    end
  end

  assign walk_clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  // Ordering table
  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      s1_opc[r] = s1_res[r].opc;
    end
  end

  chj_corr_pot u_pot (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_mode      (i_mode),
      .i_squash    (squash),
      .i_scrub     (scrub),
      .i_walk_clear(walk_clear),
      .i_flop_clear(i_flop_clear),
      .i_complete  (i_complete),
      .i_tail_fsn  (i_tail_fsn),
      .i_s2_push   (i_s2_push),
      .i_lookup_ctx(i_s1_req.ctx),
      .i_lookup_opc(s1_opc),
      .o_lookup    (pot_lookup),
      .o_comp_hit  (comp_pot_hit),
      .o_comp_head0(comp_pot_head0),
      .o_comp_head1(comp_pot_head1),
      .o_valid     (pot_valid),
      .o_opc       (pot_opc),
      .o_ctx       (pot_ctx),
      .o_list      (pot_list)
  );

  // Buffering table
  chj_corr_pbt u_pbt (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_mode      (i_mode),
      .i_squash    (squash),
      .i_scrub     (scrub),
      .i_walk_clear(walk_clear),
      .i_flop_clear(i_flop_clear),
      .i_complete  (i_complete),
      .i_conf_upd  (i_conf_upd),
      .i_s1_req    (i_s1_req),
      .o_s1_idx    (s1_idx),
      .o_s1_hit    (s1_hit),
      .o_s1_conf   (s1_conf),
      .o_s1_res    (s1_res),
      .o_s1_comp   (s1_comp),
      .o_s2_target (s2_target),
      .o_entries   (pbt_entries)
  );

  // Check in s2 and the wait rule
  chj_corr_check u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_ctrl        (i_ctrl),
      .i_grant       (i_grant),
      .i_tail_fsn    (i_tail_fsn),
      .i_walk_clear  (walk_clear),
      .i_scrub       (scrub),
      .i_red_sets_pc (red_sets_pc),
      .i_s1_req      (i_s1_req),
      .i_s1_idx      (s1_idx),
      .i_s1_hit      (s1_hit),
      .i_s1_conf     (s1_conf),
      .i_s1_res      (s1_res),
      .i_s1_comp     (s1_comp),
      .i_s2_target   (s2_target),
      .i_pot_lookup  (pot_lookup),
      .i_comp_pot_hit(comp_pot_hit),
      .i_comp_head0  (comp_pot_head0),
      .i_comp_head1  (comp_pot_head1),
      .o_s2_resp     (o_s2_resp),
      .o_s2_targets  (o_s2_targets),
      .i_s2_push     (i_s2_push),
      .i_s2_wait     (i_s2_wait),
      .o_nowait      (o_nowait),
      .o_waiting     (o_waiting),
      .i_chain_info  (i_chain_info),
      .i_chain_end   (i_chain_end),
      .o_events      (o_events),
      .i_mode        (i_mode),
      .i_pbt_entries (pbt_entries),
      .i_pot_valid   (pot_valid),
      .i_pot_opc     (pot_opc),
      .i_pot_ctx     (pot_ctx),
      .i_pot_list    (pot_list)
  );

  // Assertions

  // The squash compares rely on at most a queue's depth in flight
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_span_assert
    a_span_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !squash[t].valid || squash[t].span <= fsn_t'(FTQ_DEPTH));
  end

  // One redirect per thread
  a_one_redirect_per_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_redirect_pd.valid && i_redirect_ex.valid && i_redirect_pd.tid == i_redirect_ex.tid));

  // Partitioned mode: completions come in the owner's cycles
  a_part_completion_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_mode == MODE_PART && i_complete.valid) || i_complete.ctx.tid == i_cycle_tid);

  // A held thread completes nothing and trains no confidence
  a_held_no_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_complete.valid && i_walk_hold[i_complete.ctx.tid]));
  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_held_conf
    a_held_no_confidence :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_conf_upd[l].valid && i_walk_hold[i_conf_upd[l].ctx.tid]));
  end

endmodule
