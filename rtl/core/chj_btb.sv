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

  // Split each way into four banks of 256 sets, the depth of the macro that the RAM wrapper picks
  // for a way, so that the hits are found on every bank's own read data and only the payload goes
  // through a bank select.
  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_SETS = BTB_SETS / BANKS;
  localparam int ROW_W = BTB_SET_W - BANK_W;
  localparam int GROUPS = 2 ** BTB_WAYS;

  logic                                                    read;
  logic       [BTB_SET_W-1:0]                              read_set;
  logic                                                    walk_clear;
  logic                                                    sel_read;
  logic                                                    sel_write;
  logic       [BTB_SET_W-1:0]                              walk_set;
  flush_sel_t                                              cmp_sel;
  logic       [ BTB_WAYS-1:0]                              cmp_match;
  logic       [ BTB_WAYS-1:0]                              sel_clear;
  logic       [ BTB_WAYS-1:0]                              way_write;
  logic       [ BTB_WAYS-1:0]                              way_enable;
  logic       [ BTB_WAYS-1:0][BTB_SET_W-1:0]               way_addr;
  btb_entry_t [ BTB_WAYS-1:0]                              way_wdata;
  logic       [    BANKS-1:0][ BTB_WAYS-1:0]               bank_enable;
  btb_entry_t [    BANKS-1:0][ BTB_WAYS-1:0]               bank_entry;

  logic                                                    s1_valid_r;
  logic       [   BANK_W-1:0]                              read_bank;
  logic       [    BANKS-1:0][BTB_TAG_W-1:0]               bank_tag_r;
  ctx_t       [    BANKS-1:0]                              bank_ctx_r;
  slot_t      [    BANKS-1:0]                              bank_start_slot_r;
  logic       [   BANK_W-1:0]                              lookup_bank;
  logic       [    BANKS-1:0]                              hit_bank_nxt;
  logic       [    BANKS-1:0]                              hit_bank_r;
  logic       [    BANKS-1:0]                              entry_bank_r;

  logic       [    BANKS-1:0][ BTB_WAYS-1:0]               bank_match;
  logic       [    BANKS-1:0][ BTB_WAYS-1:0]               bank_candidate;
  logic       [    BANKS-1:0][ BTB_WAYS-1:0]               bank_keep;
  logic       [    BANKS-1:0][ BTB_WAYS-1:0][BTB_WAYS-1:0] bank_select;
  logic       [    BANKS-1:0][ BTB_WAYS-1:0]               bank_first_end;
  btb_entry_t [ BTB_WAYS-1:0]                              entry;
  logic       [ BTB_WAYS-1:0]                              way_valid;
  logic       [ BTB_WAYS-1:0]                              way_hit;
  logic       [ BTB_WAYS-1:0]                              way_candidate;
  logic       [ BTB_WAYS-1:0]                              way_keep;
  logic       [ BTB_WAYS-1:0][ BTB_WAYS-1:0]               select;
  logic       [ BTB_WAYS-1:0]                              first_end;
  btb_hit_t   [ BTB_WAYS-1:0]                              way_hit_data;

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

  // Enable the bank that each way's address falls in
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        bank_enable[b][w] = way_enable[w] && way_addr[w][BTB_SET_W-1:ROW_W] == BANK_W'(b);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar w = 0; w < BTB_WAYS; w++) begin : g_way
      logic [BTB_ENTRY_W-1:0] rdata;

      chj_ram_1p #(
          .DEPTH(BANK_SETS),
          .WIDTH(BTB_ENTRY_W)
      ) u_array (
          .clk    (clk),
          .i_en   (bank_enable[b][w]),
          .i_we   (way_write[w]),
          .i_addr (way_addr[w][ROW_W-1:0]),
          .i_wdata(way_wdata[w]),
          .o_rdata(rdata)
      );

      assign bank_entry[b][w] = btb_entry_t'(rdata);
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

  // Load the key into the read bank's own registers
  // Every bank compares against its own copy, placed beside its macros. The copies differ by their
  // enables, so synthesis keeps them apart.
  assign read_bank = read_set[BTB_SET_W-1:ROW_W];

  for (genvar b = 0; b < BANKS; b++) begin : g_key
    always_ff @(posedge clk) begin
      if (read && read_bank == BANK_W'(b)) begin
        bank_tag_r[b]        <= btb_tag(i_req.pc);
        bank_ctx_r[b]        <= i_req.ctx;
        bank_start_slot_r[b] <= pc_slot(i_req.pc);
      end
    end
  end

  // Hold the read bank in one-hot form for the hits and for the payload
  // The hit copy is zero in a cycle without a lookup, so it also qualifies the hits.
  assign lookup_bank = sel_read ? walk_set[BTB_SET_W-1:ROW_W] : read_set[BTB_SET_W-1:ROW_W];

  always_comb begin
    hit_bank_nxt = '0;
    if (read) begin
      hit_bank_nxt[read_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_bank_r <= '0;
    end else begin
      hit_bank_r <= hit_bank_nxt;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_bank_r <= BANKS'(1);
    end else if (read || sel_read) begin
      entry_bank_r <= BANKS'(1) << lookup_bank;
    end
  end

  // Select the read bank for the entries
  always_comb begin
    for (int w = 0; w < BTB_WAYS; w++) begin
      entry[w] = '0;
      for (int b = 0; b < BANKS; b++) begin
        entry[w] = entry[w] | (bank_entry[b][w] & {BTB_ENTRY_W{entry_bank_r[b]}});
      end
      way_valid[w] = s1_valid_r && entry[w].valid;
    end
  end

  // Find and order the hits of every bank
  // Only the bank read for a lookup has candidates, because the hit copy of the bank select is
  // part of every compare. The hits of the four banks are therefore merged by an OR after the
  // sort, and neither the compares nor the sort wait for a bank multiplexer.
  for (genvar b = 0; b < BANKS; b++) begin : g_sort
    btb_entry_t [BTB_WAYS-1:0]               read_entry;
    logic       [BTB_WAYS-1:0]               match;
    logic       [BTB_WAYS-1:0]               candidate;
    logic       [BTB_WAYS-1:0][BTB_WAYS-1:0] slot_below;
    logic       [BTB_WAYS-1:0][BTB_WAYS-1:0] slot_same;
    logic       [BTB_WAYS-1:0]               keep;
    logic       [BTB_WAYS-1:0]               kept_taken;
    logic       [  GROUPS-1:0]               group_candidate;
    logic       [  GROUPS-1:0][BTB_WAYS-1:0] apart_below;
    logic       [  BTB_WAYS:0][BTB_WAYS-1:0] at_least;

    assign read_entry = bank_entry[b];

    // Compare tag, context and start slot
    always_comb begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        match[w] = hit_bank_r[b] && read_entry[w].valid && read_entry[w].tag == bank_tag_r[b]
            && read_entry[w].ctx == bank_ctx_r[b];
        candidate[w] = match[w] && read_entry[w].slot >= bank_start_slot_r[b];
      end
    end

    // Compare the slots of every pair of ways
    always_comb begin
      slot_below = '0;
      slot_same  = '0;
      for (int i = 0; i < BTB_WAYS; i++) begin
        for (int j = 0; j < BTB_WAYS; j++) begin
          if (i != j) begin
            slot_below[i][j] = read_entry[i].slot < read_entry[j].slot;
            slot_same[i][j]  = read_entry[i].slot == read_entry[j].slot;
          end
        end
      end
    end

    // Drop a hit whose slot a lower way already holds
    always_comb begin
      for (int j = 0; j < BTB_WAYS; j++) begin
        keep[j] = candidate[j];
        for (int i = 0; i < j; i++) begin
          if (candidate[i] && slot_same[i][j]) begin
            keep[j] = 1'b0;
          end
        end
        kept_taken[j] = keep[j] && br_is_taken_type(read_entry[j].br_type);
      end
    end

    // Flag each group of ways with distinct slots that all lie below a way's slot
    // A kept hit's position is the number of distinct candidate slots below its own. The groups
    // are tested from the slots alone, so the candidates enter only an AND-OR at the end in place
    // of the ranks' adders.
    always_comb begin
      for (int group = 0; group < GROUPS; group++) begin
        group_candidate[group] = 1'b1;
        for (int w = 0; w < BTB_WAYS; w++) begin
          apart_below[group][w] = !group[w];
        end
        for (int i = 0; i < BTB_WAYS; i++) begin
          if (group[i]) begin
            group_candidate[group] = group_candidate[group] && candidate[i];
            for (int w = 0; w < BTB_WAYS; w++) begin
              apart_below[group][w] = apart_below[group][w] && slot_below[i][w];
            end
            for (int k = i + 1; k < BTB_WAYS; k++) begin
              if (group[k]) begin
                for (int w = 0; w < BTB_WAYS; w++) begin
                  apart_below[group][w] = apart_below[group][w] && !slot_same[i][k];
                end
              end
            end
          end
        end
      end
    end

    // Count the distinct candidate slots below each way
    always_comb begin
      at_least = '0;
      for (int w = 0; w < BTB_WAYS; w++) begin
        at_least[0][w] = 1'b1;
      end
      for (int group = 1; group < GROUPS; group++) begin
        for (int w = 0; w < BTB_WAYS; w++) begin
          if (!group[w]) begin
            at_least[$countones(BTB_WAYS'(group))][w] = at_least[$countones(BTB_WAYS'(group))][w] ||
                (group_candidate[group] && apart_below[group][w]);
          end
        end
      end
    end

    // Place each kept hit by its count, and find the first kept hit that ends the block
    // The correspondence unit indexes its buffering table with the jalr slot in the same cycle,
    // so the first end comes from the slot compares and does not wait for the positions.
    always_comb begin
      for (int position = 0; position < BTB_WAYS; position++) begin
        for (int w = 0; w < BTB_WAYS; w++) begin
          bank_select[b][position][w] = keep[w] && at_least[position][w]
              && !at_least[position+1][w];
        end
      end
      for (int w = 0; w < BTB_WAYS; w++) begin
        bank_first_end[b][w] = kept_taken[w];
        for (int i = 0; i < BTB_WAYS; i++) begin
          if (i != w && kept_taken[i] && slot_below[i][w]) begin
            bank_first_end[b][w] = 1'b0;
          end
        end
      end
    end

    assign bank_match[b] = match;
    assign bank_candidate[b] = candidate;
    assign bank_keep[b] = keep;
  end

  // Merge the banks
  always_comb begin
    way_hit       = '0;
    way_candidate = '0;
    way_keep      = '0;
    select        = '0;
    first_end     = '0;
    for (int b = 0; b < BANKS; b++) begin
      way_hit       = way_hit | bank_match[b];
      way_candidate = way_candidate | bank_candidate[b];
      way_keep      = way_keep | bank_keep[b];
      select        = select | bank_select[b];
      first_end     = first_end | bank_first_end[b];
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
        o_resp.hits[position] = o_resp.hits[position] |
            (way_hit_data[w] & {$bits(btb_hit_t) {select[position][w]}});
      end
    end
    for (int w = 0; w < BTB_WAYS; w++) begin
      o_resp.jalr_valid = o_resp.jalr_valid
          | (first_end[w] && entry[w].br_type inside {BR_JALR, BR_ICALL});
      o_resp.jalr_slot = o_resp.jalr_slot | (entry[w].slot & {SLOT_W{first_end[w]}});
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
  assert property (@(posedge clk) disable iff (!rst_n) $countones(select) == $countones(way_keep));
  a_one_first_end :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(first_end));
  a_hit_bank_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_r ? $onehot(
      hit_bank_r
  ) : hit_bank_r == '0);
  a_entry_bank_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read || sel_read |=> entry_bank_r == BANKS'(1) << $past(
      way_addr[0][BTB_SET_W-1:ROW_W]
  ));
  a_read_ways_share_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read || sel_read |-> way_addr[0][BTB_SET_W-1:ROW_W] == lookup_bank);

  a_entry_bank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(entry_bank_r));
  a_hit_bank_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !s1_valid_r || hit_bank_r == entry_bank_r);

