// Pre-computation chain launch

module chj_pce_launch
  import chj_bpu_pkg::*;
  import chj_pce_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               i_part,
    input  logic                                               i_pce_en,
    input  logic                                               i_lookahead_en,
    input  logic        [NUM_THREADS-1:0]                      i_walk_hold,
    input  launch_rec_t [SNOOP_LANES-1:0]                      i_p2,
    input  dep_link_t   [SNOOP_LANES-1:0][       DEP_WAYS-1:0] i_p2_links,
    input  logic        [SNOOP_LANES-1:0]                      i_p2_dropped,
    input  logic        [SNOOP_LANES-1:0]                      i_conf_ok,
    input  logic        [SNOOP_LANES-1:0][       STRIDE_W-1:0] i_stride,
    input  logic        [     CHAINS-1:0]                      i_chain_valid,
    input  asid_t       [NUM_THREADS-1:0][CIDS_PER_THREAD-1:0] i_asid_map,
    output logic        [SNOOP_LANES-1:0]                      o_update,
    output logic        [     CHAINS-1:0]                      o_launch_we,
    output chain_t      [     CHAINS-1:0]                      o_launch_chain,
    output pce_count_t  [NUM_THREADS-1:0]                      o_launched,
    output pce_count_t  [NUM_THREADS-1:0]                      o_dropped
);

  typedef enum logic [1:0] {
    CAND_L2J  = 2'd0,
    CAND_L2L  = 2'd1,
    CAND_LOOK = 2'd2
  } cand_kind_e;

  typedef struct packed {
    cand_kind_e kind;
    next_link_t link;
  } cand_t;

  typedef logic [$clog2(CHAINS+1)-1:0] entry_cnt_t;
  typedef logic [$clog2(DEP_WAYS+2)-1:0] cand_cnt_t;

  logic       [ SNOOP_LANES-1:0]                      p2_live;
  logic       [ SNOOP_LANES-1:0][       DEP_WAYS-1:0] p2_conf_mask;
  logic       [ SNOOP_LANES-1:0][       DEP_WAYS-1:0] p2_look_mask;
  cand_cnt_t  [ SNOOP_LANES-1:0]                      p2_links;
  next_link_t [ SNOOP_LANES-1:0]                      p2_look_link;
  logic       [ SNOOP_LANES-1:0]                      p2_look;
  cand_cnt_t  [ SNOOP_LANES-1:0]                      p2_cand_count;
  cand_t      [ SNOOP_LANES-1:0][LAUNCH_PER_LANE-1:0] p2_cand;
  chain_t     [LAUNCH_SLOTS-1:0]                      slot_chain;
  logic       [LAUNCH_SLOTS-1:0]                      slot_valid;
  entry_cnt_t [LAUNCH_SLOTS-1:0]                      slot_rank;
  entry_cnt_t [LAUNCH_SLOTS-1:0]                      slot_room;
  logic       [LAUNCH_SLOTS-1:0]                      slot_launched;
  logic       [      CHAINS-1:0]                      entry_free;
  entry_cnt_t [      CHAINS-1:0]                      entry_rank;
  entry_cnt_t [ NUM_THREADS-1:0]                      half_room;
  entry_cnt_t                                         all_room;
  logic       [      CHAINS-1:0][   LAUNCH_SLOTS-1:0] entry_match;

  // Check the snoops of the launch cycle
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_live[lane] = i_p2[lane].valid && i_pce_en && !i_walk_hold[i_p2[lane].tid] &&
          !i_p2_dropped[lane];
      for (int way = 0; way < DEP_WAYS; way++) begin
        p2_conf_mask[lane][way] = i_p2_links[lane][way].valid
            && i_p2_links[lane][way].ctx == i_p2[lane].ctx
            && i_p2_links[lane][way].ptag == dep_tag(i_p2[lane].hash) &&
            i_p2_links[lane][way].conf >= CONF_W'(2);
        p2_look_mask[lane][way] = p2_conf_mask[lane][way] &&
            i_p2_links[lane][way].chash != i_p2[lane].hash;
      end
      o_update[lane] = p2_live[lane] && p2_conf_mask[lane] != '0;
    end
  end

  // Build the launch candidates of each lane
  // The candidates come from the snoop's own registers alone. Whether the snoop survives and
  // whether it asks for a lookahead chain only decide how many of them are valid, which keeps the
  // redirect checks and the stride update off the candidate fields.
  always_comb begin
    cand_cnt_t listed;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_look_link[lane] = pick_link(i_p2_links[lane], p2_look_mask[lane]);
      p2_look[lane] = i_lookahead_en && i_conf_ok[lane] && p2_look_link[lane].found;

      p2_cand[lane] = '0;
      for (int k = 0; k < LAUNCH_PER_LANE; k++) begin
        p2_cand[lane][k].kind = CAND_LOOK;
        p2_cand[lane][k].link = p2_look_link[lane];
      end
      listed = '0;
      for (int way = DEP_WAYS - 1; way >= 0; way--) begin
        if (p2_conf_mask[lane][way]) begin
          for (int k = LAUNCH_PER_LANE - 1; k > 0; k--) begin
            p2_cand[lane][k] = p2_cand[lane][k-1];
          end
          p2_cand[lane][0].kind = i_p2_links[lane][way].kind == DEP_L2J ? CAND_L2J : CAND_L2L;
          p2_cand[lane][0].link = '{
              found: 1'b1,
              kind: i_p2_links[lane][way].kind,
              chash: i_p2_links[lane][way].chash,
              offset: i_p2_links[lane][way].offset
          };
          listed = listed + 1'b1;
        end
      end
      p2_links[lane] = listed;

      // Count the candidates of a surviving snoop, the lookahead chain last
      p2_cand_count[lane] = '0;
      if (o_update[lane]) begin
        p2_cand_count[lane] = p2_links[lane] + cand_cnt_t'(p2_look[lane]);
      end
      for (int k = 0; k < LAUNCH_PER_LANE; k++) begin
        slot_valid[lane*LAUNCH_PER_LANE+k] = p2_cand_count[lane] > cand_cnt_t'(k);
      end
    end
  end

  // Build the chain that each launch slot writes
  always_comb begin
    int         lane;
    next_link_t link;
    for (int slot = 0; slot < LAUNCH_SLOTS; slot++) begin
      lane = slot / LAUNCH_PER_LANE;
      link = p2_cand[lane][slot%LAUNCH_PER_LANE].link;
      slot_chain[slot] = '0;
      slot_chain[slot].valid = 1'b1;
      slot_chain[slot].tid = i_p2[lane].tid;
      slot_chain[slot].ctx = i_p2[lane].ctx;
      slot_chain[slot].opc = i_p2[lane].pc;
      slot_chain[slot].ofsn = i_p2[lane].fsn;
      slot_chain[slot].ohash = i_p2[lane].hash;
      slot_chain[slot].asid = i_asid_map[i_p2[lane].tid][i_p2[lane].ctx.cid];
      slot_chain[slot].value = i_p2[lane].value;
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
          slot_chain[slot].lookahead = link.chash == i_p2[lane].hash;
        end
        CAND_LOOK: begin
          slot_chain[slot].state = ST_LOAD;
          slot_chain[slot].value = i_p2[lane].addr;
          slot_chain[slot].offset = i_stride[lane];
          slot_chain[slot].next_known = 1'b1;
          slot_chain[slot].next = link;
          slot_chain[slot].lookahead = 1'b1;
        end
      endcase
    end
  end

  // Rank the free entries at the start of the cycle
  // In partitioned mode a thread takes only its own half of the entries, so an entry is ranked
  // within its half there.
  always_comb begin
    entry_cnt_t below_all;
    entry_cnt_t below_half;
    below_all  = '0;
    below_half = '0;
    half_room  = '0;
    for (int entry = 0; entry < CHAINS; entry++) begin
      if (entry % THREAD_CHAINS == 0) begin
        below_half = '0;
      end
      entry_free[entry] = !i_chain_valid[entry];
      entry_rank[entry] = i_part ? below_half : below_all;
      below_all = below_all + entry_cnt_t'(entry_free[entry]);
      below_half = below_half + entry_cnt_t'(entry_free[entry]);
      half_room[entry_tid(entry)] = below_half;
    end
    all_room = below_all;
  end

  // Rank the valid slots in lane order within each thread's pool of entries
  // The slots of a lane are valid from the first on, so a slot's rank is its place in the lane
  // plus the valid slots of the earlier lanes that share its pool.
  always_comb begin
    entry_cnt_t ahead;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      ahead = '0;
      for (int older = 0; older < lane; older++) begin
        if (!i_part || i_p2[older].tid == i_p2[lane].tid) begin
          for (int k = 0; k < LAUNCH_PER_LANE; k++) begin
            ahead = ahead + entry_cnt_t'(slot_valid[older*LAUNCH_PER_LANE+k]);
          end
        end
      end
      for (int k = 0; k < LAUNCH_PER_LANE; k++) begin
        slot_rank[lane*LAUNCH_PER_LANE+k] = ahead + entry_cnt_t'(k);
        slot_room[lane*LAUNCH_PER_LANE+k] = i_part ? half_room[i_p2[lane].tid] : all_room;
        slot_launched[lane*LAUNCH_PER_LANE+k] = slot_valid[lane*LAUNCH_PER_LANE+k]
            && slot_rank[lane*LAUNCH_PER_LANE+k] < slot_room[lane*LAUNCH_PER_LANE+k];
      end
    end
  end

  // Give the candidates the lowest entries free at the start of the cycle
  // Slot s goes to the free entry of its pool whose rank equals that of s.
  always_comb begin
    for (int entry = 0; entry < CHAINS; entry++) begin
      for (int slot = 0; slot < LAUNCH_SLOTS; slot++) begin
        entry_match[entry][slot] = slot_valid[slot] && entry_free[entry] &&
            (!i_part || entry_tid(entry) == i_p2[slot/LAUNCH_PER_LANE].tid) &&
            entry_rank[entry] == slot_rank[slot];
      end
      o_launch_we[entry] = entry_match[entry] != '0;
    end
  end

  always_comb begin
    for (int entry = 0; entry < CHAINS; entry++) begin
      o_launch_chain[entry] = '0;
      for (int slot = 0; slot < LAUNCH_SLOTS; slot++) begin
        if (entry_match[entry][slot]) begin
          o_launch_chain[entry] = o_launch_chain[entry] | slot_chain[slot];
        end
      end
    end
  end

  // Count launches and dropped candidates
  always_comb begin
    cand_cnt_t launched;
    o_launched = '0;
    o_dropped  = '0;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      launched = '0;
      for (int k = 0; k < LAUNCH_PER_LANE; k++) begin
        launched = launched + cand_cnt_t'(slot_launched[lane*LAUNCH_PER_LANE+k]);
      end
      o_launched[i_p2[lane].tid] = o_launched[i_p2[lane].tid] + PCE_COUNT_W'(launched);
      o_dropped[i_p2[lane].tid] = o_dropped[i_p2[lane].tid]
          + PCE_COUNT_W'(p2_cand_count[lane] - launched);
    end
  end

  // Assertion helpers
  logic [CHAINS-1:0] held_launch;

  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      held_launch[i] = o_launch_we[i] && i_walk_hold[o_launch_chain[i].tid];
    end
  end

  // Assertions
  // verilog_format: off
  a_held_no_launch :
  assert property (@(posedge clk) disable iff (!rst_n) held_launch == '0);
  a_launch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(o_launch_we) <= LAUNCH_SLOTS);
  a_launch_into_free :
  assert property (@(posedge clk) disable iff (!rst_n) (o_launch_we & i_chain_valid) == '0);
  // verilog_format: on

endmodule
