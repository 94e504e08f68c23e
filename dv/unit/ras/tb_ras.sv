// Return-stack unit testbench top

module tb_ras
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // s2 block
    input logic                          i_s2_valid,
    input logic                          i_s2_tid,
    input logic [             CTX_W-1:0] i_s2_ctx,
    input logic [          WINDOW_W-1:0] i_s2_window,
    input logic [$bits(block_pred_t)-1:0] i_s2_pred,
    output logic                         o_s2_pred_valid,
    output logic [              PC_W-1:0] o_s2_pred_pc,

    // Pointers and live entries
    output logic [$bits(ras_ckpt_t)-1:0] o_ckpt_0,
    output logic [$bits(ras_ckpt_t)-1:0] o_ckpt_1,
    output logic [       RAS_QPTR_W-1:0] o_live_0,
    output logic [       RAS_QPTR_W-1:0] o_live_1,

    // Repairs and context registers
    input logic [$bits(repair_t)-1:0] i_repair_0,
    input logic [$bits(repair_t)-1:0] i_repair_1,
    input logic [          CTX_W-1:0] i_thread_ctx_0,
    input logic [          CTX_W-1:0] i_thread_ctx_1,

    // Training records, one set of fields per lane over a random fill
    input logic [RETIRE_LANES-1:0]                        i_tr_valid,
    input logic [RETIRE_LANES-1:0]                        i_tr_tid,
    input logic [RETIRE_LANES-1:0][            FSN_W-1:0] i_tr_fsn,
    input logic [RETIRE_LANES-1:0][           SLOT_W-1:0] i_tr_slot,
    input logic [RETIRE_LANES-1:0][                  2:0] i_tr_type,
    input logic [RETIRE_LANES-1:0]                        i_tr_rvc,
    input logic [RETIRE_LANES-1:0]                        i_tr_taken,
    input logic [RETIRE_LANES-1:0][             PC_W-1:0] i_tr_target,
    input logic [RETIRE_LANES-1:0]                        i_tr_block_end,
    input logic [RETIRE_LANES-1:0][            CTX_W-1:0] i_tr_ctx,
    input logic [RETIRE_LANES-1:0][             PC_W-1:0] i_tr_start_pc,
    input logic [RETIRE_LANES-1:0]                        i_tr_ras_push,
    input logic [RETIRE_LANES-1:0][$bits(train_rec_t)-1:0] i_tr_fill,

    // Walker
    input logic                  i_walk_active,
    input logic [WALK_ROW_W-1:0] i_walk_row,

    // Struct widths for the C++ side
    output logic [15:0] o_width_pred,
    output logic [15:0] o_width_ckpt,
    output logic [15:0] o_width_repair
);

  block_pred_t s2_pred;
  ras_pred_t pred;
  ras_ckpt_t [NUM_THREADS-1:0] ckpt;
  repair_t [NUM_THREADS-1:0] repair;
  ctx_t [NUM_THREADS-1:0] thread_ctx;
  train_rec_t [RETIRE_LANES-1:0] train_rec;
  walk_t walk;
  logic [NUM_THREADS-1:0][RAS_QPTR_W-1:0] live;

  assign s2_pred = block_pred_t'(i_s2_pred);
  assign o_s2_pred_valid = pred.valid;
  assign o_s2_pred_pc = pred.pc;
  assign o_ckpt_0 = ckpt[0];
  assign o_ckpt_1 = ckpt[1];
  assign o_live_0 = live[0];
  assign o_live_1 = live[1];
  assign repair[0] = repair_t'(i_repair_0);
  assign repair[1] = repair_t'(i_repair_1);
  assign thread_ctx[0] = ctx_t'(i_thread_ctx_0);
  assign thread_ctx[1] = ctx_t'(i_thread_ctx_1);

  assign o_width_pred = 16'($bits(block_pred_t));
  assign o_width_ckpt = 16'($bits(ras_ckpt_t));
  assign o_width_repair = 16'($bits(repair_t));

  // Set the record fields over the fill
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      train_rec[l] = train_rec_t'(i_tr_fill[l]);
      train_rec[l].valid = i_tr_valid[l];
      train_rec[l].rec.valid = i_tr_valid[l];
      train_rec[l].rec.tid = tid_t'(i_tr_tid[l]);
      train_rec[l].rec.fsn = i_tr_fsn[l];
      train_rec[l].rec.slot = i_tr_slot[l];
      train_rec[l].rec.br_type = br_type_e'(i_tr_type[l]);
      train_rec[l].rec.rvc = i_tr_rvc[l];
      train_rec[l].rec.taken = i_tr_taken[l];
      train_rec[l].rec.target = i_tr_target[l];
      train_rec[l].rec.block_end = i_tr_block_end[l];
      train_rec[l].meta.ctx = ctx_t'(i_tr_ctx[l]);
      train_rec[l].meta.start_pc = i_tr_start_pc[l];
      train_rec[l].start_slot = pc_slot(i_tr_start_pc[l]);
      train_rec[l].ras_push = i_tr_ras_push[l];
    end
  end

  // Clean walk step
  always_comb begin
    walk = '0;
    walk.active = i_walk_active;
    walk.clean = i_walk_active;
    walk.wr = i_walk_active;
    walk.row = i_walk_row;
  end

  chj_ras u_ras (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_s2_valid   (i_s2_valid),
      .i_s2_tid     (tid_t'(i_s2_tid)),
      .i_s2_ctx     (ctx_t'(i_s2_ctx)),
      .i_s2_window  (window_t'(i_s2_window)),
      .i_s2_pred    (s2_pred),
      .o_s2_pred    (pred),
      .o_ckpt       (ckpt),
      .i_repair     (repair),
      .i_thread_ctx (thread_ctx),
      .i_train_rec  (train_rec),
      .i_walk       (walk),
      .i_rec_trains('1),
      .i_flop_clear('0),
      .o_live       (live)
  );

endmodule
