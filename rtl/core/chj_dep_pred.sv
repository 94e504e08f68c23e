// Dependence predictor

module chj_dep_pred
  import chj_bpu_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  mode_e                          i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Learning runs whatever the control fields say.
    input  ctrl_t                          i_ctrl,
    // verilator lint_on UNUSEDSIGNAL
    input  redirect_t                      i_redirect_pd,
    input  redirect_t                      i_redirect_ex,
    input  fsn_t        [ NUM_THREADS-1:0] i_head_fsn,
    input  fsn_t        [ NUM_THREADS-1:0] i_tail_fsn,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk matters.
    input  walk_t                          i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  tid_t                           i_cycle_tid,
    input  logic        [ NUM_THREADS-1:0] i_walk_hold,
    input  flop_clear_t [ NUM_THREADS-1:0] i_flop_clear,
    input  snoop_t      [ SNOOP_LANES-1:0] i_snoop,
    input  snoop_chk_t  [ SNOOP_LANES-1:0] i_snoop_chk,
    input  l2j_rec_t    [RETIRE_LANES-1:0] i_l2j_rec,
    output launch_rec_t [ SNOOP_LANES-1:0] o_launch,
    input  dep_rd_req_t                    i_rd_req,
    output logic                           o_rd_grant,
    output dep_link_t   [    DEP_WAYS-1:0] o_rd_set,
    output logic                           o_idle,
    output events_t     [ NUM_THREADS-1:0] o_events
);

  localparam int WINDOW_IDX_W = $clog2(PRODUCER_WINDOW);
  localparam int LEARN_SOURCES = SNOOP_LANES + RETIRE_LANES;
  localparam int LEARN_CNT_W = $clog2(LEARN_QUEUE_DEPTH + 1);
  localparam int LEARN_SLOT_W = $clog2(LEARN_QUEUE_DEPTH);
  localparam int COUNT_W = 3;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;

  typedef logic [PRODUCER_WINDOW-1:0] window_vec_t;
  typedef logic [DEP_SET_W-1:0] dep_set_t;
  typedef logic [DEP_WAYS-1:0] way_vec_t;
  typedef logic [DEP_SETS-1:0] set_vec_t;
  typedef logic [LEARN_CNT_W-1:0] learn_cnt_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Link of a producer at full confidence, as its launch read saw it
  typedef struct packed {
    logic                    valid;
    dep_kind_e               kind;
    dep_hash_t               chash;
    logic [DEP_OFFSET_W-1:0] offset;
  } saturated_t;

  typedef saturated_t [DEP_WAYS-1:0] saturated_set_t;

  // Producer window entry without its valid bit
  typedef struct packed {
    ctx_t           ctx;
    dep_hash_t      hash;
    logic           va_ok;
    xlen_t          value;
    saturated_set_t saturated;
  } producer_t;

  // Snoop held from P0 into P1
  typedef struct packed {
    tid_t                    tid;
    ctx_t                    ctx;
    fsn_t                    fsn;
    pc_t                     pc;
    dep_hash_t               hash;
    xlen_t                   addr;
    xlen_t                   base;
    logic [DEP_OFFSET_W-1:0] imm;
    logic                    aligned;
    logic                    va_ok;
    xlen_t                   value;
  } p1_snoop_t;

  // Keep the lowest set bit, with a log-depth prefix OR
  function automatic window_vec_t lowest_set(window_vec_t bits);
    window_vec_t seen;
    seen = bits;
    for (int level = 0; level < WINDOW_IDX_W; level++) begin
      seen = seen | (seen << (1 << level));
    end
    return bits & ~(seen << 1);
  endfunction

  // A request that the producer's saturated links already hold
  function automatic logic request_saturated(saturated_set_t links, dep_kind_e kind,
                                             dep_hash_t chash, logic [DEP_OFFSET_W-1:0] offset);
    logic hit;
    hit = 1'b0;
    for (int w = 0; w < DEP_WAYS; w++) begin
      hit = hit || (links[w].valid && links[w].kind == kind && links[w].chash == chash
          && links[w].offset == offset);
    end
    return hit;
  endfunction

  // Record the links at full confidence of one launch read
  function automatic saturated_set_t saturated_of(dep_link_t [DEP_WAYS-1:0] links);
    saturated_set_t result;
    for (int w = 0; w < DEP_WAYS; w++) begin
      result[w].valid  = links[w].valid && links[w].conf == CONF_MAX;
      result[w].kind   = links[w].kind;
      result[w].chash  = links[w].chash;
      result[w].offset = links[w].offset;
    end
    return result;
  endfunction

  function automatic way_vec_t lowest_way(way_vec_t bits);
    way_vec_t below;
    below = '0;
    for (int w = 1; w < DEP_WAYS; w++) begin
      below[w] = below[w-1] || bits[w-1];
    end
    return bits & ~below;
  endfunction

  // Set of a producer or consumer hash, split by thread in partitioned mode
  function automatic dep_set_t dep_set(dep_set_t low, tid_t tid, mode_e mode);
    return mode == MODE_PART ? {tid, low[DEP_SET_W-2:0]} : low;
  endfunction

  // A value that is a canonical Sv39 byte address of a halfword PC
  function automatic logic value_is_va(logic [XLEN-1:PC_W] upper, logic low);
    return !low && (&upper || ~|upper);
  endfunction

  // A redirect that drops a snoop of its thread at (fsn, slot)
  // verilator lint_off UNUSEDSIGNAL
  // The new PC, branch fields and new context of the redirect do not matter here.
  function automatic logic redirect_drops(redirect_t redirect, tid_t tid, fsn_t fsn, slot_t slot,
                                          fsn_t head, fsn_t tail);
    fsn_t position;
    fsn_t limit;
    fsn_t redirect_position;
    logic in_flight;
    logic after;
    position = fsn - head;
    limit = tail - head;
    redirect_position = redirect.fsn - head;
    in_flight = position < limit;
    after = position > redirect_position
        || (position == redirect_position
            && (redirect.kind == REDIR_REPLAY ? slot >= redirect.slot : slot > redirect.slot));
    return redirect.valid && redirect.tid == tid
        && (redirect.kind == REDIR_START || redirect.ctx_change || (in_flight && after));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // P1 registers
  logic           [  SNOOP_LANES-1:0]                                          p1_valid_r;
  p1_snoop_t      [  SNOOP_LANES-1:0]                                          p1_r;

  // Producer windows, index 0 newest
  window_vec_t    [  NUM_THREADS-1:0]                                          window_valid_r;
  producer_t      [  NUM_THREADS-1:0][  PRODUCER_WINDOW-1:0]                   window_r;

  // Dependence table
  way_vec_t       [     DEP_SETS-1:0]                                          link_valid_r;
  dep_link_t      [     DEP_SETS-1:0][         DEP_WAYS-1:0]                   link_r;

  // Learning queues, entry 0 oldest
  learn_req_t     [  NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0]                   queue_r;
  tid_t                                                                        last_learn_r;

  logic                                                                        clear;
  logic           [  SNOOP_LANES-1:0]                                          p0_valid;
  p1_snoop_t      [  SNOOP_LANES-1:0]                                          p0_snoop;
  logic           [  SNOOP_LANES-1:0]                                          p1_live;
  logic                                                                        forward;
  window_vec_t    [  SNOOP_LANES-1:0]                                          lane_match;
  logic                                                                        forward_match;
  dep_hash_t      [  SNOOP_LANES-1:0]                                          lane_producer;
  saturated_set_t [  SNOOP_LANES-1:0]                                          lane_saturated;
  window_vec_t    [ RETIRE_LANES-1:0]                                          jump_match;
  dep_hash_t      [ RETIRE_LANES-1:0]                                          jump_producer;
  saturated_set_t [ RETIRE_LANES-1:0]                                          jump_saturated;
  dep_link_t      [  SNOOP_LANES-1:0][         DEP_WAYS-1:0]                   launch_links;
  learn_req_t     [LEARN_SOURCES-1:0]                                          request;
  tid_t           [LEARN_SOURCES-1:0]                                          request_tid;
  logic           [LEARN_SOURCES-1:0]                                          filtered;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   push;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   drop;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0]                   filter;
  logic           [  NUM_THREADS-1:0][    LEARN_SOURCES-1:0][LEARN_SLOT_W-1:0] push_slot;
  learn_req_t     [  NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0]                   queue_nxt;
  logic           [  NUM_THREADS-1:0]                                          queue_busy;
  logic           [  NUM_THREADS-1:0]                                          urgent;
  logic                                                                        learn_first;
  logic                                                                        chain_read;
  logic                                                                        learn;
  tid_t                                                                        learn_tid;
  learn_req_t                                                                  learn_head;
  dep_set_t                                                                    learn_set;
  dep_set_t                                                                    port_set;
  way_vec_t                                                                    port_valid;
  dep_link_t      [     DEP_WAYS-1:0]                                          port_row;
  dep_link_t      [     DEP_WAYS-1:0]                                          learn_row;
  way_vec_t                                                                    learn_valid;
  set_vec_t                                                                    set_we;
  logic           [  NUM_THREADS-1:0][      SNOOP_LANES-1:0]                   window_insert;
  window_vec_t    [  NUM_THREADS-1:0]                                          window_valid_nxt;
  window_vec_t    [  NUM_THREADS-1:0]                                          window_kept;
  way_vec_t       [     DEP_SETS-1:0]                                          link_kept;
  way_vec_t                                                                    learn_alloc;
  logic                                                                        part;
  producer_t      [  NUM_THREADS-1:0][  PRODUCER_WINDOW-1:0]                   window_nxt;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  assign part  = i_mode == MODE_PART;

  // Form the P0 base and hash
  // The FTQ check arrives late, so it only gates the valid bit of the P1 register. A snoop of a
  // block predicted before a selective walk, or of a thread whose walk is pending or running,
  // goes no further.
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      p0_valid[l] = i_snoop[l].valid && i_snoop_chk[l].ok && !i_snoop_chk[l].stale
          && !i_walk_hold[i_snoop[l].tid] && i_snoop[l].size == 2'd3;
      p0_snoop[l].tid = i_snoop[l].tid;
      p0_snoop[l].ctx = i_snoop_chk[l].ctx;
      p0_snoop[l].fsn = i_snoop[l].fsn;
      p0_snoop[l].pc = i_snoop[l].pc;
      p0_snoop[l].hash = dep_hash(i_snoop[l].pc);
      p0_snoop[l].addr = i_snoop[l].addr;
      p0_snoop[l].base = i_snoop[l].addr - {{(XLEN - DEP_OFFSET_W) {i_snoop[l].imm[11]}},
                                            i_snoop[l].imm};
      p0_snoop[l].imm = i_snoop[l].imm;
      p0_snoop[l].aligned = i_snoop[l].addr[2:0] == 3'd0;
      p0_snoop[l].va_ok = value_is_va(i_snoop[l].value[XLEN-1:PC_W], i_snoop[l].value[0]);
      p0_snoop[l].value = i_snoop[l].value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_r <= '0;
    end else begin
      p1_valid_r <= p0_valid;
    end
  end

  always_ff @(posedge clk) begin
    p1_r <= p0_snoop;
  end

  // Drop P1 snoops on this cycle's redirects
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      p1_live[l] = p1_valid_r[l] && !i_walk_hold[p1_r[l].tid] && !redirect_drops(
        i_redirect_pd,
        p1_r[l].tid,
        p1_r[l].fsn,
        p1_r[l].pc[SLOT_W-1:0],
        i_head_fsn[p1_r[l].tid],
        i_tail_fsn[p1_r[l].tid]
      ) && !redirect_drops(
        i_redirect_ex,
        p1_r[l].tid,
        p1_r[l].fsn,
        p1_r[l].pc[SLOT_W-1:0],
        i_head_fsn[p1_r[l].tid],
        i_tail_fsn[p1_r[l].tid]
      );
    end
  end

  // Look up the base of each P1 snoop
  // Lane 1 sees lane 0's insert of the same thread as its newest entry, and then only the 15
  // older entries that survive that insert.
  assign forward = p1_live[0] && p1_r[0].tid == p1_r[1].tid;

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      window_vec_t candidates;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        candidates[i] = window_valid_r[p1_r[l].tid][i]
            && window_r[p1_r[l].tid][i].ctx == p1_r[l].ctx
            && window_r[p1_r[l].tid][i].value == p1_r[l].base;
      end
      lane_match[l] = candidates;
    end
    lane_match[1][PRODUCER_WINDOW-1] = lane_match[1][PRODUCER_WINDOW-1] && !forward;
  end

  assign forward_match = forward && p1_r[0].ctx == p1_r[1].ctx && p1_r[0].value == p1_r[1].base;

  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      window_vec_t newest;
      newest = lowest_set(lane_match[l]);
      lane_producer[l] = '0;
      lane_saturated[l] = '0;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        lane_producer[l] = lane_producer[l] | ({DEP_HASH_W{newest[i]}}
            & window_r[p1_r[l].tid][i].hash);
        lane_saturated[l] = lane_saturated[l] |
            ({$bits(saturated_set_t) {newest[i]}} & window_r[p1_r[l].tid][i].saturated);
      end
    end
    if (forward_match) begin
      lane_producer[1]  = p1_r[0].hash;
      lane_saturated[1] = saturated_of(launch_links[0]);
    end
  end

  // Look up the target of each training record
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      window_vec_t newest;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        jump_match[l][i] = window_valid_r[i_l2j_rec[l].tid][i]
            && window_r[i_l2j_rec[l].tid][i].ctx == i_l2j_rec[l].ctx
            && window_r[i_l2j_rec[l].tid][i].va_ok
            && window_r[i_l2j_rec[l].tid][i].value[PC_W:1] == i_l2j_rec[l].target;
      end
      newest = lowest_set(jump_match[l]);
      jump_producer[l] = '0;
      jump_saturated[l] = '0;
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        jump_producer[l] = jump_producer[l] | ({DEP_HASH_W{newest[i]}}
            & window_r[i_l2j_rec[l].tid][i].hash);
        jump_saturated[l] = jump_saturated[l] |
            ({$bits(saturated_set_t) {newest[i]}} & window_r[i_l2j_rec[l].tid][i].saturated);
      end
    end
  end

  // Build the learning requests in push order
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      request[l].valid = p1_live[l] && p1_r[l].aligned
          && (lane_match[l] != '0 || (l == 1 && forward_match));
      request[l].kind = DEP_L2L;
      request[l].ctx = p1_r[l].ctx;
      request[l].phash = lane_producer[l];
      request[l].chash = p1_r[l].hash;
      request[l].offset = p1_r[l].imm;
      request_tid[l] = p1_r[l].tid;
    end
    for (int l = 0; l < RETIRE_LANES; l++) begin
      request[SNOOP_LANES+l].valid = i_l2j_rec[l].valid && jump_match[l] != '0
          && !i_walk_hold[i_l2j_rec[l].tid];
      request[SNOOP_LANES+l].kind = DEP_L2J;
      request[SNOOP_LANES+l].ctx = i_l2j_rec[l].ctx;
      request[SNOOP_LANES+l].phash = jump_producer[l];
      request[SNOOP_LANES+l].chash = dep_hash(i_l2j_rec[l].pc);
      request[SNOOP_LANES+l].offset = '0;
      request_tid[SNOOP_LANES+l] = i_l2j_rec[l].tid;
    end
  end

  // Filter the requests that would only raise a link at full confidence
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      filtered[l] = request[l].valid && request_saturated(lane_saturated[l], request[l].kind,
                                                          request[l].chash, request[l].offset);
    end
    for (int l = 0; l < RETIRE_LANES; l++) begin
      filtered[SNOOP_LANES+l] = request[SNOOP_LANES+l].valid && request_saturated(
        jump_saturated[l],
        request[SNOOP_LANES+l].kind,
        request[SNOOP_LANES+l].chash,
        request[SNOOP_LANES+l].offset
      );
    end
  end

  // Push into the learning queues
  // Room is judged before this cycle's pop, and a request of a thread takes the next free entry
  // after the earlier requests of that thread.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      learn_cnt_t used;
      used = '0;
      for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
        used = used + learn_cnt_t'(queue_r[t][e].valid);
      end
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        logic mine;
        mine = request[k].valid && !filtered[k] && request_tid[k] == tid_t'(t);
        filter[t][k] = request[k].valid && filtered[k] && request_tid[k] == tid_t'(t);
        push[t][k] = mine && used < learn_cnt_t'(LEARN_QUEUE_DEPTH);
        drop[t][k] = mine && !push[t][k];
        push_slot[t][k] = used[LEARN_SLOT_W-1:0];
        if (push[t][k]) begin
          used = used + learn_cnt_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      learn_req_t [LEARN_QUEUE_DEPTH-1:0] filled;
      filled = queue_r[t];
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        if (push[t][k]) begin
          filled[push_slot[t][k]] = request[k];
        end
      end
      queue_nxt[t] = filled;
      if (learn && learn_tid == tid_t'(t)) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH - 1; e++) begin
          queue_nxt[t][e] = filled[e+1];
        end
        queue_nxt[t][LEARN_QUEUE_DEPTH-1] = '0;
      end
      if (i_walk_hold[t] || i_flop_clear[t].valid) begin
        queue_nxt[t] = '0;
      end
    end
  end

  // Count the P0 drops, the learning drops and the filtered requests
  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      count_t snoops;
      count_t dropped;
      count_t skipped;
      snoops  = '0;
      dropped = '0;
      skipped = '0;
      for (int l = 0; l < SNOOP_LANES; l++) begin
        snoops = snoops + count_t'(i_snoop[l].valid && i_snoop_chk[l].not_inflight
            && i_snoop[l].tid == tid_t'(t) && !i_walk_hold[t]);
      end
      for (int k = 0; k < LEARN_SOURCES; k++) begin
        dropped = dropped + count_t'(drop[t][k]);
        skipped = skipped + count_t'(filter[t][k]);
      end
      o_events[t].snoops_dropped = event_increment(4'(snoops));
      o_events[t].learn_dropped  = event_increment(4'(dropped));
      o_events[t].learn_filtered = event_increment(4'(skipped));
    end
  end

  // Give the shared port to learning when a queue is urgent or no chain reads
  // Urgency comes from the queue flops only, so the engine learns of a refused read early.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      queue_busy[t] = queue_r[t][0].valid && !i_walk_hold[t];
      urgent[t] = queue_r[t][LEARN_URGENT-1].valid && !i_walk_hold[t];
    end
    learn_first = part ? urgent[i_cycle_tid] : urgent != '0;
    chain_read = i_rd_req.valid && !learn_first;
    learn = !chain_read && queue_busy != '0;
    if (part) begin
      learn = !chain_read && queue_busy[i_cycle_tid];
      learn_tid = i_cycle_tid;
    end else if (queue_busy[0] && queue_busy[1]) begin
      learn_tid = ~last_learn_r;
    end else begin
      learn_tid = queue_busy[1] ? tid_t'(1) : tid_t'(0);
    end
    learn_head = queue_r[learn_tid][0];
    learn_set  = dep_set(learn_head.phash[DEP_SET_W-1:0], learn_tid, i_mode);
  end

  // Read the shared port
  assign o_rd_grant = !learn_first;
  assign port_set = chain_read ? dep_set(
      i_rd_req.chash[DEP_SET_W-1:0], i_cycle_tid, i_mode
  ) : learn_set;
  assign port_valid = link_valid_r[port_set];
  assign port_row = link_r[port_set];

  always_comb begin
    for (int w = 0; w < DEP_WAYS; w++) begin
      o_rd_set[w] = chain_read && port_valid[w] ? port_row[w] : '0;
    end
  end

  // Update the set of the learning request
  always_comb begin
    way_vec_t  matching;
    way_vec_t  free_ways;
    way_vec_t  weak_ways;
    way_vec_t  victim;
    dep_link_t fresh;
    victim = '0;
    learn_alloc = '0;
    fresh.valid = 1'b1;
    fresh.kind = learn_head.kind;
    fresh.ctx = learn_head.ctx;
    fresh.ptag = dep_tag(learn_head.phash);
    fresh.chash = learn_head.chash;
    fresh.offset = learn_head.offset;
    fresh.conf = CONF_W'(1);
    for (int w = 0; w < DEP_WAYS; w++) begin
      matching[w] = port_valid[w] && port_row[w].kind == fresh.kind
          && port_row[w].ctx == fresh.ctx && port_row[w].ptag == fresh.ptag
          && port_row[w].chash == fresh.chash && port_row[w].offset == fresh.offset;
      free_ways[w] = !port_valid[w];
      weak_ways[w] = port_valid[w] && port_row[w].conf == '0;
    end
    learn_row   = port_row;
    learn_valid = port_valid;
    if (matching != '0) begin
      victim = lowest_way(matching);
      for (int w = 0; w < DEP_WAYS; w++) begin
        if (victim[w] && port_row[w].conf != CONF_MAX) begin
          learn_row[w].conf = port_row[w].conf + CONF_W'(1);
        end
      end
    end else if (free_ways != '0 || weak_ways != '0) begin
      victim = free_ways != '0 ? lowest_way(free_ways) : lowest_way(weak_ways);
      learn_alloc = victim;
      for (int w = 0; w < DEP_WAYS; w++) begin
        if (victim[w]) begin
          learn_row[w]   = fresh;
          learn_valid[w] = 1'b1;
        end
      end
    end else begin
      for (int w = 0; w < DEP_WAYS; w++) begin
        learn_row[w].conf = port_row[w].conf - CONF_W'(1);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < DEP_SETS; s++) begin
      set_we[s] = learn && learn_set == dep_set_t'(s);
    end
  end

  // Remove the links of a selective walk's selection
  // The learning write of the same cycle lands after the clear. Only a way that it allocates
  // becomes valid again, so a confidence decrement never brings a removed link back.
  always_comb begin
    for (int s = 0; s < DEP_SETS; s++) begin
      for (int w = 0; w < DEP_WAYS; w++) begin
        logic hit;
        hit = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          hit = hit || (i_flop_clear[t].valid &&
                        sel_match(i_flop_clear[t].sel, link_valid_r[s][w], link_r[s][w].ctx));
        end
        link_kept[s][w] = link_valid_r[s][w] && !hit;
      end
    end
  end

  // Write the table, the walk clear last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid_r <= '0;
    end else begin
      for (int s = 0; s < DEP_SETS; s++) begin
        if (clear) begin
          link_valid_r[s] <= '0;
        end else if (set_we[s]) begin
          link_valid_r[s] <= (learn_valid & link_kept[s]) | learn_alloc;
        end else begin
          link_valid_r[s] <= link_kept[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < DEP_SETS; s++) begin
      if (set_we[s]) begin
        link_r[s] <= learn_row;
      end
    end
  end

  // Advance the learning queues and the thread turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
          queue_r[t][e].valid <= 1'b0;
        end
      end
      last_learn_r <= tid_t'(1);
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
          queue_r[t][e] <= queue_nxt[t][e];
          if (clear) begin
            queue_r[t][e].valid <= 1'b0;
          end
        end
      end
      if (learn) begin
        last_learn_r <= learn_tid;
      end
    end
  end

  // Insert the P1 snoops into their windows, lane 0 first
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      producer_t [SNOOP_LANES-1:0] incoming;
      for (int l = 0; l < SNOOP_LANES; l++) begin
        window_insert[t][l] = p1_live[l] && p1_r[l].tid == tid_t'(t);
        incoming[l].ctx = p1_r[l].ctx;
        incoming[l].hash = p1_r[l].hash;
        incoming[l].va_ok = p1_r[l].va_ok;
        incoming[l].value = p1_r[l].value;
        incoming[l].saturated = saturated_of(launch_links[l]);
      end
      // Drop the selection of a flop clear, then shift in the inserts of the cycle
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        window_kept[t][i] = window_valid_r[t][i] &&
            !(i_flop_clear[t].valid &&
              sel_match(i_flop_clear[t].sel, window_valid_r[t][i], window_r[t][i].ctx));
      end
      window_valid_nxt[t] = window_kept[t];
      window_nxt[t] = window_r[t];
      if (window_insert[t] == 2'b11) begin
        window_valid_nxt[t] = {window_kept[t][PRODUCER_WINDOW-3:0], 2'b11};
        window_nxt[t] = {window_r[t][PRODUCER_WINDOW-3:0], incoming[0], incoming[1]};
      end else if (window_insert[t] != 2'b00) begin
        window_valid_nxt[t] = {window_kept[t][PRODUCER_WINDOW-2:0], 1'b1};
        window_nxt[t] = {
          window_r[t][PRODUCER_WINDOW-2:0], window_insert[t][0] ? incoming[0] : incoming[1]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid_r <= '0;
    end else if (clear) begin
      window_valid_r <= '0;
    end else begin
      window_valid_r <= window_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (window_insert[t] != '0) begin
        window_r[t] <= window_nxt[t];
      end
    end
  end

  // Read the links of each P1 snoop
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      dep_set_t set;
      set = dep_set(p1_r[l].hash[DEP_SET_W-1:0], p1_r[l].tid, i_mode);
      for (int w = 0; w < DEP_WAYS; w++) begin
        launch_links[l][w] = link_valid_r[set][w] && link_r[set][w].ptag == dep_tag(p1_r[l].hash) &&
            link_r[set][w].ctx == p1_r[l].ctx ? link_r[set][w] : '0;
      end
    end
  end

  // Present the launch reads
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      o_launch[l].valid = p1_live[l];
      o_launch[l].tid = p1_r[l].tid;
      o_launch[l].ctx = p1_r[l].ctx;
      o_launch[l].fsn = p1_r[l].fsn;
      o_launch[l].pc = p1_r[l].pc;
      o_launch[l].hash = p1_r[l].hash;
      o_launch[l].addr = p1_r[l].addr;
      o_launch[l].value = p1_r[l].value;
      o_launch[l].links = launch_links[l];
    end
  end

  assign o_idle = p1_valid_r == '0;

  // Assertion helpers
  logic        [NUM_THREADS-1:0]                        holes_r;
  logic        [NUM_THREADS-1:0]                        clear_check_r;
  flush_sel_t  [NUM_THREADS-1:0]                        clear_sel_r;
  set_vec_t    [NUM_THREADS-1:0]                        links_left;
  window_vec_t [NUM_THREADS-1:0]                        window_left;
  set_vec_t                                             own_half;
  logic        [NUM_THREADS-1:0][LEARN_QUEUE_DEPTH-1:0] queue_valid;

  // Track flop clears, which leave holes in a window until the next clean walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holes_r <= '0;
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        holes_r[t] <= !clear && (holes_r[t] || i_flop_clear[t].valid);
        clear_check_r[t] <= i_flop_clear[t].valid && i_walk_hold[t];
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_sel_r[t] <= i_flop_clear[t].sel;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int s = 0; s < DEP_SETS; s++) begin
        links_left[t][s] = 1'b0;
        for (int w = 0; w < DEP_WAYS; w++) begin
          links_left[t][s] = links_left[t][s] ||
              sel_match(clear_sel_r[t], link_valid_r[s][w], link_r[s][w].ctx);
        end
      end
      for (int i = 0; i < PRODUCER_WINDOW; i++) begin
        window_left[t][i] = sel_match(clear_sel_r[t], window_valid_r[t][i], window_r[t][i].ctx);
      end
    end
    for (int s = 0; s < DEP_SETS; s++) begin
      own_half[s] = dep_set_t'(s) >> (DEP_SET_W - 1) == dep_set_t'(i_cycle_tid);
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < LEARN_QUEUE_DEPTH; e++) begin
        queue_valid[t][e] = queue_r[t][e].valid;
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_queue_checks
    for (genvar e = 1; e < LEARN_QUEUE_DEPTH; e++) begin : g_compact
      a_queue_compact :
      assert property (@(posedge clk) disable iff (!rst_n)
          !queue_r[t][e].valid || queue_r[t][e-1].valid);
    end
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        push[t]
    ) + $countones(
        queue_valid[t]
    ) <= LEARN_QUEUE_DEPTH);
    a_filtered_not_queued :
    assert property (@(posedge clk) disable iff (!rst_n) (filter[t] & (push[t] | drop[t])) == '0);
    a_drop_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n) drop[t] == '0 || $countones(
        push[t]
    ) + $countones(
        queue_valid[t]
    ) == LEARN_QUEUE_DEPTH);
    a_window_prefix :
    assert property (@(posedge clk) disable iff (!rst_n)
        holes_r[t] || (window_valid_r[t] & (window_valid_r[t] + window_vec_t'(1))) == '0);
    a_held_no_push :
    assert property (@(posedge clk) disable iff (!rst_n) !i_walk_hold[t] || push[t] == '0);
    a_held_no_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_walk_hold[t] || (o_events[t].snoops_dropped == '0 && o_events[t].learn_dropped == '0
        && o_events[t].learn_filtered == '0));
    a_held_no_launch :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(o_launch[0].valid && i_walk_hold[o_launch[0].tid])
        && !(o_launch[1].valid && i_walk_hold[o_launch[1].tid]));
    a_clear_links :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || links_left[t] == '0);
    a_clear_window :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || window_left[t] == '0);
    a_clear_queue :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || queue_valid[t] == '0);
    a_clear_own_thread :
    assert property (@(posedge clk) disable iff (!rst_n)
        !i_flop_clear[t].valid || i_flop_clear[t].sel.tid == tid_t'(t));
    a_lane_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_insert[t] == 2'b11 && !clear |=> window_r[t][1].value == $past(
        p1_r[0].value
    ) && window_r[t][0].value == $past(
        p1_r[1].value
    ));
  end
  a_one_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(set_we));
  a_held_no_learn :
  assert property (@(posedge clk) disable iff (!rst_n) !(learn && i_walk_hold[learn_tid]));
  a_part_learn_own :
  assert property (@(posedge clk) disable iff (!rst_n) !(part && learn) || learn_tid == i_cycle_tid);
  a_part_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) !part || (set_we & ~own_half) == '0);
  a_part_read_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(part && (i_rd_req.valid || learn)) || port_set[DEP_SET_W-1] == i_cycle_tid);
  a_learn_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(learn && chain_read));
  a_urgent_learns :
  assert property (@(posedge clk) disable iff (!rst_n) !learn_first || learn);
  a_refused_read_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) chain_read || o_rd_set == '0);
  a_learn_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !learn || learn_head.valid);
  a_p1_dword :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && p1_valid_r[0] |-> $past(
      i_snoop[0].size
  ) == 2'd3);

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {i_rd_req.valid, i_l2j_rec[0].valid, i_l2j_rec[1].valid, i_walk.active}
  ));
`endif

endmodule
