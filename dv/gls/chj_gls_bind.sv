// Recorder bound to the isolation and mode control unit

// The port order of both concatenations is the declaration order of the unit,
// which the replay testbench follows.
bind chj_iso_ctrl chj_gls_record #(
    .UNIT ("chj_iso_ctrl"),
    .IN_W ($bits({rst_n, i_ctrl, i_mode_write, i_flush_valid, i_flush_sel, i_flush_asid,
                  i_ex_redirect, i_redirect_ex, i_ftq_empty, i_pipe_inflight, i_train_idle,
                  i_pcl_idle, i_fetch_stage_empty, i_grant})),
    .OUT_W($bits({o_mode, o_walk, o_pred_enable, o_walk_charge, o_walk_request, o_walk_hold,
                  o_queue_clear, o_flop_clear, o_cycle_tid, o_thread_ctx, o_asid_map, o_epoch,
                  o_ex_redirect_cid, o_ex_ctx_change, o_status}))
) u_gls_record (
    .clk   (clk),
    .i_bits({
      rst_n,
      i_ctrl,
      i_mode_write,
      i_flush_valid,
      i_flush_sel,
      i_flush_asid,
      i_ex_redirect,
      i_redirect_ex,
      i_ftq_empty,
      i_pipe_inflight,
      i_train_idle,
      i_pcl_idle,
      i_fetch_stage_empty,
      i_grant
    }),
    .o_bits({
      o_mode,
      o_walk,
      o_pred_enable,
      o_walk_charge,
      o_walk_request,
      o_walk_hold,
      o_queue_clear,
      o_flop_clear,
      o_cycle_tid,
      o_thread_ctx,
      o_asid_map,
      o_epoch,
      o_ex_redirect_cid,
      o_ex_ctx_change,
      o_status
    })
);
