// Speculative global and path histories

module chj_hist
  import chj_bpu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          i_s0_valid,
    input  tid_t                          i_s0_tid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the history count and bits, taken, end slot and next PC move the history.
    input  block_pred_t                   i_s0_pred,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                          i_override_valid,
    input  tid_t                          i_override_tid,
    input  hist_ckpt_t                    i_override_ckpt,
    // verilator lint_off UNUSEDSIGNAL
    input  block_pred_t                   i_override_pred,
    // The window, rvc and return-stack part of a repair belong to the return stack.
    input  repair_t     [NUM_THREADS-1:0] i_repair,
    // verilator lint_on UNUSEDSIGNAL
    output hist_ckpt_t  [NUM_THREADS-1:0] o_hist
);

  // The buffer is read in groups of eight bits, so the low pointer bits select within a group
  // once and every table then picks its group with a 64:1 mux.
  localparam int GROUP_W = 3;
  localparam int GROUP_PTR_W = GHR_PTR_W - GROUP_W;
  localparam int GHR_GROUPS = 1 << GROUP_PTR_W;
  localparam int UPDATE_BITS = 2;

  typedef logic [GHR_LEN-1:0] ghr_t;
  typedef logic [GHR_PTR_W-1:0] ghr_ptr_t;
  typedef logic [GROUP_PTR_W-1:0] group_ptr_t;
  typedef logic [TAGE_TABLES-1:0][UPDATE_BITS-1:0] leaving_t;
  typedef tage_fold_t [TAGE_TABLES-1:0] folds_t;

  // Bits entering one history, first bit in dir[0]
  typedef struct packed {
    logic [1:0] cnt;
    logic [1:0] dir;
    logic       taken;
    logic [1:0] path;
  } hist_upd_t;

  // Read the bits that leave each table window at the first and second insertion
  function automatic leaving_t leaving_bits(ghr_t ghr, ghr_ptr_t ptr);
    logic       [   GROUP_W-1:0] low;
    logic                        carry;
    logic       [GHR_GROUPS-1:0] column;
    group_ptr_t                  group;
    leaving_t                    leaving;
    for (int offset = 0; offset < UPDATE_BITS; offset++) begin
      {carry, low} = {1'b0, ptr[GROUP_W-1:0]} + (GROUP_W + 1)'(offset);
      for (int g = 0; g < GHR_GROUPS; g++) begin
        column[g] = ghr[{group_ptr_t'(g), low}];
      end
      for (int j = 0; j < TAGE_TABLES; j++) begin
        group = ptr[GHR_PTR_W-1:GROUP_W] + group_ptr_t'(carry) -
            group_ptr_t'(tage_hist_len(j) >> GROUP_W);
        leaving[j][offset] = column[group];
      end
    end
    return leaving;
  endfunction

  // Drop the leaving bit and rotate, with no new bit yet
  function automatic tage_fold_t fold_shift(tage_fold_t fold, logic leaving, int idx_pos,
                                            int tag_pos, int tag2_pos);
    logic       [ TAGE_IDX_W-1:0] idx;
    logic       [ TAGE_TAG_W-1:0] tag;
    logic       [TAGE_TAG2_W-1:0] tag2;
    tage_fold_t                   shifted;
    idx = fold.idx ^ (TAGE_IDX_W'(leaving) << idx_pos);
    tag = fold.tag ^ (TAGE_TAG_W'(leaving) << tag_pos);
    tag2 = fold.tag2 ^ (TAGE_TAG2_W'(leaving) << tag2_pos);
    shifted.idx = {idx[TAGE_IDX_W-2:0], idx[TAGE_IDX_W-1]};
    shifted.tag = {tag[TAGE_TAG_W-2:0], tag[TAGE_TAG_W-1]};
    shifted.tag2 = {tag2[TAGE_TAG2_W-2:0], tag2[TAGE_TAG2_W-1]};
    return shifted;
  endfunction

  // Add new bits at the bottom of every fold
  function automatic tage_fold_t fold_insert(tage_fold_t fold, logic [1:0] bits);
    tage_fold_t inserted;
    inserted = fold;
    inserted.idx[1:0] = fold.idx[1:0] ^ bits;
    inserted.tag[1:0] = fold.tag[1:0] ^ bits;
    inserted.tag2[1:0] = fold.tag2[1:0] ^ bits;
    return inserted;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The update helpers read only the fields that reach the history.
  function automatic hist_upd_t block_update(block_pred_t pred);
    hist_upd_t upd;
    upd.cnt   = pred.hist_cnt;
    upd.dir   = pred.hist_dir;
    upd.taken = pred.taken;
    upd.path  = pred.end_slot[1:0] ^ pred.next_pc[1:0];
    return upd;
  endfunction

  // Conditionals before the redirect slot, then the redirect itself when it is conditional
  function automatic hist_upd_t repair_update(repair_t repair);
    logic      first_cond;
    logic      second_cond;
    logic      own_bit;
    hist_upd_t upd;
    first_cond = repair.ckpt.cond_cnt != 2'd0 && repair.ckpt.cond_slot[0] < repair.slot;
    second_cond = repair.ckpt.cond_cnt[1] && repair.ckpt.cond_slot[1] < repair.slot;
    own_bit = repair.br_type == BR_COND;
    upd.cnt = 2'(first_cond) + 2'(second_cond) + 2'(own_bit);
    if (first_cond && second_cond && own_bit) begin
      upd.cnt = 2'd2;
    end
    upd.dir[0] = first_cond ? repair.ckpt.cond_dir[0] :
                 second_cond ? repair.ckpt.cond_dir[1] : repair.taken;
    upd.dir[1] = (first_cond && second_cond) ? repair.ckpt.cond_dir[1] : repair.taken;
    upd.taken = repair.taken;
    upd.path = repair.slot[1:0] ^ repair.new_pc[1:0];
    return upd;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic ghr_t ptr_decode(ghr_ptr_t ptr);
    return ghr_t'(1) << ptr;
  endfunction

  function automatic ghr_t rotate_one(ghr_t select);
    return {select[GHR_LEN-2:0], select[GHR_LEN-1]};
  endfunction

  function automatic ghr_t write_mask(ghr_t select, logic enable);
    return enable ? select : '0;
  endfunction

  function automatic ghr_t write_bits(ghr_t ghr, ghr_t first, ghr_t second, logic [1:0] dir);
    return (ghr & ~first & ~second) | (first & {GHR_LEN{dir[0]}}) | (second & {GHR_LEN{dir[1]}});
  endfunction

  // Take the prepared folds and pointer for the update count, then the new bits
  function automatic hist_ckpt_t apply_update(hist_ckpt_t start, folds_t one, folds_t two,
                                              ghr_ptr_t ptr_one, ghr_ptr_t ptr_two, hist_upd_t upd);
    hist_ckpt_t next;
    next = start;
    for (int j = 0; j < TAGE_TABLES; j++) begin
      if (upd.cnt[1]) begin
        next.fold[j] = fold_insert(two[j], {upd.dir[0], upd.dir[1]});
      end else if (upd.cnt[0]) begin
        next.fold[j] = fold_insert(one[j], {1'b0, upd.dir[0]});
      end
    end
    if (upd.cnt[1]) begin
      next.ghr_ptr = ptr_two;
    end else if (upd.cnt[0]) begin
      next.ghr_ptr = ptr_one;
    end
    if (upd.taken) begin
      next.phr = {start.phr[PHR_W-3:0], upd.path};
    end
    return next;
  endfunction

  // State
  ghr_t       [NUM_THREADS-1:0] ghr_r;
  hist_ckpt_t [NUM_THREADS-1:0] hist_r;

  // Early base of each thread, from the repair checkpoint or the registered state
  logic       [NUM_THREADS-1:0] restore;
  hist_ckpt_t [NUM_THREADS-1:0] base;
  leaving_t   [NUM_THREADS-1:0] base_leaving;
  ghr_ptr_t   [NUM_THREADS-1:0] base_ptr_one;
  ghr_ptr_t   [NUM_THREADS-1:0] base_ptr_two;
  ghr_t       [NUM_THREADS-1:0] base_select;
  folds_t                       base_one              [NUM_THREADS];
  folds_t                       base_two              [NUM_THREADS];

  // Override base, read from the override thread's buffer
  ghr_t                         override_ghr;
  leaving_t                     override_leaving;
  ghr_ptr_t                     override_ptr_one;
  ghr_ptr_t                     override_ptr_two;
  ghr_t                         override_select;
  folds_t                       override_one;
  folds_t                       override_two;

  // Own update of each thread, from a repair or its s0 block
  logic       [NUM_THREADS-1:0] s0_hit;
  hist_upd_t  [NUM_THREADS-1:0] own_upd;
  hist_ckpt_t [NUM_THREADS-1:0] own_hist;
  ghr_t       [NUM_THREADS-1:0] own_write_first;
  ghr_t       [NUM_THREADS-1:0] own_write_second;
  ghr_t       [NUM_THREADS-1:0] own_ghr;

  // Override update, applied to the buffer of every thread
  hist_upd_t                    override_upd;
  hist_ckpt_t                   override_hist;
  ghr_t                         override_write_first;
  ghr_t                         override_write_second;
  ghr_t       [NUM_THREADS-1:0] override_ghr_nxt;

  // Late choice per thread
  logic       [NUM_THREADS-1:0] override_hit;
  hist_ckpt_t [NUM_THREADS-1:0] hist_nxt;
  ghr_t       [NUM_THREADS-1:0] ghr_nxt;

  // Context clear of each thread
  logic       [NUM_THREADS-1:0] clear;

  // Prepare the early base of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      restore[t] = i_repair[t].valid && i_repair[t].restore;
      base[t] = restore[t] ? i_repair[t].ckpt.hist : hist_r[t];
      base_leaving[t] = leaving_bits(ghr_r[t], base[t].ghr_ptr);
      base_ptr_one[t] = base[t].ghr_ptr + ghr_ptr_t'(1);
      base_ptr_two[t] = base[t].ghr_ptr + ghr_ptr_t'(2);
      base_select[t] = ptr_decode(base[t].ghr_ptr);
    end
  end

  // Prepare the override base
  assign override_ghr = ghr_r[i_override_tid];
  assign override_leaving = leaving_bits(override_ghr, i_override_ckpt.ghr_ptr);
  assign override_ptr_one = i_override_ckpt.ghr_ptr + ghr_ptr_t'(1);
  assign override_ptr_two = i_override_ckpt.ghr_ptr + ghr_ptr_t'(2);
  assign override_select = ptr_decode(i_override_ckpt.ghr_ptr);

  // Step every fold by one and two zero bits ahead of the late inputs
  for (genvar j = 0; j < TAGE_TABLES; j++) begin : g_table
    localparam int LEN = tage_hist_len(j);
    localparam int IDX_POS = (LEN - 1) % TAGE_IDX_W;
    localparam int TAG_POS = (LEN - 1) % TAGE_TAG_W;
    localparam int TAG2_POS = (LEN - 1) % TAGE_TAG2_W;

    assign override_one[j] = fold_shift(
        i_override_ckpt.fold[j], override_leaving[j][0], IDX_POS, TAG_POS, TAG2_POS
    );
    assign override_two[j] = fold_shift(
        override_one[j], override_leaving[j][1], IDX_POS, TAG_POS, TAG2_POS
    );

    for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread
      assign base_one[t][j] = fold_shift(
          base[t].fold[j], base_leaving[t][j][0], IDX_POS, TAG_POS, TAG2_POS
      );
      assign base_two[t][j] = fold_shift(
          base_one[t][j], base_leaving[t][j][1], IDX_POS, TAG_POS, TAG2_POS
      );
    end
  end

  // Pick the own update of each thread
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      s0_hit[t] = i_s0_valid && i_s0_tid == tid_t'(t);
      if (i_repair[t].valid) begin
        own_upd[t] = restore[t] && i_repair[t].apply ? repair_update(i_repair[t]) : '0;
      end else if (s0_hit[t]) begin
        own_upd[t] = block_update(i_s0_pred);
      end else begin
        own_upd[t] = '0;
      end
    end
  end

  assign override_upd = block_update(i_override_pred);

  // Apply each update to its prepared folds, pointer and path history
  // A count of 3 never arrives and is handled like 2.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_hist[t] = apply_update(base[t], base_one[t], base_two[t], base_ptr_one[t],
                                 base_ptr_two[t], own_upd[t]);
    end
    override_hist = apply_update(i_override_ckpt, override_one, override_two, override_ptr_one,
                                 override_ptr_two, override_upd);
  end

  // Write the new bits into the buffer
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_write_first[t] = write_mask(base_select[t], own_upd[t].cnt != 2'd0);
      own_write_second[t] = write_mask(rotate_one(base_select[t]), own_upd[t].cnt[1]);
      own_ghr[t] = write_bits(ghr_r[t], own_write_first[t], own_write_second[t], own_upd[t].dir);
    end
    override_write_first  = write_mask(override_select, override_upd.cnt != 2'd0);
    override_write_second = write_mask(rotate_one(override_select), override_upd.cnt[1]);
    for (int t = 0; t < NUM_THREADS; t++) begin
      override_ghr_nxt[t] =
          write_bits(ghr_r[t], override_write_first, override_write_second, override_upd.dir);
    end
  end

  // Select each thread's next state last
  // The override valid settles after the correspondence check, so both updates are complete
  // before it and it only drives a 2:1 select per bit. The s0 block of a thread can arrive beside
  // its own override or wait, which must win.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      override_hit[t] = i_override_valid && i_override_tid == tid_t'(t);
      hist_nxt[t] = override_hit[t] ? override_hist : own_hist[t];
      ghr_nxt[t] = override_hit[t] ? override_ghr_nxt[t] : own_ghr[t];
    end
  end

  // Take the context clears
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      clear[t] = i_repair[t].valid && i_repair[t].clear;
    end
  end

  // Register the state
  // A clear acts as a synchronous reset of its thread. It comes from a flop, so it joins the reset
  // gate behind the late select and adds nothing to the checkpoint or override paths.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      if (!rst_n || clear[t]) begin
        ghr_r[t]  <= '0;
        hist_r[t] <= '0;
      end else begin
        ghr_r[t]  <= ghr_nxt[t];
        hist_r[t] <= hist_nxt[t];
      end
    end
  end

  assign o_hist = hist_r;

  // Assertions
  logic [NUM_THREADS-1:0][1:0] repair_bits;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      repair_bits[t] = 2'd0;
      for (int i = 0; i < BR_SLOTS; i++) begin
        if (i < int'(i_repair[t].ckpt.cond_cnt) && i_repair[t].ckpt.cond_slot[i] < i_repair[t].slot)
        begin
          repair_bits[t] = repair_bits[t] + 2'd1;
        end
      end
      if (i_repair[t].br_type == BR_COND) begin
        repair_bits[t] = repair_bits[t] + 2'd1;
      end
    end
  end

  c_s0_under_override :
  cover property (@(posedge clk) disable iff (!rst_n)
      i_s0_valid && i_override_valid && i_s0_tid == i_override_tid);
  a_s0_two_bits :
  assert property (@(posedge clk) disable iff (!rst_n) !i_s0_valid || i_s0_pred.hist_cnt != 2'd3);
  a_override_two_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_override_valid || i_override_pred.hist_cnt != 2'd3);

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_assert
    a_repair_one_writer :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_repair[t].valid && (s0_hit[t] || override_hit[t])));
    a_clear_resets :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear[t] |=> hist_r[t] == '0 && ghr_r[t] == '0);
    a_repair_apply_restores :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_repair[t].valid && i_repair[t].apply && !i_repair[t].restore));
    a_repair_cond_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_repair[t].valid && i_repair[t].apply) || i_repair[t].ckpt.cond_cnt != 2'd3);
    a_repair_cond_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_repair[t].valid && i_repair[t].apply && i_repair[t].ckpt.cond_cnt == 2'd2)
        || i_repair[t].ckpt.cond_slot[0] < i_repair[t].ckpt.cond_slot[1]);
    // A block with two conditionals ends at the second and a redirect never lies past the end,
    // so at most one of them is before the slot.
    a_repair_two_bits :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(i_repair[t].valid && i_repair[t].apply) || repair_bits[t] != 2'd3);
    c_repair_two_bits :
    cover property (@(posedge clk) disable iff (!rst_n)
        i_repair[t].valid && i_repair[t].apply && repair_bits[t] == 2'd2);
    c_override_two_bits :
    cover property (@(posedge clk) disable iff (!rst_n)
        override_hit[t] && i_override_pred.hist_cnt == 2'd2);
  end

`ifndef SYNTHESIS
  // Shadow model: one bit at a time, and folds recomputed from the whole window
  typedef struct packed {
    ghr_t       ghr;
    hist_ckpt_t hist;
  } shadow_t;

  function automatic int shadow_pos(int len, int width);
    int pos;
    pos = len - 1;
    while (pos >= width) begin
      pos = pos - width;
    end
    return pos;
  endfunction

  function automatic shadow_t shadow_insert(shadow_t state, logic bit_in);
    shadow_t  next;
    ghr_ptr_t oldest;
    int       len;
    logic     leaving;
    next = state;
    for (int j = 0; j < TAGE_TABLES; j++) begin
      len = tage_hist_len(j);
      oldest = state.hist.ghr_ptr - ghr_ptr_t'(len);
      leaving = state.ghr[oldest];
      next.hist.fold[j].idx[shadow_pos(len, TAGE_IDX_W)] ^= leaving;
      next.hist.fold[j].tag[shadow_pos(len, TAGE_TAG_W)] ^= leaving;
      next.hist.fold[j].tag2[shadow_pos(len, TAGE_TAG2_W)] ^= leaving;
      next.hist.fold[j].idx = {next.hist.fold[j].idx[TAGE_IDX_W-2:0], 1'b0}
                            | TAGE_IDX_W'(next.hist.fold[j].idx[TAGE_IDX_W-1]);
      next.hist.fold[j].tag = {next.hist.fold[j].tag[TAGE_TAG_W-2:0], 1'b0}
                            | TAGE_TAG_W'(next.hist.fold[j].tag[TAGE_TAG_W-1]);
      next.hist.fold[j].tag2 = {next.hist.fold[j].tag2[TAGE_TAG2_W-2:0], 1'b0}
                             | TAGE_TAG2_W'(next.hist.fold[j].tag2[TAGE_TAG2_W-1]);
      next.hist.fold[j].idx[0] ^= bit_in;
      next.hist.fold[j].tag[0] ^= bit_in;
      next.hist.fold[j].tag2[0] ^= bit_in;
    end
    next.ghr[state.hist.ghr_ptr] = bit_in;
    next.hist.ghr_ptr = state.hist.ghr_ptr + ghr_ptr_t'(1);
    return next;
  endfunction

  function automatic shadow_t shadow_path(shadow_t state, logic [1:0] path);
    shadow_t next;
    next = state;
    next.hist.phr = (state.hist.phr << 2) | PHR_W'(path);
    return next;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic shadow_t shadow_block(shadow_t state, block_pred_t pred);
    shadow_t next;
    next = state;
    for (int i = 0; i < 2; i++) begin
      if (i < int'(pred.hist_cnt)) begin
        next = shadow_insert(next, pred.hist_dir[i]);
      end
    end
    if (pred.taken) begin
      next = shadow_path(next,
                         {pred.end_slot[1] ^ pred.next_pc[1], pred.end_slot[0] ^ pred.next_pc[0]});
    end
    return next;
  endfunction

  function automatic shadow_t shadow_repair(ghr_t ghr, repair_t repair);
    shadow_t next;
    next.ghr  = ghr;
    next.hist = repair.ckpt.hist;
    if (repair.apply) begin
      for (int i = 0; i < 2; i++) begin
        if (i < int'(repair.ckpt.cond_cnt) && repair.ckpt.cond_slot[i] < repair.slot) begin
          next = shadow_insert(next, repair.ckpt.cond_dir[i]);
        end
      end
      if (repair.br_type == BR_COND) begin
        next = shadow_insert(next, repair.taken);
      end
      if (repair.taken) begin
        next = shadow_path(next,
                           {repair.slot[1] ^ repair.new_pc[1], repair.slot[0] ^ repair.new_pc[0]});
      end
    end
    return next;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fold of width W over the last L bits, from the definition
  function automatic folds_t window_folds(ghr_t ghr, ghr_ptr_t ptr);
    folds_t   folds;
    ghr_ptr_t position;
    int       idx_pos;
    int       tag_pos;
    int       tag2_pos;
    folds = '0;
    for (int j = 0; j < TAGE_TABLES; j++) begin
      idx_pos  = 0;
      tag_pos  = 0;
      tag2_pos = 0;
      for (int i = 0; i < tage_hist_len(j); i++) begin
        position = ptr - ghr_ptr_t'(i + 1);
        folds[j].idx[idx_pos] ^= ghr[position];
        folds[j].tag[tag_pos] ^= ghr[position];
        folds[j].tag2[tag2_pos] ^= ghr[position];
        idx_pos  = idx_pos == TAGE_IDX_W - 1 ? 0 : idx_pos + 1;
        tag_pos  = tag_pos == TAGE_TAG_W - 1 ? 0 : tag_pos + 1;
        tag2_pos = tag2_pos == TAGE_TAG2_W - 1 ? 0 : tag2_pos + 1;
      end
    end
    return folds;
  endfunction

  shadow_t [NUM_THREADS-1:0] shadow_nxt;
  shadow_t [NUM_THREADS-1:0] shadow_r;
  logic    [NUM_THREADS-1:0] shadow_repair_r;
  logic    [NUM_THREADS-1:0] consistent_nxt;
  logic    [NUM_THREADS-1:0] consistent_r;
  folds_t                    window_fold     [NUM_THREADS];

  // Predict the next state of each thread
  // A state is consistent when its folds match its buffer window. A checkpoint taken from this
  // unit always is, but a testbench may restore arbitrary folds, so the window check only runs
  // on consistent states.
  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      shadow_nxt[t] = '{ghr: ghr_r[t], hist: hist_r[t]};
      consistent_nxt[t] = consistent_r[t];
      if (clear[t]) begin
        shadow_nxt[t] = '0;
        consistent_nxt[t] = 1'b1;
      end else if (i_repair[t].valid && i_repair[t].restore) begin
        shadow_nxt[t] = shadow_repair(ghr_r[t], i_repair[t]);
        consistent_nxt[t] = window_folds(ghr_r[t], i_repair[t].ckpt.hist.ghr_ptr) ==
            i_repair[t].ckpt.hist.fold;
      end else if (i_override_valid && i_override_tid == tid_t'(t)) begin
        shadow_nxt[t] = shadow_block('{ghr: ghr_r[t], hist: i_override_ckpt}, i_override_pred);
        consistent_nxt[t] = window_folds(ghr_r[t], i_override_ckpt.ghr_ptr) == i_override_ckpt.fold;
      end else if (i_s0_valid && i_s0_tid == tid_t'(t)) begin
        shadow_nxt[t] = shadow_block(shadow_nxt[t], i_s0_pred);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_r        <= '0;
      shadow_repair_r <= '0;
      consistent_r    <= '1;
    end else begin
      shadow_r <= shadow_nxt;
      for (int t = 0; t < NUM_THREADS; t++) begin
        shadow_repair_r[t] <= i_repair[t].valid;
      end
      consistent_r <= consistent_nxt;
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      window_fold[t] = window_folds(ghr_r[t], hist_r[t].ghr_ptr);
    end
  end

  // Check both prepared updates, also the one that the late select drops
  shadow_t [NUM_THREADS-1:0] own_shadow;
  shadow_t                   override_shadow;

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      own_shadow[t] = '{ghr: ghr_r[t], hist: hist_r[t]};
      if (i_repair[t].valid) begin
        if (i_repair[t].restore) begin
          own_shadow[t] = shadow_repair(ghr_r[t], i_repair[t]);
        end
      end else if (i_s0_valid && i_s0_tid == tid_t'(t)) begin
        own_shadow[t] = shadow_block(own_shadow[t], i_s0_pred);
      end
    end
    override_shadow = shadow_block('{ghr: override_ghr, hist: i_override_ckpt}, i_override_pred);
  end

  a_override_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_override_valid || (override_hist == override_shadow.hist
          && override_ghr_nxt[i_override_tid] == override_shadow.ghr));

  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_shadow_assert
    a_own_update :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_hist[t] == own_shadow[t].hist && own_ghr[t] == own_shadow[t].ghr);
    a_repair_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !shadow_repair_r[t] || (hist_r[t] == shadow_r[t].hist && ghr_r[t] == shadow_r[t].ghr));
    a_update_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_repair_r[t] || (hist_r[t] == shadow_r[t].hist && ghr_r[t] == shadow_r[t].ghr));
    a_folds_match_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        !consistent_r[t] || window_fold[t] == hist_r[t].fold);
  end
`endif

endmodule
