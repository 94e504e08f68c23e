// Pre-computation stride table and launch stage

module chj_pce_stride
  import chj_bpu_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  mode_e                                       i_mode,
    input  launch_rec_t [SNOOP_LANES-1:0]               i_launch,
    input  logic                                        i_clear,
    input  flop_clear_t [NUM_THREADS-1:0]               i_flop_clear,
    input  logic        [SNOOP_LANES-1:0]               i_update,
    output launch_rec_t [SNOOP_LANES-1:0]               o_p2,
    output logic        [SNOOP_LANES-1:0]               o_conf_ok,
    output logic        [SNOOP_LANES-1:0][STRIDE_W-1:0] o_stride
);

  // The tag also holds the top index bit, which the partitioned index gives up.
  localparam int STRIDE_TAG_W = DEP_HASH_W - STRIDE_IDX_W + 1;

  typedef logic [STRIDE_IDX_W-1:0] stride_idx_t;

  typedef struct packed {
    logic [STRIDE_TAG_W-1:0] tag;
    ctx_t                    ctx;
    xlen_t                   addr;
    logic [STRIDE_W-1:0]     stride;
    logic [CONF_W-1:0]       conf;
  } stride_entry_t;

  // Address difference as the update needs it
  typedef struct packed {
    logic                fits;
    logic [STRIDE_W-1:0] low;
  } delta_t;

  // Compare results formed in P1 for the confidence check of P2
  // Each source of the entry seen in P2 has its own set: the table as read in P1, and the entry
  // that each P2 update of the P1 cycle writes.
  typedef struct packed {
    logic                   table_match;
    logic                   table_same;
    logic                   table_conf;
    logic [SNOOP_LANES-1:0] update_match;
    logic [SNOOP_LANES-1:0] update_same;
    logic [SNOOP_LANES-1:0] update_conf;
  } entry_check_t;

  // Differences of lane 1 after lane 0 against each step that lane 0 can take
  typedef struct packed {
    logic                   match;
    logic                   table_same;
    logic [SNOOP_LANES-1:0] update_same;
  } pair_check_t;

  // Source of the entry that a lane sees in P2
  typedef enum logic [1:0] {
    SOURCE_TABLE = 2'd0,
    SOURCE_LANE0 = 2'd1,
    SOURCE_LANE1 = 2'd2
  } entry_source_e;

  // What a lane takes from its source
  typedef struct packed {
    delta_t step;
    logic   match;
    logic   same;
    logic   conf;
    logic   pair_same;
  } source_view_t;

  logic          [STRIDE_ENTRIES-1:0]                     valid_r;
  stride_entry_t [STRIDE_ENTRIES-1:0]                     table_r;
  logic          [   SNOOP_LANES-1:0]                     p2_valid_r;
  launch_rec_t   [   SNOOP_LANES-1:0]                     p2_r;
  launch_rec_t   [   SNOOP_LANES-1:0]                     p2;
  delta_t        [   SNOOP_LANES-1:0]                     delta_table_r;
  delta_t        [   SNOOP_LANES-1:0][   SNOOP_LANES-1:0] delta_p2_r;
  delta_t                                                 delta_lane0_r;
  logic          [   SNOOP_LANES-1:0][   SNOOP_LANES-1:0] same_idx_r;
  logic          [   SNOOP_LANES-1:0]                     p2_update_r;
  entry_check_t  [   SNOOP_LANES-1:0]                     check_r;
  pair_check_t                                            pair_r;

  delta_t        [   SNOOP_LANES-1:0]                     delta_table;
  delta_t        [   SNOOP_LANES-1:0][   SNOOP_LANES-1:0] delta_p2;
  delta_t                                                 delta_lane0;
  logic          [   SNOOP_LANES-1:0][   SNOOP_LANES-1:0] same_idx;
  logic          [   SNOOP_LANES-1:0][   SNOOP_LANES-1:0] same_p2;
  logic          [   SNOOP_LANES-1:0][STRIDE_ENTRIES-1:0] launch_sel;
  logic          [   SNOOP_LANES-1:0][STRIDE_ENTRIES-1:0] p2_sel;
  stride_entry_t [   SNOOP_LANES-1:0]                     launch_entry;
  entry_check_t  [   SNOOP_LANES-1:0]                     check;
  pair_check_t                                            pair;
  logic          [   SNOOP_LANES-1:0]                     step_ok;
  entry_source_e [   SNOOP_LANES-1:0]                     source;
  source_view_t  [   SNOOP_LANES-1:0]                     view;
  stride_entry_t [   SNOOP_LANES-1:0]                     read_entry;
  logic          [   SNOOP_LANES-1:0]                     read_valid;
  logic          [   SNOOP_LANES-1:0]                     hit;
  stride_entry_t [   SNOOP_LANES-1:0]                     updated;
  stride_idx_t   [   SNOOP_LANES-1:0]                     p2_idx;
  logic                                                   lane1_after_lane0;
  logic          [STRIDE_ENTRIES-1:0]                     kept;

  // The hash splits into index and tag, so each helper uses half of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stride_idx_t stride_index(dep_hash_t hash, tid_t tid, mode_e mode);
    if (mode == MODE_PART) begin
      return {tid, hash[STRIDE_IDX_W-2:0]};
    end
    return hash[STRIDE_IDX_W-1:0];
  endfunction

  function automatic logic [STRIDE_TAG_W-1:0] stride_tag(dep_hash_t hash);
    return hash[DEP_HASH_W-1:DEP_HASH_W-STRIDE_TAG_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One update, from the entry as the lane sees it
  function automatic stride_entry_t update_entry(stride_entry_t seen, logic entry_hit, delta_t step,
                                                 dep_hash_t hash, ctx_t ctx, xlen_t addr);
    stride_entry_t result;
    result = seen;
    result.tag = stride_tag(hash);
    result.ctx = ctx;
    result.addr = addr;
    if (!entry_hit || !step.fits) begin
      result.stride = '0;
      result.conf   = '0;
    end else if (step.low == seen.stride) begin
      result.conf = seen.conf == '1 ? seen.conf : seen.conf + CONF_W'(1);
    end else begin
      result.stride = step.low;
      result.conf   = '0;
    end
    return result;
  endfunction

  // True when x equals y + 1, without a carry chain
  // x - y - 1 = x + ~y is 0 exactly when bit 0 of x and ~y agree and, at every higher bit, the
  // operands differ exactly when the bit below sends a carry, which it does when either of its
  // operands is 1.
  function automatic logic plus_one_equal(logic [XLEN-STRIDE_W:0] x, logic [XLEN-STRIDE_W:0] y);
    logic [XLEN-STRIDE_W:0] inverse;
    logic                   equal;
    inverse = ~y;
    equal   = x[0] == inverse[0];
    for (int i = 1; i <= XLEN - STRIDE_W; i++) begin
      equal = equal && (x[i] ^ inverse[i]) == (x[i-1] | inverse[i-1]);
    end
    return equal;
  endfunction

  // Reference for the assertions below, which need only the upper bits of the difference
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fits_by_subtraction(xlen_t addr, xlen_t base);
    xlen_t diff;
    diff = addr - base;
    return &diff[XLEN-1:STRIDE_W-1] || ~|diff[XLEN-1:STRIDE_W-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Low bits of addr - base, and whether the difference fits in a signed stride
  // The difference fits when its bits from STRIDE_W-1 up are all equal, that is when the upper
  // parts differ by the borrow of the lower parts or by one less. The upper parts are compared
  // instead of subtracted, because the 64-bit borrow chain would not fit in P1 after the read.
  function automatic delta_t delta(xlen_t addr, xlen_t base);
    logic   [   STRIDE_W-1:0] diff;
    logic   [XLEN-STRIDE_W:0] addr_high;
    logic   [XLEN-STRIDE_W:0] base_high;
    logic                     borrow;
    delta_t                   result;
    diff = addr[STRIDE_W-1:0] - base[STRIDE_W-1:0];
    addr_high = addr[XLEN-1:STRIDE_W-1];
    base_high = base[XLEN-1:STRIDE_W-1];
    borrow = addr[STRIDE_W-2:0] < base[STRIDE_W-2:0];
    result.low = diff;
    result.fits = addr_high == base_high ||
        (borrow ? plus_one_equal(addr_high, base_high) : plus_one_equal(base_high, addr_high));
    return result;
  endfunction

  // Subtract in P1 against every address the entry can hold in P2
  // The entry seen in P2 is the table at the start of P1 after the P2 updates of the P1 cycle,
  // so the three candidate differences are formed here and P2 only selects one. This keeps the
  // 64-bit subtraction out of the launch cycle. The table is read through a decoded index,
  // because a mux tree on the index bits loads each of them with every address bit.
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      launch_entry[lane] = '0;
      for (int e = 0; e < STRIDE_ENTRIES; e++) begin
        launch_sel[lane][e] = stride_index(i_launch[lane].hash, i_launch[lane].tid, i_mode) ==
            stride_idx_t'(e);
        if (launch_sel[lane][e]) begin
          launch_entry[lane] = launch_entry[lane] | table_r[e];
        end
      end
      delta_table[lane] = delta(i_launch[lane].addr, launch_entry[lane].addr);
      for (int older = 0; older < SNOOP_LANES; older++) begin
        delta_p2[lane][older] = delta(i_launch[lane].addr, p2_r[older].addr);
        same_idx[lane][older] = p2_idx[older] ==
            stride_index(i_launch[lane].hash, i_launch[lane].tid, i_mode);
      end
    end
    delta_lane0 = delta(i_launch[1].addr, i_launch[0].addr);
  end

  // Compare in P1 what the P2 confidence check needs
  // An update keeps conf at 2 or more only when the entry hits, the step fits, equals the stored
  // stride and conf was not 0. These compares are made here against every source of the entry, so
  // that P2 only selects flop bits, as for the differences.
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      check[lane].table_match = launch_entry[lane].tag == stride_tag(i_launch[lane].hash) &&
          launch_entry[lane].ctx == i_launch[lane].ctx;
      check[lane].table_same = delta_table[lane].low == launch_entry[lane].stride;
      check[lane].table_conf = launch_entry[lane].conf != '0;
      for (int older = 0; older < SNOOP_LANES; older++) begin
        check[lane].update_match[older] = stride_tag(p2_r[older].hash) ==
            stride_tag(i_launch[lane].hash) && p2_r[older].ctx == i_launch[lane].ctx;
        check[lane].update_same[older] = delta_p2[lane][older].low == updated[older].stride;
        check[lane].update_conf[older] = updated[older].conf != '0;
      end
    end
    pair.match = stride_tag(i_launch[0].hash) == stride_tag(i_launch[1].hash) &&
        i_launch[0].ctx == i_launch[1].ctx;
    pair.table_same = delta_lane0.low == delta_table[0].low;
    for (int older = 0; older < SNOOP_LANES; older++) begin
      pair.update_same[older] = delta_lane0.low == delta_p2[0][older].low;
    end
  end

  // Register the launch records and the differences
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_r  <= '0;
      p2_update_r <= '0;
    end else begin
      for (int lane = 0; lane < SNOOP_LANES; lane++) begin
        p2_valid_r[lane] <= i_launch[lane].valid;
      end
      p2_update_r <= i_update;
    end
  end

  always_ff @(posedge clk) begin
    p2_r          <= i_launch;
    delta_table_r <= delta_table;
    delta_p2_r    <= delta_p2;
    delta_lane0_r <= delta_lane0;
    same_idx_r    <= same_idx;
    check_r       <= check;
    pair_r        <= pair;
  end

  always_comb begin
    p2 = p2_r;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2[lane].valid = p2_valid_r[lane];
    end
  end

  // Read the entries of the P2 records through decoded indices
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_idx[lane] = stride_index(p2_r[lane].hash, p2_r[lane].tid, i_mode);
      read_entry[lane] = '0;
      read_valid[lane] = 1'b0;
      for (int e = 0; e < STRIDE_ENTRIES; e++) begin
        p2_sel[lane][e] = p2_idx[lane] == stride_idx_t'(e);
        if (p2_sel[lane][e]) begin
          read_entry[lane] = read_entry[lane] | table_r[e];
          read_valid[lane] = read_valid[lane] | valid_r[e];
        end
      end
      for (int older = 0; older < SNOOP_LANES; older++) begin
        same_p2[lane][older] = p2_update_r[older] && same_idx_r[lane][older];
      end
    end
  end

  // Lane 1 updates the entry that lane 0 leaves when both take one index
  assign lane1_after_lane0 = i_update[0] && p2_idx[0] == p2_idx[1];

  // Choose the source of each lane's entry once
  // The newest P2 update of the P1 cycle to the lane's index wins over the table. The step, the
  // confidence compares and the lane-pair compare are all taken from that source.
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      if (same_p2[lane][1]) begin
        source[lane] = SOURCE_LANE1;
      end else if (same_p2[lane][0]) begin
        source[lane] = SOURCE_LANE0;
      end else begin
        source[lane] = SOURCE_TABLE;
      end

      view[lane] = '0;
      unique case (source[lane])
        SOURCE_LANE1: begin
          view[lane].step = delta_p2_r[lane][1];
          view[lane].match = check_r[lane].update_match[1];
          view[lane].same = check_r[lane].update_same[1];
          view[lane].conf = check_r[lane].update_conf[1];
          view[lane].pair_same = pair_r.update_same[1];
        end
        SOURCE_LANE0: begin
          view[lane].step = delta_p2_r[lane][0];
          view[lane].match = check_r[lane].update_match[0];
          view[lane].same = check_r[lane].update_same[0];
          view[lane].conf = check_r[lane].update_conf[0];
          view[lane].pair_same = pair_r.update_same[0];
        end
        SOURCE_TABLE: begin
          view[lane].step = delta_table_r[lane];
          view[lane].match = read_valid[lane] && check_r[lane].table_match;
          view[lane].same = check_r[lane].table_same;
          view[lane].conf = check_r[lane].table_conf;
          view[lane].pair_same = pair_r.table_same;
        end
      endcase
    end
  end

  // Update the entries in P2, lane 0 first
  always_comb begin
    hit[0] = read_valid[0] && read_entry[0].tag == stride_tag(p2_r[0].hash) &&
        read_entry[0].ctx == p2_r[0].ctx;
    updated[0] =
        update_entry(read_entry[0], hit[0], view[0].step, p2_r[0].hash, p2_r[0].ctx, p2_r[0].addr);

    if (lane1_after_lane0) begin
      hit[1] = updated[0].tag == stride_tag(p2_r[1].hash) && updated[0].ctx == p2_r[1].ctx;
      updated[1] =
          update_entry(updated[0], hit[1], delta_lane0_r, p2_r[1].hash, p2_r[1].ctx, p2_r[1].addr);
    end else begin
      hit[1] = read_valid[1] && read_entry[1].tag == stride_tag(p2_r[1].hash) &&
          read_entry[1].ctx == p2_r[1].ctx;
      updated[1] = update_entry(read_entry[1], hit[1], view[1].step, p2_r[1].hash, p2_r[1].ctx,
                                p2_r[1].addr);
    end

    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      o_stride[lane] = updated[lane].stride;
    end
  end

  // Check the confidence after the update from the P1 compares
  // For lane 1 after lane 0, the entry that lane 0 leaves has lane 0's step as its stride and a
  // conf above 0 exactly when lane 0's own check passes short of the conf test.
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      step_ok[lane] = view[lane].match && view[lane].same && view[lane].step.fits;
    end

    o_conf_ok[0] = step_ok[0] && view[0].conf;
    if (lane1_after_lane0) begin
      o_conf_ok[1] = pair_r.match && delta_lane0_r.fits && step_ok[0] && view[0].pair_same;
    end else begin
      o_conf_ok[1] = step_ok[1] && view[1].conf;
    end
  end

  assign o_p2 = p2;

  // Remove the selection of a flop clear before the updates of the cycle land
  always_comb begin
    for (int e = 0; e < STRIDE_ENTRIES; e++) begin
      kept[e] = valid_r[e];
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_flop_clear[t].valid && sel_match(
                i_flop_clear[t].sel, valid_r[e], table_r[e].ctx
            )) begin
          kept[e] = 1'b0;
        end
      end
    end
  end

  // Write the table, lane 1 last
  always_ff @(posedge clk) begin
    if (!rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= kept;
      for (int lane = 0; lane < SNOOP_LANES; lane++) begin
        for (int e = 0; e < STRIDE_ENTRIES; e++) begin
          if (i_update[lane] && p2_sel[lane][e]) begin
            valid_r[e] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      for (int e = 0; e < STRIDE_ENTRIES; e++) begin
        if (i_update[lane] && p2_sel[lane][e]) begin
          table_r[e] <= updated[lane];
        end
      end
    end
  end

  // Assertions
  // verilog_format: off
  a_update_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_update & ~p2_valid_r) == '0);
  a_conf_ok_matches_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p2_valid_r[0] -> o_conf_ok[0] == (updated[0].conf >= CONF_W'(2)))
      && (p2_valid_r[1] -> o_conf_ok[1] == (updated[1].conf >= CONF_W'(2))));
  a_no_update_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear -> i_update == '0);
  a_mode_steady_under_snoops :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_launch[0].valid || i_launch[1].valid || p2_valid_r != '0) |-> $stable(i_mode));
  a_part_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_mode != MODE_PART || (p2_idx[0][STRIDE_IDX_W-1] == p2_r[0].tid
      && p2_idx[1][STRIDE_IDX_W-1] == p2_r[1].tid));
  // verilog_format: on

  for (genvar lane = 0; lane < SNOOP_LANES; lane++) begin : g_delta_check
    a_table_delta_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        delta_table[lane].fits == fits_by_subtraction(
        i_launch[lane].addr, launch_entry[lane].addr
    ));
    a_record_delta_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        delta_p2[lane][0].fits == fits_by_subtraction(
        i_launch[lane].addr, p2_r[0].addr
    ));
  end

  // A flop clear leaves no matching entry
`ifndef SYNTHESIS
  ctx_t [STRIDE_ENTRIES-1:0] clear_ctx;
  ctx_t [   SNOOP_LANES-1:0] update_ctx;

  always_comb begin
    for (int e = 0; e < STRIDE_ENTRIES; e++) begin
      clear_ctx[e] = table_r[e].ctx;
    end
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      update_ctx[lane] = p2_r[lane].ctx;
    end
  end

  chj_clear_check #(
      .ENTRIES(STRIDE_ENTRIES),
      .WRITES (SNOOP_LANES)
  ) u_clear_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flop_clear(i_flop_clear),
      .i_write     (i_update),
      .i_write_ctx (update_ctx),
      .i_valid     (valid_r),
      .i_ctx       (clear_ctx)
  );
`endif

endmodule
