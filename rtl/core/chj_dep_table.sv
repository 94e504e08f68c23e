// Dependence table with its launch reads, shared port and learning write

module chj_dep_table
  import chj_bpu_pkg::*;
  import chj_dep_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  mode_e                                        i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk matters.
    input  walk_t                                        i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  tid_t                                         i_cycle_tid,
    input  logic        [NUM_THREADS-1:0]                i_walk_hold,
    input  flop_clear_t [NUM_THREADS-1:0]                i_flop_clear,
    // verilator lint_off UNUSEDSIGNAL
    // Only the hash, thread and context of a P1 snoop address its launch read.
    input  p1_snoop_t   [SNOOP_LANES-1:0]                i_p1,
    // verilator lint_on UNUSEDSIGNAL
    input  dep_rd_req_t                                  i_rd_req,
    input  learn_req_t  [NUM_THREADS-1:0]                i_head,
    input  logic        [NUM_THREADS-1:0]                i_busy,
    input  logic        [NUM_THREADS-1:0]                i_urgent,
    output dep_link_t   [SNOOP_LANES-1:0][DEP_WAYS-1:0] o_launch_links,
    output logic                                         o_rd_grant,
    output dep_link_t   [   DEP_WAYS-1:0]                o_rd_set,
    output logic        [NUM_THREADS-1:0]                o_pop
);

  typedef logic [DEP_SETS-1:0] set_vec_t;

  function automatic way_vec_t lowest_way(way_vec_t bits);
    way_vec_t below;
    below = '0;
    for (int w = 1; w < DEP_WAYS; w++) begin
      below[w] = below[w-1] || bits[w-1];
    end
    return bits & ~below;
  endfunction

  // Dependence table
  way_vec_t  [DEP_SETS-1:0]              link_valid_r;
  dep_link_t [DEP_SETS-1:0][DEP_WAYS-1:0] link_r;

  tid_t                                   last_learn_r;

  logic                                   clear;
  logic                                   part;
  logic                                   learn_first;
  logic                                   chain_read;
  logic                                   learn;
  tid_t                                   learn_tid;
  learn_req_t                             learn_head;
  dep_set_t                               learn_set;
  dep_set_t                               port_set;
  way_vec_t                               port_valid;
  dep_link_t [DEP_WAYS-1:0]               port_row;
  dep_link_t [DEP_WAYS-1:0]               learn_row;
  way_vec_t                               learn_valid;
  set_vec_t                               set_we;
  way_vec_t  [DEP_SETS-1:0]               link_kept;
  way_vec_t                               learn_alloc;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  assign part  = i_mode == MODE_PART;

  // Give the shared port to learning when a queue is urgent or no chain reads
  // Urgency comes from the queue flops only, so the engine learns of a refused read early.
  always_comb begin
    learn_first = part ? i_urgent[i_cycle_tid] : i_urgent != '0;
    chain_read = i_rd_req.valid && !learn_first;
    learn = !chain_read && i_busy != '0;
    if (part) begin
      learn = !chain_read && i_busy[i_cycle_tid];
      learn_tid = i_cycle_tid;
    end else if (i_busy[0] && i_busy[1]) begin
      learn_tid = ~last_learn_r;
    end else begin
      learn_tid = i_busy[1] ? tid_t'(1) : tid_t'(0);
    end
    learn_head = i_head[learn_tid];
    learn_set  = dep_set(learn_head.phash[DEP_SET_W-1:0], learn_tid, i_mode);
    for (int t = 0; t < NUM_THREADS; t++) begin
      o_pop[t] = learn && learn_tid == tid_t'(t);
    end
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

  // Advance the thread turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_learn_r <= tid_t'(1);
    end else if (learn) begin
      last_learn_r <= learn_tid;
    end
  end

  // Read the links of each P1 snoop
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      dep_set_t set;
      set = dep_set(i_p1[l].hash[DEP_SET_W-1:0], i_p1[l].tid, i_mode);
      for (int w = 0; w < DEP_WAYS; w++) begin
        o_launch_links[l][w] = link_valid_r[set][w]
            && link_r[set][w].ptag == dep_tag(i_p1[l].hash)
            && link_r[set][w].ctx == i_p1[l].ctx ? link_r[set][w] : '0;
      end
    end
  end

  // Assertion helpers
  logic       [NUM_THREADS-1:0] clear_check_r;
  flush_sel_t [NUM_THREADS-1:0] clear_sel_r;
  set_vec_t   [NUM_THREADS-1:0] links_left;
  set_vec_t                     own_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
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
    end
    for (int s = 0; s < DEP_SETS; s++) begin
      own_half[s] = dep_set_t'(s) >> (DEP_SET_W - 1) == dep_set_t'(i_cycle_tid);
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_table_checks
    a_clear_links :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || links_left[t] == '0);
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

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({i_rd_req.valid, i_walk.active}));
`endif

endmodule
