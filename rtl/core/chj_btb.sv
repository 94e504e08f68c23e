// Main BTB

module chj_btb
  import chj_bpu_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  pred_req_t i_req,
    output btb_resp_t o_resp,
    input  btb_wr_t   i_wr,
    input  walk_t     i_walk
);

  logic                                        read;
  logic       [BTB_SET_W-1:0]                  read_set;
  logic                                        walk_clear;
  logic                                        sel_read;
  logic                                        sel_write;
  logic       [BTB_SET_W-1:0]                  walk_set;
  flush_sel_t                                  cmp_sel;
  logic       [ BTB_WAYS-1:0]                  cmp_match;
  logic       [ BTB_WAYS-1:0]                  sel_clear;
  logic       [ BTB_WAYS-1:0]                  way_write;
  logic       [ BTB_WAYS-1:0]                  way_enable;
  logic       [ BTB_WAYS-1:0][  BTB_SET_W-1:0] way_addr;
  btb_entry_t [ BTB_WAYS-1:0]                  way_wdata;
  logic       [ BTB_WAYS-1:0][BTB_ENTRY_W-1:0] way_rdata;

  logic                                        s1_valid_r;
  logic       [BTB_TAG_W-1:0]                  s1_tag_r;
  ctx_t                                        s1_ctx_r;
  slot_t                                       s1_start_slot_r;

  btb_entry_t [ BTB_WAYS-1:0]                  entry;
  logic       [ BTB_WAYS-1:0]                  way_valid;
  logic       [ BTB_WAYS-1:0]                  way_hit;
  logic       [ BTB_WAYS-1:0]                  candidate;
  logic       [ BTB_WAYS-1:0]                  keep;
  logic       [ BTB_WAYS-1:0][   BTB_WAYS-1:0] precedes;
  logic       [ BTB_WAYS-1:0][   BTB_WAYS-1:0] same_slot;
  logic       [ BTB_WAYS-1:0][  BTB_WAY_W-1:0] rank;
  logic       [ BTB_WAYS-1:0][   BTB_WAYS-1:0] select;
  logic       [ BTB_WAYS-1:0]                  ends_block;
  logic       [ BTB_WAYS-1:0]                  first_end;
  btb_hit_t   [ BTB_WAYS-1:0]                  way_hit_data;

  // Issue the s0 read and the write ports
  assign read = rst_n && i_req.valid;
  assign read_set = btb_set(i_req.pc, i_req.tid, i_req.mode);

  // Step the clean and selective walks over the sets
  chj_walk_step #(
      .ROWS   (BTB_SETS),
      .ENTRIES(BTB_WAYS)
  ) u_walk_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_walk      (i_walk),
      .o_clean     (walk_clear),
      .o_step_read (sel_read),
      .o_step_write(sel_write),
      .o_row       (walk_set),
      .o_cmp_sel   (cmp_sel),
      .i_match     (cmp_match),
      .o_clear     (sel_clear)
  );

  // Compare the walked row with the selection in the cycle after its read
  // The compare sits behind the RAM output and drives the write enable of the same cycle when the
  // write follows at once, so it stays one flat context compare against registered fields.
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      cmp_match[w] = sel_match(cmp_sel, entry[w].valid, entry[w].ctx);
    end
  end

  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      way_write[w]  = walk_clear || sel_clear[w] || (rst_n && i_wr.way_we[w]);
      way_enable[w] = read || sel_read || way_write[w];
      way_addr[w]   = read_set;
      way_wdata[w]  = '0;
      if (walk_clear || sel_read || sel_write) begin
        way_addr[w] = walk_set;
      end else if (i_wr.way_we[w]) begin
        way_addr[w]  = i_wr.set;
        way_wdata[w] = i_wr.data[w];
      end
    end
  end

  for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
    chj_ram_1p #(
        .DEPTH(BTB_SETS),
        .WIDTH(BTB_ENTRY_W)
    ) u_array (
        .clk    (clk),
        .i_en   (way_enable[w]),
        .i_we   (way_write[w]),
        .i_addr (way_addr[w]),
        .i_wdata(way_wdata[w]),
        .o_rdata(way_rdata[w])
    );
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
      s1_tag_r        <= btb_tag(i_req.pc);
      s1_ctx_r        <= i_req.ctx;
      s1_start_slot_r <= pc_slot(i_req.pc);
    end
  end

  // Compare tag and context per way
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      entry[w]     = btb_entry_t'(way_rdata[w]);
      way_valid[w] = s1_valid_r && entry[w].valid;
      way_hit[w]   = way_valid[w] && entry[w].tag == s1_tag_r && entry[w].ctx == s1_ctx_r;
      candidate[w] = way_hit[w] && entry[w].slot >= s1_start_slot_r;
    end
  end

  // Order the ways by slot, lower way first on a tie
  always_comb begin
    precedes  = '0;
    same_slot = '0;
    for (int i = 0; i < BTB_WAYS; i++) begin
      for (int j = i + 1; j < BTB_WAYS; j++) begin
        precedes[i][j]  = entry[i].slot <= entry[j].slot;
        precedes[j][i]  = !precedes[i][j];
        same_slot[i][j] = entry[i].slot == entry[j].slot;
      end
    end
  end

  // Drop a hit whose slot a lower way already holds
  always_comb begin
    for (int j = 0; j < BTB_WAYS; j++) begin
      keep[j] = candidate[j];
      for (int i = 0; i < j; i++) begin
        if (candidate[i] && same_slot[i][j]) begin
          keep[j] = 1'b0;
        end
      end
    end
  end

  // Rank each kept hit by the kept hits ahead of it
  always_comb begin
    for (int j = 0; j < BTB_WAYS; j++) begin
      rank[j] = '0;
      for (int i = 0; i < BTB_WAYS; i++) begin
        if (i != j) begin
          rank[j] = rank[j] + BTB_WAY_W'(keep[i] && precedes[i][j]);
        end
      end
    end
  end

  always_comb begin
    for (int position = 0; position < BTB_WAYS; position++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        select[position][w] = keep[w] && rank[w] == BTB_WAY_W'(position);
      end
    end
  end

  // Find the first kept unconditional hit from the pairwise order, beside the sort
  // The correspondence unit indexes its buffering table with this slot in the same cycle, so it
  // does not wait for the ranks and the sorted hits.
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      ends_block[w] = keep[w] && br_is_taken_type(entry[w].br_type);
    end
    for (int w = 0; w < BTB_WAYS; w++) begin
      first_end[w] = ends_block[w];
      for (int i = 0; i < BTB_WAYS; i++) begin
        if (i != w && ends_block[i] && precedes[i][w]) begin
          first_end[w] = 1'b0;
        end
      end
    end
  end

  // Build the response
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      way_hit_data[w].valid   = 1'b1;
      way_hit_data[w].way     = BTB_WAY_W'(w);
      way_hit_data[w].slot    = entry[w].slot;
      way_hit_data[w].rvc     = entry[w].rvc;
      way_hit_data[w].br_type = entry[w].br_type;
      way_hit_data[w].target  = entry[w].target;
    end
  end

  always_comb begin
    o_resp = '0;
    for (int w = 0; w < BTB_WAYS; w++) begin
      o_resp.ways[w].valid   = way_valid[w];
      o_resp.ways[w].hit     = way_hit[w];
      o_resp.ways[w].slot    = entry[w].slot;
      o_resp.ways[w].rvc     = entry[w].rvc;
      o_resp.ways[w].br_type = entry[w].br_type;
    end
    for (int position = 0; position < BTB_WAYS; position++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        if (select[position][w]) begin
          o_resp.hits[position] = o_resp.hits[position] | way_hit_data[w];
        end
      end
    end
    for (int w = 0; w < BTB_WAYS; w++) begin
      if (first_end[w]) begin
        o_resp.jalr_valid = entry[w].br_type inside {BR_JALR, BR_ICALL};
        o_resp.jalr_slot  = entry[w].slot;
      end
    end
  end

  // Assertions
  a_walk_excludes_training :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_clear && i_wr.way_we != '0));
  a_step_excludes_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_walk.active && !i_walk.clean && (i_walk.rd || i_walk.wr) |-> !read && i_wr.way_we == '0);
  a_step_write_only_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_clear != '0 |-> way_addr == {BTB_WAYS{walk_set}} && way_wdata == '0);
  a_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && way_write != '0));
  a_read_excludes_walk :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && i_walk.active));
  a_select_matches_keep :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(select) == $countones(keep));
  a_one_first_end :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_end));

`ifndef SYNTHESIS
  // Scan the sorted hits for the candidate, as the response describes it
  logic  scan_valid;
  slot_t scan_slot;

  always_comb begin
    logic found;
    found = 1'b0;
    scan_valid = 1'b0;
    scan_slot = '0;
    for (int position = 0; position < BTB_WAYS; position++) begin
      if (o_resp.hits[position].valid && br_is_taken_type(
              o_resp.hits[position].br_type
          ) && !found) begin
        found = 1'b1;
        scan_valid = o_resp.hits[position].br_type inside {BR_JALR, BR_ICALL};
        scan_slot = o_resp.hits[position].slot;
      end
    end
  end

  a_jalr_first_of_sort :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_resp.jalr_valid == scan_valid && o_resp.jalr_slot == scan_slot);
`endif

  for (genvar position = 1; position < BTB_WAYS; position++) begin : g_order
    a_hits_packed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !o_resp.hits[position].valid || o_resp.hits[position-1].valid);
    a_hits_ascending :
    assert property (@(posedge clk) disable iff (!rst_n)
        !o_resp.hits[position].valid ||
        o_resp.hits[position-1].slot < o_resp.hits[position].slot);
  end

endmodule
