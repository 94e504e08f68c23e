// Chojnice-BPU top level

module chj_bpu_top
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch request
    output logic                       o_fetch_valid,
    input  logic                       i_fetch_ready,
    output tid_t                       o_fetch_tid,
    output fsn_t                       o_fetch_fsn,
    output pc_t                        o_fetch_pc,
    output len_t                       o_fetch_len,
    output logic                       o_fetch_taken,
    output slot_t                      o_fetch_end_slot,
    output br_type_e                   o_fetch_end_type,
    output pc_t                        o_fetch_next_pc,
    input  logic     [NUM_THREADS-1:0] i_icache_stall,

    // Predecode redirect
    input logic     i_pd_redirect_valid,
    input tid_t     i_pd_redirect_tid,
    input fsn_t     i_pd_redirect_fsn,
    input slot_t    i_pd_redirect_slot,
    input br_type_e i_pd_redirect_type,
    input logic     i_pd_redirect_rvc,
    input logic     i_pd_redirect_taken,
    input pc_t      i_pd_redirect_pc,

    // Execute redirect
    input logic        i_ex_redirect_valid,
    input redir_kind_e i_ex_redirect_kind,
    input tid_t        i_ex_redirect_tid,
    input fsn_t        i_ex_redirect_fsn,
    input slot_t       i_ex_redirect_slot,
    input br_type_e    i_ex_redirect_type,
    input logic        i_ex_redirect_rvc,
    input logic        i_ex_redirect_taken,
    input pc_t         i_ex_redirect_pc,
    input priv_t       i_ex_redirect_priv,
    input asid_t       i_ex_redirect_asid,

    // Retire, lane 0 older than lane 1
    input logic     [RETIRE_LANES-1:0] i_retire_valid,
    input tid_t     [RETIRE_LANES-1:0] i_retire_tid,
    input fsn_t     [RETIRE_LANES-1:0] i_retire_fsn,
    input slot_t    [RETIRE_LANES-1:0] i_retire_slot,
    input br_type_e [RETIRE_LANES-1:0] i_retire_type,
    input logic     [RETIRE_LANES-1:0] i_retire_rvc,
    input logic     [RETIRE_LANES-1:0] i_retire_taken,
    input pc_t      [RETIRE_LANES-1:0] i_retire_target,
    input logic     [RETIRE_LANES-1:0] i_retire_block_end,

    // Load snoop
    input logic  [SNOOP_LANES-1:0]       i_snoop_valid,
    input tid_t  [SNOOP_LANES-1:0]       i_snoop_tid,
    input fsn_t  [SNOOP_LANES-1:0]       i_snoop_fsn,
    input pc_t   [SNOOP_LANES-1:0]       i_snoop_pc,
    input xlen_t [SNOOP_LANES-1:0]       i_snoop_addr,
    input logic  [SNOOP_LANES-1:0][11:0] i_snoop_imm,
    input logic  [SNOOP_LANES-1:0][ 1:0] i_snoop_size,
    input xlen_t [SNOOP_LANES-1:0]       i_snoop_value,

    // Pre-computation load port
    output logic        o_pcl_req_valid,
    input  logic        i_pcl_req_ready,
    output pcl_tag_t    o_pcl_req_tag,
    output tid_t        o_pcl_req_tid,
    output priv_t       o_pcl_req_priv,
    output asid_t       o_pcl_req_asid,
    output dword_addr_t o_pcl_req_addr,
    input  logic        i_pcl_rsp_valid,
    input  pcl_tag_t    i_pcl_rsp_tag,
    input  pcl_status_e i_pcl_rsp_status,
    input  xlen_t       i_pcl_rsp_data,

    // APB slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr
);

  // Port bundles and their registers
  redirect_in_t                                           pd_redirect_port;
  redirect_in_t                                           ex_redirect_port;
  retire_t       [ RETIRE_LANES-1:0]                      retire_port;
  snoop_t        [  SNOOP_LANES-1:0]                      snoop_port;
  redirect_in_t                                           pd_redirect_in;
  redirect_in_t                                           ex_redirect_in;
  retire_t       [ RETIRE_LANES-1:0]                      retire_in;
  snoop_t        [  SNOOP_LANES-1:0]                      snoop_in;
  logic                                                   pd_redirect_valid_r;
  logic                                                   ex_redirect_valid_r;
  logic          [ RETIRE_LANES-1:0]                      retire_valid_r;
  logic          [  SNOOP_LANES-1:0]                      snoop_valid_r;
  redirect_in_t                                           pd_redirect_r;
  redirect_in_t                                           ex_redirect_r;
  retire_t       [ RETIRE_LANES-1:0]                      retire_r;
  snoop_t        [  SNOOP_LANES-1:0]                      snoop_r;
  fetch_req_t                                             fetch_req;

  // Unit connections
  mode_e                                                  mode;
  ctrl_t                                                  ctrl;
  status_t                                                status;
  logic                                                   mode_write;
  logic                                                   flush_valid;
  flush_sel_t                                             flush_sel;
  asid_t                                                  flush_asid;
  walk_t                                                  walk;
  logic          [  NUM_THREADS-1:0]                      pred_enable;
  logic          [  NUM_THREADS-1:0]                      walk_charge;
  logic          [  NUM_THREADS-1:0]                      walk_request;
  logic          [  NUM_THREADS-1:0]                      walk_hold;
  logic          [  NUM_THREADS-1:0]                      queue_clear;
  flop_clear_t   [  NUM_THREADS-1:0]                      flop_clear;
  tid_t                                                   cycle_tid;
  ctx_t          [  NUM_THREADS-1:0]                      thread_ctx;
  epoch_t        [  NUM_THREADS-1:0]                      epoch;
  cid_t                                                   ex_redirect_cid;
  logic                                                   ex_redirect_ctx_change;
  redirect_t                                              redirect_pd;
  redirect_t                                              redirect_ex;
  slot_grant_t                                            grant;
  logic                                                   cache_grant_valid;
  tid_t                                                   cache_grant_tid;
  logic                                                   fetch_slot_free;
  logic          [  NUM_THREADS-1:0]                      stage_free;
  logic                                                   fetch_stage_empty;
  logic          [  NUM_THREADS-1:0]                      cache_ready;
  logic          [  NUM_THREADS-1:0]                      started;
  logic          [  NUM_THREADS-1:0]                      recovering;
  logic          [  NUM_THREADS-1:0][                1:0] pipe_inflight;
  ftq_cnt_t      [  NUM_THREADS-1:0]                      ftq_occupancy;
  fsn_t          [  NUM_THREADS-1:0]                      ftq_tail_fsn;
  fsn_t          [  NUM_THREADS-1:0]                      ftq_head_fsn;
  logic                                                   ftq_empty;
  logic          [  NUM_THREADS-1:0]                      write_request;
  logic          [  NUM_THREADS-1:0]                      queue_busy;
  logic                                                   train_idle;
  logic          [ RETIRE_LANES-1:0]                      rec_trains;
  pred_req_t                                              pred_req;
  pc_t           [  NUM_THREADS-1:0]                      l0_lookup_pc;
  l0_resp_t      [  NUM_THREADS-1:0]                      l0_resp;
  l0_wr_t                                                 l0_wr;
  btb_resp_t                                              btb_resp;
  btb_wr_t                                                btb_wr;
  bim_resp_t                                              bim_resp;
  bim_wr_t                                                bim_wr;
  tage_resp_t                                             tage_resp;
  tage_rd_t                                               tage_rd;
  tage_entry_t   [     BR_SLOTS-1:0][    TAGE_TABLES-1:0] tage_rdata;
  tage_wr_t                                               tage_wr;
  use_alt_upd_t  [ RETIRE_LANES-1:0]                      use_alt_upd;
  ittage_resp_t                                           ittage_resp;
  ittage_rd_t                                             ittage_rd;
  ittage_ctrl_t  [ITTAGE_TABLES-1:0]                      ittage_rdata;
  ittage_wr_t                                             ittage_wr;
  logic          [  NUM_THREADS-1:0]                      write_two;
  hist_ckpt_t    [  NUM_THREADS-1:0]                      hist;
  logic                                                   hist_s0_valid;
  tid_t                                                   hist_s0_tid;
  block_pred_t                                            hist_s0_pred;
  logic                                                   hist_override_valid;
  tid_t                                                   hist_override_tid;
  hist_ckpt_t                                             hist_override_ckpt;
  block_pred_t                                            hist_override_pred;
  repair_t       [  NUM_THREADS-1:0]                      repair;
  logic                                                   ras_s2_valid;
  tid_t                                                   ras_s2_tid;
  ctx_t                                                   ras_s2_ctx;
  window_t                                                ras_s2_window;
  block_pred_t                                            ras_s2_pred;
  ras_pred_t                                              ras_pred;
  ras_ckpt_t     [  NUM_THREADS-1:0]                      ras_ckpt;
  logic          [  NUM_THREADS-1:0][     RAS_QPTR_W-1:0] ras_live;
  ftq_wr_t                                                ftq_wr;
  train_rec_t    [ RETIRE_LANES-1:0]                      train_rec;
  err_t                                                   err_ftq;
  err_t                                                   err_train;
  events_t       [  NUM_THREADS-1:0]                      events_pipe;
  events_t       [  NUM_THREADS-1:0]                      events_ftq;
  events_t       [  NUM_THREADS-1:0]                      events_train;
  events_t       [  NUM_THREADS-1:0]                      events_arb;
  events_t       [  NUM_THREADS-1:0]                      events;

  // Pre-computation path
  pcl_rsp_t                                               pcl_rsp_in;
  logic                                                   pcl_req_valid;
  pcl_req_t                                               pcl_req;
  snoop_chk_t    [  SNOOP_LANES-1:0]                      snoop_chk;
  asid_t         [  NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] asid_map;
  l2j_rec_t      [ RETIRE_LANES-1:0]                      l2j_rec;
  pbt_conf_upd_t [ RETIRE_LANES-1:0]                      conf_upd;
  launch_rec_t   [  SNOOP_LANES-1:0]                      launch;
  dep_rd_req_t                                            dep_rd_req;
  dep_link_t     [     DEP_WAYS-1:0]                      dep_rd_set;
  dep_link_t     [  SNOOP_LANES-1:0][       DEP_WAYS-1:0] dep_launch_links;
  logic                                                   dep_idle;
  logic                                                   dep_rd_grant;
  logic                                                   pce_idle;
  logic                                                   pcl_idle;
  pce_complete_t                                          pce_complete;
  chain_info_t   [       CHAINS-1:0]                      chain_info;
  logic          [       CHAINS-1:0]                      chain_end;
  logic          [  NUM_THREADS-1:0]                      scrub_valid;
  logic          [  NUM_THREADS-1:0][                1:0] scrub_quarter;
  pce_s1_req_t                                            pce_s1_req;
  pce_s2_resp_t                                           pce_s2_resp;
  pc_t           [              1:0]                      pce_s2_targets;
  pce_s2_push_t                                           pce_s2_push;
  logic                                                   pce_s2_wait;
  logic          [  NUM_THREADS-1:0]                      nowait;
  logic          [  NUM_THREADS-1:0]                      waiting;
  err_t                                                   err_pce;
  events_t       [  NUM_THREADS-1:0]                      events_dep;
  events_t       [  NUM_THREADS-1:0]                      events_pce;
  events_t       [  NUM_THREADS-1:0]                      events_corr;

  // Bundle port signals
  always_comb begin
    pd_redirect_port = '0;
    pd_redirect_port.valid = i_pd_redirect_valid;
    pd_redirect_port.tid = i_pd_redirect_tid;
    pd_redirect_port.kind = REDIR_MISPREDICT;
    pd_redirect_port.fsn = i_pd_redirect_fsn;
    pd_redirect_port.slot = i_pd_redirect_slot;
    pd_redirect_port.br_type = i_pd_redirect_type;
    pd_redirect_port.rvc = i_pd_redirect_rvc;
    pd_redirect_port.taken = i_pd_redirect_taken;
    pd_redirect_port.new_pc = i_pd_redirect_pc;

    ex_redirect_port.valid = i_ex_redirect_valid;
    ex_redirect_port.tid = i_ex_redirect_tid;
    ex_redirect_port.kind = i_ex_redirect_kind;
    ex_redirect_port.fsn = i_ex_redirect_fsn;
    ex_redirect_port.slot = i_ex_redirect_slot;
    ex_redirect_port.br_type = i_ex_redirect_type;
    ex_redirect_port.rvc = i_ex_redirect_rvc;
    ex_redirect_port.taken = i_ex_redirect_taken;
    ex_redirect_port.new_pc = i_ex_redirect_pc;
    ex_redirect_port.priv = i_ex_redirect_priv;
    ex_redirect_port.asid = i_ex_redirect_asid;

    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      retire_port[lane].valid = i_retire_valid[lane];
      retire_port[lane].tid = i_retire_tid[lane];
      retire_port[lane].fsn = i_retire_fsn[lane];
      retire_port[lane].slot = i_retire_slot[lane];
      retire_port[lane].br_type = i_retire_type[lane];
      retire_port[lane].rvc = i_retire_rvc[lane];
      retire_port[lane].taken = i_retire_taken[lane];
      retire_port[lane].target = i_retire_target[lane];
      retire_port[lane].block_end = i_retire_block_end[lane];
    end

    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      snoop_port[lane].valid = i_snoop_valid[lane];
      snoop_port[lane].tid = i_snoop_tid[lane];
      snoop_port[lane].fsn = i_snoop_fsn[lane];
      snoop_port[lane].pc = i_snoop_pc[lane];
      snoop_port[lane].addr = i_snoop_addr[lane];
      snoop_port[lane].imm = i_snoop_imm[lane];
      snoop_port[lane].size = i_snoop_size[lane];
      snoop_port[lane].value = i_snoop_value[lane];
    end

    pcl_rsp_in.valid = i_pcl_rsp_valid;
    pcl_rsp_in.tag = i_pcl_rsp_tag;
    pcl_rsp_in.status = i_pcl_rsp_status;
    pcl_rsp_in.data = i_pcl_rsp_data;
  end

  // Register the redirect, retire and snoop ports
  // The range checks of these inputs reach the FTQ pointers and every unit that squashes in the
  // same cycle, which leaves no room for the boundary's input budget, so every unit sees them one
  // cycle after the port. Only the valid bits are reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pd_redirect_valid_r <= 1'b0;
      ex_redirect_valid_r <= 1'b0;
      retire_valid_r <= '0;
      snoop_valid_r <= '0;
    end else begin
      pd_redirect_valid_r <= i_pd_redirect_valid;
      ex_redirect_valid_r <= i_ex_redirect_valid;
      retire_valid_r <= i_retire_valid;
      snoop_valid_r <= i_snoop_valid;
    end
  end

  always_ff @(posedge clk) begin
    pd_redirect_r <= pd_redirect_port;
    ex_redirect_r <= ex_redirect_port;
    retire_r <= retire_port;
    snoop_r <= snoop_port;
  end

  always_comb begin
    pd_redirect_in = pd_redirect_r;
    pd_redirect_in.valid = pd_redirect_valid_r;
    ex_redirect_in = ex_redirect_r;
    ex_redirect_in.valid = ex_redirect_valid_r;
    retire_in = retire_r;
    snoop_in = snoop_r;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      retire_in[lane].valid = retire_valid_r[lane];
    end
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      snoop_in[lane].valid = snoop_valid_r[lane];
    end
  end

  // Isolation, modes and walker
  chj_iso_ctrl u_iso_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_ctrl             (ctrl),
      .i_mode_write       (mode_write),
      .i_flush_valid      (flush_valid),
      .i_flush_sel        (flush_sel),
      .i_flush_asid       (flush_asid),
      .i_ex_redirect      (ex_redirect_in),
      .i_redirect_ex      (redirect_ex),
      .i_ftq_empty        (ftq_empty),
      .i_pipe_inflight    (pipe_inflight),
      .i_train_idle       (train_idle),
      .i_pcl_idle         (pcl_idle),
      .i_fetch_stage_empty(fetch_stage_empty),
      .i_grant            (grant),
      .o_mode             (mode),
      .o_walk             (walk),
      .o_pred_enable      (pred_enable),
      .o_walk_charge      (walk_charge),
      .o_walk_request     (walk_request),
      .o_walk_hold        (walk_hold),
      .o_queue_clear      (queue_clear),
      .o_flop_clear       (flop_clear),
      .o_cycle_tid        (cycle_tid),
      .o_thread_ctx       (thread_ctx),
      .o_asid_map         (asid_map),
      .o_epoch            (epoch),
      .o_ex_redirect_cid  (ex_redirect_cid),
      .o_ex_ctx_change    (ex_redirect_ctx_change),
      .o_status           (status)
  );

  // Thread choice for prediction, write and cache slots
  chj_smt_arb u_smt_arb (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_mode             (mode),
      .i_started          (started),
      .i_recovering       (recovering),
      .i_waiting          (waiting),
      .i_pipe_inflight    (pipe_inflight),
      .i_ftq_occupancy    (ftq_occupancy),
      .i_pred_enable      (pred_enable),
      .i_walk_charge      (walk_charge),
      .i_write_request    (write_request),
      .i_queue_busy       (queue_busy),
      .i_write_two        (write_two),
      .i_ras_live         (ras_live),
      .i_icache_stall     (i_icache_stall),
      .i_cache_ready      (cache_ready),
      .i_fetch_slot_free  (fetch_slot_free),
      .i_cycle_tid        (cycle_tid),
      .i_walk_request     (walk_request),
      .i_stage_free       (stage_free),
      .o_grant            (grant),
      .o_cache_grant_valid(cache_grant_valid),
      .o_cache_grant_tid  (cache_grant_tid),
      .o_events           (events_arb)
  );

  // Prediction stages s0 to s2
  chj_pred_pipe u_pred_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_mode               (mode),
      .i_grant              (grant),
      .i_redirect_pd        (redirect_pd),
      .i_redirect_ex        (redirect_ex),
      .i_thread_ctx         (thread_ctx),
      .i_epoch              (epoch),
      .i_walk               (walk),
      .i_tail_fsn           (ftq_tail_fsn),
      .o_l0_lookup_pc       (l0_lookup_pc),
      .i_l0_resp            (l0_resp),
      .o_l0_wr              (l0_wr),
      .o_pred_req           (pred_req),
      .i_btb_resp           (btb_resp),
      .i_bim_resp           (bim_resp),
      .i_tage_resp          (tage_resp),
      .i_ittage_resp        (ittage_resp),
      .i_hist               (hist),
      .o_hist_s0_valid      (hist_s0_valid),
      .o_hist_s0_tid        (hist_s0_tid),
      .o_hist_s0_pred       (hist_s0_pred),
      .o_hist_override_valid(hist_override_valid),
      .o_hist_override_tid  (hist_override_tid),
      .o_hist_override_ckpt (hist_override_ckpt),
      .o_hist_override_pred (hist_override_pred),
      .o_ras_valid          (ras_s2_valid),
      .o_ras_tid            (ras_s2_tid),
      .o_ras_ctx            (ras_s2_ctx),
      .o_ras_window         (ras_s2_window),
      .o_ras_pred           (ras_s2_pred),
      .i_ras_pred           (ras_pred),
      .i_ras_ckpt           (ras_ckpt),
      .o_pce_s1_req         (pce_s1_req),
      .i_pce_s2_resp        (pce_s2_resp),
      .i_pce_s2_targets     (pce_s2_targets),
      .o_pce_s2_push        (pce_s2_push),
      .o_s2_wait            (pce_s2_wait),
      .i_nowait             (nowait),
      .o_ftq_wr             (ftq_wr),
      .o_started            (started),
      .o_recovering         (recovering),
      .o_inflight           (pipe_inflight),
      .o_events             (events_pipe)
  );

  // L0 block predictor
  chj_l0_btb u_l0_btb (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_mode      (mode),
      .i_lookup_pc (l0_lookup_pc),
      .i_lookup_ctx(thread_ctx),
      .o_resp      (l0_resp),
      .i_wr        (l0_wr),
      .i_walk      (walk),
      .i_flop_clear(flop_clear)
  );

  // Main BTB
  chj_btb u_btb (
      .clk   (clk),
      .rst_n (rst_n),
      .i_req (pred_req),
      .o_resp(btb_resp),
      .i_wr  (btb_wr),
      .i_walk(walk)
  );

  // Speculative histories
  chj_hist u_hist (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_s0_valid      (hist_s0_valid),
      .i_s0_tid        (hist_s0_tid),
      .i_s0_pred       (hist_s0_pred),
      .i_override_valid(hist_override_valid),
      .i_override_tid  (hist_override_tid),
      .i_override_ckpt (hist_override_ckpt),
      .i_override_pred (hist_override_pred),
      .i_repair        (repair),
      .o_hist          (hist)
  );

  // Direction predictor
  chj_tage u_tage (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_req        (pred_req),
      .o_bim_resp   (bim_resp),
      .o_tage_resp  (tage_resp),
      .i_bim_wr     (bim_wr),
      .i_tage_rd    (tage_rd),
      .o_tage_rdata (tage_rdata),
      .i_tage_wr    (tage_wr),
      .i_use_alt_upd(use_alt_upd),
      .i_flop_clear (flop_clear),
      .i_walk       (walk)
  );

  // Indirect target predictor
  chj_ittage u_ittage (
      .clk    (clk),
      .rst_n  (rst_n),
      .i_req  (pred_req),
      .o_resp (ittage_resp),
      .i_rd   (ittage_rd),
      .o_rdata(ittage_rdata),
      .i_wr   (ittage_wr),
      .i_walk (walk)
  );

  // Return stacks
  chj_ras u_ras (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_s2_valid  (ras_s2_valid),
      .i_s2_tid    (ras_s2_tid),
      .i_s2_ctx    (ras_s2_ctx),
      .i_s2_window (ras_s2_window),
      .i_s2_pred   (ras_s2_pred),
      .o_s2_pred   (ras_pred),
      .o_ckpt      (ras_ckpt),
      .i_thread_ctx(thread_ctx),
      .i_repair    (repair),
      .i_train_rec (train_rec),
      .i_walk      (walk),
      .i_rec_trains(rec_trains),
      .i_flop_clear(flop_clear),
      .o_live      (ras_live)
  );

  // Fetch target queue
  chj_ftq u_ftq (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_mode             (mode),
      .i_cycle_tid        (cycle_tid),
      .i_wr               (ftq_wr),
      .o_tail_fsn         (ftq_tail_fsn),
      .o_head_fsn         (ftq_head_fsn),
      .o_occupancy        (ftq_occupancy),
      .o_empty            (ftq_empty),
      .i_queue_clear      (queue_clear),
      .i_pd_redirect      (pd_redirect_in),
      .i_ex_redirect      (ex_redirect_in),
      .i_ex_redirect_cid  (ex_redirect_cid),
      .i_ex_ctx_change    (ex_redirect_ctx_change),
      .o_redirect_pd      (redirect_pd),
      .o_redirect_ex      (redirect_ex),
      .o_repair           (repair),
      .i_retire           (retire_in),
      .o_train_rec        (train_rec),
      .i_snoop            (snoop_in),
      .o_snoop_chk        (snoop_chk),
      .i_cache_grant_valid(cache_grant_valid),
      .i_cache_grant_tid  (cache_grant_tid),
      .o_cache_ready      (cache_ready),
      .o_fetch_slot_free  (fetch_slot_free),
      .o_stage_free       (stage_free),
      .o_fetch_stage_empty(fetch_stage_empty),
      .o_fetch_valid      (o_fetch_valid),
      .i_fetch_ready      (i_fetch_ready),
      .o_fetch_req        (fetch_req),
      .o_err              (err_ftq),
      .o_events           (events_ftq)
  );

  // Retire training
  chj_train u_train (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_mode         (mode),
      .i_rec          (train_rec),
      .i_redirect_ex  (redirect_ex),
      .i_epoch        (epoch),
      .i_walk         (walk),
      .i_walk_hold    (walk_hold),
      .i_queue_clear  (queue_clear),
      .i_grant        (grant),
      .o_write_request(write_request),
      .o_queue_busy   (queue_busy),
      .o_rec_trains   (rec_trains),
      .o_btb_wr       (btb_wr),
      .o_bim_wr       (bim_wr),
      .o_idle         (train_idle),
      .o_err          (err_train),
      .o_events       (events_train),
      .o_write_two    (write_two),
      .o_tage_rd      (tage_rd),
      .i_tage_rdata   (tage_rdata),
      .o_tage_wr      (tage_wr),
      .o_use_alt_upd  (use_alt_upd),
      .o_ittage_rd    (ittage_rd),
      .i_ittage_rdata (ittage_rdata),
      .o_ittage_wr    (ittage_wr),
      .o_l2j_rec      (l2j_rec),
      .o_conf_upd     (conf_upd)
  );

  // Dependence predictor
  chj_dep_pred u_dep_pred (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_mode        (mode),
      .i_redirect_pd (redirect_pd),
      .i_redirect_ex (redirect_ex),
      .i_tail_fsn    (ftq_tail_fsn),
      .i_walk        (walk),
      .i_cycle_tid   (cycle_tid),
      .i_walk_hold   (walk_hold),
      .i_flop_clear  (flop_clear),
      .i_snoop       (snoop_in),
      .i_snoop_chk   (snoop_chk),
      .i_l2j_rec     (l2j_rec),
      .o_launch      (launch),
      .o_launch_links(dep_launch_links),
      .i_rd_req      (dep_rd_req),
      .o_rd_grant    (dep_rd_grant),
      .o_rd_set      (dep_rd_set),
      .o_idle        (dep_idle),
      .o_events      (events_dep)
  );

  // Pre-computation engine
  chj_pce u_pce (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_mode         (mode),
      .i_ctrl         (ctrl),
      .i_redirect_pd  (redirect_pd),
      .i_redirect_ex  (redirect_ex),
      .i_tail_fsn     (ftq_tail_fsn),
      .i_walk         (walk),
      .i_cycle_tid    (cycle_tid),
      .i_walk_hold    (walk_hold),
      .i_flop_clear   (flop_clear),
      .i_launch       (launch),
      .i_launch_links (dep_launch_links),
      .o_rd_req       (dep_rd_req),
      .i_rd_grant     (dep_rd_grant),
      .i_rd_set       (dep_rd_set),
      .i_asid_map     (asid_map),
      .o_pcl_req_valid(pcl_req_valid),
      .i_pcl_req_ready(i_pcl_req_ready),
      .o_pcl_req      (pcl_req),
      .i_pcl_rsp      (pcl_rsp_in),
      .o_complete     (pce_complete),
      .o_chain_info   (chain_info),
      .o_chain_end    (chain_end),
      .i_scrub_valid  (scrub_valid),
      .i_scrub_quarter(scrub_quarter),
      .o_idle         (pce_idle),
      .o_err          (err_pce),
      .o_events       (events_pce)
  );

  // The engine's idle flag covers its P2 stage, the predictor's covers P1
  assign pcl_idle = pce_idle && dep_idle;

  // Correspondence of results and predictions
  chj_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_mode         (mode),
      .i_ctrl         (ctrl),
      .i_redirect_pd  (redirect_pd),
      .i_redirect_ex  (redirect_ex),
      .i_head_fsn     (ftq_head_fsn),
      .i_tail_fsn     (ftq_tail_fsn),
      .i_walk         (walk),
      .i_cycle_tid    (cycle_tid),
      .i_walk_hold    (walk_hold),
      .i_flop_clear   (flop_clear),
      .i_s1_req       (pce_s1_req),
      .o_s2_resp      (pce_s2_resp),
      .o_s2_targets   (pce_s2_targets),
      .i_s2_push      (pce_s2_push),
      .i_s2_wait      (pce_s2_wait),
      .i_grant        (grant),
      .o_nowait       (nowait),
      .o_waiting      (waiting),
      .i_complete     (pce_complete),
      .i_chain_info   (chain_info),
      .i_chain_end    (chain_end),
      .i_conf_upd     (conf_upd),
      .o_scrub_valid  (scrub_valid),
      .o_scrub_quarter(scrub_quarter),
      .o_events       (events_corr)
  );

  // Registers and counters
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      events[t] = events_pipe[t] | events_ftq[t] | events_train[t] | events_arb[t]
          | events_dep[t] | events_pce[t] | events_corr[t];
    end
  end

  chj_apb_regs u_apb_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .o_prdata     (o_prdata),
      .o_pready     (o_pready),
      .o_pslverr    (o_pslverr),
      .o_ctrl       (ctrl),
      .o_mode_write (mode_write),
      .o_flush_valid(flush_valid),
      .o_flush_sel  (flush_sel),
      .o_flush_asid (flush_asid),
      .i_status     (status),
      .i_err        (err_ftq | err_train | err_pce),
      .i_events     (events)
  );

  // Fetch port fields
  assign o_fetch_tid = fetch_req.tid;
  assign o_fetch_fsn = fetch_req.fsn;
  assign o_fetch_pc = fetch_req.start_pc;
  assign o_fetch_len = fetch_req.len;
  assign o_fetch_taken = fetch_req.taken;
  assign o_fetch_end_slot = fetch_req.end_slot;
  assign o_fetch_end_type = fetch_req.end_type;
  assign o_fetch_next_pc = fetch_req.next_pc;

  // Pre-computation port fields
  // The engine's request flops hold their reset values only from the first cycle after reset,
  // so the port is gated to present nothing while reset is held.
  assign o_pcl_req_valid = rst_n && pcl_req_valid;
  assign o_pcl_req_tag = pcl_req.tag;
  assign o_pcl_req_tid = pcl_req.tid;
  assign o_pcl_req_priv = pcl_req.priv;
  assign o_pcl_req_asid = pcl_req.asid;
  assign o_pcl_req_addr = pcl_req.addr;

  // Assertions
  len_t fetch_extra;

  assign fetch_extra = o_fetch_len - (len_t'(o_fetch_end_slot) - len_t'(o_fetch_pc[SLOT_W-1:0]));

  a_reset_quiet :
  assert property (@(posedge clk) rst_n || (!o_fetch_valid && !o_pcl_req_valid && !o_pready
      && !o_pslverr && o_prdata == '0));
  a_fetch_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_fetch_valid || o_fetch_end_slot >= o_fetch_pc[SLOT_W-1:0]);
  a_fetch_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_fetch_valid || fetch_extra == len_t'(2)
      || (fetch_extra == len_t'(1) && o_fetch_end_type != BR_NONE));
  a_pcl_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) o_pcl_req_valid
      || {o_pcl_req_tag, o_pcl_req_tid, o_pcl_req_priv, o_pcl_req_asid, o_pcl_req_addr} == '0);
  a_pcl_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_pcl_req_valid || 32'(o_pcl_req_tag) < CHAINS);

endmodule
