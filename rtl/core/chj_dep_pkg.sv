// Dependence predictor types

package chj_dep_pkg;
  import chj_bpu_pkg::*;

  localparam int LEARN_SOURCES = SNOOP_LANES + RETIRE_LANES;
  localparam int DEP_COUNT_W = 3;
  localparam logic [CONF_W-1:0] CONF_MAX = '1;

  // Snoop lane whose request can take the flags of lane 0's launch data
  localparam int FORWARD_LANE = 1;

  typedef logic [DEP_SET_W-1:0] dep_set_t;
  typedef logic [DEP_WAYS-1:0] way_vec_t;
  typedef logic [DEP_COUNT_W-1:0] dep_count_t;

  // Link of a producer at full confidence, as its launch read saw it
  typedef struct packed {
    logic                    valid;
    dep_kind_e               kind;
    dep_hash_t               chash;
    logic [DEP_OFFSET_W-1:0] offset;
  } saturated_t;

  typedef saturated_t [DEP_WAYS-1:0] saturated_set_t;

  // Link without its valid bit and context, as the arrays hold it
  typedef struct packed {
    dep_kind_e               kind;
    logic [DEP_TAG_W-1:0]    ptag;
    dep_hash_t               chash;
    logic [DEP_OFFSET_W-1:0] offset;
    logic [CONF_W-1:0]       conf;
  } dep_body_t;

  typedef dep_body_t [DEP_WAYS-1:0] dep_row_t;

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

  // Learning request registered after its window lookup, with the flags of its producer
  // A lane 1 request of lane 0's load takes the flags from that load's launch data instead.
  typedef struct packed {
    learn_req_t     req;
    tid_t           tid;
    logic           launch_flags;
    saturated_set_t saturated;
  } dep_request_t;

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

  // Join a link body from the arrays with its context from the flops
  function automatic dep_link_t link_of(dep_body_t body, ctx_t ctx);
    return
    '{
        valid: 1'b1,
        kind: body.kind,
        ctx: ctx,
        ptag: body.ptag,
        chash: body.chash,
        offset: body.offset,
        conf: body.conf
    }
    ;
  endfunction

  // Set of a producer or consumer hash, split by thread in partitioned mode
  function automatic dep_set_t dep_set(dep_set_t low, tid_t tid, mode_e mode);
    return mode == MODE_PART ? {tid, low[DEP_SET_W-2:0]} : low;
  endfunction

endpackage
