// Retire training

module chj_train
  import chj_bpu_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  mode_e                                              i_mode,
    // The queue fills in record fields that training does not read (the return-stack push flag,
    // the pre-computation lookahead flag).
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_rec_t    [ RETIRE_LANES-1:0]                  i_rec,
    input  redirect_t                                          i_redirect_ex,
    input  walk_t                                              i_walk,
    input  slot_grant_t                                        i_grant,
    // Only the useful bit of an ITTAGE allocation candidate is read.
    input  ittage_ctrl_t  [ITTAGE_TABLES-1:0]                  i_ittage_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  epoch_t        [  NUM_THREADS-1:0]                  i_epoch,
    input  logic          [  NUM_THREADS-1:0]                  i_walk_hold,
    input  logic          [  NUM_THREADS-1:0]                  i_queue_clear,
    input  tage_entry_t   [     BR_SLOTS-1:0][TAGE_TABLES-1:0] i_tage_rdata,
    output logic          [  NUM_THREADS-1:0]                  o_write_request,
    output logic          [  NUM_THREADS-1:0]                  o_queue_busy,
    output logic          [ RETIRE_LANES-1:0]                  o_rec_trains,
    output logic          [  NUM_THREADS-1:0]                  o_write_two,
    output btb_wr_t                                            o_btb_wr,
    output bim_wr_t                                            o_bim_wr,
    output tage_rd_t                                           o_tage_rd,
    output tage_wr_t                                           o_tage_wr,
    output use_alt_upd_t  [ RETIRE_LANES-1:0]                  o_use_alt_upd,
    output ittage_rd_t                                         o_ittage_rd,
    output ittage_wr_t                                         o_ittage_wr,
    output l2j_rec_t      [ RETIRE_LANES-1:0]                  o_l2j_rec,
    output pbt_conf_upd_t [ RETIRE_LANES-1:0]                  o_conf_upd,
    output logic                                               o_idle,
    output err_t                                               o_err,
    output events_t       [  NUM_THREADS-1:0]                  o_events
);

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

  typedef struct packed {
    logic valid;
    pc_t  pc;
    ctx_t ctx;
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
  } lane_events_t;

  typedef struct packed {
    lane_state_t  state;
    logic         push;
    update_t      update;
    lane_events_t events;
    logic         use_alt_valid;
    logic         use_alt_up;
  } lane_result_t;

  // Saturating 2-bit counter step
  function automatic logic [1:0] counter_step(logic [1:0] ctr, logic taken);
    if (taken) begin
      return ctr == 2'b11 ? ctr : ctr + 2'b01;
    end
    return ctr == 2'b00 ? ctr : ctr - 2'b01;
  endfunction

  // Saturating steps of the TAGE counter and useful bits
  function automatic logic [TAGE_CTR_W-1:0] tage_ctr_step(logic [TAGE_CTR_W-1:0] ctr, logic taken);
    if (taken) begin
      return &ctr ? ctr : ctr + 1'b1;
    end
    return ctr == '0 ? ctr : ctr - 1'b1;
  endfunction

  function automatic logic [TAGE_U_W-1:0] tage_u_step(logic [TAGE_U_W-1:0] u, logic up);
    if (up) begin
      return &u ? u : u + 1'b1;
    end
    return u == '0 ? u : u - 1'b1;
  endfunction

  // Train one TAGE slot with its retired conditional
  function automatic tage_slot_acc_t tage_slot_train(tage_slot_meta_t slot_meta, logic final_dir,
                                                     logic taken);
    tage_slot_acc_t acc;
    logic           provider_dir;

    acc = '0;
    acc.taken = taken;
    provider_dir = slot_meta.provider_ctr[TAGE_CTR_W-1];
    if (slot_meta.provider_valid) begin
      acc.ctr = tage_ctr_step(slot_meta.provider_ctr, taken);
      acc.u   = slot_meta.provider_u;
      if (provider_dir != slot_meta.alt_dir) begin
        acc.u = tage_u_step(slot_meta.provider_u, provider_dir == taken);
      end
      acc.provider_we = acc.ctr != slot_meta.provider_ctr || acc.u != slot_meta.provider_u;
    end
    acc.alloc = final_dir != taken
        && (!slot_meta.provider_valid || 32'(slot_meta.provider) != TAGE_TABLES - 1);
    return acc;
  endfunction

  // Weak provider that disagreed with the alternate
  function automatic logic use_alt_trains(logic provider_valid, logic [TAGE_CTR_W-1:0] ctr,
                                          logic [TAGE_U_W-1:0] u, logic alt_dir);
    logic provider_weak;
    provider_weak = ctr inside {3'd3, 3'd4} && u == '0;
    return provider_valid && provider_weak && ctr[TAGE_CTR_W-1] != alt_dir;
  endfunction

  // ITTAGE part of the update of a block that ends in a jalr or indirect call
  function automatic ittage_update_t ittage_train(ittage_meta_t ittage_meta, ctx_t ctx,
                                                  logic mispredict, pc_t target);
    ittage_update_t              update;
    logic           [CONF_W-1:0] conf;
    logic                        useful;

    update = '0;
    update.idx = ittage_meta.idx;
    update.tag = ittage_meta.tag;
    update.target = target;
    update.provider = ittage_meta.provider;

    if (ittage_meta.provider_valid) begin
      conf   = ittage_meta.provider_conf;
      useful = 1'b0;
      if (!mispredict) begin
        conf   = &conf ? conf : conf + 1'b1;
        useful = 1'b1;
      end else if (conf != '0) begin
        conf = conf - 1'b1;
      end
      update.ctrl = '{
          valid: 1'b1,
          tag: ittage_meta.tag[ittage_meta.provider],
          ctx: ctx,
          conf: conf,
          u: useful
      };
      update.ctrl_we = conf != ittage_meta.provider_conf || useful != ittage_meta.provider_u;
      update.target_we = mispredict && ittage_meta.provider_conf == '0;
    end

    update.alloc = mispredict
        && (!ittage_meta.provider_valid || 32'(ittage_meta.provider) != ITTAGE_TABLES - 1);
    update.first = ittage_meta.provider_valid ? ittage_meta.provider + 1'b1 : '0;
    return update;
  endfunction

  // Bimodal row that a block update starts from
  function automatic bim_row_t base_row(bim_row_t read_row, ctx_t ctx);
    bim_row_t row;
    if (read_row.valid && read_row.ctx == ctx) begin
      row = read_row;
    end else begin
      row.valid = 1'b1;
      row.ctx   = ctx;
      for (int i = 0; i < BR_SLOTS; i++) begin
        row.ctr[i] = BIM_CTR_RESET;
      end
    end
    return row;
  endfunction

  // Train with one retire record
  // A record that must not train (not valid, stale epoch, walk) arrives here
  // with valid clear and leaves the state untouched.
  function automatic lane_result_t train_lane(lane_state_t state, train_rec_t rec, mode_e mode);
    lane_result_t                    result;
    accum_t                          accum;
    // Of the pre-computation fields only the used flag is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    meta_t                           meta;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_t                           slot;
    br_type_e                        br_type;
    logic                            mispredict;
    logic                            hit;
    logic            [BTB_WAY_W-1:0] hit_way;
    logic                            held;
    logic                            free;
    logic            [BTB_WAY_W-1:0] free_way;
    logic            [BTB_WAY_W-1:0] alloc_way;
    pc_t                             branch_pc;
    way_write_t                      way_write;
    logic            [ BTB_WAYS-1:0] invalidate;
    slot_t                           way_slot;
    tage_slot_meta_t                 slot_meta;

    result = '0;
    result.state = state;
    if (!rec.valid) begin
      return result;
    end

    meta = rec.meta;
    slot = rec.rec.slot;
    br_type = rec.rec.br_type;
    mispredict = rec.redirected && rec.redirect_slot == slot;
    branch_pc = {pc_window(meta.start_pc), slot};
    way_write = '{slot: slot, rvc: rec.rec.rvc, br_type: br_type, target: rec.rec.target};

    // Open the block on its first record
    accum = state.accum;
    if (!accum.active) begin
      accum = '0;
      accum.active = 1'b1;
      accum.bim_row = base_row(meta.bim_row, meta.ctx);
    end

    if (br_type != BR_NONE) begin
      accum.retired[slot] = 1'b1;

      // Train the bimodal counter and the TAGE slot of this conditional
      if (br_type == BR_COND) begin
        for (int i = 0; i < BR_SLOTS; i++) begin
          if (meta.cond_valid[i] && meta.cond_slot[i] == slot) begin
            accum.bim_trained = 1'b1;
            accum.bim_row.ctr[i] = counter_step(accum.bim_row.ctr[i], rec.rec.taken);
            slot_meta = meta.tage.slot[i];
            accum.tage[i] = tage_slot_train(slot_meta, meta.cond_dir[i], rec.rec.taken);
            result.use_alt_valid = use_alt_trains(
                slot_meta.provider_valid,
                slot_meta.provider_ctr,
                slot_meta.provider_u,
                slot_meta.alt_dir
            );
            result.use_alt_up = slot_meta.alt_dir == rec.rec.taken;
          end
        end
      end

      // Find the way that holds this slot
      hit = 1'b0;
      hit_way = '0;
      for (int w = BTB_WAYS - 1; w >= 0; w--) begin
        if (meta.btb[w].hit && meta.btb[w].slot == slot) begin
          hit = 1'b1;
          hit_way = BTB_WAY_W'(w);
        end
      end

      // Correct a hit way
      if (hit) begin
        if (br_type != meta.btb[hit_way].br_type || rec.rec.rvc != meta.btb[hit_way].rvc
            || (rec.rec.taken && mispredict)) begin
          accum.way_we[hit_way] = 1'b1;
          accum.way[hit_way] = way_write;
        end
      end else if (rec.rec.taken) begin
        // Skip a branch allocated recently
        held = 1'b0;
        for (int f = 0; f < ALLOC_FILTER_DEPTH; f++) begin
          if (state.filter[f].valid && state.filter[f].pc == branch_pc
              && state.filter[f].ctx == meta.ctx) begin
            held = 1'b1;
          end
        end

        // Allocate a taken branch that missed
        if (!held) begin
          free = 1'b0;
          free_way = '0;
          for (int w = BTB_WAYS - 1; w >= 0; w--) begin
            if (!meta.btb[w].valid && !accum.way_we[w]) begin
              free = 1'b1;
              free_way = BTB_WAY_W'(w);
            end
          end
          if (free) begin
            alloc_way = free_way;
          end else begin
            alloc_way = state.victim;
            result.state.victim = state.victim + BTB_WAY_W'(1);
          end
          accum.way_we[alloc_way] = 1'b1;
          accum.way[alloc_way] = way_write;

          for (int f = ALLOC_FILTER_DEPTH - 1; f > 0; f--) begin
            result.state.filter[f] = state.filter[f-1];
          end
          result.state.filter[0] = '{valid: 1'b1, pc: branch_pc, ctx: meta.ctx};
        end
      end

      // Count retired branches and their mispredictions
      result.events.retired_cond = br_type == BR_COND;
      result.events.retired_ind = br_type inside {BR_JALR, BR_ICALL};
      result.events.retired_ret = br_type == BR_RET;
      result.events.cond_mispredict = mispredict && br_type == BR_COND;
      result.events.ind_mispredict = mispredict && br_type inside {BR_JALR, BR_ICALL};
      result.events.ret_mispredict = mispredict && br_type == BR_RET;
    end

    // Close the block into one update
    if (rec.rec.block_end) begin
      // Invalidate hit ways between the start and the end that did not retire
      // A way already written by this block keeps that write.
      for (int w = 0; w < BTB_WAYS; w++) begin
        way_slot = meta.btb[w].slot;
        invalidate[w] = meta.btb[w].hit && !accum.way_we[w] && way_slot >= rec.start_slot
            && way_slot <= slot && !accum.retired[way_slot];
      end

      result.update.btb.set = btb_set(meta.start_pc, meta.ctx.tid, mode);
      for (int w = 0; w < BTB_WAYS; w++) begin
        result.update.btb.way_we[w] = accum.way_we[w] || invalidate[w];
        if (accum.way_we[w]) begin
          result.update.btb.data[w] = '{
              valid: 1'b1,
              tag: btb_tag(meta.start_pc),
              ctx: meta.ctx,
              slot: accum.way[w].slot,
              rvc: accum.way[w].rvc,
              br_type: accum.way[w].br_type,
              target: accum.way[w].target
          };
        end
      end

      // Write the row only when a retired conditional trained it
      result.update.bim.we = accum.bim_trained && accum.bim_row != meta.bim_row;
      result.update.bim.idx = meta.bim_idx;
      result.update.bim.row = accum.bim_row;

      // Collect the TAGE provider writes and allocation requests
      result.update.ctx = meta.ctx;
      result.update.tage.idx = meta.tage.idx;
      result.update.tage.tag = meta.tage.tag;
      for (int i = 0; i < BR_SLOTS; i++) begin
        slot_meta = meta.tage.slot[i];
        result.update.tage.provider[i] = '{
            we: accum.tage[i].provider_we,
            provider: slot_meta.provider,
            entry: '{
                valid: 1'b1,
                tag: meta.tage.tag[slot_meta.provider],
                ctx: meta.ctx,
                ctr: accum.tage[i].ctr,
                u: accum.tage[i].u
            }
        };
        result.update.tage.alloc[i] = '{
            valid: accum.tage[i].alloc,
            first: slot_meta.provider_valid ? slot_meta.provider + 1'b1 : '0,
            taken: accum.tage[i].taken
        };
      end

      // Train ITTAGE on an indirect jump that ends the block without a pre-computation
      if (br_type inside {BR_JALR, BR_ICALL} && !meta.pce.used) begin
        result.update.ittage = ittage_train(meta.ittage, meta.ctx, mispredict, rec.rec.target);
      end

      result.update.two = result.update.ittage.alloc;
      result.push = result.update.btb.way_we != '0 || result.update.bim.we
          || result.update.ittage.ctrl_we || result.update.ittage.target_we;
      for (int i = 0; i < BR_SLOTS; i++) begin
        result.update.two |= result.update.tage.alloc[i].valid;
        result.push |= result.update.tage.provider[i].we;
      end
      result.push |= result.update.two;
      accum = '0;
    end

    result.state.accum = accum;
    return result;
  endfunction

  accum_t       [  NUM_THREADS-1:0]                         accum_r;
  filter_t      [  NUM_THREADS-1:0]                         filter_r;
  logic         [    BTB_WAY_W-1:0]                         victim_r;
  logic         [  NUM_THREADS-1:0][         BTB_WAY_W-1:0] victim_part_r;
  logic         [  NUM_THREADS-1:0][         BTB_WAY_W-1:0] victim_part_nxt;
  tage_read_t   [  NUM_THREADS-1:0]                         tage_held_r;
  ittage_read_t [  NUM_THREADS-1:0]                         ittage_held_r;
  tage_read_t                                               tage_rdata;
  ittage_read_t                                             ittage_rdata;
  logic         [  NUM_THREADS-1:0]                         second_pending_r;
  logic                                                     partitioned;
  logic                                                     walk_clean;
  logic                                                     walk_clean_first;
  logic         [  NUM_THREADS-1:0]                         start_clear_r;
  update_t      [  NUM_THREADS-1:0][UPDATE_QUEUE_DEPTH-1:0] queue_r;
  logic         [  NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_head_r;
  logic         [  NUM_THREADS-1:0][       QUEUE_PTR_W-1:0] queue_tail_r;
  logic         [  NUM_THREADS-1:0][       QUEUE_CNT_W-1:0] queue_count_r;

  train_rec_t   [ RETIRE_LANES-1:0]                         lane_rec;
  tid_t         [ RETIRE_LANES-1:0]                         lane_tid;
  lane_state_t  [ RETIRE_LANES-1:0]                         lane_in;
  lane_result_t [ RETIRE_LANES-1:0]                         lane_out;
  logic                                                     same_thread;
  logic         [  NUM_THREADS-1:0]                         room_one;
  logic         [  NUM_THREADS-1:0]                         room_two;
  logic         [ RETIRE_LANES-1:0]                         push;
  logic         [ RETIRE_LANES-1:0]                         drop;
  logic         [ RETIRE_LANES-1:0][       QUEUE_PTR_W-1:0] push_slot;
  logic         [  NUM_THREADS-1:0]                         pop;
  logic         [  NUM_THREADS-1:0][                   1:0] push_count;
  accum_t       [  NUM_THREADS-1:0]                         accum_nxt;
  filter_t      [  NUM_THREADS-1:0]                         filter_nxt;
  logic         [  NUM_THREADS-1:0]                         accum_busy;
  logic         [  NUM_THREADS-1:0]                         queue_busy;
  update_t                                                  write_entry;
  logic                                                     write_read;
  logic                                                     write_now;
  logic         [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_candidate;
  logic         [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_free;
  logic         [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_chosen;
  logic         [     BR_SLOTS-1:0]                         tage_any_free;
  logic         [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_alloc_we;
  tage_entry_t  [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_alloc_data;
  logic         [     BR_SLOTS-1:0][       TAGE_TABLES-1:0] tage_provider_sel;
  logic         [ITTAGE_TABLES-1:0]                         ittage_candidate;
  logic         [ITTAGE_TABLES-1:0]                         ittage_free;
  logic         [ITTAGE_TABLES-1:0]                         ittage_decay;
  logic         [ITTAGE_TABLES-1:0]                         ittage_chosen;
  logic         [ITTAGE_TABLES-1:0]                         ittage_provider_sel;
  logic                                                     tage_shorter_free;
  logic                                                     ittage_shorter_free;
  logic                                                     first_pending_r;
  tid_t                                                     first_tid_r;
  logic         [ RETIRE_LANES-1:0]                         pce_correct;
  logic         [ RETIRE_LANES-1:0]                         pce_correct_event;

  // Clean walk in this cycle, and its first cycle
  // A selective walk step sets active without clean. Its thread is held through i_walk_hold and
  // cleared through i_queue_clear instead. The clean flag is read alone, because active also
  // follows this cycle's walk grant, and the write request must not depend on the grant.
  assign partitioned = i_mode == MODE_PART;
  assign walk_clean = i_walk.clean;
  assign walk_clean_first = walk_clean && i_walk.row == '0;

  // Keep the records that train
  // A record trains when its epoch is the thread's and no selective walk of the thread is pending
  // or running. The committed return stack writes the entries of the others invalid.
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      lane_tid[l] = i_rec[l].rec.tid;
      lane_rec[l] = i_rec[l];
      lane_rec[l].valid = i_rec[l].valid && i_rec[l].meta.epoch == i_epoch[lane_tid[l]]
          && !i_walk_hold[lane_tid[l]] && !walk_clean;
      o_rec_trains[l] = lane_rec[l].valid;
    end
  end

  // Run lane 0, then lane 1 on the state lane 0 left
  // The accumulator and filter are per thread. The victim counter is global, or per thread in
  // partitioned mode, so that one thread's allocations never move the other's victim.
  assign same_thread = lane_tid[1] == lane_tid[0];

  always_comb begin
    lane_in[0].accum = accum_r[lane_tid[0]];
    lane_in[0].filter = filter_r[lane_tid[0]];
    lane_in[0].victim = partitioned ? victim_part_r[lane_tid[0]] : victim_r;
    lane_out[0] = train_lane(lane_in[0], lane_rec[0], i_mode);

    lane_in[1].accum = same_thread ? lane_out[0].state.accum : accum_r[lane_tid[1]];
    lane_in[1].filter = same_thread ? lane_out[0].state.filter : filter_r[lane_tid[1]];
    lane_in[1].victim = lane_out[0].state.victim;
    if (partitioned && !same_thread) begin
      lane_in[1].victim = victim_part_r[lane_tid[1]];
    end
    lane_out[1] = train_lane(lane_in[1], lane_rec[1], i_mode);
  end

  // Next per-thread victim counters
  always_comb begin
    victim_part_nxt = victim_part_r;
    if (partitioned) begin
      victim_part_nxt[lane_tid[0]] = lane_out[0].state.victim;
      victim_part_nxt[lane_tid[1]] = lane_out[1].state.victim;
    end
  end

  // Next accumulator and filter per thread
  // A start redirect registered last cycle clears the block after this
  // cycle's records, because the squashed block never sends its end.
  always_comb begin
    accum_nxt  = accum_r;
    filter_nxt = filter_r;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (lane_rec[l].valid) begin
        accum_nxt[lane_tid[l]]  = lane_out[l].state.accum;
        filter_nxt[lane_tid[l]] = lane_out[l].state.filter;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (start_clear_r[t] || walk_clean || i_queue_clear[t]) begin
        accum_nxt[t] = '0;
      end
      if (walk_clean || i_queue_clear[t]) begin
        filter_nxt[t] = '0;
      end
    end
  end

  // Push block updates, dropping those that find the queue full
  // A write slot in the same cycle does not make room for a push. Lane 1
  // finds one entry less when lane 0 pushed into the same queue.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      room_one[t] = 32'(queue_count_r[t]) < UPDATE_QUEUE_DEPTH;
      room_two[t] = 32'(queue_count_r[t]) < UPDATE_QUEUE_DEPTH - 1;
    end

    push[0] = lane_out[0].push && room_one[lane_tid[0]];
    push[1] = lane_out[1].push
        && (same_thread && lane_out[0].push ? room_two[lane_tid[1]] : room_one[lane_tid[1]]);
    for (int l = 0; l < RETIRE_LANES; l++) begin
      drop[l] = lane_out[l].push && !push[l];
    end

    push_slot[0] = queue_tail_r[lane_tid[0]];
    push_slot[1] = queue_tail_r[lane_tid[1]] + QUEUE_PTR_W'(same_thread && push[0]);

    for (int t = 0; t < NUM_THREADS; t++) begin
      push_count[t] = 2'(push[0] && lane_tid[0] == tid_t'(t))
          + 2'(push[1] && lane_tid[1] == tid_t'(t));
    end
  end

  // Write the queue head in the granted write slot
  // The first cycle of a two-cycle slot only reads. The entry is written and
  // popped in a one-cycle slot or in the second cycle.
  assign write_read = i_grant.write_valid && i_grant.write_first;
  assign write_now  = i_grant.write_valid && !i_grant.write_first;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      pop[t] = write_now && i_grant.write_tid == tid_t'(t);
      queue_busy[t] = queue_count_r[t] != '0;
      accum_busy[t] = accum_r[t].active;
      o_write_request[t] = queue_busy[t] && !walk_clean && !i_walk_hold[t];
      o_write_two[t] = queue_busy[t] && queue_r[t][queue_head_r[t]].two;
    end
  end

  assign o_queue_busy = queue_busy;

  always_comb begin
    write_entry = '0;
    if (i_grant.write_valid) begin
      write_entry = queue_r[i_grant.write_tid][queue_head_r[i_grant.write_tid]];
    end
  end

  always_comb begin
    o_btb_wr = write_entry.btb;
    o_btb_wr.way_we = write_now ? write_entry.btb.way_we : '0;
    o_bim_wr = write_entry.bim;
    o_bim_wr.we = write_now && write_entry.bim.we;
  end

  // Read the allocation candidates in the first cycle
  always_comb begin
    o_tage_rd.idx = write_entry.tage.idx;
    for (int i = 0; i < BR_SLOTS; i++) begin
      o_tage_rd.re[i] = write_read && write_entry.tage.alloc[i].valid;
    end
    o_ittage_rd.idx = write_entry.ittage.idx;
    o_ittage_rd.re  = write_read && write_entry.ittage.alloc;
  end

  // Hold the candidates read for the partitioned second cycle
  // In partitioned mode the second cycle is two cycles after the first, and the other thread's
  // own cycle in between changes the RAM outputs. The data of the first cycle's read arrives in
  // the cycle after it and is kept per thread.
  always_ff @(posedge clk) begin
    if (first_pending_r && partitioned) begin
      tage_held_r[first_tid_r]   <= i_tage_rdata;
      ittage_held_r[first_tid_r] <= i_ittage_rdata;
    end
  end

  assign tage_rdata   = partitioned ? tage_held_r[i_grant.write_tid] : i_tage_rdata;
  assign ittage_rdata = partitioned ? ittage_held_r[i_grant.write_tid] : i_ittage_rdata;

  // Pick the TAGE allocation from the candidates read
  // This sits after the RAM read, so it stays a flat priority pick over the
  // tables and one data select per table.
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_candidate[i][j] = write_entry.tage.alloc[i].valid
            && TAGE_TABLE_W'(j) >= write_entry.tage.alloc[i].first;
        tage_free[i][j] = tage_candidate[i][j] && tage_rdata[i][j].u == '0;
        tage_provider_sel[i][j] = write_entry.tage.provider[i].we
            && write_entry.tage.provider[i].provider == TAGE_TABLE_W'(j);
      end
      tage_any_free[i]  = tage_free[i] != '0;
      tage_shorter_free = 1'b0;
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_chosen[i][j] = tage_free[i][j] && !tage_shorter_free;
        tage_shorter_free |= tage_free[i][j];
      end

      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_alloc_we[i][j] = tage_any_free[i] ? tage_chosen[i][j] : tage_candidate[i][j];
        if (tage_any_free[i]) begin
          tage_alloc_data[i][j] = '{
              valid: 1'b1,
              tag: write_entry.tage.tag[j],
              ctx: write_entry.ctx,
              ctr: write_entry.tage.alloc[i].taken ? 3'd4 : 3'd3,
              u: '0
          };
        end else begin
          tage_alloc_data[i][j]   = tage_rdata[i][j];
          tage_alloc_data[i][j].u = tage_rdata[i][j].u - 1'b1;
        end
      end
    end
  end

  // Write the provider entries and the allocation
  // The provider of a slot is shorter than every candidate of that slot.
  always_comb begin
    o_tage_wr.idx = write_entry.tage.idx;
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        o_tage_wr.we[i][j] = write_now && (tage_provider_sel[i][j] || tage_alloc_we[i][j]);
        o_tage_wr.data[i][j] = tage_provider_sel[i][j] ? write_entry.tage.provider[i].entry
            : tage_alloc_data[i][j];
      end
    end
  end

  // Pick the ITTAGE allocation and write the provider and the allocation
  // Without a candidate at u = 0 every candidate is written back with u cleared.
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_candidate[j] = write_entry.ittage.alloc
          && ITTAGE_TABLE_W'(j) >= write_entry.ittage.first;
      ittage_free[j] = ittage_candidate[j] && !ittage_rdata[j].u;
      ittage_provider_sel[j] = write_entry.ittage.provider == ITTAGE_TABLE_W'(j);
    end
    ittage_shorter_free = 1'b0;
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_chosen[j] = ittage_free[j] && !ittage_shorter_free;
      ittage_shorter_free |= ittage_free[j];
    end

    o_ittage_wr.idx = write_entry.ittage.idx;
    o_ittage_wr.target = write_entry.ittage.target;
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_decay[j] = ittage_candidate[j] && !ittage_shorter_free;
      o_ittage_wr.ctrl_we[j] = write_now
          && ((write_entry.ittage.ctrl_we && ittage_provider_sel[j]) || ittage_chosen[j]
              || ittage_decay[j]);
      o_ittage_wr.target_we[j] = write_now
          && ((write_entry.ittage.target_we && ittage_provider_sel[j]) || ittage_chosen[j]);
      if (ittage_chosen[j]) begin
        o_ittage_wr.ctrl[j] = '{
            valid: 1'b1,
            tag: write_entry.ittage.tag[j],
            ctx: write_entry.ctx,
            conf: '0,
            u: 1'b0
        };
      end else if (ittage_decay[j]) begin
        o_ittage_wr.ctrl[j]   = ittage_rdata[j];
        o_ittage_wr.ctrl[j].u = 1'b0;
      end else begin
        o_ittage_wr.ctrl[j] = write_entry.ittage.ctrl;
      end
    end
  end

  // Step the use-alternate counters in the training stage
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      o_use_alt_upd[l] = '{
          valid: lane_rec[l].valid && lane_out[l].use_alt_valid,
          ctx: lane_rec[l].meta.ctx,
          up: lane_out[l].use_alt_up
      };
    end
  end

  // Accumulators, filters, redirect stage and two-cycle slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accum_r <= '0;
      filter_r <= '0;
      victim_r <= '0;
      victim_part_r <= '0;
      start_clear_r <= '0;
      first_pending_r <= 1'b0;
      first_tid_r <= '0;
      second_pending_r <= '0;
    end else begin
      first_pending_r <= write_read;
      first_tid_r <= i_grant.write_tid;
      accum_r <= accum_nxt;
      filter_r <= filter_nxt;
      if (walk_clean_first) begin
        victim_r <= '0;
        victim_part_r <= '0;
      end else begin
        if (!partitioned) begin
          victim_r <= lane_out[RETIRE_LANES-1].state.victim;
        end
        victim_part_r <= victim_part_nxt;
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (write_read && i_grant.write_tid == tid_t'(t)) begin
          second_pending_r[t] <= 1'b1;
        end else if (write_now && i_grant.write_tid == tid_t'(t)) begin
          second_pending_r[t] <= 1'b0;
        end
      end
      for (int t = 0; t < NUM_THREADS; t++) begin
        start_clear_r[t] <= i_redirect_ex.valid && i_redirect_ex.kind == REDIR_START
            && i_redirect_ex.tid == tid_t'(t);
      end
    end
  end

  // Queue pointers
  // A clean walk, or the queue clear of a selective walk of the thread, empties the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (walk_clean || i_queue_clear[t]) begin
          queue_head_r[t]  <= '0;
          queue_tail_r[t]  <= '0;
          queue_count_r[t] <= '0;
        end else begin
          queue_head_r[t] <= queue_head_r[t] + QUEUE_PTR_W'(pop[t]);
          queue_tail_r[t] <= queue_tail_r[t] + QUEUE_PTR_W'(push_count[t]);
          queue_count_r[t] <= queue_count_r[t] - QUEUE_CNT_W'(pop[t]) + QUEUE_CNT_W'(push_count[t]);
        end
      end
    end
  end

  // Queue entries
  always_ff @(posedge clk) begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (push[l]) begin
        queue_r[lane_tid[l]][push_slot[l]] <= lane_out[l].update;
      end
    end
  end

  // Hand the indirect jumps that train to the dependence predictor and the PBT
  // A jump updates the PBT confidence only when its own PC indexes the entry that the block
  // recorded, so a jump other than the block's predicted one leaves the entry alone.
  always_comb begin
    for (int l = 0; l < RETIRE_LANES; l++) begin
      logic      indirect;
      pc_t       jump_pc;
      dep_hash_t jump_hash;
      pbt_idx_t  jump_idx;
      indirect = lane_rec[l].valid && lane_rec[l].rec.br_type inside {BR_JALR, BR_ICALL};
      jump_pc = {pc_window(lane_rec[l].meta.start_pc), lane_rec[l].rec.slot};
      jump_hash = dep_hash(jump_pc);
      jump_idx = (i_mode == MODE_PART) ? {lane_tid[l], jump_hash[PBT_IDX_W-2:0]}
          : jump_hash[PBT_IDX_W-1:0];
      pce_correct[l] = lane_rec[l].rec.target == lane_rec[l].meta.pce.target;

      o_l2j_rec[l].valid = indirect;
      o_l2j_rec[l].tid = lane_tid[l];
      o_l2j_rec[l].ctx = lane_rec[l].meta.ctx;
      o_l2j_rec[l].pc = jump_pc;
      o_l2j_rec[l].target = lane_rec[l].rec.target;

      o_conf_upd[l].valid = indirect && lane_rec[l].meta.pce.usable
          && jump_idx == lane_rec[l].meta.pce.pbt_idx;
      o_conf_upd[l].idx = lane_rec[l].meta.pce.pbt_idx;
      o_conf_upd[l].tag = jump_hash[DEP_HASH_W-1:PBT_IDX_W];
      o_conf_upd[l].ctx = lane_rec[l].meta.ctx;
      o_conf_upd[l].correct = pce_correct[l];

      pce_correct_event[l] = indirect && lane_rec[l].meta.pce.used && pce_correct[l];
    end
  end

  // Idle when nothing is queued, open or arriving
  always_comb begin
    o_idle = queue_busy == '0 && accum_busy == '0;
    for (int l = 0; l < RETIRE_LANES; l++) begin
      if (i_rec[l].valid) begin
        o_idle = 1'b0;
      end
    end
  end

  // Errors and events
  always_comb begin
    o_err = '0;
    o_err.update_drop = drop != '0;
  end

  always_comb begin
    o_events = '0;
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_events[t].write_stolen = {1'b0, i_grant.write_valid && i_grant.write_tid == tid_t'(t)};
      for (int l = 0; l < RETIRE_LANES; l++) begin
        if (lane_rec[l].valid && lane_tid[l] == tid_t'(t)) begin
          o_events[t].retired_cond += {1'b0, lane_out[l].events.retired_cond};
          o_events[t].retired_ind += {1'b0, lane_out[l].events.retired_ind};
          o_events[t].retired_ret += {1'b0, lane_out[l].events.retired_ret};
          o_events[t].cond_mispredict += {1'b0, lane_out[l].events.cond_mispredict};
          o_events[t].ind_mispredict += {1'b0, lane_out[l].events.ind_mispredict};
          o_events[t].ret_mispredict += {1'b0, lane_out[l].events.ret_mispredict};
          o_events[t].updates_dropped += {1'b0, drop[l]};
          o_events[t].pce_correct += {1'b0, pce_correct_event[l]};
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    a_queue_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_r[t]) <= UPDATE_QUEUE_DEPTH);
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(queue_count_r[t]) + 32'(push_count[t]) <= UPDATE_QUEUE_DEPTH);
    a_queue_pointer_gap :
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_tail_r[t] == queue_head_r[t] + QUEUE_PTR_W'(queue_count_r[t]));
    a_no_request_while_walking :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(walk_clean || i_walk_hold[t]) || !o_write_request[t]);
    a_queue_clear_empties :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        i_queue_clear[t]
    ) || (queue_count_r[t] == '0 && !accum_r[t].active && filter_r[t] == '0));

    // The victim counter of the mode in use is the only one that moves.
    a_victim_clear :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        walk_clean_first
    ) || (victim_r == '0 && victim_part_r[t] == '0));
    a_victim_part_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        !partitioned && !walk_clean_first
    ) || victim_part_r[t] == $past(
        victim_part_r[t]
    ));

    // Partitioned second cycle in the thread's next own cycle
    a_part_second_not_next :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        partitioned && write_read && i_grant.write_tid == tid_t'(t)
    ) || !(i_grant.write_valid && i_grant.write_tid == tid_t'(t)));
    a_part_second_after_two :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n, 2
    ) || !$past(
        partitioned && write_read && i_grant.write_tid == tid_t'(t), 2
    ) || (write_now && i_grant.write_tid == tid_t'(t)));
    // A second cycle follows its first in the next cycle, or two cycles later when partitioned.
    a_second_pending_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n, 2
    ) || !$past(
        second_pending_r[t], 2
    ) || !$past(
        second_pending_r[t]
    ) || !second_pending_r[t]);
  end

  a_victim_global_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || !$past(
      partitioned && !walk_clean_first
  ) || victim_r == $past(
      victim_r
  ));

  for (genvar l = 0; l < RETIRE_LANES; l++) begin : g_lane_checks
    a_record_thread_matches_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        !lane_rec[l].valid || lane_rec[l].meta.ctx.tid == lane_rec[l].rec.tid);
    a_push_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(push[l] && drop[l]) && (push[l] || drop[l]) == lane_out[l].push);
    a_hold_trains_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_rec[l].valid && i_walk_hold[i_rec[l].rec.tid])
        || (!o_rec_trains[l] && !lane_out[l].push && !o_use_alt_upd[l].valid
        && !o_l2j_rec[l].valid && !o_conf_upd[l].valid));
    a_rec_trains_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_rec_trains[l] == (i_rec[l].valid && i_rec[l].meta.epoch == i_epoch[i_rec[l].rec.tid]
        && !i_walk_hold[i_rec[l].rec.tid] && !walk_clean));
  end

  a_write_grant_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || queue_count_r[i_grant.write_tid] != '0);
  // The second cycle of a started slot goes on under a walk hold.
  a_write_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || o_write_request[i_grant.write_tid]
      || (write_now && second_pending_r[i_grant.write_tid]));
  a_grant_one_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_grant.write_valid && i_grant.pred_valid) && (pop & (pop - NUM_THREADS'(1))) == '0);
  a_no_write_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) !i_walk.active || !i_grant.write_valid);
  // An ITTAGE allocation whose candidates all have u set writes nothing.
  a_write_has_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_now || o_btb_wr.way_we != '0 || o_bim_wr.we || o_tage_wr.we != '0
      || o_ittage_wr.ctrl_we != '0 || o_ittage_wr.target_we != '0 || write_entry.ittage.alloc);

  // Two-cycle slots
  a_first_needs_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_read || o_write_two[i_grant.write_tid]);
  a_first_then_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pending_r || partitioned || (write_now && i_grant.write_tid == first_tid_r));
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_now && write_entry.two) || (second_pending_r[i_grant.write_tid]
      && (partitioned || (first_pending_r && first_tid_r == i_grant.write_tid))));
  a_no_first_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_read || !second_pending_r[i_grant.write_tid]);
  a_no_walk_in_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pending_r || partitioned || !i_walk.active);

  // Writes only in the writing cycle of a write slot, reads only in the first
  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_btb_wr.way_we == '0 && !o_bim_wr.we && o_tage_wr.we == '0
      && o_ittage_wr.ctrl_we == '0 && o_ittage_wr.target_we == '0) || write_now);
  a_read_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_tage_rd.re == '0 && !o_ittage_rd.re) || write_read);
  a_no_provider_allocation_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tage_provider_sel & tage_alloc_we) == '0
      && (ittage_provider_sel & ittage_chosen & {ITTAGE_TABLES{write_entry.ittage.ctrl_we
      || write_entry.ittage.target_we}}) == '0);
  a_write_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || write_entry.ctx.tid == i_grant.write_tid);

endmodule
