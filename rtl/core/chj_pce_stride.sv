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

  logic          [STRIDE_ENTRIES-1:0]                  valid_r;
  stride_entry_t [STRIDE_ENTRIES-1:0]                  table_r;
  logic          [   SNOOP_LANES-1:0]                  p2_valid_r;
  launch_rec_t   [   SNOOP_LANES-1:0]                  p2_r;
  launch_rec_t   [   SNOOP_LANES-1:0]                  p2;
  delta_t        [   SNOOP_LANES-1:0]                  delta_table_r;
  delta_t        [   SNOOP_LANES-1:0][SNOOP_LANES-1:0] delta_p2_r;
  delta_t                                              delta_lane0_r;
  logic          [   SNOOP_LANES-1:0][SNOOP_LANES-1:0] same_p2_r;

  delta_t        [   SNOOP_LANES-1:0]                  delta_table;
  delta_t        [   SNOOP_LANES-1:0][SNOOP_LANES-1:0] delta_p2;
  delta_t                                              delta_lane0;
  logic          [   SNOOP_LANES-1:0][SNOOP_LANES-1:0] same_p2;
  logic          [   SNOOP_LANES-1:0]                  hit;
  stride_entry_t [   SNOOP_LANES-1:0]                  updated;
  stride_idx_t   [   SNOOP_LANES-1:0]                  p2_idx;
  logic          [STRIDE_ENTRIES-1:0]                  kept;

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

  function automatic delta_t delta(xlen_t addr, xlen_t base);
    xlen_t  diff;
    delta_t result;
    diff = addr - base;
    result.low = diff[STRIDE_W-1:0];
    result.fits = &diff[XLEN-1:STRIDE_W-1] || ~|diff[XLEN-1:STRIDE_W-1];
    return result;
  endfunction

  // Subtract in P1 against every address the entry can hold in P2
  // The entry seen in P2 is the table at the start of P1 after the P2 updates of the P1 cycle,
  // so the three candidate differences are formed here and P2 only selects one. This keeps the
  // 64-bit subtraction out of the launch cycle.
  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      delta_table[lane] = delta(
        i_launch[lane].addr,
        table_r[stride_index(
          i_launch[lane].hash, i_launch[lane].tid, i_mode)].addr
      );
      for (int older = 0; older < SNOOP_LANES; older++) begin
        delta_p2[lane][older] = delta(i_launch[lane].addr, p2_r[older].addr);
        same_p2[lane][older] = i_update[older] &&
            p2_idx[older] == stride_index(i_launch[lane].hash, i_launch[lane].tid, i_mode);
      end
    end
    delta_lane0 = delta(i_launch[1].addr, i_launch[0].addr);
  end

  // Register the launch records and the differences
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < SNOOP_LANES; lane++) begin
        p2_valid_r[lane] <= i_launch[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    p2_r          <= i_launch;
    delta_table_r <= delta_table;
    delta_p2_r    <= delta_p2;
    delta_lane0_r <= delta_lane0;
    same_p2_r     <= same_p2;
  end

  always_comb begin
    p2 = p2_r;
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2[lane].valid = p2_valid_r[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      p2_idx[lane] = stride_index(p2_r[lane].hash, p2_r[lane].tid, i_mode);
    end
  end

  // Update the entries in P2, lane 0 first
  always_comb begin
    delta_t step;
    logic   lane1_after_lane0;

    lane1_after_lane0 = i_update[0] && p2_idx[0] == p2_idx[1];

    if (same_p2_r[0][1]) begin
      step = delta_p2_r[0][1];
    end else if (same_p2_r[0][0]) begin
      step = delta_p2_r[0][0];
    end else begin
      step = delta_table_r[0];
    end
    hit[0] = valid_r[p2_idx[0]] && table_r[p2_idx[0]].tag == stride_tag(p2_r[0].hash) &&
        table_r[p2_idx[0]].ctx == p2_r[0].ctx;
    updated[0] =
        update_entry(table_r[p2_idx[0]], hit[0], step, p2_r[0].hash, p2_r[0].ctx, p2_r[0].addr);

    if (lane1_after_lane0) begin
      step = delta_lane0_r;
      hit[1] = updated[0].tag == stride_tag(p2_r[1].hash) && updated[0].ctx == p2_r[1].ctx;
      updated[1] = update_entry(updated[0], hit[1], step, p2_r[1].hash, p2_r[1].ctx, p2_r[1].addr);
    end else begin
      if (same_p2_r[1][1]) begin
        step = delta_p2_r[1][1];
      end else if (same_p2_r[1][0]) begin
        step = delta_p2_r[1][0];
      end else begin
        step = delta_table_r[1];
      end
      hit[1] = valid_r[p2_idx[1]] && table_r[p2_idx[1]].tag == stride_tag(p2_r[1].hash) &&
          table_r[p2_idx[1]].ctx == p2_r[1].ctx;
      updated[1] =
          update_entry(table_r[p2_idx[1]], hit[1], step, p2_r[1].hash, p2_r[1].ctx, p2_r[1].addr);
    end

    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      o_conf_ok[lane] = updated[lane].conf >= CONF_W'(2);
      o_stride[lane]  = updated[lane].stride;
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
        if (i_update[lane]) begin
          valid_r[p2_idx[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < SNOOP_LANES; lane++) begin
      if (i_update[lane]) begin
        table_r[p2_idx[lane]] <= updated[lane];
      end
    end
  end

  // Flop clear check on the cycle after the clear
  logic       [NUM_THREADS-1:0]                     clear_check_r;
  flush_sel_t [NUM_THREADS-1:0]                     clear_sel_r;
  logic       [NUM_THREADS-1:0][STRIDE_ENTRIES-1:0] left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_check_r <= '0;
    end else begin
      for (int t = 0; t < NUM_THREADS; t++) begin
        // An update of the same cycle lands after the clear, so skip the check then
        clear_check_r[t] <= i_flop_clear[t].valid && !sel_match(
            i_flop_clear[t].sel, i_update[0], p2_r[0].ctx
        ) && !sel_match(
            i_flop_clear[t].sel, i_update[1], p2_r[1].ctx
        );
      end
    end
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear_sel_r[t] <= i_flop_clear[t].sel;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      for (int e = 0; e < STRIDE_ENTRIES; e++) begin
        left[t][e] = sel_match(clear_sel_r[t], valid_r[e], table_r[e].ctx);
      end
    end
  end

  // Assertions
  // verilog_format: off
  a_update_needs_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (i_update & ~p2_valid_r) == '0);
  a_no_update_on_clear :
  assert property (@(posedge clk) disable iff (!rst_n) i_clear -> i_update == '0);
  a_part_own_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_mode != MODE_PART || (p2_idx[0][STRIDE_IDX_W-1] == p2_r[0].tid
      && p2_idx[1][STRIDE_IDX_W-1] == p2_r[1].tid));
  // verilog_format: on

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_clear_check
    a_flop_clear_removes :
    assert property (@(posedge clk) disable iff (!rst_n) !clear_check_r[t] || left[t] == '0);
  end

endmodule
