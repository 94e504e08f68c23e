// ITTAGE indirect target predictor

module chj_ittage
  import chj_bpu_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // The hashes use the low PC bits and the path history only, so the upper PC bits and the
    // global history folds go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pred_req_t                        i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output ittage_resp_t                     o_resp,
    input  ittage_rd_t                       i_rd,
    output ittage_ctrl_t [ITTAGE_TABLES-1:0] o_rdata,
    input  ittage_wr_t                       i_wr,
    input  walk_t                            i_walk
);

  logic                                                read;
  logic                                                walk_clear;
  logic         [ ITTAGE_IDX_W-1:0]                    pc_idx_hash;
  logic         [ ITTAGE_TAG_W-2:0]                    pc_tag_hash;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_IDX_W-1:0] read_hash;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_IDX_W-1:0] read_idx;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_TAG_W-1:0] read_tag;

  logic         [ITTAGE_TABLES-1:0]                    ctrl_write;
  logic         [ITTAGE_TABLES-1:0]                    ctrl_enable;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_IDX_W-1:0] ctrl_addr;
  ittage_ctrl_t [ITTAGE_TABLES-1:0]                    ctrl_wdata;
  logic         [ITTAGE_TABLES-1:0][ITTAGE_CTRL_W-1:0] ctrl_rdata;
  logic         [ITTAGE_TABLES-1:0]                    target_write;
  logic         [ITTAGE_TABLES-1:0]                    target_enable;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_IDX_W-1:0] target_addr;
  pc_t          [ITTAGE_TABLES-1:0]                    target_wdata;
  logic         [ITTAGE_TABLES-1:0][         PC_W-1:0] target_rdata;

  logic                                                sel_read;
  logic                                                sel_write;
  logic         [ITTAGE_TABLES-1:0]                    cmp_match;
  logic         [ITTAGE_TABLES-1:0]                    sel_clear;
  logic         [ ITTAGE_IDX_W-1:0]                    walk_idx;
  flush_sel_t                                          cmp_sel;

  logic                                                s1_valid_r;
  ctx_t                                                s1_ctx_r;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_IDX_W-1:0] s1_idx_r;
  logic         [ITTAGE_TABLES-1:0][ ITTAGE_TAG_W-1:0] s1_tag_r;

  ittage_ctrl_t [ITTAGE_TABLES-1:0]                    ctrl;
  logic         [ITTAGE_TABLES-1:0]                    hit;
  logic         [ITTAGE_TABLES-1:0]                    provider_sel;

  // Decode the s0 request
  assign read = rst_n && i_req.valid;

  // Step the clean and selective walks over the control rows
  // A zero control entry never hits, so the target arrays are left out of selective walks.
  chj_walk_step #(
      .ROWS   (ITTAGE_ROWS),
      .ENTRIES(ITTAGE_TABLES)
  ) u_walk_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_walk      (i_walk),
      .o_clean     (walk_clear),
      .o_step_read (sel_read),
      .o_step_write(sel_write),
      .o_row       (walk_idx),
      .o_cmp_sel   (cmp_sel),
      .i_match     (cmp_match),
      .o_clear     (sel_clear)
  );

  // Compare the walked rows with the selection in the cycle after their read
  // The compare sits behind the RAM output and drives the write enable of the same cycle when the
  // write follows at once, so it stays one flat context compare against registered fields.
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      cmp_match[j] = sel_match(cmp_sel, ctrl[j].valid, ctrl[j].ctx);
    end
  end

  // Hash the PC and the path history into index and tag per table
  // The hashes stay a flat XOR, because they follow the PC and history registers in s0.
  assign pc_idx_hash = i_req.pc[ITTAGE_IDX_W-1:0] ^ i_req.pc[2*ITTAGE_IDX_W-1:ITTAGE_IDX_W];
  assign pc_tag_hash = i_req.pc[ITTAGE_IDX_W+ITTAGE_TAG_W-2:ITTAGE_IDX_W];

  for (genvar j = 0; j < ITTAGE_TABLES; j++) begin : g_hash
    localparam int HIST_BITS = ittage_hist_len(j);

    logic [ITTAGE_IDX_W-1:0] idx_fold;
    logic [ITTAGE_TAG_W-2:0] tag_fold;

    // Fold the path bits into chunks, the last chunk zero-extended
    always_comb begin
      idx_fold = '0;
      tag_fold = '0;
      for (int b = 0; b < HIST_BITS; b++) begin
        idx_fold[b%ITTAGE_IDX_W] = idx_fold[b%ITTAGE_IDX_W] ^ i_req.hist.phr[b];
        tag_fold[b%(ITTAGE_TAG_W-1)] = tag_fold[b%(ITTAGE_TAG_W-1)] ^ i_req.hist.phr[b];
      end
    end

    always_comb begin
      read_hash[j] = pc_idx_hash ^ idx_fold;
      read_idx[j]  = read_hash[j];
      if (i_req.mode == MODE_PART) begin
        read_idx[j][ITTAGE_IDX_W-1] = i_req.tid;
      end
      read_tag[j] = {read_hash[j][ITTAGE_IDX_W-1], pc_tag_hash ^ tag_fold};
    end
  end

  // Drive the control and target arrays
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ctrl_write[j]    = walk_clear || sel_clear[j] || (rst_n && i_wr.ctrl_we[j]);
      ctrl_enable[j]   = read || (rst_n && i_rd.re) || sel_read || ctrl_write[j];
      ctrl_addr[j]     = read_idx[j];
      ctrl_wdata[j]    = '0;
      target_write[j]  = walk_clear || (rst_n && i_wr.target_we[j]);
      target_enable[j] = read || target_write[j];
      target_addr[j]   = read_idx[j];
      target_wdata[j]  = '0;
      if (walk_clear) begin
        ctrl_addr[j]   = walk_idx;
        target_addr[j] = walk_idx;
      end else if (sel_read || sel_write) begin
        ctrl_addr[j] = walk_idx;
      end else begin
        if (i_wr.ctrl_we[j]) begin
          ctrl_addr[j]  = i_wr.idx[j];
          ctrl_wdata[j] = i_wr.ctrl[j];
        end else if (i_rd.re) begin
          ctrl_addr[j] = i_rd.idx[j];
        end
        if (i_wr.target_we[j]) begin
          target_addr[j]  = i_wr.idx[j];
          target_wdata[j] = i_wr.target;
        end
      end
    end
  end

  for (genvar j = 0; j < ITTAGE_TABLES; j++) begin : g_table
    chj_ram_1p #(
        .DEPTH(ITTAGE_ROWS),
        .WIDTH(ITTAGE_CTRL_W)
    ) u_ctrl_array (
        .clk    (clk),
        .i_en   (ctrl_enable[j]),
        .i_we   (ctrl_write[j]),
        .i_addr (ctrl_addr[j]),
        .i_wdata(ctrl_wdata[j]),
        .o_rdata(ctrl_rdata[j])
    );

    chj_ram_1p #(
        .DEPTH(ITTAGE_ROWS),
        .WIDTH(PC_W)
    ) u_target_array (
        .clk    (clk),
        .i_en   (target_enable[j]),
        .i_we   (target_write[j]),
        .i_addr (target_addr[j]),
        .i_wdata(target_wdata[j]),
        .o_rdata(target_rdata[j])
    );
  end

  // Return allocation reads on the control array outputs
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      o_rdata[j] = ittage_ctrl_t'(ctrl_rdata[j]);
    end
  end

  // Carry the lookup key into s1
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

  // Reset the indices and tags, so that the metadata is known before the first lookup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_idx_r <= '0;
      s1_tag_r <= '0;
    end else if (read) begin
      s1_idx_r <= read_idx;
      s1_tag_r <= read_tag;
    end
  end

  // Compare tag and context per table
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ctrl[j] = ittage_ctrl_t'(ctrl_rdata[j]);
      hit[j] = s1_valid_r && ctrl[j].valid && ctrl[j].tag == s1_tag_r[j] && ctrl[j].ctx == s1_ctx_r;
    end
  end

  // Pick the longest hit as provider
  always_comb begin
    logic longer_hit;
    longer_hit = 1'b0;
    for (int j = ITTAGE_TABLES - 1; j >= 0; j--) begin
      provider_sel[j] = hit[j] && !longer_hit;
      longer_hit = longer_hit || hit[j];
    end
  end

  // Build the response
  always_comb begin
    o_resp = '0;
    o_resp.meta.idx = s1_idx_r;
    o_resp.meta.tag = s1_tag_r;
    o_resp.meta.provider_valid = |hit;
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      if (provider_sel[j]) begin
        o_resp.target = o_resp.target | target_rdata[j];
        o_resp.meta.provider = ITTAGE_TABLE_W'(j);
        o_resp.meta.provider_conf = ctrl[j].conf;
        o_resp.meta.provider_u = ctrl[j].u;
      end
    end
  end

  // Assertions
  a_read_excludes_training :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read && (i_rd.re || i_wr.ctrl_we != '0 || i_wr.target_we != '0)));
  a_read_excludes_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && i_walk.active));
  a_training_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(i_rd.re && (i_wr.ctrl_we != '0 || i_wr.target_we != '0 || walk_clear)));
  a_walk_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(walk_clear && (i_wr.ctrl_we != '0 || i_wr.target_we != '0)));
  a_step_excludes_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && !i_walk.clean && (i_walk.rd || i_walk.wr) |-> !read && !i_rd.re
          && i_wr.ctrl_we == '0 && i_wr.target_we == '0);
  a_step_skips_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && !i_walk.clean |-> target_enable == '0);
  a_step_write_only_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_clear != '0 |-> ctrl_addr == {ITTAGE_TABLES{walk_idx}} && ctrl_wdata == '0);
  a_training_read_addressed :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_rd.re |-> ctrl_enable == '1 && ctrl_write == '0 && ctrl_addr == i_rd.idx);
  a_rdata_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) i_rd.re |=> !$isunknown(o_rdata));
  a_write_target_known :
  assert property (@(posedge clk) disable iff (!rst_n) i_wr.target_we != '0 |-> !$isunknown(
      i_wr.target
  ));
  a_provider_longest_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_resp.meta.provider_valid
          ? (hit >> o_resp.meta.provider) == ITTAGE_TABLES'(1)
          : hit == '0);

  for (genvar j = 0; j < ITTAGE_TABLES; j++) begin : g_table_check
    a_write_ctrl_known :
    assert property (@(posedge clk) disable iff (!rst_n) i_wr.ctrl_we[j] |-> !$isunknown(
        i_wr.ctrl[j]
    ) && !$isunknown(
        i_wr.idx[j]
    ));
    a_write_index_known :
    assert property (@(posedge clk) disable iff (!rst_n) i_wr.target_we[j] |-> !$isunknown(
        i_wr.idx[j]
    ));
  end

endmodule
