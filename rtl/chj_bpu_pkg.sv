// Chojnice-BPU shared definitions

package chj_bpu_pkg;

  // Threads and addresses
  localparam int NUM_THREADS = 2;
  localparam int TID_W = 1;
  localparam int VA_WIDTH = 39;
  localparam int PC_W = VA_WIDTH - 1;
  localparam int FETCH_BYTES = 32;
  localparam int WINDOW_HW = FETCH_BYTES / 2;
  localparam int SLOT_W = 4;
  localparam int WINDOW_W = PC_W - SLOT_W;
  localparam int LEN_W = 5;
  localparam int XLEN = 64;
  localparam int DWORD_ADDR_W = XLEN - 3;

  // Context
  localparam int PRIV_W = 2;
  localparam int ASID_W = 16;
  localparam int CID_W = 3;
  localparam int CIDS_PER_THREAD = 1 << CID_W;
  localparam int CTX_W = TID_W + PRIV_W + CID_W;

  // Sequence numbers and queue
  // Proofs may shorten the sequence numbers and the queue
`ifdef CHJ_FORMAL_FSN_W
  localparam int FSN_W = `CHJ_FORMAL_FSN_W;
`else
  localparam int FSN_W = 16;
`endif
`ifdef CHJ_FORMAL_FTQ_DEPTH
  localparam int FTQ_DEPTH = `CHJ_FORMAL_FTQ_DEPTH;
`else
  localparam int FTQ_DEPTH = 64;
`endif
  localparam int FTQ_IDX_W = $clog2(FTQ_DEPTH);
  localparam int FTQ_SHARE_SMT = FTQ_DEPTH / NUM_THREADS;
  localparam int FTQ_CNT_W = FTQ_IDX_W + 1;
  localparam int FSN_LOW_W = FTQ_IDX_W + 1;
  localparam int FTQ_META_BANKS = 4;
  localparam int RETIRE_LANES = 2;
  localparam int SNOOP_LANES = 2;
  localparam int EPOCH_W = 8;

  // L0 BTB
  localparam int L0_ENTRIES = 64;
  localparam int L0_IDX_W = $clog2(L0_ENTRIES);
  localparam int L0_TAG_W = 16;

  // Main BTB
  localparam int BTB_SETS = 1024;
  localparam int BTB_WAYS = 4;
  localparam int BTB_SET_W = $clog2(BTB_SETS);
  localparam int BTB_WAY_W = $clog2(BTB_WAYS);
  localparam int BTB_TAG_W = 17;
  localparam int ALLOC_FILTER_DEPTH = 4;

  // Direction predictor
  localparam int BR_SLOTS = 2;
  localparam int BIM_ROWS = 2048;
  localparam int BIM_IDX_W = $clog2(BIM_ROWS);
  localparam int TAGE_TABLES = 6;
  localparam int TAGE_ROWS = 1024;
  localparam int TAGE_IDX_W = $clog2(TAGE_ROWS);
  localparam int TAGE_TAG_W = 11;
  // Entry tags add the index hash bit that partitioned mode gives to the thread
  localparam int TAGE_ENTRY_TAG_W = TAGE_TAG_W + 1;
  localparam int GHR_LEN = 512;
  localparam int GHR_PTR_W = $clog2(GHR_LEN);
  localparam int TAGE_TAG2_W = TAGE_TAG_W - 2;
  localparam int TAGE_CTR_W = 3;
  localparam int TAGE_U_W = 2;
  localparam int TAGE_TABLE_W = $clog2(TAGE_TABLES);
  localparam int USE_ALT_W = 4;

  // Indirect predictor
  localparam int PHR_W = 64;
  localparam int ITTAGE_TABLES = 4;
  localparam int ITTAGE_ROWS = 256;
  localparam int ITTAGE_IDX_W = $clog2(ITTAGE_ROWS);
  localparam int ITTAGE_TAG_W = 10;
  localparam int ITTAGE_TABLE_W = $clog2(ITTAGE_TABLES);

  // Return stack
  localparam int RAS_DEPTH = 32;
  localparam int RAS_PTR_W = $clog2(RAS_DEPTH);
  localparam int RAS_QPTR_W = RAS_PTR_W + 1;
  localparam int RAS_DEPTH_W = RAS_PTR_W + 1;
  localparam int RAS_PUSH_LIMIT = RAS_DEPTH - 2;

  // Dependence predictor, pre-computation and correspondence
  localparam int PRODUCER_WINDOW = 16;
  localparam int DEP_SETS = 64;
  localparam int DEP_WAYS = 4;
  localparam int CHAINS = 8;
  localparam int CHAIN_LOADS = 4;
  localparam int STRIDE_ENTRIES = 32;
`ifdef CHJ_FORMAL_POT_ENTRIES
  localparam int POT_ENTRIES = `CHJ_FORMAL_POT_ENTRIES;
`else
  localparam int POT_ENTRIES = 32;
`endif
`ifdef CHJ_FORMAL_POT_INSTANCES
  localparam int POT_INSTANCES = `CHJ_FORMAL_POT_INSTANCES;
`else
  localparam int POT_INSTANCES = 8;
`endif
`ifdef CHJ_FORMAL_PBT_ENTRIES
  localparam int PBT_ENTRIES = `CHJ_FORMAL_PBT_ENTRIES;
