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
    logic       valid;
    cand_kind_e kind;
    next_link_t link;
  } cand_t;

  logic       [ SNOOP_LANES-1:0]                      p2_live;
  logic       [ SNOOP_LANES-1:0][       DEP_WAYS-1:0] p2_conf_mask;
  next_link_t [ SNOOP_LANES-1:0]                      p2_look_link;
  logic       [ SNOOP_LANES-1:0]                      p2_look;
  cand_t      [ SNOOP_LANES-1:0][LAUNCH_PER_LANE-1:0] p2_cand;
  logic       [ SNOOP_LANES-1:0][                2:0] p2_cand_count;
  chain_t     [LAUNCH_SLOTS-1:0]                      slot_chain;
  logic       [      CHAINS-1:0][  LAUNCH_SLOT_W-1:0] launch_slot;
  logic       [LAUNCH_SLOTS-1:0]                      slot_launched;

  // Check the snoops of the launch cycle
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_live[lane] = i_p2[lane].valid && i_pce_en && !i_walk_hold[i_p2[lane].tid] &&
          !i_p2_dropped[lane];
      for (int way = 0; way < DEP_WAYS; way++) begin
        p2_conf_mask[lane][way] = i_p2[lane].links[way].valid
            && i_p2[lane].links[way].ctx == i_p2[lane].ctx
            && i_p2[lane].links[way].ptag == dep_tag(i_p2[lane].hash) &&
            i_p2[lane].links[way].conf >= CONF_W'(2);
      end
      o_update[lane] = p2_live[lane] && p2_conf_mask[lane] != '0;
    end
  end

  // Build the launch candidates of each lane
  always_comb begin
    logic [2:0] listed;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_look_link[lane] = choose_link(i_p2[lane].links, i_p2[lane].ctx, dep_tag(i_p2[lane].hash),
                                       i_p2[lane].hash, 1'b1);
      p2_look[lane] = o_update[lane] && i_lookahead_en && i_conf_ok[lane]
          && p2_look_link[lane].found;

      p2_cand[lane] = '0;
      listed = '0;
      for (int way = 0; way < DEP_WAYS; way++) begin
        if (p2_live[lane] && p2_conf_mask[lane][way]) begin
          if (listed < 3'(LAUNCH_PER_LANE)) begin
            p2_cand[lane][listed[0]].valid = 1'b1;
            p2_cand[lane][listed[0]].kind =
                i_p2[lane].links[way].kind == DEP_L2J ? CAND_L2J : CAND_L2L;
            p2_cand[lane][listed[0]].link = '{
                found: 1'b1,
                kind: i_p2[lane].links[way].kind,
                chash: i_p2[lane].links[way].chash,
                offset: i_p2[lane].links[way].offset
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
        default: begin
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

  // Give the candidates the lowest entries free at the start of the cycle
  // In partitioned mode a thread takes only its own quarter of the entries.
  always_comb begin
    logic [CHAINS-1:0] taken;
    logic              placed;
    taken = '0;
    o_launch_we = '0;
    launch_slot = '0;
    slot_launched = '0;
    for (int slot = 0; slot < LAUNCH_SLOTS; slot++) begin
      placed = 1'b0;
      for (int entry = 0; entry < CHAINS; entry++) begin
        if (p2_cand[slot/LAUNCH_PER_LANE][slot%LAUNCH_PER_LANE].valid && !placed
            && !i_chain_valid[entry] && !taken[entry]
            && (!i_part || entry_tid(
                entry
            ) == i_p2[slot/LAUNCH_PER_LANE].tid)) begin
          placed = 1'b1;
          taken[entry] = 1'b1;
          o_launch_we[entry] = 1'b1;
          launch_slot[entry] = LAUNCH_SLOT_W'(slot);
        end
      end
      slot_launched[slot] = placed;
    end
  end

  always_comb begin
    for (int i = 0; i < CHAINS; i++) begin
      o_launch_chain[i] = slot_chain[launch_slot[i]];
    end
  end

  // Count launches and dropped candidates
  always_comb begin
    logic [2:0] launched;
    o_launched = '0;
    o_dropped  = '0;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      launched = 3'(slot_launched[lane*LAUNCH_PER_LANE]) + 3'(slot_launched[lane*LAUNCH_PER_LANE+1]);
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
