// Pre-computation engine

module chj_pce
  import chj_bpu_pkg::*;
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
    input  fsn_t          [NUM_THREADS-1:0]                      i_head_fsn,
    input  fsn_t          [NUM_THREADS-1:0]                      i_tail_fsn,
    input  launch_rec_t   [SNOOP_LANES-1:0]                      i_launch,
    output dep_rd_req_t                                          o_rd_req,
    input  logic                                                 i_rd_grant,
    input  dep_link_t     [   DEP_WAYS-1:0]                      i_rd_set,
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

  localparam int CANDIDATES = CHAINS + 1;
  localparam int SLOTS = SNOOP_LANES * LAUNCH_PER_LANE;
  localparam int COUNT_W = 4;
  localparam int THREAD_CHAINS = CHAINS / NUM_THREADS;

  typedef enum logic [2:0] {
    ST_LOAD   = 3'd0,
    ST_QUEUED = 3'd1,
    ST_OUT    = 3'd2,
    ST_RSP    = 3'd3,
    ST_LINK   = 3'd4,
    ST_DONE   = 3'd5
  } chain_state_e;

  typedef enum logic [1:0] {
    CAND_L2J  = 2'd0,
    CAND_L2L  = 2'd1,
    CAND_LOOK = 2'd2
  } cand_kind_e;

  typedef struct packed {
    logic                    found;
    dep_kind_e               kind;
    dep_hash_t               chash;
    logic [DEP_OFFSET_W-1:0] offset;
  } next_link_t;

  typedef struct packed {
    logic                   valid;
    logic                   aborted;
    chain_state_e           state;
    logic                   need_read;
    dep_hash_t              read_hash;
    logic                   next_known;
    next_link_t             next;
    logic                   advance;
    xlen_t                  value;
    logic [STRIDE_W-1:0]    offset;
    logic [CHAIN_CNT_W-1:0] loads;
    tid_t                   tid;
    ctx_t                   ctx;
    pc_t                    opc;
    fsn_t                   ofsn;
    dep_hash_t              ohash;
    asid_t                  asid;
    logic                   lookahead;
  } chain_t;

  typedef struct packed {
    logic        valid;
    logic        ok;
    pcl_tag_t    tag;
    pcl_status_e status;
    xlen_t       data;
  } rsp_reg_t;

  typedef struct packed {
    logic       valid;
    cand_kind_e kind;
    next_link_t link;
  } cand_t;

  typedef logic [$clog2(PCL_QUEUE_DEPTH+1)-1:0] queue_cnt_t;

  chain_t      [         CHAINS-1:0]                         chain_r;
  chain_t      [         CHAINS-1:0]                         chain_nxt;
  rsp_reg_t                                                  rsp_r;
  rsp_reg_t                                                  rsp_nxt;
  pcl_req_t    [    NUM_THREADS-1:0][   PCL_QUEUE_DEPTH-1:0] queue_r;
  pcl_req_t    [    NUM_THREADS-1:0][   PCL_QUEUE_DEPTH-1:0] queue_nxt;
  queue_cnt_t  [    NUM_THREADS-1:0]                         queue_cnt_r;
  queue_cnt_t  [    NUM_THREADS-1:0]                         queue_cnt_nxt;
  // older_r[a][b]: entry a of thread 0 was pushed before entry b of thread 1
  logic        [PCL_QUEUE_DEPTH-1:0][   PCL_QUEUE_DEPTH-1:0] older_r;
  logic        [PCL_QUEUE_DEPTH-1:0][   PCL_QUEUE_DEPTH-1:0] older_nxt;
  logic                                                      pres_valid_r;
  logic                                                      pres_valid_nxt;
  pcl_req_t                                                  pres_r;
  pcl_req_t                                                  pres_nxt;

  // Launch stage
  launch_rec_t [    SNOOP_LANES-1:0]                         p2;
  logic        [    SNOOP_LANES-1:0]                         p2_conf_ok;
  logic        [    SNOOP_LANES-1:0][          STRIDE_W-1:0] p2_stride;
  logic        [    SNOOP_LANES-1:0]                         p2_live;
  logic        [    SNOOP_LANES-1:0]                         p2_update;
  logic        [    SNOOP_LANES-1:0][          DEP_WAYS-1:0] p2_conf_mask;
  next_link_t  [    SNOOP_LANES-1:0]                         p2_look_link;
  logic        [    SNOOP_LANES-1:0]                         p2_look;
  cand_t       [    SNOOP_LANES-1:0][   LAUNCH_PER_LANE-1:0] p2_cand;
  logic        [    SNOOP_LANES-1:0][                   2:0] p2_cand_count;
  chain_t      [          SLOTS-1:0]                         slot_chain;
  logic        [         CHAINS-1:0]                         launch_we;
  logic        [         CHAINS-1:0][     $clog2(SLOTS)-1:0] launch_slot;
  logic        [          SLOTS-1:0]                         slot_launched;

  // Redirects of this cycle
  fsn_t        [    NUM_THREADS-1:0]                         span;
  logic        [                1:0]                         redir_valid;
  tid_t        [                1:0]                         redir_tid;
  logic        [                1:0]                         redir_all;
  logic        [                1:0]                         redir_replay;
  slot_t       [                1:0]                         redir_slot;
  fsn_t        [                1:0]                         redir_offset;

  // Aborts, response, generators, completion, read port
  logic        [         CHAINS-1:0]                         abort_hit;
  chain_idx_t                                                rsp_idx;
  tid_t                                                      rsp_tid;
  logic                                                      rsp_aborted;
  logic                                                      rsp_next_known;
  logic                                                      rsp_next_found;
  dep_kind_e                                                 rsp_next_kind;
  logic        [   DEP_OFFSET_W-1:0]                         rsp_next_offset;
  logic        [    CHAIN_CNT_W-1:0]                         rsp_loads;
  logic                                                      rsp_drop;
  logic                                                      rsp_live;
  logic                                                      rsp_data;
  logic                                                      rsp_no_trans;
  logic                                                      rsp_complete;
  logic                                                      rsp_step;
  // The request names a doubleword, so the low three bits of the sum are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  xlen_t                                                     rsp_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  dword_addr_t                                               rsp_addr;
  xlen_t       [         CHAINS-1:0]                         chain_sum;
  logic        [     CANDIDATES-1:0]                         gen_want;
  logic        [     CANDIDATES-1:0]                         gen_grant;
  logic        [      ADDR_GENS-1:0]                         gen_valid;
  logic        [      ADDR_GENS-1:0][$clog2(CANDIDATES)-1:0] gen_cand;
  pcl_req_t    [      ADDR_GENS-1:0]                         gen_req;
  logic        [      ADDR_GENS-1:0]                         gen_push;
  logic                                                      comp_sel;
  chain_idx_t                                                comp_idx;
  xlen_t                                                     comp_value;
  logic                                                      rd_any;
  chain_idx_t                                                rd_idx;
  next_link_t                                                rd_choice;
  logic                                                      transfer;
  chain_idx_t                                                transfer_idx;
  logic        [         CHAINS-1:0]                         chain_freed;
  logic        [         CHAINS-1:0]                         chain_ended;
  logic        [         CHAINS-1:0]                         chain_done;
  logic        [         CHAINS-1:0]                         withdraw;
  logic        [    NUM_THREADS-1:0][           COUNT_W-1:0] count_launched;
  logic        [    NUM_THREADS-1:0][           COUNT_W-1:0] count_dropped;
  logic        [    NUM_THREADS-1:0][           COUNT_W-1:0] count_aborted;
  logic                                                      part;
  logic        [         CHAINS-1:0]                         chain_owner;
  logic                                                      rsp_owner;
  logic                                                      rsp_complete_now;
  tid_t                                                      pres_tid;

  // Thread of a chain entry in partitioned mode
  function automatic tid_t entry_tid(int entry);
    return tid_t'(entry / THREAD_CHAINS);
  endfunction

  // Sign-extend a link offset or a stride to an address
  function automatic xlen_t sext_offset(logic [DEP_OFFSET_W-1:0] offset);
    return {{(XLEN - DEP_OFFSET_W) {offset[DEP_OFFSET_W-1]}}, offset};
  endfunction

  function automatic xlen_t sext_stride(logic [STRIDE_W-1:0] stride);
    return {{(XLEN - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
  endfunction

  function automatic logic [STRIDE_W-1:0] offset_to_stride(logic [DEP_OFFSET_W-1:0] offset);
    return {{(STRIDE_W - DEP_OFFSET_W) {offset[DEP_OFFSET_W-1]}}, offset};
  endfunction

  function automatic logic [1:0] saturate(logic [COUNT_W-1:0] count);
    return count > COUNT_W'(3) ? 2'd3 : count[1:0];
  endfunction

  // Position (fsn, slot) of thread tid hit by an accepted redirect
  // A start or context change takes every position of its thread. A mispredict takes the
  // in-flight positions younger than (f, k), a replay those at or after (f, k).
  // Position of thread tid hit by an accepted redirect
  // A start or context change takes every position of its thread. A mispredict takes the
  // in-flight positions younger than (f, k), a replay those at or after (f, k). The offsets from
  // head are shared, so each position needs one subtraction.
  function automatic logic position_dropped(tid_t tid, fsn_t fsn, slot_t slot);
    fsn_t offset;
    logic hit;
    offset = fsn - i_head_fsn[tid];
    hit = 1'b0;
    for (int r = 0; r < 2; r++) begin
      if (redir_valid[r] && redir_tid[r] == tid) begin
        if (redir_all[r]) begin
          hit = 1'b1;
        end else if (offset < span[tid]) begin
          if (offset > redir_offset[r]
              || (offset == redir_offset[r] && (slot > redir_slot[r]
              || (redir_replay[r] && slot == redir_slot[r])))) begin
            hit = 1'b1;
          end
        end
      end
    end
    return hit;
  endfunction

  // Link choice over the set of consumer hash x
  function automatic next_link_t choose_link(dep_link_t [DEP_WAYS-1:0] set, ctx_t ctx,
                                             logic [DEP_TAG_W-1:0] ptag, dep_hash_t ohash,
                                             logic lookahead);
    next_link_t choice;
    logic [DEP_WAYS-1:0] usable;
    choice = '0;
    for (int way = 0; way < DEP_WAYS; way++) begin
      usable[way] = set[way].valid && set[way].ctx == ctx
          && set[way].ptag == ptag && set[way].conf >= CONF_W'(2)
          && !(lookahead && set[way].chash == ohash);
    end
    for (int way = DEP_WAYS - 1; way >= 0; way--) begin
      if (usable[way] && set[way].kind == DEP_L2L) begin
        choice = '{found: 1'b1, kind: DEP_L2L, chash: set[way].chash, offset: set[way].offset};
      end
    end
    for (int way = DEP_WAYS - 1; way >= 0; way--) begin
      if (usable[way] && set[way].kind == DEP_L2J) begin
        choice = '{found: 1'b1, kind: DEP_L2J, chash: set[way].chash, offset: set[way].offset};
      end
    end
    return choice;
  endfunction

  // Find the chains that own this cycle
  // In partitioned mode the shared read port, the address generators, the completion port and
  // the request port serve only the thread that owns the cycle. In the other modes every chain
  // owns every cycle.
  assign part = i_mode == MODE_PART;

  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_owner[i] = !part || chain_r[i].tid == i_cycle_tid;
    end
  end

  // Prepare the accepted redirects of this cycle
  // Only the position, kind and context change of a redirect matter here.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    redirect_t redirect;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int t = 0; t < NUM_THREADS; t++) begin
      span[t] = i_tail_fsn[t] - i_head_fsn[t];
    end
    for (int r = 0; r < 2; r++) begin
      redirect = r == 0 ? i_redirect_pd : i_redirect_ex;
      redir_valid[r] = redirect.valid;
      redir_tid[r] = redirect.tid;
      redir_all[r] = redirect.kind == REDIR_START || redirect.ctx_change;
      redir_replay[r] = redirect.kind == REDIR_REPLAY;
      redir_slot[r] = redirect.slot;
      redir_offset[r] = redirect.fsn - i_head_fsn[redirect.tid];
    end
  end

  // Stride table and the launch stage registers
  chj_pce_stride u_stride (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_mode      (i_mode),
      .i_launch    (i_launch),
      .i_clear     (i_walk.active && i_walk.clean && i_walk.row == '0),
      .i_flop_clear(i_flop_clear),
      .i_update    (p2_update),
      .o_p2        (p2),
      .o_conf_ok   (p2_conf_ok),
      .o_stride    (p2_stride)
  );

  // Check the snoops of the launch cycle
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_live[lane] = p2[lane].valid && i_ctrl.pce_en && !i_walk_hold[p2[lane].tid] &&
          !position_dropped(p2[lane].tid, p2[lane].fsn, pc_slot(p2[lane].pc));
      for (int way = 0; way < DEP_WAYS; way++) begin
        p2_conf_mask[lane][way] = p2[lane].links[way].valid
            && p2[lane].links[way].ctx == p2[lane].ctx
            && p2[lane].links[way].ptag == dep_tag(p2[lane].hash) &&
            p2[lane].links[way].conf >= CONF_W'(2);
      end
      p2_update[lane] = p2_live[lane] && p2_conf_mask[lane] != '0;
    end
  end

  // Build the launch candidates of each lane
  always_comb begin
    logic [2:0] listed;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_look_link[lane] =
          choose_link(p2[lane].links, p2[lane].ctx, dep_tag(p2[lane].hash), p2[lane].hash, 1'b1);
      p2_look[lane] = p2_update[lane] && i_ctrl.lookahead_en && p2_conf_ok[lane]
          && p2_look_link[lane].found;

      p2_cand[lane] = '0;
      listed = '0;
      for (int way = 0; way < DEP_WAYS; way++) begin
        if (p2_live[lane] && p2_conf_mask[lane][way]) begin
          if (listed < 3'(LAUNCH_PER_LANE)) begin
            p2_cand[lane][listed[0]].valid = 1'b1;
            p2_cand[lane][listed[0]].kind =
                p2[lane].links[way].kind == DEP_L2J ? CAND_L2J : CAND_L2L;
            p2_cand[lane][listed[0]].link = '{
                found: 1'b1,
                kind: p2[lane].links[way].kind,
                chash: p2[lane].links[way].chash,
                offset: p2[lane].links[way].offset
            };
          end
          listed = listed + 3'd1;
        end
      end
      if (p2_look[lane]) begin
        if (listed < 3'(LAUNCH_PER_LANE)) begin
          p2_cand[lane][listed[0]].valid = 1'b1;
          p2_cand[lane][listed[0]].kind  = CAND_LOOK;
          p2_cand[lane][listed[0]].link  = p2_look_link[lane];
        end
        listed = listed + 3'd1;
      end
      p2_cand_count[lane] = listed;
    end
  end

  // Build the chain that each launch slot writes
  always_comb begin
    int         lane;
    next_link_t link;
    for (int slot = 0; slot < SLOTS; slot++) begin
      lane = slot / LAUNCH_PER_LANE;
      link = p2_cand[lane][slot%LAUNCH_PER_LANE].link;
      slot_chain[slot] = '0;
      slot_chain[slot].valid = 1'b1;
      slot_chain[slot].tid = p2[lane].tid;
      slot_chain[slot].ctx = p2[lane].ctx;
      slot_chain[slot].opc = p2[lane].pc;
      slot_chain[slot].ofsn = p2[lane].fsn;
      slot_chain[slot].ohash = p2[lane].hash;
      slot_chain[slot].asid = i_asid_map[p2[lane].tid][p2[lane].ctx.cid];
      slot_chain[slot].value = p2[lane].value;
      slot_chain[slot].offset = offset_to_stride(link.offset);
      unique case (p2_cand[lane][slot%LAUNCH_PER_LANE].kind)
        CAND_L2J: begin
          slot_chain[slot].state = ST_DONE;
          slot_chain[slot].next_known = 1'b1;
          slot_chain[slot].next = link;
        end
        CAND_L2L: begin
          slot_chain[slot].state = ST_LOAD;
          slot_chain[slot].need_read = 1'b1;
          slot_chain[slot].read_hash = link.chash;
          slot_chain[slot].lookahead = link.chash == p2[lane].hash;
        end
        default: begin
          slot_chain[slot].state = ST_LOAD;
          slot_chain[slot].value = p2[lane].addr;
          slot_chain[slot].offset = p2_stride[lane];
          slot_chain[slot].next_known = 1'b1;
          slot_chain[slot].next = link;
          slot_chain[slot].lookahead = 1'b1;
        end
      endcase
    end
  end

  // Give the candidates the lowest entries free at the start of the cycle
  // In partitioned mode a thread takes only its own quarter of the entries.
  always_comb begin
    logic [CHAINS-1:0] taken;
    logic              placed;
    taken = '0;
    launch_we = '0;
    launch_slot = '0;
    slot_launched = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      placed = 1'b0;
      for (int entry = 0; entry < CHAINS; entry++) begin
        if (p2_cand[slot/LAUNCH_PER_LANE][slot%LAUNCH_PER_LANE].valid && !placed
            && !chain_r[entry].valid && !taken[entry]
            && (!part || entry_tid(
                entry
            ) == p2[slot/LAUNCH_PER_LANE].tid)) begin
          placed = 1'b1;
          taken[entry] = 1'b1;
          launch_we[entry] = 1'b1;
          launch_slot[entry] = ($clog2(SLOTS))'(slot);
        end
      end
      slot_launched[slot] = placed;
    end
  end

  // Count launches and dropped candidates
  always_comb begin
    logic [2:0] launched;
    count_launched = '0;
    count_dropped  = '0;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      launched = 3'(slot_launched[lane*LAUNCH_PER_LANE]) + 3'(slot_launched[lane*LAUNCH_PER_LANE+1]);
      count_launched[p2[lane].tid] = count_launched[p2[lane].tid] + COUNT_W'(launched);
      count_dropped[p2[lane].tid] = count_dropped[p2[lane].tid]
          + COUNT_W'(p2_cand_count[lane] - launched);
    end
  end

  // Find the aborted chains
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      abort_hit[i] = chain_r[i].valid && !chain_r[i].aborted &&
          (i_walk_hold[chain_r[i].tid] ||
           position_dropped(chain_r[i].tid, chain_r[i].ofsn, pc_slot(chain_r[i].opc)) ||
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
  assign rsp_next_offset = chain_r[rsp_idx].next.offset;
  assign rsp_loads = chain_r[rsp_idx].loads;
  assign rsp_drop = rsp_r.valid && !rsp_r.ok;
  assign rsp_live = rsp_r.valid && rsp_r.ok && !rsp_aborted;
  assign rsp_no_trans = rsp_live && rsp_r.status == PCL_NO_TRANS;
  assign rsp_data = rsp_live && rsp_r.status == PCL_DATA;
  assign rsp_complete = rsp_data && rsp_next_known && rsp_next_found && rsp_next_kind == DEP_L2J;
  assign rsp_step = rsp_data && rsp_next_known && rsp_next_found
      && rsp_next_kind == DEP_L2L && rsp_loads < CHAIN_CNT_W'(CHAIN_LOADS);

  // A load-to-jalr response of the other thread's cycle waits to complete
  assign rsp_owner = chain_owner[rsp_idx];
  assign rsp_complete_now = rsp_complete && rsp_owner;

  // Form every candidate address from flops
  // Each chain adds its own offset so that the 64-bit add runs in parallel with the grant
  // instead of behind it. The two generators then only select finished sums.
  assign rsp_sum = rsp_r.data + sext_offset(rsp_next_offset);
  assign rsp_addr = rsp_sum[XLEN-1:3];
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_sum[i] = chain_r[i].value + sext_stride(chain_r[i].offset);
    end
  end

  // Grant the address generators
  always_comb begin
    logic [NUM_THREADS-1:0][1:0] pushes;
    logic [            1:0]      used;
    tid_t                        tid;
    pushes = '0;
    used = '0;
    gen_want = '0;
    gen_grant = '0;
    gen_valid = '0;
    gen_cand = '0;
    gen_want[0] = rsp_step && rsp_owner;
    for (int i = 0; i < CHAINS; i++) begin
      gen_want[i+1] = chain_r[i].valid && !chain_r[i].aborted && chain_r[i].state == ST_LOAD
          && chain_owner[i];
    end
    for (int c = 0; c < CANDIDATES; c++) begin
      if (c == 0) begin
        tid = rsp_tid;
      end else begin
        tid = chain_r[c-1].tid;
      end
      if (gen_want[c] && used < 2'(ADDR_GENS)
          && 32'(pushes[tid]) + 32'(queue_cnt_r[tid]) < PCL_QUEUE_DEPTH) begin
        gen_grant[c] = 1'b1;
        gen_valid[used[0]] = 1'b1;
        gen_cand[used[0]] = ($clog2(CANDIDATES))'(c);
        pushes[tid] = pushes[tid] + 2'd1;
        used = used + 2'd1;
      end
    end
  end

  // Build the generator requests
  always_comb begin
    chain_idx_t  idx;
    dword_addr_t addr;
    for (int g = 0; g < ADDR_GENS; g++) begin
      idx = gen_cand[g] == '0 ? rsp_idx : chain_idx_t'(gen_cand[g] - 1'b1);
      addr = gen_cand[g] == '0 ? rsp_addr : chain_sum[idx][XLEN-1:3];
      gen_req[g].tag = {1'b0, idx};
      gen_req[g].tid = chain_r[idx].tid;
      gen_req[g].priv = chain_r[idx].ctx.priv;
      gen_req[g].asid = chain_r[idx].asid;
      gen_req[g].addr = addr;
      gen_push[g] = gen_valid[g] && !abort_hit[idx];
    end
  end

  // Choose the completion of the cycle
  always_comb begin
    comp_sel   = 1'b0;
    comp_idx   = '0;
    comp_value = '0;
    if (rsp_complete_now) begin
      comp_sel   = 1'b1;
      comp_idx   = rsp_idx;
      comp_value = rsp_r.data;
    end else begin
      for (int i = CHAINS - 1; i >= 0; i--) begin
        if (chain_r[i].valid && !chain_r[i].aborted && chain_r[i].state == ST_DONE
            && chain_owner[i]) begin
          comp_sel   = 1'b1;
          comp_idx   = chain_idx_t'(i);
          comp_value = chain_r[i].value;
        end
      end
    end
  end

  always_comb begin
    o_complete = '0;
    o_complete.valid = comp_sel && !abort_hit[comp_idx] && pce_target_ok(comp_value);
    o_complete.jalr_hash = chain_r[comp_idx].next.chash;
    o_complete.ctx = chain_r[comp_idx].ctx;
    o_complete.lookahead = chain_r[comp_idx].lookahead;
    o_complete.result.valid = 1'b1;
    o_complete.result.target = comp_value[PC_W:1];
    o_complete.result.opc = chain_r[comp_idx].opc;
    o_complete.result.ofsn = chain_r[comp_idx].ofsn;
  end

  // Give the shared read port to the lowest chain that needs a link read
  // An urgent learning queue takes the port first, and the chain then asks again.
  always_comb begin
    rd_any = 1'b0;
    rd_idx = '0;
    for (int i = CHAINS - 1; i >= 0; i--) begin
      if (chain_r[i].valid && !chain_r[i].aborted && chain_r[i].need_read && chain_owner[i]) begin
        rd_any = 1'b1;
        rd_idx = chain_idx_t'(i);
      end
    end
    o_rd_req.valid = rd_any;
    o_rd_req.chash = chain_r[rd_idx].read_hash;
    rd_choice = choose_link(
      i_rd_set,
      chain_r[rd_idx].ctx,
      dep_tag(
        chain_r[rd_idx].read_hash
      ),
      chain_r[rd_idx].ohash,
      chain_r[rd_idx].lookahead
    );
  end

  assign transfer = pres_valid_r && i_pcl_req_ready;
  assign transfer_idx = pres_r.tag[CHAIN_IDX_W-1:0];

  // Next state of every chain
  always_comb begin
    chain_t chain;
    logic   holds_value;
    logic   granted;
    logic   read_now;

    chain_nxt = chain_r;
    chain_freed = '0;
    chain_ended = '0;
    chain_done = '0;
    withdraw = '0;
    count_aborted = '0;

    for (int i = 0; i < CHAINS; i++) begin
      chain = chain_r[i];
      granted = gen_grant[i+1] || (gen_grant[0] && rsp_idx == chain_idx_t'(i));
      read_now = rd_any && i_rd_grant && rd_idx == chain_idx_t'(i);
      holds_value = 1'b0;

      // Apply the link read
      if (read_now) begin
        chain.need_read = 1'b0;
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
        default: ;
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
        count_aborted[chain_r[i].tid] = count_aborted[chain_r[i].tid] + 1'b1;
        if (chain_r[i].state == ST_OUT
            || (chain_r[i].state == ST_QUEUED && transfer && transfer_idx == chain_idx_t'(i))) begin
          chain.aborted   = 1'b1;
          chain.need_read = 1'b0;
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
        chain = slot_chain[launch_slot[i]];
      end

      chain_nxt[i] = chain;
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

  // Next state of the request queues and the presented request
  always_comb begin
    logic       [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0]                              keep;
    logic       [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0]                              is_new;
    logic       [NUM_THREADS-1:0][PCL_QUEUE_DEPTH-1:0][$clog2(PCL_QUEUE_DEPTH)-1:0] from;
    queue_cnt_t                                                                     count;
    tid_t                                                                           pop_tid;

    queue_nxt = queue_r;
    older_nxt = '0;
    is_new = '0;
    from = '0;
    pop_tid = pres_r.tid;

    for (int t = 0; t < NUM_THREADS; t++) begin
      // Drop the transferred head and withdrawn requests
      for (int p = 0; p < PCL_QUEUE_DEPTH; p++) begin
        keep[t][p] = queue_cnt_r[t] > queue_cnt_t'(p)
            && !(transfer && p == 0 && pop_tid == tid_t'(t))
            && !withdraw[queue_r[t][p].tag[CHAIN_IDX_W-1:0]];
      end
      count = '0;
      for (int p = 0; p < PCL_QUEUE_DEPTH; p++) begin
        if (keep[t][p]) begin
          queue_nxt[t][count[0]] = queue_r[t][p];
          from[t][count[0]] = ($clog2(PCL_QUEUE_DEPTH))'(p);
          count = count + 1'b1;
        end
      end

      // Append the pushes in grant order
      for (int g = 0; g < ADDR_GENS; g++) begin
        if (gen_push[g] && gen_req[g].tid == tid_t'(t)) begin
          queue_nxt[t][count[0]] = gen_req[g];
          is_new[t][count[0]] = 1'b1;
          count = count + 1'b1;
        end
      end
      queue_cnt_nxt[t] = count;
    end

    // Order thread 0 entries against thread 1 entries
    // Pushes of one cycle are younger than every kept entry, and thread 0 wins a tie.
    for (int a = 0; a < PCL_QUEUE_DEPTH; a++) begin
      for (int b = 0; b < PCL_QUEUE_DEPTH; b++) begin
        if (!is_new[0][a] && !is_new[1][b]) begin
          older_nxt[a][b] = older_r[from[0][a]][from[1][b]];
        end else if (!is_new[0][a]) begin
          older_nxt[a][b] = 1'b1;
        end else if (!is_new[1][b]) begin
          older_nxt[a][b] = 1'b0;
        end else begin
          older_nxt[a][b] = 1'b1;
        end
      end
    end

    // Present the oldest request, or in partitioned mode that of the next cycle's owner
    if (part) begin
      pres_tid = ~i_cycle_tid;
      pres_valid_nxt = queue_cnt_nxt[pres_tid] != '0;
    end else begin
      pres_tid = (queue_cnt_nxt[0] != '0 && (queue_cnt_nxt[1] == '0 || older_nxt[0][0]))
          ? tid_t'(0) : tid_t'(1);
      pres_valid_nxt = queue_cnt_nxt[0] != '0 || queue_cnt_nxt[1] != '0;
    end
    pres_nxt = queue_nxt[pres_tid][0];
  end

  // Registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain_r      <= '0;
      rsp_r        <= '0;
      queue_cnt_r  <= '0;
      older_r      <= '0;
      pres_valid_r <= 1'b0;
    end else begin
      chain_r      <= chain_nxt;
      rsp_r        <= rsp_nxt;
      queue_cnt_r  <= queue_cnt_nxt;
      older_r      <= older_nxt;
      pres_valid_r <= pres_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    queue_r <= queue_nxt;
    pres_r  <= pres_nxt;
  end

  // Outputs
  // Hold the port quiet in reset, because the register only clears at the first reset edge
  assign o_pcl_req_valid = rst_n && pres_valid_r;
  assign o_pcl_req = pres_r;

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
    idle = queue_cnt_r[0] == '0 && queue_cnt_r[1] == '0;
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
      o_events[t].chain_launched = saturate(count_launched[t]);
      o_events[t].chain_aborted  = saturate(count_aborted[t]);
      o_events[t].launch_dropped = saturate(count_dropped[t]);
    end
    if (o_complete.valid) begin
      o_events[chain_r[comp_idx].tid].chain_completed = 2'd1;
    end
    if (rsp_no_trans && !abort_hit[rsp_idx]) begin
      o_events[rsp_tid].chain_no_trans = 2'd1;
    end
    // A dropped response counts on thread 0, or on the thread of tag bit 2 in partitioned mode
    o_events[part?rsp_r.tag[CHAIN_IDX_W-1] : tid_t'(0)].pcl_rsp_dropped = {1'b0, rsp_drop};
  end

  // Invariant helpers
  function automatic logic [CHAINS-1:0] chain_valid_vector(chain_t [CHAINS-1:0] chains);
    logic [CHAINS-1:0] valid;
    for (int i = 0; i < CHAINS; i++) begin
      valid[i] = chains[i].valid;
    end
    return valid;
  endfunction

  logic [CHAINS-1:0] chain_queued;
  logic [CHAINS-1:0] chain_rsp;
  logic [CHAINS-1:0] chain_bad_abort;
  logic [CHAINS-1:0] chain_bad_read;
  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      chain_queued[i] = chain_r[i].valid && chain_r[i].state == ST_QUEUED;
      chain_rsp[i] = chain_r[i].valid && chain_r[i].state == ST_RSP;
      chain_bad_abort[i] = chain_r[i].valid && chain_r[i].aborted
          && !(chain_r[i].state inside {ST_OUT, ST_RSP});
      chain_bad_read[i] = chain_r[i].valid && !chain_r[i].aborted && !chain_r[i].next_known
          && !chain_r[i].need_read;
    end
  end

  // Partitioned, walk hold and request hold checks
  logic                       chain_quarter_ok;
  logic     [     CHAINS-1:0] held_launch;
  logic     [     CHAINS-1:0] held_live;
  logic     [NUM_THREADS-1:0] hold_past_r;
  logic                       held_part_r;
  logic                       held_part2_r;
  pcl_req_t                   held_req_r;
  pcl_req_t                   held_req2_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_past_r  <= '0;
      held_part_r  <= 1'b0;
      held_part2_r <= 1'b0;
    end else begin
      hold_past_r  <= i_walk_hold;
      held_part_r  <= part && o_pcl_req_valid && !i_pcl_req_ready && !withdraw[transfer_idx];
      held_part2_r <= held_part_r && part && !withdraw[held_req_r.tag[CHAIN_IDX_W-1:0]];
    end
    held_req_r  <= o_pcl_req;
    held_req2_r <= held_req_r;
  end

  always_comb begin
    chain_quarter_ok = 1'b1;
    for (int i = 0; i < CHAINS; i++) begin
      chain_quarter_ok = chain_quarter_ok && (!chain_r[i].valid || chain_r[i].tid == entry_tid(i));
      held_launch[i] = launch_we[i] && i_walk_hold[slot_chain[launch_slot[i]].tid];
      held_live[i] = chain_r[i].valid && hold_past_r[chain_r[i].tid] && !chain_r[i].aborted;
    end
  end

  // Assertions
  // verilog_format: off
  a_tag_below_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_pcl_req_valid -> !o_pcl_req.tag[PCL_TAG_W-1]);
  a_one_outstanding_per_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer -> chain_r[transfer_idx].valid && chain_r[transfer_idx].state == ST_QUEUED);
  a_queued_matches_queues :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'($countones(chain_queued)) == 32'(queue_cnt_r[0]) + 32'(queue_cnt_r[1]));
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !part && o_pcl_req_valid && !i_pcl_req_ready && !withdraw[transfer_idx]
      |=> part || (o_pcl_req_valid && o_pcl_req == $past(o_pcl_req)));
  a_request_held_own_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      !held_part2_r || (o_pcl_req_valid && o_pcl_req == held_req2_r));
  a_presented_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      part || (pres_valid_r == (queue_cnt_r[0] != '0 || queue_cnt_r[1] != '0)
      && (!pres_valid_r || pres_r == ((queue_cnt_r[0] != '0
          && (queue_cnt_r[1] == '0 || older_r[0][0])) ? queue_r[0][0] : queue_r[1][0]))));
  a_presented_is_owners :
  assert property (@(posedge clk) disable iff (!rst_n)
      !part || (pres_valid_r == (queue_cnt_r[i_cycle_tid] != '0)
      && (!pres_valid_r || pres_r == queue_r[i_cycle_tid][0])));
  a_part_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(part && o_pcl_req_valid) || o_pcl_req.tid == i_cycle_tid);
  a_part_generators_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !part || ((gen_grant[CHAINS:1] & ~chain_owner) == '0 && !(gen_grant[0] && !rsp_owner)));
  a_part_completion_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !part || ((chain_done & ~chain_owner) == '0
      && !(o_complete.valid && chain_r[comp_idx].tid != i_cycle_tid)));
  a_part_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(part && o_rd_req.valid) || chain_r[rd_idx].tid == i_cycle_tid);
  a_part_chain_quarter :
  assert property (@(posedge clk) disable iff (!rst_n) !part || chain_quarter_ok);
  a_held_no_launch :
  assert property (@(posedge clk) disable iff (!rst_n) held_launch == '0);
  a_held_no_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(gen_push[0] && i_walk_hold[gen_req[0].tid]) && !(gen_push[1] && i_walk_hold[gen_req[1].tid]));
  a_held_chains_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) held_live == '0);
  a_launch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(launch_we) <= SLOTS);
  a_launch_into_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch_we & chain_valid_vector(chain_r)) == '0);
  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(chain_done) <= 1);
  a_two_generators :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(gen_grant) <= ADDR_GENS);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_cnt_r[0]) <= PCL_QUEUE_DEPTH && 32'(queue_cnt_r[1]) <= PCL_QUEUE_DEPTH);
  a_response_chain :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_rsp == ((rsp_r.valid && rsp_r.ok) ? CHAINS'(1) << rsp_idx : '0));
  a_aborted_waits_for_response :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad_abort == '0);
  a_unknown_link_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) chain_bad_read == '0);
  a_idle_at_clean_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && i_walk.clean && i_walk.row == '0 -> o_idle);
  // verilog_format: on

endmodule