`ifndef SYNTHESIS
  // Select the bank, compare and sort as the response describes it
  logic  [BTB_TAG_W-1:0] check_tag;
  ctx_t                  check_ctx;
  slot_t                 check_start_slot;

  always_ff @(posedge clk) begin
    if (read) begin
      check_tag        <= btb_tag(i_req.pc);
      check_ctx        <= i_req.ctx;
      check_start_slot <= pc_slot(i_req.pc);
    end
  end

  logic       [  BANK_W-1:0]                check_bank;
  btb_entry_t [BTB_WAYS-1:0]                check_entry;
  logic       [BTB_WAYS-1:0]                check_hit;
  logic       [BTB_WAYS-1:0]                check_candidate;
  logic       [BTB_WAYS-1:0]                check_keep;
  logic       [BTB_WAYS-1:0][BTB_WAY_W-1:0] check_rank;
  logic       [BTB_WAYS-1:0][ BTB_WAYS-1:0] check_select;

  always_comb begin
    check_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (entry_bank_r[b]) begin
        check_bank = BANK_W'(b);
      end
    end
    for (int w = 0; w < BTB_WAYS; w++) begin
      check_entry[w] = bank_entry[check_bank][w];
      check_hit[w] = s1_valid_r && check_entry[w].valid && check_entry[w].tag == check_tag
          && check_entry[w].ctx == check_ctx;
      check_candidate[w] = check_hit[w] && check_entry[w].slot >= check_start_slot;
    end
  end

  // Keep the lowest way of each slot and count the kept ways below each one
  always_comb begin
    for (int j = 0; j < BTB_WAYS; j++) begin
      check_keep[j] = check_candidate[j];
      for (int i = 0; i < BTB_WAYS; i++) begin
        if (i < j && check_candidate[i] && check_entry[i].slot == check_entry[j].slot) begin
          check_keep[j] = 1'b0;
        end
      end
    end
    for (int j = 0; j < BTB_WAYS; j++) begin
      check_rank[j] = '0;
      for (int i = 0; i < BTB_WAYS; i++) begin
        if (check_keep[i] && (check_entry[i].slot < check_entry[j].slot
            || (check_entry[i].slot == check_entry[j].slot && i < j))) begin
          check_rank[j] += BTB_WAY_W'(1);
        end
      end
    end
    for (int position = 0; position < BTB_WAYS; position++) begin
      for (int w = 0; w < BTB_WAYS; w++) begin
        check_select[position][w] = check_keep[w] && check_rank[w] == BTB_WAY_W'(position);
      end
    end
  end

  a_entry_matches_bank :
  assert property (@(posedge clk) disable iff (!rst_n) entry == check_entry);
  a_hit_matches_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      way_hit == check_hit && way_candidate == check_candidate);
  a_select_matches_sort :
  assert property (@(posedge clk) disable iff (!rst_n)
      way_keep == check_keep && select == check_select);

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