`else
  localparam int PBT_ENTRIES = 32;
`endif
  localparam int PBT_IDX_W = $clog2(PBT_ENTRIES);
  localparam int PCL_TAG_W = 4;
  localparam int CONF_W = 2;

  // Pre-computation path sizes
  localparam int DEP_HASH_W = 10;
  localparam int DEP_SET_W = $clog2(DEP_SETS);
  // The producer tag also holds the top set bit, which the partitioned set gives up.
  localparam int DEP_TAG_W = DEP_HASH_W - DEP_SET_W + 1;
  localparam int DEP_OFFSET_W = 12;
  localparam int LEARN_QUEUE_DEPTH = 8;
  localparam int LEARN_URGENT = 4;
  localparam int PCL_QUEUE_DEPTH = 2;
  localparam int CHAIN_IDX_W = $clog2(CHAINS);
  localparam int CHAIN_CNT_W = $clog2(CHAIN_LOADS + 1);
  localparam int STRIDE_IDX_W = $clog2(STRIDE_ENTRIES);
  localparam int STRIDE_W = 16;
  localparam int POT_IDX_W = $clog2(POT_ENTRIES);
  // The PBT tag keeps the top index bit, which the partitioned index replaces by the thread.
  localparam int PBT_TAG_W = DEP_HASH_W - PBT_IDX_W + 1;
  localparam int LAUNCH_PER_LANE = 2;
  localparam int ADDR_GENS = 2;
  localparam logic [FSN_W-3:0] FSN_QUARTER_LAST = '1;

  // Training and walker
  localparam int UPDATE_QUEUE_DEPTH = 4;
  localparam int WALK_ROWS = BIM_ROWS;
  localparam int WALK_ROW_W = $clog2(WALK_ROWS);

  // Arbitration
  // The floor is the 45% share of the window rounded up, so a proof at a shorter window keeps
  // the rule.
`ifdef CHJ_FORMAL_CREDIT_WINDOW
  localparam int CREDIT_WINDOW = `CHJ_FORMAL_CREDIT_WINDOW;
