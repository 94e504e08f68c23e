// Correspondence unit testbench top

module tb_corr
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Common inputs
    input logic [                                1:0] i_mode,
    input logic [                  $bits(ctrl_t)-1:0] i_ctrl,
    input logic [              $bits(redirect_t)-1:0] i_redirect_pd,
    input logic [              $bits(redirect_t)-1:0] i_redirect_ex,
    input logic [              NUM_THREADS*FSN_W-1:0] i_head_fsn,
    input logic [              NUM_THREADS*FSN_W-1:0] i_tail_fsn,
    input logic [                  $bits(walk_t)-1:0] i_walk,
    input logic                                       i_cycle_tid,
    input logic [                    NUM_THREADS-1:0] i_walk_hold,
    input logic [NUM_THREADS*$bits(flop_clear_t)-1:0] i_flop_clear,

    // Prediction stages
    input  logic [ $bits(pce_s1_req_t)-1:0] i_s1_req,
    output logic [$bits(pce_s2_resp_t)-1:0] o_s2_resp,
    output logic [       2*$bits(pc_t)-1:0] o_s2_targets,
    input  logic [$bits(pce_s2_push_t)-1:0] i_s2_push,
    input  logic                            i_s2_wait,
    input  logic [ $bits(slot_grant_t)-1:0] i_grant,
    output logic [         NUM_THREADS-1:0] o_nowait,
    output logic [         NUM_THREADS-1:0] o_waiting,

    // Engine and training
    input  logic [             $bits(pce_complete_t)-1:0] i_complete,
    input  logic [        CHAINS*$bits(chain_info_t)-1:0] i_chain_info,
    input  logic [                            CHAINS-1:0] i_chain_end,
    input  logic [RETIRE_LANES*$bits(pbt_conf_upd_t)-1:0] i_conf_upd,
    output logic [                       NUM_THREADS-1:0] o_scrub_valid,
    output logic [                     2*NUM_THREADS-1:0] o_scrub_quarter,
    output logic [       NUM_THREADS*$bits(events_t)-1:0] o_events,

    // Struct widths for the C++ side
    output logic [15:0] o_width_redirect,
    output logic [15:0] o_width_walk,
    output logic [15:0] o_width_flop_clear,
    output logic [15:0] o_width_grant,
    output logic [15:0] o_width_s1,
    output logic [15:0] o_width_resp,
    output logic [15:0] o_width_push,
    output logic [15:0] o_width_complete,
    output logic [15:0] o_width_chain,
    output logic [15:0] o_width_conf,
    output logic [15:0] o_width_events
);

  fsn_t [NUM_THREADS-1:0] head_fsn;
  fsn_t [NUM_THREADS-1:0] tail_fsn;
  chain_info_t [CHAINS-1:0] chain_info;
  pbt_conf_upd_t [RETIRE_LANES-1:0] conf_upd;
  pce_s2_resp_t s2_resp;
  logic [NUM_THREADS-1:0][1:0] scrub_quarter;
  events_t [NUM_THREADS-1:0] events;
  flop_clear_t [NUM_THREADS-1:0] flop_clear;
  pc_t [1:0] s2_targets;

  assign head_fsn = i_head_fsn;
  assign tail_fsn = i_tail_fsn;
  assign chain_info = i_chain_info;
  assign conf_upd = i_conf_upd;
  assign o_s2_resp = s2_resp;
  assign o_scrub_quarter = scrub_quarter;
  assign o_events = events;
  assign flop_clear = i_flop_clear;
  assign o_s2_targets = s2_targets;

  assign o_width_redirect = 16'($bits(redirect_t));
  assign o_width_walk = 16'($bits(walk_t));
  assign o_width_flop_clear = 16'($bits(flop_clear_t));
  assign o_width_grant = 16'($bits(slot_grant_t));
  assign o_width_s1 = 16'($bits(pce_s1_req_t));
  assign o_width_resp = 16'($bits(pce_s2_resp_t));
  assign o_width_push = 16'($bits(pce_s2_push_t));
  assign o_width_complete = 16'($bits(pce_complete_t));
  assign o_width_chain = 16'($bits(chain_info_t));
  assign o_width_conf = 16'($bits(pbt_conf_upd_t));
  assign o_width_events = 16'($bits(events_t));

  chj_corr u_corr (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_mode         (mode_e'(i_mode)),
      .i_ctrl         (ctrl_t'(i_ctrl)),
      .i_redirect_pd  (redirect_t'(i_redirect_pd)),
      .i_redirect_ex  (redirect_t'(i_redirect_ex)),
      .i_head_fsn     (head_fsn),
      .i_tail_fsn     (tail_fsn),
      .i_walk         (walk_t'(i_walk)),
      .i_cycle_tid    (tid_t'(i_cycle_tid)),
      .i_walk_hold    (i_walk_hold),
      .i_flop_clear   (flop_clear),
      .i_s1_req       (pce_s1_req_t'(i_s1_req)),
      .o_s2_resp      (s2_resp),
      .o_s2_targets   (s2_targets),
      .i_s2_push      (pce_s2_push_t'(i_s2_push)),
      .i_s2_wait      (i_s2_wait),
      .i_grant        (slot_grant_t'(i_grant)),
      .o_nowait       (o_nowait),
      .o_waiting      (o_waiting),
      .i_complete     (pce_complete_t'(i_complete)),
      .i_chain_info   (chain_info),
      .i_chain_end    (i_chain_end),
      .i_conf_upd     (conf_upd),
      .o_scrub_valid  (o_scrub_valid),
      .o_scrub_quarter(scrub_quarter),
      .o_events       (events)
  );

endmodule
