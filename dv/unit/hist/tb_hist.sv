// History unit testbench top

module tb_hist
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // s0 update
    input logic                          i_s0_valid,
    input logic                          i_s0_tid,
    input logic [$bits(block_pred_t)-1:0] i_s0_pred,

    // s2 override
    input logic                          i_override_valid,
    input logic                          i_override_tid,
    input logic [ $bits(hist_ckpt_t)-1:0] i_override_ckpt,
    input logic [$bits(block_pred_t)-1:0] i_override_pred,

    // Repairs
    input logic [$bits(repair_t)-1:0] i_repair_0,
    input logic [$bits(repair_t)-1:0] i_repair_1,

    // Current state
    output logic [$bits(hist_ckpt_t)-1:0] o_hist_0,
    output logic [$bits(hist_ckpt_t)-1:0] o_hist_1,

    // Struct widths for the C++ side
    output logic [15:0] o_width_pred,
    output logic [15:0] o_width_hist,
    output logic [15:0] o_width_repair
);

  repair_t    [NUM_THREADS-1:0] repair;
  hist_ckpt_t [NUM_THREADS-1:0] hist;

  assign repair[0] = repair_t'(i_repair_0);
  assign repair[1] = repair_t'(i_repair_1);
  assign o_hist_0 = hist[0];
  assign o_hist_1 = hist[1];

  assign o_width_pred = 16'($bits(block_pred_t));
  assign o_width_hist = 16'($bits(hist_ckpt_t));
  assign o_width_repair = 16'($bits(repair_t));

  chj_hist u_hist (
      .clk             (clk),
      .rst_n           (rst_n),
      .i_s0_valid      (i_s0_valid),
      .i_s0_tid        (tid_t'(i_s0_tid)),
      .i_s0_pred       (block_pred_t'(i_s0_pred)),
      .i_override_valid(i_override_valid),
      .i_override_tid  (tid_t'(i_override_tid)),
      .i_override_ckpt (hist_ckpt_t'(i_override_ckpt)),
      .i_override_pred (block_pred_t'(i_override_pred)),
      .i_repair        (repair),
      .o_hist          (hist)
  );

endmodule
