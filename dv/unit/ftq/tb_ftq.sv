// FTQ unit testbench top

module tb_ftq
  import chj_bpu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] i_mode,

    // s2 write
    input  logic                 i_wr_valid,
    input  logic                 i_wr_tid,
    input  logic [     PC_W-1:0] i_wr_start_pc,
    input  logic [   SLOT_W-1:0] i_wr_end_slot,
    input  logic                 i_wr_end_rvc,
    input  logic [          2:0] i_wr_end_type,
    input  logic                 i_wr_taken,
    input  logic [     PC_W-1:0] i_wr_next_pc,
    input  logic [          1:0] i_wr_hist_cnt,
    input  logic [          1:0] i_wr_hist_dir,
    input  logic [   CKPT_W-1:0] i_wr_ckpt,
    input  logic [   META_W-1:0] i_wr_meta,
    output logic [    FSN_W-1:0] o_tail_fsn_0,
    output logic [    FSN_W-1:0] o_tail_fsn_1,
    output logic [FTQ_CNT_W-1:0] o_occupancy_0,
    output logic [FTQ_CNT_W-1:0] o_occupancy_1,
    output logic                 o_empty,

    // Predecode redirect
    input logic              i_pd_valid,
    input logic              i_pd_tid,
    input logic [ FSN_W-1:0] i_pd_fsn,
    input logic [SLOT_W-1:0] i_pd_slot,
    input logic [       2:0] i_pd_type,
    input logic              i_pd_rvc,
    input logic              i_pd_taken,
    input logic [  PC_W-1:0] i_pd_pc,

    // Execute redirect
    input logic              i_ex_valid,
    input logic [       1:0] i_ex_kind,
    input logic              i_ex_tid,
    input logic [ FSN_W-1:0] i_ex_fsn,
    input logic [SLOT_W-1:0] i_ex_slot,
    input logic [       2:0] i_ex_type,
    input logic              i_ex_rvc,
    input logic              i_ex_taken,
    input logic [  PC_W-1:0] i_ex_pc,
    input logic [PRIV_W-1:0] i_ex_priv,
    input logic [ASID_W-1:0] i_ex_asid,
    input logic [ CID_W-1:0] i_ex_cid,
    input logic              i_ex_ctx_change,

    // Accepted redirects
    output logic              o_rpd_valid,
    output logic              o_rpd_tid,
    output logic [       1:0] o_rpd_kind,
    output logic              o_rpd_src,
    output logic [ FSN_W-1:0] o_rpd_fsn,
    output logic [SLOT_W-1:0] o_rpd_slot,
    output logic [       2:0] o_rpd_type,
    output logic              o_rpd_rvc,
    output logic              o_rpd_taken,
    output logic [  PC_W-1:0] o_rpd_pc,
    output logic              o_rpd_ctx_change,
    output logic [ CTX_W-1:0] o_rpd_ctx,
    output logic              o_rex_valid,
    output logic              o_rex_tid,
    output logic [       1:0] o_rex_kind,
    output logic              o_rex_src,
    output logic [ FSN_W-1:0] o_rex_fsn,
    output logic [SLOT_W-1:0] o_rex_slot,
    output logic [       2:0] o_rex_type,
    output logic              o_rex_rvc,
    output logic              o_rex_taken,
    output logic [  PC_W-1:0] o_rex_pc,
    output logic              o_rex_ctx_change,
    output logic [ CTX_W-1:0] o_rex_ctx,

    // Repairs, one per thread
    output logic              o_rep0_valid,
    output logic              o_rep0_restore,
    output logic              o_rep0_apply,
    output logic              o_rep0_clear,
    output logic [CKPT_W-1:0] o_rep0_ckpt,
    output logic [SLOT_W-1:0] o_rep0_slot,
    output logic [       2:0] o_rep0_type,
    output logic              o_rep0_rvc,
    output logic              o_rep0_taken,
    output logic [  PC_W-1:0] o_rep0_pc,
    output logic              o_rep1_valid,
    output logic              o_rep1_restore,
    output logic              o_rep1_apply,
    output logic              o_rep1_clear,
    output logic [CKPT_W-1:0] o_rep1_ckpt,
    output logic [SLOT_W-1:0] o_rep1_slot,
    output logic [       2:0] o_rep1_type,
    output logic              o_rep1_rvc,
    output logic              o_rep1_taken,
    output logic [  PC_W-1:0] o_rep1_pc,

    // Retire lane 0
    input logic              i_ret0_valid,
    input logic              i_ret0_tid,
    input logic [ FSN_W-1:0] i_ret0_fsn,
    input logic [SLOT_W-1:0] i_ret0_slot,
    input logic [       2:0] i_ret0_type,
    input logic              i_ret0_rvc,
    input logic              i_ret0_taken,
    input logic [  PC_W-1:0] i_ret0_target,
    input logic              i_ret0_block_end,

    // Retire lane 1
    input logic              i_ret1_valid,
    input logic              i_ret1_tid,
    input logic [ FSN_W-1:0] i_ret1_fsn,
    input logic [SLOT_W-1:0] i_ret1_slot,
    input logic [       2:0] i_ret1_type,
    input logic              i_ret1_rvc,
    input logic              i_ret1_taken,
    input logic [  PC_W-1:0] i_ret1_target,
    input logic              i_ret1_block_end,

    // Training record lane 0
    output logic              o_tr0_valid,
    output logic              o_tr0_tid,
    output logic [ FSN_W-1:0] o_tr0_fsn,
    output logic [SLOT_W-1:0] o_tr0_slot,
    output logic [       2:0] o_tr0_type,
    output logic              o_tr0_rvc,
    output logic              o_tr0_taken,
    output logic [  PC_W-1:0] o_tr0_target,
    output logic              o_tr0_block_end,
    output logic [META_W-1:0] o_tr0_meta,
    output logic [SLOT_W-1:0] o_tr0_start_slot,
    output logic              o_tr0_redirected,
    output logic [SLOT_W-1:0] o_tr0_redirect_slot,
    output logic              o_tr0_ras_push,

    // Training record lane 1
    output logic              o_tr1_valid,
    output logic              o_tr1_tid,
    output logic [ FSN_W-1:0] o_tr1_fsn,
    output logic [SLOT_W-1:0] o_tr1_slot,
    output logic [       2:0] o_tr1_type,
    output logic              o_tr1_rvc,
    output logic              o_tr1_taken,
    output logic [  PC_W-1:0] o_tr1_target,
    output logic              o_tr1_block_end,
    output logic [META_W-1:0] o_tr1_meta,
    output logic [SLOT_W-1:0] o_tr1_start_slot,
    output logic              o_tr1_redirected,
    output logic [SLOT_W-1:0] o_tr1_redirect_slot,
    output logic              o_tr1_ras_push,

    // Cache issue
    input  logic              i_cache_grant_valid,
    input  logic              i_cache_grant_tid,
    output logic [       1:0] o_cache_ready,
    output logic              o_fetch_slot_free,
    output logic              o_fetch_valid,
    input  logic              i_fetch_ready,
    output logic              o_fetch_tid,
    output logic [ FSN_W-1:0] o_fetch_fsn,
    output logic [  PC_W-1:0] o_fetch_pc,
    output logic [ LEN_W-1:0] o_fetch_len,
    output logic              o_fetch_taken,
    output logic [SLOT_W-1:0] o_fetch_end_slot,
    output logic [       2:0] o_fetch_end_type,
    output logic [  PC_W-1:0] o_fetch_next_pc,

    // Errors and events
    output logic [   ERR_W-1:0] o_err,
    output logic [                 63:0] o_events_0,
    output logic [                 63:0] o_events_1,
    output logic [2*(2*EVENTS-64)-1:0] o_events_high
);

  ftq_wr_t wr;
  redirect_in_t pd_redirect;
  redirect_in_t ex_redirect;
  redirect_t redirect_pd;
  redirect_t redirect_ex;
  repair_t [NUM_THREADS-1:0] repair;
  retire_t [RETIRE_LANES-1:0] retire;
  train_rec_t [RETIRE_LANES-1:0] train_rec;
  fetch_req_t fetch_req;
  fsn_t [NUM_THREADS-1:0] tail_fsn;
  ftq_cnt_t [NUM_THREADS-1:0] occupancy;
  err_t err;
  events_t [NUM_THREADS-1:0] events;

  // Pack the write
  always_comb begin
    wr = '0;
    wr.valid = i_wr_valid;
    wr.tid = i_wr_tid;
    wr.req.start_pc = i_wr_start_pc;
    wr.req.pred.end_slot = i_wr_end_slot;
    wr.req.pred.end_rvc = i_wr_end_rvc;
    wr.req.pred.end_type = br_type_e'(i_wr_end_type);
    wr.req.pred.taken = i_wr_taken;
    wr.req.pred.next_pc = i_wr_next_pc;
    wr.req.pred.hist_cnt = i_wr_hist_cnt;
    wr.req.pred.hist_dir = i_wr_hist_dir;
    wr.ckpt = i_wr_ckpt;
    wr.meta = i_wr_meta;
  end

  // Pack the redirects as the top does
  always_comb begin
    pd_redirect = '0;
    pd_redirect.valid = i_pd_valid;
    pd_redirect.tid = i_pd_tid;
    pd_redirect.kind = REDIR_MISPREDICT;
    pd_redirect.fsn = i_pd_fsn;
    pd_redirect.slot = i_pd_slot;
    pd_redirect.br_type = br_type_e'(i_pd_type);
    pd_redirect.rvc = i_pd_rvc;
    pd_redirect.taken = i_pd_taken;
    pd_redirect.new_pc = i_pd_pc;

    ex_redirect.valid = i_ex_valid;
    ex_redirect.tid = i_ex_tid;
    ex_redirect.kind = redir_kind_e'(i_ex_kind);
    ex_redirect.fsn = i_ex_fsn;
    ex_redirect.slot = i_ex_slot;
    ex_redirect.br_type = br_type_e'(i_ex_type);
    ex_redirect.rvc = i_ex_rvc;
    ex_redirect.taken = i_ex_taken;
    ex_redirect.new_pc = i_ex_pc;
    ex_redirect.priv = i_ex_priv;
    ex_redirect.asid = i_ex_asid;
  end

  // Pack the retire lanes
  always_comb begin
    retire[0].valid = i_ret0_valid;
    retire[0].tid = i_ret0_tid;
    retire[0].fsn = i_ret0_fsn;
    retire[0].slot = i_ret0_slot;
    retire[0].br_type = br_type_e'(i_ret0_type);
    retire[0].rvc = i_ret0_rvc;
    retire[0].taken = i_ret0_taken;
    retire[0].target = i_ret0_target;
    retire[0].block_end = i_ret0_block_end;

    retire[1].valid = i_ret1_valid;
    retire[1].tid = i_ret1_tid;
    retire[1].fsn = i_ret1_fsn;
    retire[1].slot = i_ret1_slot;
    retire[1].br_type = br_type_e'(i_ret1_type);
    retire[1].rvc = i_ret1_rvc;
    retire[1].taken = i_ret1_taken;
    retire[1].target = i_ret1_target;
    retire[1].block_end = i_ret1_block_end;
  end

  chj_ftq u_ftq (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_mode             (mode_e'(i_mode)),
      .i_cycle_tid        ('0),
      .i_wr               (wr),
      .o_tail_fsn         (tail_fsn),
      .o_occupancy        (occupancy),
      .o_empty            (o_empty),
      .i_queue_clear      ('0),
      .i_pd_redirect      (pd_redirect),
      .i_ex_redirect      (ex_redirect),
      .i_ex_redirect_cid  (i_ex_cid),
      .i_ex_ctx_change    (i_ex_ctx_change),
      .o_redirect_pd      (redirect_pd),
      .o_redirect_ex      (redirect_ex),
      .o_repair           (repair),
      .i_retire           (retire),
      .o_train_rec        (train_rec),
      .i_cache_grant_valid(i_cache_grant_valid),
      .i_cache_grant_tid  (i_cache_grant_tid),
      .o_cache_ready      (o_cache_ready),
      .o_fetch_slot_free  (o_fetch_slot_free),
      .o_stage_free       (),
      .o_fetch_stage_empty(),
      .o_fetch_valid      (o_fetch_valid),
      .i_fetch_ready      (i_fetch_ready),
      .o_fetch_req        (fetch_req),
      .o_err              (err),
      .o_events           (events)
  );

  // Unpack the pointers, errors and events
  assign o_tail_fsn_0 = tail_fsn[0];
  assign o_tail_fsn_1 = tail_fsn[1];
  assign o_occupancy_0 = occupancy[0];
  assign o_occupancy_1 = occupancy[1];
  assign o_err = err;
  assign o_events_0 = events[0][63:0];
  assign o_events_1 = events[1][63:0];
  assign o_events_high = {events[1][2*EVENTS-1:64], events[0][2*EVENTS-1:64]};

  // Unpack the accepted redirects
  assign o_rpd_valid = redirect_pd.valid;
  assign o_rpd_tid = redirect_pd.tid;
  assign o_rpd_kind = redirect_pd.kind;
  assign o_rpd_src = redirect_pd.src;
  assign o_rpd_fsn = redirect_pd.fsn;
  assign o_rpd_slot = redirect_pd.slot;
  assign o_rpd_type = redirect_pd.br_type;
  assign o_rpd_rvc = redirect_pd.rvc;
  assign o_rpd_taken = redirect_pd.taken;
  assign o_rpd_pc = redirect_pd.new_pc;
  assign o_rpd_ctx_change = redirect_pd.ctx_change;
  assign o_rpd_ctx = redirect_pd.ctx;
  assign o_rex_valid = redirect_ex.valid;
  assign o_rex_tid = redirect_ex.tid;
  assign o_rex_kind = redirect_ex.kind;
  assign o_rex_src = redirect_ex.src;
  assign o_rex_fsn = redirect_ex.fsn;
  assign o_rex_slot = redirect_ex.slot;
  assign o_rex_type = redirect_ex.br_type;
  assign o_rex_rvc = redirect_ex.rvc;
  assign o_rex_taken = redirect_ex.taken;
  assign o_rex_pc = redirect_ex.new_pc;
  assign o_rex_ctx_change = redirect_ex.ctx_change;
  assign o_rex_ctx = redirect_ex.ctx;

  // Unpack the training records
  assign o_tr0_valid = train_rec[0].valid;
  assign o_tr0_tid = train_rec[0].rec.tid;
  assign o_tr0_fsn = train_rec[0].rec.fsn;
  assign o_tr0_slot = train_rec[0].rec.slot;
  assign o_tr0_type = train_rec[0].rec.br_type;
  assign o_tr0_rvc = train_rec[0].rec.rvc;
  assign o_tr0_taken = train_rec[0].rec.taken;
  assign o_tr0_target = train_rec[0].rec.target;
  assign o_tr0_block_end = train_rec[0].rec.block_end;
  assign o_tr0_meta = train_rec[0].meta;
  assign o_tr0_start_slot = train_rec[0].start_slot;
  assign o_tr0_redirected = train_rec[0].redirected;
  assign o_tr0_redirect_slot = train_rec[0].redirect_slot;
  assign o_tr0_ras_push = train_rec[0].ras_push;

  assign o_tr1_valid = train_rec[1].valid;
  assign o_tr1_tid = train_rec[1].rec.tid;
  assign o_tr1_fsn = train_rec[1].rec.fsn;
  assign o_tr1_slot = train_rec[1].rec.slot;
  assign o_tr1_type = train_rec[1].rec.br_type;
  assign o_tr1_rvc = train_rec[1].rec.rvc;
  assign o_tr1_taken = train_rec[1].rec.taken;
  assign o_tr1_target = train_rec[1].rec.target;
  assign o_tr1_block_end = train_rec[1].rec.block_end;
  assign o_tr1_meta = train_rec[1].meta;
  assign o_tr1_start_slot = train_rec[1].start_slot;
  assign o_tr1_redirected = train_rec[1].redirected;
  assign o_tr1_redirect_slot = train_rec[1].redirect_slot;
  assign o_tr1_ras_push = train_rec[1].ras_push;

  // Unpack the repairs
  assign o_rep0_valid = repair[0].valid;
  assign o_rep0_restore = repair[0].restore;
  assign o_rep0_apply = repair[0].apply;
  assign o_rep0_clear = repair[0].clear;
  assign o_rep0_ckpt = repair[0].ckpt;
  assign o_rep0_slot = repair[0].slot;
  assign o_rep0_type = repair[0].br_type;
  assign o_rep0_rvc = repair[0].rvc;
  assign o_rep0_taken = repair[0].taken;
  assign o_rep0_pc = repair[0].new_pc;
  assign o_rep1_valid = repair[1].valid;
  assign o_rep1_restore = repair[1].restore;
  assign o_rep1_apply = repair[1].apply;
  assign o_rep1_clear = repair[1].clear;
  assign o_rep1_ckpt = repair[1].ckpt;
  assign o_rep1_slot = repair[1].slot;
  assign o_rep1_type = repair[1].br_type;
  assign o_rep1_rvc = repair[1].rvc;
  assign o_rep1_taken = repair[1].taken;
  assign o_rep1_pc = repair[1].new_pc;

  // Unpack the fetch request
  assign o_fetch_tid = fetch_req.tid;
  assign o_fetch_fsn = fetch_req.fsn;
  assign o_fetch_pc = fetch_req.start_pc;
  assign o_fetch_len = fetch_req.len;
  assign o_fetch_taken = fetch_req.taken;
  assign o_fetch_end_slot = fetch_req.end_slot;
  assign o_fetch_end_type = fetch_req.end_type;
  assign o_fetch_next_pc = fetch_req.next_pc;

endmodule
