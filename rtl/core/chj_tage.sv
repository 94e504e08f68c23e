// TAGE direction predictor

module chj_tage
  import chj_bpu_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    // The index takes the thread from the context, so the request's own thread bit goes unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pred_req_t i_req,
    /* verilator lint_on UNUSEDSIGNAL */
    output bim_resp_t o_bim_resp,
    input  bim_wr_t   i_bim_wr,
    // Only clean walks write this table, so the read phase and the selection go unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input  walk_t     i_walk
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic                     read;
  logic                     walk_step;
  logic                     walk_clear;

  logic                     s1_valid_r;
  ctx_t                     s1_ctx_r;

  logic                     bim_write;
  logic                     bim_enable;
  logic     [BIM_IDX_W-1:0] bim_read_idx;
  logic     [BIM_IDX_W-1:0] bim_addr;
  bim_row_t                 bim_wdata;
  logic     [BIM_ROW_W-1:0] bim_rdata;
  logic     [BIM_IDX_W-1:0] s1_bim_idx_r;
  bim_row_t                 bim_row;
  logic                     bim_ctx_match;

  // Decode the s0 request and the clean walk
  assign read = rst_n && i_req.valid;
  assign walk_step = i_walk.active && i_walk.clean && i_walk.wr;
  assign walk_clear = rst_n && walk_step;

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
  assign bim_write = walk_clear || (rst_n && i_bim_wr.we);
  assign bim_enable = read || bim_write;

  always_comb begin
    bim_addr  = bim_read_idx;
    bim_wdata = '0;
    if (walk_step) begin
      bim_addr = BIM_IDX_W'(i_walk.row);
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

  always_ff @(posedge clk) begin
    if (read) begin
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

  // Assertions
  a_walk_excludes_training :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_clear && i_bim_wr.we));
  a_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && bim_write));
  a_read_excludes_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && i_walk.active));

endmodule
