// Pre-computation engine

module chj_pce
  import chj_bpu_pkg::*;
  import chj_pce_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  mode_e                                                i_mode,
    // Only some control, redirect and walk fields matter to the engine.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                                                i_ctrl,
    input  redirect_t                                            i_redirect_pd,
    input  redirect_t                                            i_redirect_ex,
    input  walk_t                                                i_walk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tid_t                                                 i_cycle_tid,
    input  logic          [NUM_THREADS-1:0]                      i_walk_hold,
    input  flop_clear_t   [NUM_THREADS-1:0]                      i_flop_clear,
    input  fsn_t          [NUM_THREADS-1:0]                      i_tail_fsn,
    input  launch_rec_t   [SNOOP_LANES-1:0]                      i_launch,
    output dep_rd_req_t                                          o_rd_req,
    input  logic                                                 i_rd_grant,
    input  dep_link_t     [   DEP_WAYS-1:0]                      i_rd_set,
    input  dep_link_t     [SNOOP_LANES-1:0][       DEP_WAYS-1:0] i_launch_links,
    input  asid_t         [NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] i_asid_map,
    output logic                                                 o_pcl_req_valid,
    input  logic                                                 i_pcl_req_ready,
    output pcl_req_t                                             o_pcl_req,
    input  pcl_rsp_t                                             i_pcl_rsp,
    output pce_complete_t                                        o_complete,
    output chain_info_t   [     CHAINS-1:0]                      o_chain_info,
    output logic          [     CHAINS-1:0]                      o_chain_end,
    input  logic          [NUM_THREADS-1:0]                      i_scrub_valid,
    input  logic          [NUM_THREADS-1:0][                1:0] i_scrub_quarter,
    output logic                                                 o_idle,
    output err_t                                                 o_err,
    output events_t       [NUM_THREADS-1:0]                      o_events
);

  typedef struct packed {
    logic        valid;
    logic        ok;
    pcl_tag_t    tag;
    pcl_status_e status;
    xlen_t       data;
  } rsp_reg_t;

  chain_t      [        CHAINS-1:0]               chain_r;
  chain_t      [        CHAINS-1:0]               chain_nxt;
  rsp_reg_t                                       rsp_r;
  rsp_reg_t                                       rsp_nxt;

  // Launch stage
  launch_rec_t [   SNOOP_LANES-1:0]               p2;
  logic        [   SNOOP_LANES-1:0]               p2_conf_ok;
  logic        [   SNOOP_LANES-1:0][STRIDE_W-1:0] p2_stride;
  logic        [   SNOOP_LANES-1:0]               p2_dropped;
  logic        [   SNOOP_LANES-1:0]               p2_update;
  logic        [        CHAINS-1:0]               launch_we;
  chain_t      [        CHAINS-1:0]               launch_chain;

  // Redirects of this cycle
  redir_pos_t  [               1:0]               redir;

  // Aborts, response, generators, completion, read port
  logic        [        CHAINS-1:0]               abort_hit;
  chain_idx_t                                     rsp_idx;
  tid_t                                           rsp_tid;
  logic                                           rsp_aborted;
  logic                                           rsp_next_known;
  logic                                           rsp_next_found;
  dep_kind_e                                      rsp_next_kind;
  logic        [   CHAIN_CNT_W-1:0]               rsp_loads;
  logic                                           rsp_drop;
  logic                                           rsp_live;
  logic                                           rsp_data;
  logic                                           rsp_no_trans;
  logic                                           rsp_complete;
  logic                                           rsp_step;
  logic        [PCE_CANDIDATES-1:0]               gen_grant;
  pcl_cnt_t    [   NUM_THREADS-1:0]               queue_cnt;
  logic        [        CHAINS-1:0]               comp_waiting;
  logic                                           comp_any;
  chain_idx_t                                     comp_lowest;
  logic        [        CHAINS-1:0]               comp_onehot;
  logic                                           comp_sel;
  chain_idx_t                                     comp_idx;
  pc_t                                            comp_target;
  logic        [        CHAINS-1:0]               rd_waiting;
  logic                                           rd_any;
  chain_idx_t                                     rd_idx;
  chain_idx_t                                     rd_idx_r;
  // The read port needs only the index of the chosen chain.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [        CHAINS-1:0]               rd_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  next_link_t                                     rd_choice;
  logic                                           transfer;
  chain_idx_t                                     transfer_idx;
  logic        [        CHAINS-1:0]               chain_freed;
  logic        [        CHAINS-1:0]               chain_ended;
  logic        [        CHAINS-1:0]               chain_done;
  logic        [        CHAINS-1:0]               withdraw;
  pce_count_t  [   NUM_THREADS-1:0]               count_launched;
  pce_count_t  [   NUM_THREADS-1:0]               count_dropped;
  pce_count_t  [   NUM_THREADS-1:0]               count_aborted;
  mode_e                                          mode_r;
  logic                                           part;
  tid_t                                           cycle_tid_r;
  logic        [        CHAINS-1:0]               chain_owner;
  logic        [        CHAINS-1:0]               chain_own_cycle;
  logic        [        CHAINS-1:0]               chain_valid;
  logic                                           rsp_owner;
  logic                                           rsp_complete_now;
  logic        [        CHAINS-1:0]               chain_target_ok;
  logic                                           rsp_target_ok;
  logic                                           comp_target_ok;

  // Keep a copy of the mode
  // The mode changes only at the end of a clean walk, and the engine is idle from the drain cycle
  // until after the first cycle of the new mode, so the copy one cycle late decides the same. The
  // copy keeps the late mode input away from the chain table and the request queues.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_r <= MODE_SINGLE;
    end else begin
      mode_r <= i_mode;
    end
  end

  // Find the chains that own this cycle
  // In partitioned mode the shared read port, the address generators, the completion port and
  // the request port serve only the thread that owns the cycle. In the other modes every chain
  // owns every cycle.
  assign part = mode_r == MODE_PART;

  // Keep an own copy of the cycle parity
  // The parity is a register that resets to 0 and toggles in every cycle. Its copy here keeps the
  // ownership decisions from the port, whose fanout over the chains would otherwise start late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_tid_r <= '0;
    end else begin
      cycle_tid_r <= cycle_tid_r + tid_t'(1);
    end
  end

  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_own_cycle[i] = chain_r[i].tid == cycle_tid_r;
      chain_owner[i] = !part || chain_own_cycle[i];
      chain_valid[i] = chain_r[i].valid;
    end
  end

  // Prepare the accepted redirects of this cycle
  // Only the position, kind and context change of a redirect matter here.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    redirect_t redirect;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int r = 0; r < 2; r++) begin
      redirect = r == 0 ? i_redirect_pd : i_redirect_ex;
      redir[r].valid = redirect.valid;
      redir[r].tid = redirect.tid;
      redir[r].all = redirect.kind == REDIR_START || redirect.ctx_change;
      redir[r].replay = redirect.kind == REDIR_REPLAY;
      redir[r].slot = redirect.slot;
      redir[r].fsn = redirect.fsn;
      redir[r].hi_next = fsn_hi_next(redirect.fsn);
      redir[r].span = fsn_span(redirect.fsn, i_tail_fsn[redirect.tid]);
    end
  end

  // Stride table and the launch stage registers
  chj_pce_stride u_stride (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_mode      (mode_r),
      .i_launch    (i_launch),
      .i_clear     (i_walk.active && i_walk.clean && i_walk.row == '0),
      .i_flop_clear(i_flop_clear),
      .i_update    (p2_update),
      .o_p2        (p2),
      .o_conf_ok   (p2_conf_ok),
      .o_stride    (p2_stride)
  );

  // Check the snoops of the launch cycle against the redirects
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_dropped[lane] = position_dropped(redir, p2[lane].tid, p2[lane].fsn, pc_slot(p2[lane].pc));
    end
  end

  // Launch candidates into free entries
  chj_pce_launch u_launch (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_part        (part),
      .i_pce_en      (i_ctrl.pce_en),
      .i_lookahead_en(i_ctrl.lookahead_en),
      .i_walk_hold   (i_walk_hold),
      .i_p2          (p2),
      .i_p2_links    (i_launch_links),
      .i_p2_dropped  (p2_dropped),
      .i_conf_ok     (p2_conf_ok),
      .i_stride      (p2_stride),
      .i_chain_valid (chain_valid),
      .i_asid_map    (i_asid_map),
      .o_update      (p2_update),
      .o_launch_we   (launch_we),
      .o_launch_chain(launch_chain),
      .o_launched    (count_launched),
      .o_dropped     (count_dropped)
  );

  // Find the aborted chains
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      abort_hit[i] = chain_r[i].valid && !chain_r[i].aborted &&
          (i_walk_hold[chain_r[i].tid] ||
           position_dropped(redir, chain_r[i].tid, chain_r[i].ofsn, pc_slot(chain_r[i].opc)) ||
          (i_scrub_valid[chain_r[i].tid] &&
           chain_r[i].ofsn[FSN_W-1:FSN_W-2] == i_scrub_quarter[chain_r[i].tid]));
    end
  end

  // Decode the response registered in the previous cycle
  assign rsp_idx = rsp_r.tag[CHAIN_IDX_W-1:0];
  assign rsp_tid = chain_r[rsp_idx].tid;
  assign rsp_aborted = chain_r[rsp_idx].aborted;
  assign rsp_next_known = chain_r[rsp_idx].next_known;
  assign rsp_next_found = chain_r[rsp_idx].next.found;
  assign rsp_next_kind = chain_r[rsp_idx].next.kind;
  assign rsp_loads = chain_r[rsp_idx].loads;
  assign rsp_drop = rsp_r.valid && !rsp_r.ok;
  assign rsp_live = rsp_r.valid && rsp_r.ok && !rsp_aborted;
  assign rsp_no_trans = rsp_live && rsp_r.status == PCL_NO_TRANS;
  assign rsp_data = rsp_live && rsp_r.status == PCL_DATA;
  assign rsp_complete = rsp_data && rsp_next_known && rsp_next_found && rsp_next_kind == DEP_L2J;
  assign rsp_step = rsp_data && rsp_next_known && rsp_next_found
      && rsp_next_kind == DEP_L2L && rsp_loads < CHAIN_CNT_W'(CHAIN_LOADS);

  // A load-to-jalr response of the other thread's cycle waits to complete
  assign rsp_owner = !part || chain_own_cycle[rsp_idx];
  assign rsp_complete_now = rsp_complete && rsp_owner;

  // Address generators, request queues and the port
  chj_pce_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_part         (part),
      .i_cycle_tid    (cycle_tid_r),
      .i_walk_hold    (i_walk_hold),
      .i_chain        (chain_r),
      .i_abort_hit    (abort_hit),
      .i_withdraw     (withdraw),
      .i_rsp_step     (rsp_step),
      .i_rsp_idx      (rsp_idx),
      .i_rsp_data     (rsp_r.data),
      .o_gen_grant    (gen_grant),
      .o_queue_cnt    (queue_cnt),
      .o_transfer     (transfer),
      .o_transfer_idx (transfer_idx),
      .o_pcl_req_valid(o_pcl_req_valid),
      .i_pcl_req_ready(i_pcl_req_ready),
      .o_pcl_req      (o_pcl_req)
  );

  // Choose the completion of the cycle
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      comp_waiting[i] = chain_r[i].valid && !chain_r[i].aborted && chain_r[i].state == ST_DONE
          && chain_owner[i];
    end
  end

  chj_prio_enc #(
      .WIDTH(CHAINS)
  ) u_comp_enc (
      .i_request(comp_waiting),
      .o_valid  (comp_any),
      .o_index  (comp_lowest),
      .o_onehot (comp_onehot)
  );

  always_comb begin
    if (rsp_complete_now) begin
      comp_sel = 1'b1;
      comp_idx = rsp_idx;
    end else begin
      comp_sel = comp_any;
      comp_idx = comp_lowest;
    end
    comp_target = rsp_complete_now ? rsp_r.data[PC_W:1] : chain_r[comp_idx].value[PC_W:1];
    comp_target_ok = rsp_complete_now ? rsp_target_ok : (comp_onehot & chain_target_ok) != '0;
  end

  // Check every target that can complete before the choice
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_target_ok[i] = pce_target_ok(chain_r[i].value);
    end
    rsp_target_ok = pce_target_ok(rsp_r.data);
  end

  always_comb begin
    o_complete = '0;
    o_complete.valid = comp_sel && !abort_hit[comp_idx] && comp_target_ok;
    o_complete.jalr_hash = chain_r[comp_idx].next.chash;
    o_complete.ctx = chain_r[comp_idx].ctx;
    o_complete.lookahead = chain_r[comp_idx].lookahead;
    o_complete.result.valid = 1'b1;
    o_complete.result.target = comp_target;
    o_complete.result.opc = chain_r[comp_idx].opc;
    o_complete.result.ofsn = chain_r[comp_idx].ofsn;
  end

  // Give the shared read port to the lowest chain that needs a link read
  // An urgent learning queue takes the port first, and the chain then asks again.
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      rd_waiting[i] = chain_r[i].valid && !chain_r[i].aborted && chain_r[i].need_read
          && chain_owner[i];
    end
  end

  chj_prio_enc #(
      .WIDTH(CHAINS)
  ) u_read_enc (
      .i_request(rd_waiting),
      .o_valid  (rd_any),
      .o_index  (rd_idx),
      .o_onehot (rd_onehot)
  );

  always_comb begin
    o_rd_req.valid = rd_any;
    o_rd_req.chash = chain_r[rd_idx].read_hash;
  end

  // The set arrives in the cycle after the grant, for the chain granted then
  always_ff @(posedge clk) begin
    rd_idx_r <= rd_idx;
  end

  always_comb begin
    rd_choice = choose_link(
      i_rd_set,
      chain_r[rd_idx_r].ctx,
      dep_tag(
        chain_r[rd_idx_r].read_hash
      ),
      chain_r[rd_idx_r].ohash,
      chain_r[rd_idx_r].lookahead
    );
  end

  // Next state of every chain
  always_comb begin
    chain_t chain;
    logic   holds_value;
    logic   granted;
    logic   read_grant;
    logic   read_now;

    chain_nxt = chain_r;
    chain_freed = '0;
    chain_ended = '0;
    chain_done = '0;
    withdraw = '0;

    for (int i = 0; i < CHAINS; i++) begin
      chain = chain_r[i];
      granted = gen_grant[i+1] || (gen_grant[0] && rsp_idx == chain_idx_t'(i));
      read_grant = rd_any && i_rd_grant && rd_idx == chain_idx_t'(i);
      read_now = chain_r[i].reading && !chain_r[i].aborted && rd_idx_r == chain_idx_t'(i);
      holds_value = 1'b0;

      // Start the link read, whose set arrives in the next cycle
      if (read_grant) begin
        chain.need_read = 1'b0;
        chain.reading   = 1'b1;
      end

      // Apply the link read granted in the previous cycle
      if (read_now) begin
        chain.reading = 1'b0;
        chain.next_known = 1'b1;
        chain.next = rd_choice;
        if (!chain_r[i].lookahead && rd_choice.found && rd_choice.chash == chain_r[i].ohash) begin
          chain.lookahead = 1'b1;
        end
      end

      // Advance the state
      unique case (chain_r[i].state)
        ST_LOAD: begin
          if (granted) begin
            chain.state = ST_QUEUED;
            chain.loads = chain.loads + 1'b1;
            if (chain_r[i].advance) begin
              chain.advance = 1'b0;
              chain.need_read = 1'b1;
              chain.read_hash = chain_r[i].next.chash;
              chain.next_known = 1'b0;
            end
          end
        end
        ST_QUEUED: begin
          if (transfer && transfer_idx == chain_idx_t'(i)) begin
            chain.state = ST_OUT;
          end
        end
        ST_OUT: begin
          if (i_pcl_rsp.valid && rsp_nxt.ok && rsp_nxt.tag[CHAIN_IDX_W-1:0] == chain_idx_t'(i)) begin
            chain.state = ST_RSP;
          end
        end
        ST_RSP: begin
          chain.value = rsp_r.data;
          if (chain_r[i].aborted) begin
            chain_freed[i] = 1'b1;
          end else if (rsp_r.status == PCL_NO_TRANS) begin
            chain_ended[i] = 1'b1;
          end else if (!chain_r[i].next_known) begin
            chain.state = ST_LINK;
            holds_value = 1'b1;
          end else if (rsp_complete_now) begin
            chain_done[i] = 1'b1;
          end else if (rsp_complete) begin
            chain.state = ST_DONE;
          end else if (rsp_step) begin
            if (granted) begin
              chain.state = ST_QUEUED;
              chain.loads = chain.loads + 1'b1;
              chain.need_read = 1'b1;
              chain.read_hash = chain_r[i].next.chash;
              chain.next_known = 1'b0;
            end else begin
              chain.state   = ST_LOAD;
              chain.offset  = offset_to_stride(chain_r[i].next.offset);
              chain.advance = 1'b1;
            end
          end else begin
            chain_ended[i] = 1'b1;
          end
        end
        ST_LINK: begin
          holds_value = 1'b1;
        end
        ST_DONE: begin
          if (comp_sel && comp_idx == chain_idx_t'(i)) begin
            chain_done[i] = 1'b1;
          end
        end
      endcase

      // Decide a chain that waited with its value for the link read
      if (holds_value && read_now) begin
        if (!rd_choice.found) begin
          chain_ended[i] = 1'b1;
        end else if (rd_choice.kind == DEP_L2J) begin
          chain.state = ST_DONE;
        end else if (chain_r[i].loads == CHAIN_CNT_W'(CHAIN_LOADS)) begin
          chain_ended[i] = 1'b1;
        end else begin
          chain.state   = ST_LOAD;
          chain.offset  = offset_to_stride(rd_choice.offset);
          chain.advance = 1'b1;
        end
      end

      // Apply an abort of this cycle
      // A chain whose load is outstanding, or whose request is transferred in this cycle,
      // keeps its entry and tag until the response.
      if (abort_hit[i]) begin
        if (chain_r[i].state == ST_OUT
            || (chain_r[i].state == ST_QUEUED && transfer && transfer_idx == chain_idx_t'(i))) begin
          chain.aborted   = 1'b1;
          chain.need_read = 1'b0;
          chain.reading   = 1'b0;
        end else begin
          chain_freed[i] = 1'b1;
          withdraw[i] = chain_r[i].state == ST_QUEUED;
        end
      end

      if (chain_ended[i] || chain_done[i]) begin
        chain_freed[i] = 1'b1;
      end
      if (chain_freed[i]) begin
        chain = '0;
      end

      // Write a launched chain into a free entry
      if (launch_we[i]) begin
        chain = launch_chain[i];
      end

      chain_nxt[i] = chain;
    end
  end

  // Count the aborted chains of each thread
  always_comb begin
    logic [CHAINS-1:0] aborted;
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int i = 0; i < CHAINS; i++) begin
        aborted[i] = abort_hit[i] && chain_r[i].tid == tid_t'(t);
      end
      count_aborted[t] = count_chains(aborted);
    end
  end

  // Register the response and check its tag against the start of the cycle
  always_comb begin
    chain_idx_t idx;
    idx = i_pcl_rsp.tag[CHAIN_IDX_W-1:0];
    rsp_nxt.valid = i_pcl_rsp.valid;
    rsp_nxt.ok = i_pcl_rsp.valid && !i_pcl_rsp.tag[PCL_TAG_W-1] && chain_r[idx].valid
        && chain_r[idx].state == ST_OUT;
    rsp_nxt.tag = i_pcl_rsp.tag;
    rsp_nxt.status = i_pcl_rsp.status;
    rsp_nxt.data = i_pcl_rsp.data;
  end

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_r <= '0;
      rsp_r   <= '0;
    end else begin
      chain_r <= chain_nxt;
      rsp_r   <= rsp_nxt;
    end
  end

  // Outputs
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      o_chain_info[i].valid = chain_r[i].valid && !chain_r[i].aborted;
      o_chain_info[i].tid = chain_r[i].tid;
      o_chain_info[i].ctx = chain_r[i].ctx;
      o_chain_info[i].opc = chain_r[i].opc;
      o_chain_info[i].ofsn = chain_r[i].ofsn;
      o_chain_info[i].lookahead = chain_r[i].lookahead;
    end
  end

  assign o_chain_end = chain_ended | chain_done | abort_hit;

  always_comb begin
    logic idle;
    idle = queue_cnt[0] == '0 && queue_cnt[1] == '0;
    for (int i = 0; i < CHAINS; i++) begin
      idle = idle && !chain_r[i].valid;
    end
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      idle = idle && !p2[lane].valid;
    end
    o_idle = idle;
  end

  always_comb begin
    o_err = '0;
    o_err.pcl_tag = rsp_drop;
  end

  // Events of this cycle
  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].chain_launched = event_increment(count_launched[t]);
      o_events[t].chain_aborted  = event_increment(count_aborted[t]);
      o_events[t].launch_dropped = event_increment(count_dropped[t]);
    end
    if (o_complete.valid) begin
      o_events[chain_r[comp_idx].tid].chain_completed = 2'd1;
    end
    if (rsp_no_trans && !abort_hit[rsp_idx]) begin
      o_events[rsp_tid].chain_no_trans = 2'd1;
    end
    // A dropped response counts on thread 0, or on the thread of tag bit 2 in partitioned mode
    // The mode input is read here, because a stray response can be handled in the first cycle
    // of a new mode, when the copy still holds the old one.
    o_events[i_mode==MODE_PART?rsp_r.tag[CHAIN_IDX_W-1] : tid_t'(0)].pcl_rsp_dropped = {
      1'b0, rsp_drop
    };
  end

  // Invariant helpers
  logic [CHAINS-1:0] chain_rsp;
  logic [CHAINS-1:0] chain_bad_abort;
  logic [CHAINS-1:0] chain_bad_read;
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_rsp[i] = chain_r[i].valid && chain_r[i].state == ST_RSP;
      chain_bad_abort[i] = chain_r[i].valid && chain_r[i].aborted
          && !(chain_r[i].state inside {ST_OUT, ST_RSP});
      chain_bad_read[i] = chain_r[i].valid && !chain_r[i].aborted && !chain_r[i].next_known
          && !chain_r[i].reading
          && !chain_r[i].need_read;
    end
  end

  // Partitioned and walk hold checks
  logic                   chain_quarter_ok;
  logic [     CHAINS-1:0] held_live;
  logic [NUM_THREADS-1:0] hold_past_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_past_r <= '0;
    end else begin
      hold_past_r <= i_walk_hold;
    end
  end

  always_comb begin
    chain_quarter_ok = 1'b1;
    for (int i = 0; i < CHAINS; i++) begin
      chain_quarter_ok = chain_quarter_ok && (!chain_r[i].valid || chain_r[i].tid == entry_tid(i));
      held_live[i] = chain_r[i].valid && hold_past_r[chain_r[i].tid] && !chain_r[i].aborted;
    end
  end

  // Assertions
  // verilog_format: off
  a_cycle_parity_copy :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_tid_r == i_cycle_tid);
  a_part_completion_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !part || ((chain_done & ~chain_owner) == '0
      && !(o_complete.valid && chain_r[comp_idx].tid != i_cycle_tid)));
  a_part_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(part && o_rd_req.valid) || chain_r[rd_idx].tid == i_cycle_tid);
  a_part_chain_quarter :
  assert property (@(posedge clk) disable iff (!rst_n) !part || chain_quarter_ok);
  a_held_chains_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) held_live == '0);
  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(chain_done) <= 1);
  a_response_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_rsp == ((rsp_r.valid && rsp_r.ok) ? CHAINS'(1) << rsp_idx : '0));
  a_aborted_waits_for_response :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad_abort == '0);
  a_unknown_link_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad_read == '0);
  a_mode_copy_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mode_r == i_mode || o_idle);
  a_idle_at_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && i_walk.clean && i_walk.row == '0 -> o_idle);
  for (genvar i = 0; i < CHAINS; i++) begin : g_state_check
    a_chain_state_listed :
    assert property (@(posedge clk) disable iff (!rst_n) chain_r[i].state <= ST_DONE);
  end
  // verilog_format: on

endmodule
