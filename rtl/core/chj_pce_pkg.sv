// Pre-computation engine types

package chj_pce_pkg;
  import chj_bpu_pkg::*;

  localparam int PCE_CANDIDATES = CHAINS + 1;
  localparam int LAUNCH_SLOTS = SNOOP_LANES * LAUNCH_PER_LANE;
  localparam int PCE_COUNT_W = 4;
  localparam int THREAD_CHAINS = CHAINS / NUM_THREADS;

  typedef logic [$clog2(PCL_QUEUE_DEPTH+1)-1:0] pcl_cnt_t;
  typedef logic [PCE_CANDIDATES-1:0] cand_vec_t;
  typedef logic [PCE_COUNT_W-1:0] pce_count_t;

  typedef enum logic [2:0] {
    ST_LOAD   = 3'd0,
    ST_QUEUED = 3'd1,
    ST_OUT    = 3'd2,
    ST_RSP    = 3'd3,
    ST_LINK   = 3'd4,
    ST_DONE   = 3'd5
  } chain_state_e;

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
    logic                   reading;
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

  // Accepted redirect of the cycle as the position checks see it
  typedef struct packed {
    logic     valid;
    tid_t     tid;
    logic     all;
    logic     replay;
    slot_t    slot;
    fsn_t     fsn;
    fsn_hi_t  hi_next;
    fsn_low_t span;
  } redir_pos_t;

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

  // Position (fsn, slot) of thread tid hit by an accepted redirect
  // A start or context change takes every position of its thread. A mispredict takes the
  // in-flight positions younger than (f, k), a replay those at or after (f, k).
  function automatic logic position_dropped(redir_pos_t [1:0] redir, tid_t tid, fsn_t fsn,
                                            slot_t slot);
    logic hit;
    logic at_base;
    hit = 1'b0;
    for (int r = 0; r < 2; r++) begin
      at_base = redir[r].replay ? slot >= redir[r].slot : slot > redir[r].slot;
      if (redir[r].valid && redir[r].tid == tid && (redir[r].all || fsn_squashed(
              fsn, redir[r].fsn, redir[r].hi_next, redir[r].span, at_base
          ))) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Flag the candidates with at least one set bit below them
  function automatic cand_vec_t before_one(cand_vec_t bits);
    return cand_vec_t'(set_below(pick_vec_t'(bits)));
  endfunction

  // Flag the candidates with at least two set bits below them
  function automatic cand_vec_t before_two(cand_vec_t bits);
    return before_one(bits & before_one(bits));
  endfunction

  // Count the set bits of a chain vector in a balanced tree of adders
  function automatic pce_count_t count_chains(logic [CHAINS-1:0] bits);
    pce_count_t [CHAINS-1:0] sum;
    for (int i = 0; i < CHAINS; i++) begin
      sum[i] = pce_count_t'(bits[i]);
    end
    for (int span = 1; span < CHAINS; span = span * 2) begin
      for (int i = 0; i + span < CHAINS; i = i + 2 * span) begin
        sum[i] = sum[i] + sum[i+span];
      end
    end
    return sum[0];
  endfunction

  // Link choice over the set of consumer hash x
  function automatic next_link_t choose_link(dep_link_t [DEP_WAYS-1:0] set, ctx_t ctx,
                                             logic [DEP_TAG_W-1:0] ptag, dep_hash_t ohash,
                                             logic lookahead);
    logic [DEP_WAYS-1:0] usable;
    for (int way = 0; way < DEP_WAYS; way++) begin
      usable[way] = set[way].valid && set[way].ctx == ctx
          && set[way].ptag == ptag && set[way].conf >= CONF_W'(2)
          && !(lookahead && set[way].chash == ohash);
    end
    return pick_link(set, usable);
  endfunction

  // Pick among the usable links: a load-to-jalr way before any load-to-load way, the lowest
  // way within a kind
  function automatic next_link_t pick_link(dep_link_t [DEP_WAYS-1:0] set,
                                           logic [DEP_WAYS-1:0] usable);
    logic [DEP_WAYS-1:0] jalr;
    logic [DEP_WAYS-1:0] load;
    logic [DEP_WAYS-1:0] first_kind;
    logic [DEP_WAYS-1:0] pick;
    next_link_t choice;
    for (int way = 0; way < DEP_WAYS; way++) begin
      jalr[way] = usable[way] && set[way].kind == DEP_L2J;
      load[way] = usable[way] && set[way].kind == DEP_L2L;
    end
    first_kind = jalr != '0 ? jalr : load;
    pick = DEP_WAYS'(lowest_set(pick_vec_t'(first_kind)));

    choice = '0;
    for (int way = 0; way < DEP_WAYS; way++) begin
      choice = choice | ({$bits(next_link_t){pick[way]}} & next_link_t'{
          found: 1'b1,
          kind: set[way].kind,
          chash: set[way].chash,
          offset: set[way].offset
      });
    end
    return choice;
  endfunction

endpackage