`else
  localparam int CREDIT_WINDOW = 32;
`endif
  localparam int CREDIT_MIN = (CREDIT_WINDOW * 45 + 99) / 100;

  // Registers
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int WAIT_LIMIT_W = 4;
  // ID register: design code "CHJ" in ASCII, then the release number major.minor (1.0)
  localparam logic [23:0] BPU_ID_DESIGN = 24'h43_484A;
  localparam logic [3:0] BPU_ID_MAJOR = 4'd1;
  localparam logic [3:0] BPU_ID_MINOR = 4'd0;
  localparam logic [31:0] BPU_ID = {BPU_ID_DESIGN, BPU_ID_MAJOR, BPU_ID_MINOR};
  localparam int COUNTERS_PER_THREAD = 64;

  // Basic types
  typedef logic [TID_W-1:0] tid_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [WINDOW_W-1:0] window_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [FSN_W-1:0] fsn_t;
  typedef logic [FSN_LOW_W-1:0] fsn_low_t;
  typedef logic [FSN_W-FSN_LOW_W-1:0] fsn_hi_t;
  typedef logic [PRIV_W-1:0] priv_t;
  typedef logic [ASID_W-1:0] asid_t;
  typedef logic [CID_W-1:0] cid_t;
  typedef logic [FTQ_IDX_W-1:0] ftq_idx_t;
  typedef logic [FTQ_CNT_W-1:0] ftq_cnt_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [DWORD_ADDR_W-1:0] dword_addr_t;
  typedef logic [PCL_TAG_W-1:0] pcl_tag_t;
  typedef logic [WALK_ROW_W-1:0] walk_row_t;

  localparam priv_t PRIV_U = 2'd0;
  localparam priv_t PRIV_S = 2'd1;
  localparam priv_t PRIV_M = 2'd3;

  typedef enum logic [2:0] {
    BR_NONE  = 3'd0,
    BR_COND  = 3'd1,
    BR_JAL   = 3'd2,
    BR_JALR  = 3'd3,
    BR_CALL  = 3'd4,
    BR_RET   = 3'd5,
    BR_ICALL = 3'd6
  } br_type_e;

  typedef enum logic [1:0] {
    MODE_SINGLE = 2'd0,
    MODE_SHARED = 2'd1,
    MODE_PART   = 2'd2
  } mode_e;

  typedef enum logic [1:0] {
    REDIR_MISPREDICT = 2'd0,
    REDIR_REPLAY     = 2'd1,
    REDIR_START      = 2'd2
  } redir_kind_e;

  typedef enum logic {
    REDIR_SRC_PREDECODE = 1'b0,
    REDIR_SRC_EXECUTE   = 1'b1
  } redir_src_e;

  typedef enum logic {
    PCL_DATA     = 1'b0,
    PCL_NO_TRANS = 1'b1
  } pcl_status_e;

  typedef enum logic [2:0] {
    FLUSH_NONE        = 3'd0,
    FLUSH_ALL         = 3'd1,
    FLUSH_THREAD      = 3'd2,
    FLUSH_THREAD_PRIV = 3'd3,
    FLUSH_THREAD_ASID = 3'd4
  } flush_kind_e;

  typedef struct packed {
    tid_t  tid;
    priv_t priv;
    cid_t  cid;
  } ctx_t;

  // Block prediction: L0 payload, s2 result and FTQ request fields
  typedef struct packed {
    slot_t      end_slot;
    logic       end_rvc;
    br_type_e   end_type;
    logic       taken;
    pc_t        next_pc;
    logic [1:0] hist_cnt;
    logic [1:0] hist_dir;
  } block_pred_t;

  typedef struct packed {
    pc_t         start_pc;
    block_pred_t pred;
  } ftq_req_t;

  typedef struct packed {
    tid_t     tid;
    fsn_t     fsn;
    pc_t      start_pc;
    len_t     len;
    logic     taken;
    slot_t    end_slot;
    br_type_e end_type;
    pc_t      next_pc;
  } fetch_req_t;

  // Redirect as accepted by the FTQ and broadcast to every unit
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    redir_kind_e kind;
    redir_src_e  src;
    fsn_t        fsn;
    slot_t       slot;
    br_type_e    br_type;
    logic        rvc;
    logic        taken;
    pc_t         new_pc;
    logic        ctx_change;
    ctx_t        ctx;
  } redirect_t;

  // Port-level redirect before the range check
  typedef struct packed {
    logic        valid;
    tid_t        tid;
    redir_kind_e kind;
    fsn_t        fsn;
    slot_t       slot;
    br_type_e    br_type;
    logic        rvc;
    logic        taken;
    pc_t         new_pc;
    priv_t       priv;
    asid_t       asid;
  } redirect_in_t;

  typedef struct packed {
    logic     valid;
    tid_t     tid;
    fsn_t     fsn;
    slot_t    slot;
    br_type_e br_type;
    logic     rvc;
    logic     taken;
    pc_t      target;
    logic     block_end;
  } retire_t;

  typedef struct packed {
    logic             valid;
    tid_t             tid;
    fsn_t             fsn;
    pc_t              pc;
    xlen_t            addr;
    logic [11:0]      imm;
    logic [1:0]       size;
    xlen_t            value;
  } snoop_t;

  // Pre-computation path
  typedef logic [DEP_HASH_W-1:0] dep_hash_t;
  typedef logic [CHAIN_IDX_W-1:0] chain_idx_t;
  typedef logic [POT_IDX_W-1:0] pot_idx_t;
  typedef logic [PBT_IDX_W-1:0] pbt_idx_t;

  typedef enum logic {
    DEP_L2L = 1'b0,
    DEP_L2J = 1'b1
  } dep_kind_e;

  // Dependence table link (37 bits)
  typedef struct packed {
    logic                     valid;
    dep_kind_e                kind;
    ctx_t                     ctx;
    logic [DEP_TAG_W-1:0]     ptag;
    dep_hash_t                chash;
    logic [DEP_OFFSET_W-1:0]  offset;
    logic [CONF_W-1:0]        conf;
  } dep_link_t;

  // Learning request, also a learning queue entry
  typedef struct packed {
    logic                    valid;
    dep_kind_e               kind;
    ctx_t                    ctx;
    dep_hash_t               phash;
    dep_hash_t               chash;
    logic [DEP_OFFSET_W-1:0] offset;
  } learn_req_t;

  // FTQ check of one snoop lane in P0 (combinational, late)
  typedef struct packed {
    logic ok;            // in flight at the start of the cycle, not dropped by a redirect, mode allows it
    logic stale;         // the block was predicted before a selective walk of its thread
    logic not_inflight;  // counts snoops_dropped
    ctx_t ctx;           // context of the snoop's block
  } snoop_chk_t;

  // Snoop in P1, dep pred to pce; valid already masked by the P1 drop. Its launch read arrives in P2.
  typedef struct packed {
    logic                       valid;
    tid_t                       tid;
    ctx_t                       ctx;
    fsn_t                       fsn;
    pc_t                        pc;
    dep_hash_t                  hash;
    xlen_t                      addr;
    xlen_t                      value;
  } launch_rec_t;

  // Load-to-jalr learning record of one retire lane, train to dep pred, training stage
  typedef struct packed {
    logic valid;
    tid_t tid;
    ctx_t ctx;
    pc_t  pc;
    pc_t  target;
  } l2j_rec_t;

  // Shared read port: pce asks for the links of one consumer hash, dep pred returns the set
  typedef struct packed {
    logic      valid;
    dep_hash_t chash;
  } dep_rd_req_t;

  // Pre-computation port request and response
  typedef struct packed {
    pcl_tag_t    tag;
    tid_t        tid;
    priv_t       priv;
    asid_t       asid;
    dword_addr_t addr;
  } pcl_req_t;

  typedef struct packed {
    logic        valid;
    pcl_tag_t    tag;
    pcl_status_e status;
    xlen_t       data;
  } pcl_rsp_t;

  // Chain summary for the wait rule, pce to corr, state at the start of the cycle
  typedef struct packed {
    logic valid;       // entry holds a chain that is not aborted
    tid_t tid;
    ctx_t ctx;
    pc_t  opc;
    fsn_t ofsn;
    logic lookahead;
  } chain_info_t;

  // PBT result and entry
  typedef struct packed {
    logic valid;
    pc_t  target;
    pc_t  opc;
    fsn_t ofsn;
  } pbt_result_t;

  typedef struct packed {
    logic                 valid;
    logic [PBT_TAG_W-1:0] tag;
    ctx_t                 ctx;
    logic [CONF_W-1:0]    conf;
    pbt_result_t          simple;
    pbt_result_t          lookahead;
  } pbt_entry_t;

  // Completion, pce to corr, written at the end of the cycle
  typedef struct packed {
    logic        valid;
    dep_hash_t   jalr_hash;
    ctx_t        ctx;
    logic        lookahead;
    pbt_result_t result;
  } pce_complete_t;

  // PBT confidence update of one retire lane, train to corr, training stage
  typedef struct packed {
    logic     valid;
    pbt_idx_t idx;
    logic [PBT_TAG_W-1:0] tag;
    ctx_t     ctx;
    logic     correct;
  } pbt_conf_upd_t;

  // s1 candidate jalr of the block in s1, pipe to corr
  typedef struct packed {
    logic  valid;
    tid_t  tid;
    ctx_t  ctx;
    pc_t   start_pc;
    slot_t jalr_slot;
  } pce_s1_req_t;

  // Indirect-miss cause of a block that ends in a jalr or indirect call, decided in s2
  typedef enum logic [2:0] {
    IND_CAUSE_NONE       = 3'd0,
    IND_CAUSE_WRONG      = 3'd1,
    IND_CAUSE_LOW_CONF   = 3'd2,
    IND_CAUSE_WAIT_LIMIT = 3'd3,
    IND_CAUSE_NO_ENTRY   = 3'd4,
    IND_CAUSE_NO_RESULT  = 3'd5,
    IND_CAUSE_FSN        = 3'd6
  } ind_cause_e;

  typedef struct packed {
    ind_cause_e cause;
    slot_t      end_slot;
  } ind_miss_t;

  // s2 check result, corr to pipe; the pipe uses target only when the final end type is jalr or indirect call
  typedef struct packed {
    logic      usable;
    logic      used;
    logic      lookahead;
    pbt_idx_t  pbt_idx;
    pc_t       target;
    ind_miss_t miss;
    logic      wait_req;  // the block waits if it is live, unmarked, and ends in its candidate jalr
  } pce_s2_resp_t;

  // s2 block written into the FTQ, pipe to corr, for the POT push and the scrub
  typedef struct packed {
    logic  valid;
    tid_t  tid;
    ctx_t  ctx;
    fsn_t  fsn;
    pc_t   start_pc;
    slot_t end_slot;
  } pce_s2_push_t;

  function automatic dep_hash_t dep_hash(pc_t pc);
    return pc[9:0] ^ pc[19:10] ^ pc[29:20] ^ {2'b0, pc[37:30]};
  endfunction

  // Producer tag of a hash
  function automatic logic [DEP_TAG_W-1:0] dep_tag(dep_hash_t hash);
    return hash[DEP_HASH_W-1:DEP_HASH_W-DEP_TAG_W];
  endfunction

  function automatic logic [PBT_TAG_W-1:0] pbt_tag(dep_hash_t hash);
    return hash[DEP_HASH_W-1:DEP_HASH_W-PBT_TAG_W];
  endfunction

  // Sv39 byte address of a halfword PC, as a 64-bit value
  function automatic xlen_t pc_to_va(pc_t pc);
    return {{(XLEN - PC_W - 1) {pc[PC_W-1]}}, pc, 1'b0};
  endfunction

  // A pre-computed value is a usable target when bits 63 to 38 agree
  function automatic logic pce_target_ok(xlen_t value);
    return &value[XLEN-1:PC_W] || ~|value[XLEN-1:PC_W];
  endfunction

  // Global history length of each TAGE table
  function automatic int tage_hist_len(int table_index);
    return 8 << table_index;
  endfunction

  // Path history bits of each ITTAGE table
  function automatic int ittage_hist_len(int table_index);
    return 8 << table_index;
  endfunction

  // Folded global history of one TAGE table: index fold and two tag folds
  typedef struct packed {
    logic [TAGE_IDX_W-1:0]  idx;
    logic [TAGE_TAG_W-1:0]  tag;
    logic [TAGE_TAG2_W-1:0] tag2;
  } tage_fold_t;

  // Speculative history of one thread, as a checkpoint and as the s0 read request sees it
  typedef struct packed {
    logic [GHR_PTR_W-1:0]          ghr_ptr;
    logic [PHR_W-1:0]              phr;
    tage_fold_t [TAGE_TABLES-1:0]  fold;
  } hist_ckpt_t;

  // Speculative return-stack pointers of one thread
  typedef struct packed {
    logic                   top_valid;
    logic [RAS_QPTR_W-1:0]  top;
    logic [RAS_QPTR_W-1:0]  alloc;
    logic [RAS_DEPTH_W-1:0] depth;
  } ras_ckpt_t;

  // Main BTB entry, one per way and array row
  typedef struct packed {
    logic                 valid;
    logic [BTB_TAG_W-1:0] tag;
    ctx_t                 ctx;
    slot_t                slot;
    logic                 rvc;
    br_type_e             br_type;
    pc_t                  target;
  } btb_entry_t;

  localparam int BTB_ENTRY_W = $bits(btb_entry_t);

  typedef struct packed {
    logic                 valid;
    logic [BTB_WAY_W-1:0] way;
    slot_t                slot;
    logic                 rvc;
    br_type_e             br_type;
    pc_t                  target;
  } btb_hit_t;

  // Per-way summary kept for training
  typedef struct packed {
    logic     valid;
    logic     hit;
    slot_t    slot;
    logic     rvc;
    br_type_e br_type;
  } btb_way_meta_t;

  // The jalr candidate is the first unconditional hit of the sort, when it is a jalr
  typedef struct packed {
    btb_hit_t [BTB_WAYS-1:0]      hits;
    btb_way_meta_t [BTB_WAYS-1:0] ways;
    logic                         jalr_valid;
    slot_t                        jalr_slot;
  } btb_resp_t;

  typedef struct packed {
    logic [BTB_WAYS-1:0]  way_we;
    logic [BTB_SET_W-1:0] set;
    btb_entry_t [BTB_WAYS-1:0] data;
  } btb_wr_t;

  // Bimodal base row, two branch slots and a context tag
  typedef struct packed {
    logic                  valid;
    ctx_t                  ctx;
    logic [BR_SLOTS-1:0][1:0] ctr;
  } bim_row_t;

  localparam int BIM_ROW_W = $bits(bim_row_t);
  localparam logic [1:0] BIM_CTR_RESET = 2'b10;

  typedef struct packed {
    logic                 we;
    logic [BIM_IDX_W-1:0] idx;
    bim_row_t             row;
  } bim_wr_t;

  // Read request issued in s0 to every SRAM table
  typedef struct packed {
    logic       valid;
    tid_t       tid;
    ctx_t       ctx;
    pc_t        pc;
    mode_e      mode;
    hist_ckpt_t hist;
  } pred_req_t;

  typedef struct packed {
    logic [BIM_IDX_W-1:0] idx;
    bim_row_t             row;
    logic [BR_SLOTS-1:0]  ctr_hit;
  } bim_resp_t;

  // TAGE tagged entry
  typedef struct packed {
    logic                        valid;
    logic [TAGE_ENTRY_TAG_W-1:0] tag;
    ctx_t                        ctx;
    logic [TAGE_CTR_W-1:0]       ctr;
    logic [TAGE_U_W-1:0]         u;
  } tage_entry_t;

  localparam int TAGE_ENTRY_W = $bits(tage_entry_t);

  // TAGE provider record of one branch slot
  typedef struct packed {
    logic                    provider_valid;
    logic [TAGE_TABLE_W-1:0] provider;
    logic [TAGE_CTR_W-1:0]   provider_ctr;
    logic [TAGE_U_W-1:0]     provider_u;
    logic                    alt_dir;
  } tage_slot_meta_t;

  typedef struct packed {
    logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0]       idx;
    logic [TAGE_TABLES-1:0][TAGE_ENTRY_TAG_W-1:0] tag;
    tage_slot_meta_t [BR_SLOTS-1:0]               slot;
  } tage_meta_t;

  // s1 response of the direction predictor, one final direction per branch slot
  typedef struct packed {
    logic [BR_SLOTS-1:0] dir;
    tage_meta_t          meta;
  } tage_resp_t;

  // Training access to the tagged tables, whole entries per table and slot
  typedef struct packed {
    logic [BR_SLOTS-1:0]                    re;
    logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0] idx;
  } tage_rd_t;

  typedef struct packed {
    logic [BR_SLOTS-1:0][TAGE_TABLES-1:0]                   we;
    logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0]                 idx;
    tage_entry_t [BR_SLOTS-1:0][TAGE_TABLES-1:0]            data;
  } tage_wr_t;

  // Use-alternate counter step of one retired conditional, for the counter of its block's context
  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic up;
  } use_alt_upd_t;

  // ITTAGE control entry, the target is kept in its own array
  typedef struct packed {
    logic                    valid;
    logic [ITTAGE_TAG_W-1:0] tag;
    ctx_t                    ctx;
    logic [CONF_W-1:0]       conf;
    logic                    u;
  } ittage_ctrl_t;

  localparam int ITTAGE_CTRL_W = $bits(ittage_ctrl_t);

  typedef struct packed {
    logic [ITTAGE_TABLES-1:0][ITTAGE_IDX_W-1:0] idx;
    logic [ITTAGE_TABLES-1:0][ITTAGE_TAG_W-1:0] tag;
    logic                                       provider_valid;
    logic [ITTAGE_TABLE_W-1:0]                  provider;
    logic [CONF_W-1:0]                          provider_conf;
    logic                                       provider_u;
  } ittage_meta_t;

  // s1 response of the indirect predictor
  typedef struct packed {
    pc_t          target;
    ittage_meta_t meta;
  } ittage_resp_t;

  typedef struct packed {
    logic                                       re;
    logic [ITTAGE_TABLES-1:0][ITTAGE_IDX_W-1:0] idx;
  } ittage_rd_t;

  typedef struct packed {
    logic [ITTAGE_TABLES-1:0]                   ctrl_we;
    logic [ITTAGE_TABLES-1:0]                   target_we;
    logic [ITTAGE_TABLES-1:0][ITTAGE_IDX_W-1:0] idx;
    ittage_ctrl_t [ITTAGE_TABLES-1:0]           ctrl;
    pc_t                                        target;
  } ittage_wr_t;

  typedef struct packed {
    logic                 usable;
    logic                 used;
    logic                 lookahead;
    logic [PBT_IDX_W-1:0] pbt_idx;
    pc_t                  target;
    logic                 ittage_agree;
    ind_miss_t            miss;
  } pce_meta_t;

  // Training metadata stored per block in the FTQ
  typedef struct packed {
    epoch_t                       epoch;
    ctx_t                         ctx;
    pc_t                          start_pc;
    btb_way_meta_t [BTB_WAYS-1:0] btb;
    logic [BIM_IDX_W-1:0]         bim_idx;
    bim_row_t                     bim_row;
    logic [BR_SLOTS-1:0]          cond_valid;
    slot_t [BR_SLOTS-1:0]         cond_slot;
    logic [BR_SLOTS-1:0]          cond_dir;
    tage_meta_t                   tage;
    ittage_meta_t                 ittage;
    pce_meta_t                    pce;
  } meta_t;

  localparam int META_W = $bits(meta_t);

  // Checkpoint of a block: history and return-stack state before it, and the block's own window
  // and predicted conditionals, which a repair at one of its slots applies again
  typedef struct packed {
    window_t              window;
    logic [1:0]           cond_cnt;
    slot_t [BR_SLOTS-1:0] cond_slot;
    logic [BR_SLOTS-1:0]  cond_dir;
    hist_ckpt_t           hist;
    ras_ckpt_t            ras;
  } ckpt_t;

  localparam int CKPT_W = $bits(ckpt_t);

  // Repair of one thread, one cycle after its mispredict or start redirect was accepted
  // A clear resets the thread's histories, and restore and apply then act on the return stack only
  typedef struct packed {
    logic     valid;
    logic     restore;
    logic     apply;
    logic     clear;
    ckpt_t    ckpt;
    slot_t    slot;
    br_type_e br_type;
    logic     rvc;
    logic     taken;
    pc_t      new_pc;
  } repair_t;

  // Return-stack prediction read by s2
  typedef struct packed {
    logic valid;
    pc_t  pc;
  } ras_pred_t;

  // s2 write into the FTQ
  typedef struct packed {
    logic     valid;
    tid_t     tid;
    ftq_req_t req;
    ckpt_t    ckpt;
    meta_t    meta;
  } ftq_wr_t;

  // Block end of an FTQ entry after a mispredict truncated it
  typedef struct packed {
    logic     end_rvc;
    br_type_e end_type;
    logic     taken;
    pc_t      next_pc;
  } ftq_trunc_t;

  // Retire record with the block's stored metadata, one cycle after the port. ras_push marks a
  // block-end record whose block ends in a call or indirect call after any truncation.
  typedef struct packed {
    logic    valid;
    retire_t rec;
    meta_t   meta;
    slot_t   start_slot;
    logic    redirected;
    slot_t   redirect_slot;
    logic    ras_push;
  } train_rec_t;

  // L0 lookup result and s2 training write
  typedef struct packed {
    logic                hit;
    logic [L0_IDX_W-1:0] idx;
    block_pred_t         pred;
  } l0_resp_t;

  typedef struct packed {
    logic                valid;
    logic                hit;
    logic [L0_IDX_W-1:0] idx;
    pc_t                 pc;
    ctx_t                ctx;
    block_pred_t         pred;
  } l0_wr_t;

  // Flush selection and walker step
  typedef struct packed {
    flush_kind_e kind;
    tid_t        tid;
    priv_t       priv;
    cid_t        cid;
  } flush_sel_t;

  // Walker step. active is set only in a cycle that reaches the RAM arrays (a clean walk cycle or
  // one cycle of a selective step), so the existing "no prediction read with a walk" checks hold.
  typedef struct packed {
    logic       active;  // clean cycle, or rd or wr cycle of a selective step
    logic       clean;   // clean walk: write row zero (every array whose depth exceeds row)
    logic       rd;      // first cycle of a selective step: read row of every array that has one
    logic       wr;      // second cycle: write zero where the row held a match
    logic       late;    // partitioned mode: wr is two cycles after rd, use the compare held for sel.tid
    mode_e      mode;    // mode of the walk, picks the row mapping below
    walk_row_t  row;     // clean: row i; selective: step j
    flush_sel_t sel;     // selective: kind (2 thread, 3 thread and priv, 4 thread and cid), tid, priv, cid
  } walk_t;

  // One-cycle clear of the flop tables for one thread's selective walk (cycle a+3 of a request in a)
  typedef struct packed {
    logic       valid;
    flush_sel_t sel;
  } flop_clear_t;

  typedef struct packed {
    logic pred_valid;
    tid_t pred_tid;
    logic write_valid;
    tid_t write_tid;
    logic write_first;
    logic walk_valid;   // a selective walk step cycle of walk_tid (first or second)
    tid_t walk_tid;
    logic walk_first;   // first (read) cycle of the step
  } slot_grant_t;

  typedef struct packed {
    logic [NUM_THREADS-1:0] thread_walk;  // STATUS[9:8], bit 8 thread 0
    mode_e mode;
    logic  quiesce;
    logic  walk_busy;     // clean walk running
    logic  init_done;
    logic  mode_pending;
    logic  flush_busy;    // accepted FLUSH command not finished
  } status_t;

  // Selection match of an entry (valid and context)
  function automatic logic sel_match(flush_sel_t sel, logic valid, ctx_t ctx);
    logic m;
    m = valid && ctx.tid == sel.tid;
    case (sel.kind)
      FLUSH_THREAD_PRIV: m = m && ctx.priv == sel.priv;
      FLUSH_THREAD_ASID: m = m && ctx.cid == sel.cid;
      default: ;
    endcase
    return m;
  endfunction

  // Selective walk row of an array with ROWS rows. thread_top: the array's top index bit is the
  // thread for this walk (every array in partitioned mode, the bimodal array in shared mode).
  function automatic logic walk_reaches(walk_t w, int unsigned rows, logic thread_top);
    return thread_top ? 32'(w.row) < (rows >> 1) : 32'(w.row) < rows;
  endfunction

  function automatic walk_row_t walk_row(walk_t w, int unsigned rows, logic thread_top);
    walk_row_t r;
    r = w.row;
    if (thread_top) begin
      r = (w.row & walk_row_t'((rows >> 1) - 1)) | (walk_row_t'(w.sel.tid) * walk_row_t'((rows >> 1)));
    end
    return r;
  endfunction

  // Control fields from the registers
  typedef struct packed {
    mode_e                   mode_req;
    logic                    pce_en;
    logic                    lookahead_en;
    logic [CONF_W-1:0]       conf_threshold;
    logic [WAIT_LIMIT_W-1:0] wait_limit;
  } ctrl_t;


  // Sticky error flags, one per cause
  typedef struct packed {
    logic pcl_tag;
    logic update_drop;
    logic retire_order;
    logic retire_range;
    logic redirect_range;
  } err_t;

  localparam int ERR_W = $bits(err_t);

  // Per-thread event increments for the counters
  typedef struct packed {
    logic [1:0] ind_miss_wrong;
    logic [1:0] ind_miss_low_conf;
    logic [1:0] ind_miss_wait_limit;
    logic [1:0] ind_miss_fsn;
    logic [1:0] ind_miss_no_result;
    logic [1:0] ind_miss_no_entry;
    logic [1:0] ind_miss_unpredicted;
    logic [1:0] ind_miss_jump;
    logic [1:0] learn_filtered;
    logic [1:0] launch_dropped;
    logic [1:0] learn_dropped;
    logic [1:0] pce_wait;
    logic [1:0] pred_slots;
    logic [1:0] pcl_rsp_dropped;
    logic [1:0] errors;
    logic [1:0] inputs_dropped;
    logic [1:0] write_stolen;
    logic [1:0] ftq_full;
    logic [1:0] updates_dropped;
    logic [1:0] snoops_dropped;
    logic [1:0] pce_correct;
    logic [1:0] pce_used;
    logic [1:0] pce_usable;
    logic [1:0] chain_no_trans;
    logic [1:0] chain_aborted;
    logic [1:0] chain_completed;
    logic [1:0] chain_launched;
    logic [1:0] ret_mispredict;
    logic [1:0] ind_mispredict;
    logic [1:0] cond_mispredict;
    logic [1:0] retired_ret;
    logic [1:0] retired_ind;
    logic [1:0] retired_cond;
    logic [1:0] redir_start;
    logic [1:0] redir_replay;
    logic [1:0] redir_execute;
    logic [1:0] redir_predecode;
    logic [1:0] overrides;
    logic [1:0] l0_hits;
    logic [1:0] blocks;
  } events_t;

  localparam int EVENTS = $bits(events_t) / 2;

  // Increment of an event that occurred count times in one cycle, at most 3
  function automatic logic [1:0] event_increment(logic [3:0] count);
    return count > 4'd3 ? 2'd3 : count[1:0];
  endfunction

  // Bit picks
  // Every pick works at the widest vector that a unit passes it. The caller zero-extends its
  // vector to pick_vec_t and cuts the result back to its own width, so a new caller with a wider
  // vector must add its width to PICK_W (CHAINS + 1 is the engine's candidate count).
  function automatic int pick_max(int a, int b);
    return a > b ? a : b;
  endfunction

  localparam int PICK_W = pick_max(
      pick_max(L0_ENTRIES, PRODUCER_WINDOW), pick_max(DEP_WAYS, CHAINS + 1)
  );
  localparam int PICK_IDX_W = $clog2(PICK_W);

  typedef logic [PICK_W-1:0] pick_vec_t;
  typedef logic [PICK_IDX_W-1:0] pick_idx_t;

  // Flag the bits that have a set bit below them, with a log-depth prefix OR
  function automatic pick_vec_t set_below(pick_vec_t bits);
    pick_vec_t seen;
    seen = bits;
    for (int level = 0; level < PICK_IDX_W; level++) begin
      seen = seen | (seen << (1 << level));
    end
    return seen << 1;
  endfunction

  // Keep the lowest set bit
  function automatic pick_vec_t lowest_set(pick_vec_t bits);
    return bits & ~set_below(bits);
  endfunction

  // Encode a one-hot or zero vector
  function automatic pick_idx_t onehot_index(pick_vec_t onehot);
    pick_idx_t index;
    index = '0;
    for (int i = 0; i < PICK_W; i++) begin
      if (onehot[i]) begin
        index = index | pick_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Helpers
  function automatic window_t pc_window(pc_t pc);
    return pc[PC_W-1:SLOT_W];
  endfunction

  function automatic slot_t pc_slot(pc_t pc);
    return pc[SLOT_W-1:0];
  endfunction

  function automatic logic br_is_taken_type(br_type_e t);
    return t inside {BR_JAL, BR_JALR, BR_CALL, BR_RET, BR_ICALL};
  endfunction

  function automatic logic br_is_indirect(br_type_e t);
    return t inside {BR_JALR, BR_RET, BR_ICALL};
  endfunction

  // Age compare of two sequence numbers of one thread, modulo 2^FSN_W
  function automatic logic fsn_older(fsn_t a, fsn_t b);
    fsn_t diff;
    diff = a - b;
    return diff[FSN_W-1];
  endfunction

  // Squash of a sequence number by a redirect of its thread at base
  // The redirect drops every FSN after base and before the tail, and base itself when at_base
  // holds. Base is in flight, so the span (tail - base) is at most the queue depth and an FSN
  // squashed lies less than 2^FSN_LOW_W past base. The distance is therefore taken on the low
  // bits, and the high bits only have to equal those of base, or of base plus one when the low
  // subtraction borrows. No full-width subtract or compare sits on the path, and neither head
  // nor the FSN wraparound enter it. Span and base_hi_next depend on the redirect alone.
  function automatic logic fsn_squashed(fsn_t fsn, fsn_t base, fsn_hi_t base_hi_next,
                                        fsn_low_t span, logic at_base);
    logic [FSN_LOW_W:0] low;
    logic               hi_ok;
    low = {1'b0, fsn[FSN_LOW_W-1:0]} - {1'b0, base[FSN_LOW_W-1:0]};
    hi_ok = low[FSN_LOW_W] ? fsn[FSN_W-1:FSN_LOW_W] == base_hi_next
                           : fsn[FSN_W-1:FSN_LOW_W] == base[FSN_W-1:FSN_LOW_W];
    if (low[FSN_LOW_W-1:0] == '0) begin
      return hi_ok && at_base;
    end
    return hi_ok && low[FSN_LOW_W-1:0] < span;
  endfunction

  function automatic fsn_hi_t fsn_hi_next(fsn_t base);
    return base[FSN_W-1:FSN_LOW_W] + fsn_hi_t'(1);
  endfunction

  function automatic fsn_low_t fsn_span(fsn_t base, fsn_t tail);
    return fsn_low_t'(tail - base);
  endfunction

  // Request length in halfwords, straddle halfword included for fall-through blocks
  function automatic len_t req_length(slot_t start_slot, block_pred_t pred);
    len_t end_len;
    if (pred.end_type == BR_NONE) begin
      end_len = len_t'(2);
    end else begin
      end_len = pred.end_rvc ? len_t'(1) : len_t'(2);
    end
    return len_t'(pred.end_slot) - len_t'(start_slot) + end_len;
  endfunction

  function automatic logic [BTB_SET_W-1:0] btb_set(pc_t pc, tid_t tid, mode_e mode);
    window_t w;
    w = pc_window(pc);
    if (mode == MODE_PART) begin
      return {tid, w[BTB_SET_W-2:0]};
    end
    return w[BTB_SET_W-1:0];
  endfunction

  // Keep the set bit that the partitioned set gives up above the folded window bits
  function automatic logic [BTB_TAG_W-1:0] btb_tag(pc_t pc);
    localparam int FOLD_W = BTB_TAG_W - 1;
    window_t w;
    w = pc_window(pc);
    return {
      w[BTB_SET_W-1],
      w[BTB_SET_W+FOLD_W-1:BTB_SET_W]
          ^ {{(2*FOLD_W+BTB_SET_W-WINDOW_W){1'b0}}, w[WINDOW_W-1:BTB_SET_W+FOLD_W]}
    };
  endfunction

  function automatic logic [BIM_IDX_W-1:0] bim_index(pc_t pc, ctx_t ctx, mode_e mode);
    logic [BIM_IDX_W-2:0] hash;
    logic                 top;
    hash = pc[BIM_IDX_W-2:0] ^ pc[2*BIM_IDX_W-3:BIM_IDX_W-1];
    top = (mode == MODE_SINGLE) ? pc[2*BIM_IDX_W-2] : ctx.tid;
    return {top, hash[BIM_IDX_W-2:1], ctx.priv != PRIV_U};
  endfunction

  function automatic logic [L0_TAG_W-1:0] l0_tag(pc_t pc);
    return pc[L0_TAG_W-1:0] ^ pc[2*L0_TAG_W-1:L0_TAG_W]
         ^ {{(3*L0_TAG_W-PC_W){1'b0}}, pc[PC_W-1:2*L0_TAG_W]};
  endfunction

endpackage
