// Retire training types

package chj_train_pkg;
  import chj_bpu_pkg::*;

  localparam int QUEUE_PTR_W = $clog2(UPDATE_QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = $clog2(UPDATE_QUEUE_DEPTH + 1);

  // Pending write of one BTB way, completed with the block tag at the block end
  typedef struct packed {
    slot_t    slot;
    logic     rvc;
    br_type_e br_type;
    pc_t      target;
  } way_write_t;

  // Outcome of the retired conditional of one TAGE branch slot
  typedef struct packed {
    logic                  provider_we;
    logic [TAGE_CTR_W-1:0] ctr;
    logic [TAGE_U_W-1:0]   u;
    logic                  alloc;
    logic                  taken;
  } tage_slot_acc_t;

  // Block in progress
  typedef struct packed {
    logic                          active;
    logic [BTB_WAYS-1:0]           way_we;
    way_write_t [BTB_WAYS-1:0]     way;
    bim_row_t                      bim_row;
    logic                          bim_trained;
    logic [WINDOW_HW-1:0]          retired;
    tage_slot_acc_t [BR_SLOTS-1:0] tage;
  } accum_t;

  // Allocated branch with the set and way that it took
  typedef struct packed {
    logic                 valid;
    pc_t                  pc;
    ctx_t                 ctx;
    logic [BTB_SET_W-1:0] set;
    logic [BTB_WAY_W-1:0] way;
  } filter_entry_t;

  // Entry 0 is the newest allocation
  typedef filter_entry_t [ALLOC_FILTER_DEPTH-1:0] filter_t;

  // Allocation candidates read in the first cycle of a two-cycle slot
  typedef tage_entry_t [BR_SLOTS-1:0][TAGE_TABLES-1:0] tage_read_t;
  typedef ittage_ctrl_t [ITTAGE_TABLES-1:0] ittage_read_t;

  // TAGE part of an update: provider writes and allocation requests per slot
  typedef struct packed {
    logic                    we;
    logic [TAGE_TABLE_W-1:0] provider;
    tage_entry_t             entry;
  } tage_provider_wr_t;

  typedef struct packed {
    logic                    valid;
    logic [TAGE_TABLE_W-1:0] first;
    logic                    taken;
  } tage_alloc_t;

  typedef struct packed {
    logic [TAGE_TABLES-1:0][TAGE_IDX_W-1:0]       idx;
    logic [TAGE_TABLES-1:0][TAGE_ENTRY_TAG_W-1:0] tag;
    tage_provider_wr_t [BR_SLOTS-1:0]             provider;
    tage_alloc_t [BR_SLOTS-1:0]                   alloc;
  } tage_update_t;

  // ITTAGE part of an update: provider control and target writes, allocation request
  typedef struct packed {
    logic [ITTAGE_TABLES-1:0][ITTAGE_IDX_W-1:0] idx;
    logic [ITTAGE_TABLES-1:0][ITTAGE_TAG_W-1:0] tag;
    logic                                       ctrl_we;
    logic                                       target_we;
    logic [ITTAGE_TABLE_W-1:0]                  provider;
    ittage_ctrl_t                               ctrl;
    logic                                       alloc;
    logic [ITTAGE_TABLE_W-1:0]                  first;
    pc_t                                        target;
  } ittage_update_t;

  // The two flag marks an entry that allocates and needs a two-cycle slot.
  typedef struct packed {
    btb_wr_t        btb;
    bim_wr_t        bim;
    ctx_t           ctx;
    tage_update_t   tage;
    ittage_update_t ittage;
    logic           two;
  } update_t;

  // State that one lane reads and the next lane sees updated
  typedef struct packed {
    accum_t               accum;
    filter_t              filter;
    logic [BTB_WAY_W-1:0] victim;
  } lane_state_t;

  typedef struct packed {
    logic retired_cond;
    logic retired_ind;
    logic retired_ret;
    logic cond_mispredict;
    logic ind_mispredict;
    logic ret_mispredict;
    logic ind_miss_jump;
    logic ind_miss_unpredicted;
    logic ind_miss_no_entry;
    logic ind_miss_no_result;
    logic ind_miss_fsn;
    logic ind_miss_wait_limit;
    logic ind_miss_low_conf;
    logic ind_miss_wrong;
  } lane_events_t;

  typedef struct packed {
    lane_state_t  state;
    logic         alloc;
    logic         push;
    update_t      update;
    lane_events_t events;
    logic         use_alt_valid;
    logic         use_alt_up;
  } lane_result_t;

endpackage
