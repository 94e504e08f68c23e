// TAGE direction predictor

module chj_tage
  import chj_bpu_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    // The hashes use the low PC bits and the folds only, so the upper PC bits, the history
    // pointer and the path history go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pred_req_t                                        i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output bim_resp_t                                        o_bim_resp,
    output tage_resp_t                                       o_tage_resp,
    input  bim_wr_t                                          i_bim_wr,
    input  tage_rd_t                                         i_tage_rd,
    output tage_entry_t  [    BR_SLOTS-1:0][TAGE_TABLES-1:0] o_tage_rdata,
    input  tage_wr_t                                         i_tage_wr,
    input  use_alt_upd_t [RETIRE_LANES-1:0]                  i_use_alt_upd,
    input  flop_clear_t  [ NUM_THREADS-1:0]                  i_flop_clear,
    input  walk_t                                            i_walk
);

  localparam int TAG2_SHIFT = TAGE_TAG_W - TAGE_TAG2_W;
  localparam logic [USE_ALT_W-1:0] USE_ALT_RESET = USE_ALT_W'(1 << (USE_ALT_W - 1));
  localparam logic [USE_ALT_W-1:0] USE_ALT_MAX = '1;
  localparam int CONTEXTS = 1 << CTX_W;

  logic                                                                       read;
  logic                                                                       walk_clear;
  logic                                                                       walk_first;

  logic                                                                       bim_sel_read;
  logic                                                                       bim_sel_write;
  logic                                                                       bim_cmp_match;
  logic                                                                       bim_sel_clear;
  logic            [   BIM_IDX_W-1:0]                                         bim_walk_idx;
  flush_sel_t                                                                 bim_cmp_sel;

  logic                                                                       tage_sel_read;
  logic                                                                       tage_sel_write;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   tage_cmp_match;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   tage_sel_clear;
  logic            [  TAGE_IDX_W-1:0]                                         tage_walk_idx;
  flush_sel_t                                                                 tage_cmp_sel;

  logic                                                                       s1_valid_r;
  ctx_t                                                                       s1_ctx_r;

  logic                                                                       bim_write;
  logic                                                                       bim_enable;
  logic            [   BIM_IDX_W-1:0]                                         bim_read_idx;
  logic            [   BIM_IDX_W-1:0]                                         bim_addr;
  bim_row_t                                                                   bim_wdata;
  logic            [   BIM_ROW_W-1:0]                                         bim_rdata;
  logic            [   BIM_IDX_W-1:0]                                         s1_bim_idx_r;
  bim_row_t                                                                   bim_row;
  logic                                                                       bim_ctx_match;
  logic            [    BR_SLOTS-1:0]                                         bim_dir;

  logic                                                                       tage_walk_clear;
  logic            [  TAGE_IDX_W-1:0]                                         pc_idx_hash;
  logic            [ TAGE_TABLES-1:0][      TAGE_IDX_W-1:0]                   read_idx;
  logic            [ TAGE_TABLES-1:0][      TAGE_IDX_W-1:0]                   read_hash;
  logic            [ TAGE_TABLES-1:0][TAGE_ENTRY_TAG_W-1:0]                   read_tag;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   tage_write;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   tage_enable;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0][  TAGE_IDX_W-1:0] tage_addr;
  tage_entry_t     [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   tage_wdata;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0][TAGE_ENTRY_W-1:0] tage_rdata;
  logic            [ TAGE_TABLES-1:0][      TAGE_IDX_W-1:0]                   s1_idx_r;
  logic            [ TAGE_TABLES-1:0][TAGE_ENTRY_TAG_W-1:0]                   s1_tag_r;

  tage_entry_t     [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   entry;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   hit;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   provider_sel;
  logic            [    BR_SLOTS-1:0][     TAGE_TABLES-1:0]                   alt_sel;
  tage_slot_meta_t [    BR_SLOTS-1:0]                                         slot_meta;
  logic            [    BR_SLOTS-1:0]                                         provider_weak;
  logic                                                                       use_alt;

  logic            [RETIRE_LANES-1:0]                                         use_alt_step;
  logic            [    CONTEXTS-1:0][       USE_ALT_W-1:0]                   use_alt_r;
  logic            [    CONTEXTS-1:0][       USE_ALT_W-1:0]                   use_alt_nxt;

  // Decode the s0 request
  assign read = rst_n && i_req.valid;

  // Step the clean and selective walks over the bimodal rows and the tagged rows
  // The bimodal rows of a thread lie in its half in shared mode too, so only that half is walked.
  chj_walk_step #(
      .ROWS         (BIM_ROWS),
      .ENTRIES      (1),
      .SHARED_HALVES(1'b1)
  ) u_bim_walk_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_walk      (i_walk),
      .o_clean     (walk_clear),
      .o_step_read (bim_sel_read),
      .o_step_write(bim_sel_write),
      .o_row       (bim_walk_idx),
      .o_cmp_sel   (bim_cmp_sel),
      .i_match     (bim_cmp_match),
      .o_clear     (bim_sel_clear)
  );

  chj_walk_step #(
      .ROWS   (TAGE_ROWS),
      .ENTRIES(BR_SLOTS * TAGE_TABLES)
  ) u_tage_walk_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_walk      (i_walk),
      .o_clean     (tage_walk_clear),
      .o_step_read (tage_sel_read),
      .o_step_write(tage_sel_write),
      .o_row       (tage_walk_idx),
      .o_cmp_sel   (tage_cmp_sel),
      .i_match     (tage_cmp_match),
      .o_clear     (tage_sel_clear)
  );

  assign walk_first = walk_clear && i_walk.row == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= read;
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      s1_ctx_r <= i_req.ctx;
    end
  end

  // Bimodal base table
  assign bim_read_idx = bim_index(i_req.pc, i_req.ctx, i_req.mode);
  assign bim_write = walk_clear || bim_sel_clear || (rst_n && i_bim_wr.we);
  assign bim_enable = read || bim_sel_read || bim_write;

  always_comb begin
    bim_addr  = bim_read_idx;
    bim_wdata = '0;
    if (walk_clear || bim_sel_read || bim_sel_write) begin
      bim_addr = bim_walk_idx;
    end else if (i_bim_wr.we) begin
      bim_addr  = i_bim_wr.idx;
      bim_wdata = i_bim_wr.row;
    end
  end

  chj_ram_1p #(
      .DEPTH(BIM_ROWS),
      .WIDTH(BIM_ROW_W)
  ) u_bim_array (
      .clk    (clk),
      .i_en   (bim_enable),
      .i_we   (bim_write),
      .i_addr (bim_addr),
      .i_wdata(bim_wdata),
      .o_rdata(bim_rdata)
  );

  // Reset the bimodal index, so that the response is known before the first lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_bim_idx_r <= '0;
    end else if (read) begin
      s1_bim_idx_r <= bim_read_idx;
    end
  end

  // Both slots share the row context tag, so their hit bits are equal.
  assign bim_row = bim_row_t'(bim_rdata);
  assign bim_ctx_match = s1_valid_r && bim_row.valid && bim_row.ctx == s1_ctx_r;

  always_comb begin
    o_bim_resp.idx = s1_bim_idx_r;
    o_bim_resp.row = bim_row;
    o_bim_resp.ctr_hit = {BR_SLOTS{bim_ctx_match}};
  end

  // Compare the walked bimodal row with the selection in the cycle after its read
  // The compare sits behind the RAM output and drives the write enable of the same cycle when the
  // write follows at once, so it stays one flat context compare against registered fields.
  assign bim_cmp_match = sel_match(bim_cmp_sel, bim_row.valid, bim_row.ctx);

  // Take the bimodal direction, the reset counter on a miss
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      bim_dir[i] = bim_ctx_match ? bim_row.ctr[i][1] : BIM_CTR_RESET[1];
    end
  end

  // Hash the PC and the folds into index and tag per table
  // The hashes stay a flat XOR, because they follow the PC and history registers in s0.
  assign pc_idx_hash = i_req.pc[TAGE_IDX_W-1:0] ^ i_req.pc[2*TAGE_IDX_W-1:TAGE_IDX_W];

  always_comb begin
    for (int j = 0; j < TAGE_TABLES; j++) begin
      read_hash[j] = pc_idx_hash ^ i_req.hist.fold[j].idx;
      read_idx[j]  = read_hash[j];
      if (i_req.mode == MODE_PART) begin
        read_idx[j][TAGE_IDX_W-1] = i_req.tid;
      end
      read_tag[j] = {
        read_hash[j][TAGE_IDX_W-1],
        i_req.pc[TAGE_TAG_W-1:0] ^ i_req.hist.fold[j].tag
            ^ (TAGE_TAG_W'(i_req.hist.fold[j].tag2) << TAG2_SHIFT)
      };
    end
  end

  // Compare the walked tagged rows with the selection in the cycle after their read
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_cmp_match[i][j] = sel_match(tage_cmp_sel, entry[i][j].valid, entry[i][j].ctx);
      end
    end
  end

  // Drive the tagged arrays
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_write[i][j] = tage_walk_clear || tage_sel_clear[i][j] || (rst_n && i_tage_wr.we[i][j]);
        tage_enable[i][j] = read || (rst_n && i_tage_rd.re[i]) || tage_sel_read || tage_write[i][j];
        tage_addr[i][j] = read_idx[j];
        tage_wdata[i][j] = '0;
        if (tage_walk_clear || tage_sel_read || tage_sel_write) begin
          tage_addr[i][j] = tage_walk_idx;
        end else if (i_tage_wr.we[i][j]) begin
          tage_addr[i][j]  = i_tage_wr.idx[j];
          tage_wdata[i][j] = i_tage_wr.data[i][j];
        end else if (i_tage_rd.re[i]) begin
          tage_addr[i][j] = i_tage_rd.idx[j];
        end
      end
    end
  end

  for (genvar i = 0; i < BR_SLOTS; i++) begin : g_slot
    for (genvar j = 0; j < TAGE_TABLES; j++) begin : g_table
      chj_ram_1p #(
          .DEPTH(TAGE_ROWS),
          .WIDTH(TAGE_ENTRY_W)
      ) u_array (
          .clk    (clk),
          .i_en   (tage_enable[i][j]),
          .i_we   (tage_write[i][j]),
          .i_addr (tage_addr[i][j]),
          .i_wdata(tage_wdata[i][j]),
          .o_rdata(tage_rdata[i][j])
      );
    end
  end

  // Return training reads on the same array outputs
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        o_tage_rdata[i][j] = tage_entry_t'(tage_rdata[i][j]);
      end
    end
  end

  // Carry index and tag into s1
  // Both are reset, so that the metadata is known before the first lookup.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_idx_r <= '0;
      s1_tag_r <= '0;
    end else if (read) begin
      s1_idx_r <= read_idx;
      s1_tag_r <= read_tag;
    end
  end

  // Compare tag and context per slot and table
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        entry[i][j] = tage_entry_t'(tage_rdata[i][j]);
        hit[i][j] = s1_valid_r && entry[i][j].valid && entry[i][j].tag == s1_tag_r[j]
            && entry[i][j].ctx == s1_ctx_r;
      end
    end
  end

  // Pick the longest hit as provider and the next longest as alternate
  always_comb begin
    logic longer_hit;
    logic two_longer_hits;
    for (int i = 0; i < BR_SLOTS; i++) begin
      longer_hit = 1'b0;
      two_longer_hits = 1'b0;
      for (int j = TAGE_TABLES - 1; j >= 0; j--) begin
        provider_sel[i][j] = hit[i][j] && !longer_hit;
        alt_sel[i][j] = hit[i][j] && longer_hit && !two_longer_hits;
        two_longer_hits = two_longer_hits || (hit[i][j] && longer_hit);
        longer_hit = longer_hit || hit[i][j];
      end
    end
  end

  // Collect the provider fields and the alternate direction
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      slot_meta[i] = '0;
      slot_meta[i].provider_valid = |hit[i];
      slot_meta[i].alt_dir = (|alt_sel[i]) ? 1'b0 : bim_dir[i];
      for (int j = 0; j < TAGE_TABLES; j++) begin
        if (provider_sel[i][j]) begin
          slot_meta[i].provider     = TAGE_TABLE_W'(j);
          slot_meta[i].provider_ctr = entry[i][j].ctr;
          slot_meta[i].provider_u   = entry[i][j].u;
        end
        if (alt_sel[i][j] && entry[i][j].ctr[TAGE_CTR_W-1]) begin
          slot_meta[i].alt_dir = 1'b1;
        end
      end
    end
  end

  // Choose the final direction per slot
  assign use_alt = use_alt_r[s1_ctx_r][USE_ALT_W-1];

  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      provider_weak[i] = (slot_meta[i].provider_ctr == TAGE_CTR_W'(3)
          || slot_meta[i].provider_ctr == TAGE_CTR_W'(4)) && slot_meta[i].provider_u == '0;
      if (!slot_meta[i].provider_valid) begin
        o_tage_resp.dir[i] = bim_dir[i];
      end else if (provider_weak[i] && use_alt) begin
        o_tage_resp.dir[i] = slot_meta[i].alt_dir;
      end else begin
        o_tage_resp.dir[i] = slot_meta[i].provider_ctr[TAGE_CTR_W-1];
      end
    end
    o_tage_resp.meta.idx  = s1_idx_r;
    o_tage_resp.meta.tag  = s1_tag_r;
    o_tage_resp.meta.slot = slot_meta;
  end

  // Saturating steps of a use-alternate counter
  function automatic logic [USE_ALT_W-1:0] use_alt_count(logic [USE_ALT_W-1:0] ctr, logic up);
    if (up) begin
      return ctr == USE_ALT_MAX ? ctr : ctr + 1'b1;
    end
    return ctr == '0 ? ctr : ctr - 1'b1;
  endfunction

  // The step selection below is written out for two retire lanes
  if (RETIRE_LANES != 2) begin : g_lane_check
    $error("chj_tage steps the use-alternate counters for two retire lanes");
  end

  // Step the use-alternate counters, lane 0 first, then reset the contexts a flush covers
  // The results of one and two steps are formed from the counter, and the lane inputs, which
  // arrive late in the cycle, only select one of them.
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      use_alt_step[lane] = i_use_alt_upd[lane].valid;
    end

    for (int c = 0; c < CONTEXTS; c++) begin
      logic [RETIRE_LANES-1:0] lane_hit;
      logic [   USE_ALT_W-1:0] one_up;
      logic [   USE_ALT_W-1:0] one_down;
      logic [   USE_ALT_W-1:0] after_up;
      logic [   USE_ALT_W-1:0] after_down;

      for (int lane = 0; lane < RETIRE_LANES; lane++) begin
        lane_hit[lane] = use_alt_step[lane] && i_use_alt_upd[lane].ctx == ctx_t'(c);
      end

      // Form the results of the counter
      one_up = use_alt_count(use_alt_r[c], 1'b1);
      one_down = use_alt_count(use_alt_r[c], 1'b0);
      after_up = use_alt_count(one_up, i_use_alt_upd[1].up);
      after_down = use_alt_count(one_down, i_use_alt_upd[1].up);

      // Pick by the lanes that step this context
      case (lane_hit)
        2'b01:   use_alt_nxt[c] = i_use_alt_upd[0].up ? one_up : one_down;
        2'b10:   use_alt_nxt[c] = i_use_alt_upd[1].up ? one_up : one_down;
        2'b11:   use_alt_nxt[c] = i_use_alt_upd[0].up ? after_up : after_down;
        default: use_alt_nxt[c] = use_alt_r[c];
      endcase

      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_flop_clear[t].valid && sel_match(i_flop_clear[t].sel, 1'b1, ctx_t'(c))) begin
          use_alt_nxt[c] = USE_ALT_RESET;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || walk_first) begin
      use_alt_r <= {CONTEXTS{USE_ALT_RESET}};
    end else begin
      use_alt_r <= use_alt_nxt;
    end
  end

  // Assertions
  a_walk_excludes_training :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_clear && i_bim_wr.we));
  a_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && bim_write));
  a_read_excludes_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && i_walk.active));
  a_read_excludes_tage_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read && (i_tage_rd.re != '0 || i_tage_wr.we != '0)));
  a_tage_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_tage_rd.re != '0 && (i_tage_wr.we != '0 || walk_clear)));
  a_walk_excludes_tage_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_clear && i_tage_wr.we != '0));
  a_use_alt_idle_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_clear && use_alt_step != '0));
  a_step_excludes_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && !i_walk.clean && (i_walk.rd || i_walk.wr) |-> !read && !i_bim_wr.we
          && i_tage_rd.re == '0 && i_tage_wr.we == '0);
  a_bim_step_write_only_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      bim_sel_clear |-> bim_addr == bim_walk_idx && bim_wdata == '0);
  a_tage_step_write_only_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      tage_sel_clear != '0 |-> tage_addr == {(BR_SLOTS * TAGE_TABLES) {tage_walk_idx}}
          && tage_wdata == '0);

  for (genvar i = 0; i < BR_SLOTS; i++) begin : g_slot_check
    a_tage_read_addressed :
    assert property (@(posedge clk) disable iff (!rst_n)
        i_tage_rd.re[i] |-> tage_enable[i] == '1 && tage_write[i] == '0
            && tage_addr[i] == i_tage_rd.idx);
    a_tage_rdata_after_read :
    assert property (@(posedge clk) disable iff (!rst_n) i_tage_rd.re[i] |=> !$isunknown(
        o_tage_rdata[i]
    ));
    a_provider_longest_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_tage_resp.meta.slot[i].provider_valid
            ? (hit[i] >> o_tage_resp.meta.slot[i].provider) == TAGE_TABLES'(1)
            : hit[i] == '0);

    for (genvar j = 0; j < TAGE_TABLES; j++) begin : g_table_check
      a_write_data_known :
      assert property (@(posedge clk) disable iff (!rst_n) i_tage_wr.we[i][j] |-> !$isunknown(
          i_tage_wr.data[i][j]
      ) && !$isunknown(
          i_tage_wr.idx[j]
      ));
    end
  end

endmodule
