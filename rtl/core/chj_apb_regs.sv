// APB registers and event counters

module chj_apb_regs
  import chj_bpu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic       [  APB_ADDR_W-1:0] i_paddr,
    input  logic       [  APB_DATA_W-1:0] i_pwdata,
    input  logic       [APB_DATA_W/8-1:0] i_pstrb,
    output logic       [  APB_DATA_W-1:0] o_prdata,
    output logic                          o_pready,
    output logic                          o_pslverr,
    output ctrl_t                         o_ctrl,
    output logic                          o_mode_write,
    output logic                          o_flush_valid,
    output flush_sel_t                    o_flush_sel,
    output asid_t                         o_flush_asid,
    input  status_t                       i_status,
    input  err_t                          i_err,
    input  events_t    [ NUM_THREADS-1:0] i_events
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CTRL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h200;

  // Counter window: 64 words per thread, the first EVENTS of them implemented
  // The events end with ind_miss_wrong at index 39, so counters 40 to 63 read 0.
  localparam int COUNTER_W = 32;
  localparam int COUNTER_IDX_W = $clog2(COUNTERS_PER_THREAD);
  localparam int COUNTER_WINDOW_W = $clog2(NUM_THREADS * COUNTERS_PER_THREAD * 4);
  localparam int EVENT_INC_W = 2;

  // Reset values of the control fields
  localparam mode_e CTRL_MODE_RESET = MODE_SINGLE;
  localparam logic CTRL_PCE_EN_RESET = 1'b1;
  localparam logic CTRL_LOOKAHEAD_EN_RESET = 1'b1;
  localparam logic [CONF_W-1:0] CTRL_CONF_THRESHOLD_RESET = 2'd2;
  localparam logic [WAIT_LIMIT_W-1:0] CTRL_WAIT_LIMIT_RESET = 4'd4;

  logic                                                      access;
  logic                                                      first;
  logic                                                      write;
  logic                                                      read;
  logic                                                      aligned;
  logic                                                      sel_id;
  logic                                                      sel_ctrl;
  logic                                                      sel_status;
  logic                                                      sel_flush;
  logic                                                      sel_err;
  logic                                                      sel_cnt_ctrl;
  logic                                                      sel_counter;
  logic                                                      mapped;
  tid_t                                                      counter_tid;
  logic       [COUNTER_IDX_W-1:0]                            counter_idx;

  logic       [   APB_DATA_W-1:0]                            ctrl_word;
  // Bits 7:6 and bytes 2 and 3 of a control write hold no field.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   APB_DATA_W-1:0]                            ctrl_written;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [              1:0]                            mode_req_written;
  logic                                                      mode_req_bad;
  logic                                                      mode_change;
  logic                                                      ctrl_error;
  // Bits 15:6 of a flush write hold no field.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   APB_DATA_W-1:0]                            flush_written;
  /* verilator lint_on UNUSEDSIGNAL */
  flush_sel_t                                                flush_sel;
  asid_t                                                     flush_asid;
  logic                                                      flush_selective;
  logic                                                      flush_error;
  logic                                                      write_error;
  logic                                                      read_error;
  logic                                                      ctrl_write;
  logic                                                      err_write;
  logic                                                      cnt_ctrl_write;
  logic                                                      counter_clear;
  logic       [   APB_DATA_W-1:0]                            read_data;

  logic                                                      second_r;
  logic       [   APB_DATA_W-1:0]                            prdata_r;
  logic                                                      pslverr_r;
  ctrl_t                                                     ctrl_r;
  err_t                                                      err_r;
  logic                                                      freeze_r;
  logic       [  NUM_THREADS-1:0][EVENTS-1:0][COUNTER_W-1:0] counter_r;
  logic       [  NUM_THREADS-1:0][EVENTS-1:0][EVENT_INC_W-1:0] pending_r;
  logic       [  NUM_THREADS-1:0][EVENTS-1:0][  COUNTER_W-1:0] counter_sum;

  // Decide every access in its first access cycle
  // The cycle after a first cycle is the wait state's completion, whatever the bus shows then,
  // so an access cycle that follows it starts a new access.
  assign access = rst_n && i_psel && i_penable;
  assign first = access && !second_r;
  assign write = first && i_pwrite;
  assign read = first && !i_pwrite;
  assign aligned = i_paddr[1:0] == 2'b00;

  assign sel_id = i_paddr == ADDR_ID;
  assign sel_ctrl = i_paddr == ADDR_CTRL;
  assign sel_status = i_paddr == ADDR_STATUS;
  assign sel_flush = i_paddr == ADDR_FLUSH;
  assign sel_err = i_paddr == ADDR_ERR;
  assign sel_cnt_ctrl = i_paddr == ADDR_CNT_CTRL;
  assign sel_counter = aligned
      && i_paddr[APB_ADDR_W-1:COUNTER_WINDOW_W] == ADDR_CNT_BASE[APB_ADDR_W-1:COUNTER_WINDOW_W];
  assign counter_tid = i_paddr[COUNTER_WINDOW_W-1];
  assign counter_idx = i_paddr[COUNTER_WINDOW_W-2:2];
  assign mapped = sel_id || sel_ctrl || sel_status || sel_flush || sel_err || sel_cnt_ctrl
      || sel_counter;

  // Pack the control register
  always_comb begin
    ctrl_word = '0;
    ctrl_word[1:0] = ctrl_r.mode_req;
    ctrl_word[2] = ctrl_r.pce_en;
    ctrl_word[3] = ctrl_r.lookahead_en;
    ctrl_word[5:4] = ctrl_r.conf_threshold;
    ctrl_word[11:8] = ctrl_r.wait_limit;
  end

  // Merge the strobed bytes of a control write
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      ctrl_written[8*b+:8] = i_pstrb[b] ? i_pwdata[8*b+:8] : ctrl_word[8*b+:8];
    end
  end

  // Check a control write
  // A write that leaves mode_req unchanged is not a mode write, so it is taken
  // while a mode change or a flush-all runs.
  assign mode_req_written = ctrl_written[1:0];
  assign mode_req_bad = mode_req_written == 2'd3;
  assign mode_change = mode_req_written != ctrl_r.mode_req;
  assign ctrl_error = mode_req_bad || (mode_change && i_status.quiesce);

  // Decode a flush write with its unstrobed bytes as zero
  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      flush_written[8*b+:8] = i_pstrb[b] ? i_pwdata[8*b+:8] : 8'h00;
    end
  end

  assign flush_sel.kind = flush_kind_e'(flush_written[2:0]);
  assign flush_sel.tid = flush_written[3];
  assign flush_sel.priv = flush_written[5:4];
  assign flush_sel.cid = '0;
  assign flush_asid = flush_written[31:16];

  // Check a flush write on the state of its first access cycle
  assign flush_selective = flush_sel.kind == FLUSH_THREAD || flush_sel.kind == FLUSH_THREAD_PRIV
      || flush_sel.kind == FLUSH_THREAD_ASID;
  assign flush_error = !(flush_sel.kind == FLUSH_ALL || flush_selective) || i_status.quiesce
      || (flush_selective && (!i_status.init_done
      || (i_status.mode == MODE_SINGLE && flush_sel.tid != '0)
      || i_status.thread_walk[flush_sel.tid]))
      || (flush_sel.kind == FLUSH_THREAD_PRIV && flush_sel.priv == 2'd2);

  // Classify errors
  assign write_error = !mapped || sel_id || sel_status || sel_counter || (sel_flush && flush_error)
      || (sel_ctrl && ctrl_error);
  assign read_error = !mapped;

  assign ctrl_write = write && sel_ctrl && !ctrl_error;
  assign err_write = write && sel_err && i_pstrb[0];
  assign cnt_ctrl_write = write && sel_cnt_ctrl && i_pstrb[0];
  assign counter_clear = cnt_ctrl_write && i_pwdata[1];

  // Select the read data
  always_comb begin
    read_data = '0;
    if (sel_id) begin
      read_data = BPU_ID;
    end
    if (sel_ctrl) begin
      read_data = ctrl_word;
    end
    if (sel_status) begin
      read_data[1:0] = i_status.mode;
      read_data[2]   = i_status.quiesce;
      read_data[3]   = i_status.walk_busy;
      read_data[4]   = i_status.init_done;
      read_data[5]   = i_status.mode_pending;
      read_data[6]   = i_status.flush_busy;
      read_data[9:8] = i_status.thread_walk;
    end
    if (sel_err) begin
      read_data[0] = err_r.redirect_range;
      read_data[1] = err_r.retire_range;
      read_data[2] = err_r.retire_order;
      read_data[3] = err_r.update_drop;
      read_data[4] = err_r.pcl_tag;
    end
    if (sel_cnt_ctrl) begin
      read_data[0] = freeze_r;
    end
    if (sel_counter && 32'(counter_idx) < EVENTS) begin
      read_data = counter_sum[counter_tid][counter_idx];
    end
  end

  // Complete every access from flops in its second cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      second_r  <= first;
      prdata_r  <= (read && !read_error) ? read_data : '0;
      pslverr_r <= (write && write_error) || (read && read_error);
    end
  end

  // Hold the outputs at 0 in a reset cycle that follows a first cycle
  assign o_pready  = rst_n && second_r;
  assign o_pslverr = rst_n && pslverr_r;
  assign o_prdata  = rst_n ? prdata_r : '0;

  // Control register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_r.mode_req <= CTRL_MODE_RESET;
      ctrl_r.pce_en <= CTRL_PCE_EN_RESET;
      ctrl_r.lookahead_en <= CTRL_LOOKAHEAD_EN_RESET;
      ctrl_r.conf_threshold <= CTRL_CONF_THRESHOLD_RESET;
      ctrl_r.wait_limit <= CTRL_WAIT_LIMIT_RESET;
    end else if (ctrl_write) begin
      ctrl_r.mode_req <= mode_e'(ctrl_written[1:0]);
      ctrl_r.pce_en <= ctrl_written[2];
      ctrl_r.lookahead_en <= ctrl_written[3];
      ctrl_r.conf_threshold <= ctrl_written[5:4];
      ctrl_r.wait_limit <= ctrl_written[11:8];
    end
  end

  assign o_ctrl = ctrl_r;

  // The mode change starts in the write cycle, and the target mode is read
  // from o_ctrl, which holds it from the next cycle until the change ends.
  assign o_mode_write = ctrl_write && mode_change;

  // Pass an accepted flush command on in its first access cycle
  assign o_flush_valid = write && sel_flush && !flush_error;
  assign o_flush_sel = flush_sel;
  assign o_flush_asid = flush_asid;

  // Sticky error flags
  // A flag raised in the cycle of its clear stays set, so no error is lost.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_r <= '0;
    end else begin
      err_r.redirect_range <= i_err.redirect_range
          || (err_r.redirect_range && !(err_write && i_pwdata[0]));
      err_r.retire_range <= i_err.retire_range
          || (err_r.retire_range && !(err_write && i_pwdata[1]));
      err_r.retire_order <= i_err.retire_order
          || (err_r.retire_order && !(err_write && i_pwdata[2]));
      err_r.update_drop <= i_err.update_drop || (err_r.update_drop && !(err_write && i_pwdata[3]));
      err_r.pcl_tag <= i_err.pcl_tag || (err_r.pcl_tag && !(err_write && i_pwdata[4]));
    end
  end

  // Counter control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_r <= 1'b0;
    end else if (cnt_ctrl_write) begin
      freeze_r <= i_pwdata[0];
    end
  end

  // Register the event increments
  // The events come late in their cycle, so they wait one cycle before the adders. A frozen
  // cycle and a clear both leave no pending increment.
  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      pending_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int i = 0; i < EVENTS; i++) begin
          pending_r[t][i] <= freeze_r ? '0 : i_events[t][EVENT_INC_W*i+:EVENT_INC_W];
        end
      end
    end
  end

  // Add the pending increments
  // A read returns the sum, so an event is visible to a read in the next cycle.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < EVENTS; i++) begin
        counter_sum[t][i] = counter_r[t][i] + COUNTER_W'(pending_r[t][i]);
      end
    end
  end

  // Event counters
  // A clear wins over the increments of its own cycle and of the cycle before.
  always_ff @(posedge clk) begin
    if (!rst_n || counter_clear) begin
      counter_r <= '0;
    end else begin
      counter_r <= counter_sum;
    end
  end

  // Assertions
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) first |=> o_pready);
  a_ready_only_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) o_pready |-> $past(first));
  a_not_ready_in_first :
  assert property (@(posedge clk) !(first && o_pready));
  a_no_response_in_reset :
  assert property (@(posedge clk) rst_n || (!o_pready && !o_pslverr && o_prdata == '0
      && !o_mode_write && !o_flush_valid));
  a_response_only_when_ready :
  assert property (@(posedge clk) o_pready || (!o_pslverr && o_prdata == '0));
  a_write_only_in_first :
  assert property (@(posedge clk) !(ctrl_write || err_write || cnt_ctrl_write || o_flush_valid)
      || first);
  a_mode_req_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_r.mode_req inside {MODE_SINGLE, MODE_SHARED, MODE_PART});
  a_flush_not_in_quiesce :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_flush_valid && i_status.quiesce));
  a_flush_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !o_flush_valid || o_flush_sel.kind inside {FLUSH_ALL, FLUSH_THREAD, FLUSH_THREAD_PRIV,
      FLUSH_THREAD_ASID});
  a_flush_selective_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_flush_valid && flush_selective) || (i_status.init_done
      && !i_status.thread_walk[o_flush_sel.tid]
      && (i_status.mode != MODE_SINGLE || o_flush_sel.tid == '0)));
  a_one_command_per_access :
  assert property (@(posedge clk) !(o_flush_valid && o_mode_write));

`ifndef SYNTHESIS
  a_hold_in_reset :
  assert property (@(posedge clk) !rst_n |=> ctrl_r.mode_req == CTRL_MODE_RESET
      && ctrl_r.pce_en == CTRL_PCE_EN_RESET && ctrl_r.lookahead_en == CTRL_LOOKAHEAD_EN_RESET
      && ctrl_r.conf_threshold == CTRL_CONF_THRESHOLD_RESET
      && ctrl_r.wait_limit == CTRL_WAIT_LIMIT_RESET && err_r == '0 && !freeze_r
      && counter_r == '0 && pending_r == '0);
  a_flush_refused_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) write && sel_flush |=> o_pslverr == !$past(
      o_flush_valid
  ));
  a_mode_req_held_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) i_status.mode_pending && !$past(
      o_mode_write
  ) |-> $stable(
      ctrl_r.mode_req
  ));
`endif

endmodule
