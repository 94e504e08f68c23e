// Correspondence unit types

package chj_corr_pkg;
  import chj_bpu_pkg::*;

  localparam int RESULTS = 2;
  localparam int RES_SIMPLE = 0;
  localparam int RES_LOOKAHEAD = 1;

  typedef struct packed {
    logic valid;
    fsn_t fsn;
  } pot_inst_t;

  typedef pot_inst_t [POT_INSTANCES-1:0] pot_list_t;
  typedef logic [$clog2(POT_INSTANCES)-1:0] pot_ptr_t;

  // Squash point of one thread's redirect in this cycle
  typedef struct packed {
    logic    valid;
    logic    pot;
    logic    start;
    logic    replay;
    slot_t   slot;
    fsn_t    base;
    fsn_t    span;
    fsn_hi_t base_hi_next;
  } corr_squash_t;

  // Quarter of the FSN range scrubbed for one thread
  typedef struct packed {
    logic       valid;
    logic [1:0] quarter;
  } corr_scrub_t;

  // POT lookup of one result of the s1 block
  typedef struct packed {
    logic      hit;
    logic      realloc;
    logic      new_alloc;
    pot_inst_t list0;
    pot_inst_t list1;
  } pot_lookup_t;

  // One result of the s2 block as the state stands after the s1 cycle, with the first two
  // instances of its POT list as they were at the start of that cycle
  typedef struct packed {
    pbt_result_t res;
    logic        pot_hit;
    logic        list_valid;
    pot_inst_t   list0;
    pot_inst_t   list1;
  } s2_result_t;

  // Slot test at the base block: past the slot for a mispredict, at or past it for a replay,
  // and any in-flight base for a start
  function automatic logic slot_squashed(slot_t slot, logic start, logic replay, slot_t red_at,
                                         fsn_t span);
    if (start) begin
      return span != '0;
    end
    return replay ? (slot >= red_at) : (slot > red_at);
  endfunction

  function automatic pbt_idx_t pbt_index(logic [PBT_IDX_W-1:0] hash, tid_t tid, mode_e mode);
    if (mode == MODE_PART) begin
      return {tid, hash[PBT_IDX_W-2:0]};
    end
    return hash;
  endfunction

  // Test whether an O at pc lies in a block window between two slots
  function automatic logic in_block(pc_t pc, window_t window, slot_t first, slot_t last);
    return pc_window(pc) == window && pc_slot(pc) >= first && pc_slot(pc) <= last;
  endfunction

endpackage
