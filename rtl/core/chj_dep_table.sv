// Dependence table

module chj_dep_table
  import chj_bpu_pkg::*;
  import chj_dep_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  mode_e                                       i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Only the first cycle of a clean walk matters.
    input  walk_t                                       i_walk,
    // verilator lint_on UNUSEDSIGNAL
    input  tid_t                                        i_cycle_tid,
    input  logic        [NUM_THREADS-1:0]               i_walk_hold,
    input  flop_clear_t [NUM_THREADS-1:0]               i_flop_clear,
    input  logic        [SNOOP_LANES-1:0]               i_p1_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the hash, thread and context of a P1 snoop address its launch read.
    input  p1_snoop_t   [SNOOP_LANES-1:0]               i_p1,
    // verilator lint_on UNUSEDSIGNAL
    input  dep_rd_req_t                                 i_rd_req,
    input  learn_req_t  [NUM_THREADS-1:0]               i_head,
    input  logic        [NUM_THREADS-1:0]               i_busy,
    input  logic        [NUM_THREADS-1:0]               i_urgent,
    output dep_link_t   [SNOOP_LANES-1:0][DEP_WAYS-1:0] o_launch_links,
    output logic                                        o_rd_grant,
    output dep_link_t   [   DEP_WAYS-1:0]               o_rd_set,
    output logic        [NUM_THREADS-1:0]               o_pop
);

  localparam int ROW_W = $bits(dep_row_t);

  typedef logic [DEP_SETS-1:0] set_vec_t;

  // Valid bits and contexts, which the clears test in every row
  way_vec_t    [   DEP_SETS-1:0]                link_valid_r;
  ctx_t        [   DEP_SETS-1:0][ DEP_WAYS-1:0] link_ctx_r;

  tid_t                                         last_learn_r;

  // Clears of the previous cycle
  logic                                         clear_r;
  flop_clear_t [NUM_THREADS-1:0]                flop_clear_r;

  // Shared port in its data cycle
  logic                                         u_chain_r;
  logic                                         u_learn_r;
  // verilator lint_off UNUSEDSIGNAL
  // The request was valid when it was granted.
  learn_req_t                                   u_head_r;
  // verilator lint_on UNUSEDSIGNAL
  dep_set_t                                     u_set_r;
  logic                                         u_fwd_r;

  // Learning write of the previous cycle, forwarded to the reads addressed in that cycle
  dep_row_t                                     wrow_r;

  // Launch reads in their data cycle (P2)
  logic        [SNOOP_LANES-1:0]                p2_read_r;
  dep_set_t    [SNOOP_LANES-1:0]                p2_set_r;
  logic        [SNOOP_LANES-1:0][DEP_TAG_W-1:0] p2_ptag_r;
  ctx_t        [SNOOP_LANES-1:0]                p2_ctx_r;
  logic        [SNOOP_LANES-1:0]                p2_fwd_r;

  logic                                         clear;
  logic                                         part;
  logic                                         learn_first;
  logic                                         chain_read;
  logic                                         learn;
  tid_t                                         learn_tid;
  learn_req_t                                   learn_head;
  dep_set_t                                     learn_set;
  dep_set_t                                     port_set;
  logic                                         port_read;
  dep_set_t    [SNOOP_LANES-1:0]                launch_set;
  dep_row_t                                     port_rdata;
  dep_row_t    [SNOOP_LANES-1:0]                launch_rdata;
  dep_row_t                                     u_row;
  way_vec_t                                     u_valid;
  ctx_t        [   DEP_WAYS-1:0]                u_ctx;
  dep_row_t                                     learn_row;
  ctx_t        [   DEP_WAYS-1:0]                learn_ctx;
  way_vec_t                                     learn_valid;
  way_vec_t                                     learn_alloc;
  logic                                         we;
  set_vec_t                                     set_we;
  way_vec_t    [   DEP_SETS-1:0]                link_kept;

  // Detect the first cycle of a clean walk
  assign clear = i_walk.active && i_walk.clean && i_walk.row == '0;

  assign part  = i_mode == MODE_PART;

  // Grant the shared port to learning when a queue is urgent or no chain reads
  // Every input of the grant is a flop, so the read address is formed from flops only.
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

  assign o_rd_grant = !learn_first;
  assign port_set = chain_read ? dep_set(
      i_rd_req.chash[DEP_SET_W-1:0], i_cycle_tid, i_mode
  ) : learn_set;
  assign port_read = chain_read || learn;

  // Address the launch reads from the P1 registers
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      launch_set[l] = dep_set(i_p1[l].hash[DEP_SET_W-1:0], i_p1[l].tid, i_mode);
    end
  end

  // One copy of the link bodies per read port, all written by the learning write
  // The arrays and flops hold the table one cycle late: a learning request granted in g is read in
  // g and written at the end of g+1, and the clears of cycle c reach the flops at the end of c+1.
  // A read addressed in the cycle of a write to its set takes the write's row instead.
  chj_ram_1r1w #(
      .DEPTH(DEP_SETS),
      .WIDTH(ROW_W)
  ) u_port_ram (
      .clk    (clk),
      .i_re   (port_read),
      .i_raddr(port_set),
      .o_rdata(port_rdata),
      .i_we   (we),
      .i_waddr(u_set_r),
      .i_wdata(learn_row)
  );

  for (genvar l = 0; l < SNOOP_LANES; l++) begin : g_launch_ram
    chj_ram_1r1w #(
        .DEPTH(DEP_SETS),
        .WIDTH(ROW_W)
    ) u_launch_ram (
        .clk    (clk),
        .i_re   (i_p1_valid[l]),
        .i_raddr(launch_set[l]),
        .o_rdata(launch_rdata[l]),
        .i_we   (we),
        .i_waddr(u_set_r),
        .i_wdata(learn_row)
    );
  end

  // Register the reads, each with the forward of this cycle's write to its set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u_chain_r <= 1'b0;
      u_learn_r <= 1'b0;
      p2_read_r <= '0;
      clear_r   <= 1'b0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        flop_clear_r[t].valid <= 1'b0;
      end
    end else begin
      u_chain_r <= chain_read;
      u_learn_r <= learn;
      p2_read_r <= i_p1_valid;
      clear_r   <= clear;
      for (int t = 0; t < NUM_THREADS; t++) begin
        flop_clear_r[t].valid <= i_flop_clear[t].valid;
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      flop_clear_r[t].sel <= i_flop_clear[t].sel;
    end
    u_head_r <= learn_head;
    u_set_r  <= port_set;
    u_fwd_r  <= we && u_set_r == port_set;
    for (int l = 0; l < SNOOP_LANES; l++) begin
      p2_set_r[l]  <= launch_set[l];
      p2_ptag_r[l] <= dep_tag(i_p1[l].hash);
      p2_ctx_r[l]  <= i_p1[l].ctx;
      p2_fwd_r[l]  <= we && u_set_r == launch_set[l];
    end
    if (we) begin
      wrow_r <= learn_row;
    end
  end

  // Present the set of the shared port in its data cycle
  // The confidence of an invalid way is cleared because synthesis builds each new confidence bit
  // from both polarities of the old one. A way never written since reset would otherwise give its
  // fresh link an unknown confidence in gate-level simulation, although every value gives 1.
  assign u_valid = link_valid_r[u_set_r];
  assign u_ctx   = link_ctx_r[u_set_r];

  always_comb begin
    u_row = u_fwd_r ? wrow_r : port_rdata;
    for (int w = 0; w < DEP_WAYS; w++) begin
      if (!u_valid[w]) begin
        u_row[w].conf = '0;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < DEP_WAYS; w++) begin
      o_rd_set[w] = u_chain_r && u_valid[w] ? link_of(u_row[w], u_ctx[w]) : '0;
    end
  end

  // Update the set of the learning request granted in the previous cycle
  always_comb begin
    way_vec_t  matching;
    way_vec_t  free_ways;
    way_vec_t  weak_ways;
    way_vec_t  victim;
    dep_body_t fresh;
    victim = '0;
    learn_alloc = '0;
    fresh.kind = u_head_r.kind;
    fresh.ptag = dep_tag(u_head_r.phash);
    fresh.chash = u_head_r.chash;
    fresh.offset = u_head_r.offset;
    fresh.conf = CONF_W'(1);
    for (int w = 0; w < DEP_WAYS; w++) begin
      matching[w] = u_valid[w] && u_row[w].kind == fresh.kind
          && u_ctx[w] == u_head_r.ctx && u_row[w].ptag == fresh.ptag
          && u_row[w].chash == fresh.chash && u_row[w].offset == fresh.offset;
      free_ways[w] = !u_valid[w];
      weak_ways[w] = u_valid[w] && u_row[w].conf == '0;
    end
    learn_row   = u_row;
    learn_ctx   = u_ctx;
    learn_valid = u_valid;
    if (matching != '0) begin
      victim = way_vec_t'(lowest_set(pick_vec_t'(matching)));
      for (int w = 0; w < DEP_WAYS; w++) begin
        if (victim[w] && u_row[w].conf != CONF_MAX) begin
          learn_row[w].conf = u_row[w].conf + CONF_W'(1);
        end
      end
    end else if (free_ways != '0 || weak_ways != '0) begin
      victim =
          way_vec_t'(lowest_set(free_ways != '0 ? pick_vec_t'(free_ways) : pick_vec_t'(weak_ways)));
      learn_alloc = victim;
      for (int w = 0; w < DEP_WAYS; w++) begin
        if (victim[w]) begin
          learn_row[w]   = fresh;
          learn_ctx[w]   = u_head_r.ctx;
          learn_valid[w] = 1'b1;
        end
      end
    end else begin
      for (int w = 0; w < DEP_WAYS; w++) begin
        learn_row[w].conf = u_row[w].conf - CONF_W'(1);
      end
    end
  end

  assign we = u_learn_r;

  always_comb begin
    for (int s = 0; s < DEP_SETS; s++) begin
      set_we[s] = we && u_set_r == dep_set_t'(s);
    end
  end

  // Remove the links of a selective walk's selection, one cycle late as the learning write
  // The learning write of the same cycle lands after the clear. Only a way that it allocates
  // becomes valid again, so a confidence decrement never brings a removed link back.
  always_comb begin
    for (int s = 0; s < DEP_SETS; s++) begin
      for (int w = 0; w < DEP_WAYS; w++) begin
        logic hit;
        hit = 1'b0;
        for (int t = 0; t < NUM_THREADS; t++) begin
          hit = hit || (flop_clear_r[t].valid &&
                        sel_match(flop_clear_r[t].sel, link_valid_r[s][w], link_ctx_r[s][w]));
        end
        link_kept[s][w] = link_valid_r[s][w] && !hit;
      end
    end
  end

  // Write the valid bits, the walk clear last
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid_r <= '0;
    end else begin
      for (int s = 0; s < DEP_SETS; s++) begin
        if (clear_r) begin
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
        link_ctx_r[s] <= learn_ctx;
      end
    end
  end

  // Advance the thread turn in the grant cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_learn_r <= tid_t'(1);
    end else if (learn) begin
      last_learn_r <= learn_tid;
    end
  end

  // Present the links of each launch read in P2
  always_comb begin
    for (int l = 0; l < SNOOP_LANES; l++) begin
      dep_row_t row;
      way_vec_t valid;
      row   = p2_fwd_r[l] ? wrow_r : launch_rdata[l];
      valid = link_valid_r[p2_set_r[l]];
      for (int w = 0; w < DEP_WAYS; w++) begin
        o_launch_links[l][w] = '0;
        if (p2_read_r[l] && valid[w] && row[w].ptag == p2_ptag_r[l]
            && link_ctx_r[p2_set_r[l]][w] == p2_ctx_r[l]) begin
          o_launch_links[l][w] = link_of(row[w], p2_ctx_r[l]);
        end
      end
    end
  end

  // Assertion helpers
  logic       [NUM_THREADS-1:0] clear_check_r;
  logic       [NUM_THREADS-1:0] clear_check2_r;
  flush_sel_t [NUM_THREADS-1:0] clear_sel_r;
  flush_sel_t [NUM_THREADS-1:0] clear_sel2_r;
  set_vec_t   [NUM_THREADS-1:0] links_left;
  tid_t                         u_tid_r;
  logic                         u_part_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_check_r  <= '0;
      clear_check2_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        clear_check_r[t] <= i_flop_clear[t].valid && i_walk_hold[t];
      end
      clear_check2_r <= clear_check_r;
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_sel_r[t] <= i_flop_clear[t].sel;
    end
    clear_sel2_r <= clear_sel_r;
    u_tid_r <= i_cycle_tid;
    u_part_r <= part;
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int s = 0; s < DEP_SETS; s++) begin
        links_left[t][s] = 1'b0;
        for (int w = 0; w < DEP_WAYS; w++) begin
          links_left[t][s] = links_left[t][s] ||
              sel_match(clear_sel2_r[t], link_valid_r[s][w], link_ctx_r[s][w]);
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_table_checks
    a_clear_links :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check2_r[t] || links_left[t] == '0);
  end
  a_held_no_learn :
  assert property (@(posedge clk) disable iff (!rst_n) !(learn && i_walk_hold[learn_tid]));
  a_part_learn_own :
  assert property (@(posedge clk) disable iff (!rst_n) !(part && learn) || learn_tid == i_cycle_tid);
  a_part_write_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(u_part_r && we) || u_set_r[DEP_SET_W-1] == u_tid_r);
  a_part_read_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(part && (i_rd_req.valid || learn)) || port_set[DEP_SET_W-1] == i_cycle_tid);
  a_learn_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(learn && chain_read));
  a_urgent_learns :
  assert property (@(posedge clk) disable iff (!rst_n) !learn_first || learn);
  a_refused_read_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) u_chain_r || o_rd_set == '0);
  a_learn_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !learn || learn_head.valid);
  a_one_port_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(u_chain_r && u_learn_r));

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {i_rd_req.valid, i_walk.active}
  ));
`endif

endmodule
