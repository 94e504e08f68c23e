// Retire training of one record

module chj_train_lane
  import chj_bpu_pkg::*;
  import chj_train_pkg::*;
(
    input  logic         [BTB_SET_W-1:0] i_set,
    input  lane_state_t                  i_state,
    input  logic                         i_held,
    input  logic         [ BTB_WAYS-1:0] i_named,
    // The queue fills in record fields that training does not read (the return-stack push flag,
    // the pre-computation lookahead flag).
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_rec_t                   i_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output lane_result_t                 o_result
);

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
    provider_weak = ctr inside {TAGE_CTR_W'(3), TAGE_CTR_W'(4)} && u == '0;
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
  // The filter checks arrive as held and named, and state.filter only takes the allocated branch.
  function automatic lane_result_t train_lane(lane_state_t state, logic held,
                                              logic [BTB_WAYS-1:0] named, train_rec_t rec,
                                              logic [BTB_SET_W-1:0] set);
    lane_result_t                    result;
    accum_t                          accum;
    // Of the pre-computation fields only the use, the ITTAGE agreement and the miss cause are read.
    /* verilator lint_off UNUSEDSIGNAL */
    meta_t                           meta;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_t                           slot;
    br_type_e                        br_type;
    logic                            mispredict;
    logic                            ittage_miss;
    logic                            hit;
    logic            [BTB_WAY_W-1:0] hit_way;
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
        // Allocate a taken branch that missed, unless allocated recently
        if (!held) begin
          result.alloc = 1'b1;

          // Pick the lowest empty way that no filter entry names for this set
          // The summary was read at prediction, so a named way can hold an allocation of a block
          // that was still in flight then.
          free = 1'b0;
          free_way = '0;
          for (int w = BTB_WAYS - 1; w >= 0; w--) begin
            if (!meta.btb[w].valid && !accum.way_we[w] && !named[w]) begin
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
          result.state.filter[0] = '{
              valid: 1'b1,
              pc: branch_pc,
              ctx: meta.ctx,
              set: set,
              way: alloc_way
          };
        end
      end

      // Count retired branches and their mispredictions
      result.events.retired_cond = br_type == BR_COND;
      result.events.retired_ind = br_type inside {BR_JALR, BR_ICALL};
      result.events.retired_ret = br_type == BR_RET;
      result.events.cond_mispredict = mispredict && br_type == BR_COND;
      result.events.ind_mispredict = mispredict && br_type inside {BR_JALR, BR_ICALL};
      result.events.ret_mispredict = mispredict && br_type == BR_RET;

      // Give each indirect misprediction one cause: a plain jalr, a call that the block did not
      // predict at its slot, or the cause recorded in s2
      if (result.events.ind_mispredict) begin
        if (br_type == BR_JALR) begin
          result.events.ind_miss_jump = 1'b1;
        end else if (meta.pce.miss.cause == IND_CAUSE_NONE || meta.pce.miss.end_slot != slot) begin
          result.events.ind_miss_unpredicted = 1'b1;
        end else begin
          result.events.ind_miss_wrong = meta.pce.miss.cause == IND_CAUSE_WRONG;
          result.events.ind_miss_low_conf = meta.pce.miss.cause == IND_CAUSE_LOW_CONF;
          result.events.ind_miss_wait_limit = meta.pce.miss.cause == IND_CAUSE_WAIT_LIMIT;
          result.events.ind_miss_no_entry = meta.pce.miss.cause == IND_CAUSE_NO_ENTRY;
          result.events.ind_miss_no_result = meta.pce.miss.cause == IND_CAUSE_NO_RESULT;
          result.events.ind_miss_fsn = meta.pce.miss.cause == IND_CAUSE_FSN;
        end
      end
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

      result.update.btb.set = set;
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

      // Train ITTAGE on an indirect jump that ends the block, graded on its own prediction
      // A block that used a pre-computation was right for ITTAGE only where ITTAGE agreed with
      // the used target and the target held.
      if (br_type inside {BR_JALR, BR_ICALL}) begin
        ittage_miss = meta.pce.used ? !(meta.pce.ittage_agree && !mispredict) : mispredict;
        result.update.ittage = ittage_train(meta.ittage, meta.ctx, ittage_miss, rec.rec.target);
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

  assign o_result = train_lane(i_state, i_held, i_named, i_rec, i_set);

endmodule
