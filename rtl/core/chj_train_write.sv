// Training write scheduling

module chj_train_write
  import chj_bpu_pkg::*;
  import chj_train_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  mode_e                                             i_mode,
    // verilator lint_off UNUSEDSIGNAL
    // Only the activity of a walk is read, by the assertions.
    input  walk_t                                             i_walk,
    // Only the useful bit of an ITTAGE allocation candidate is read.
    input  ittage_ctrl_t [ITTAGE_TABLES-1:0]                  i_ittage_rdata,
    // Prediction slots are not read here.
    input  slot_grant_t                                       i_grant,
    // verilator lint_on UNUSEDSIGNAL
    input  update_t                                           i_entry,
    input  logic         [  NUM_THREADS-1:0]                  i_write_request,
    input  logic         [  NUM_THREADS-1:0]                  i_write_two,
    input  tage_entry_t  [     BR_SLOTS-1:0][TAGE_TABLES-1:0] i_tage_rdata,
    output btb_wr_t                                           o_btb_wr,
    output bim_wr_t                                           o_bim_wr,
    output tage_rd_t                                          o_tage_rd,
    output tage_wr_t                                          o_tage_wr,
    output ittage_rd_t                                        o_ittage_rd,
    output ittage_wr_t                                        o_ittage_wr
);

  tage_read_t   [  NUM_THREADS-1:0]                   tage_held_r;
  ittage_read_t [  NUM_THREADS-1:0]                   ittage_held_r;
  tage_read_t                                         tage_rdata;
  ittage_read_t                                       ittage_rdata;
  logic                                               partitioned;
  update_t                                            write_entry;
  logic                                               write_read;
  logic                                               write_now;
  logic                                               first_pending_r;
  tid_t                                               first_tid_r;
  logic         [  NUM_THREADS-1:0]                   second_pending_r;
  logic         [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_candidate;
  logic         [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_free;
  logic         [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_chosen;
  logic         [     BR_SLOTS-1:0]                   tage_any_free;
  logic         [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_alloc_we;
  tage_entry_t  [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_alloc_data;
  logic         [     BR_SLOTS-1:0][TAGE_TABLES-1:0]  tage_provider_sel;
  logic         [ITTAGE_TABLES-1:0]                   ittage_candidate;
  logic         [ITTAGE_TABLES-1:0]                   ittage_free;
  logic         [ITTAGE_TABLES-1:0]                   ittage_decay;
  logic         [ITTAGE_TABLES-1:0]                   ittage_chosen;
  logic         [ITTAGE_TABLES-1:0]                   ittage_provider_sel;
  logic                                               tage_shorter_free;
  logic                                               ittage_shorter_free;

  assign partitioned = i_mode == MODE_PART;
  assign write_entry = i_entry;

  // Write the queue head in the granted write slot
  // The first cycle of a two-cycle slot only reads. The entry is written in a one-cycle slot or
  // in the second cycle.
  assign write_read = i_grant.write_valid && i_grant.write_first;
  assign write_now  = i_grant.write_valid && !i_grant.write_first;

  always_comb begin
    o_btb_wr = write_entry.btb;
    o_btb_wr.way_we = write_now ? write_entry.btb.way_we : '0;
    o_bim_wr = write_entry.bim;
    o_bim_wr.we = write_now && write_entry.bim.we;
  end

  // Read the allocation candidates in the first cycle
  always_comb begin
    o_tage_rd.idx = write_entry.tage.idx;
    for (int i = 0; i < BR_SLOTS; i++) begin
      o_tage_rd.re[i] = write_read && write_entry.tage.alloc[i].valid;
    end
    o_ittage_rd.idx = write_entry.ittage.idx;
    o_ittage_rd.re  = write_read && write_entry.ittage.alloc;
  end

  // Hold the candidates read for the partitioned second cycle
  // In partitioned mode the second cycle is two cycles after the first, and the other thread's
  // own cycle in between changes the RAM outputs. The data of the first cycle's read arrives in
  // the cycle after it and is kept per thread.
  always_ff @(posedge clk) begin
    if (first_pending_r && partitioned) begin
      tage_held_r[first_tid_r]   <= i_tage_rdata;
      ittage_held_r[first_tid_r] <= i_ittage_rdata;
    end
  end

  assign tage_rdata   = partitioned ? tage_held_r[i_grant.write_tid] : i_tage_rdata;
  assign ittage_rdata = partitioned ? ittage_held_r[i_grant.write_tid] : i_ittage_rdata;

  // Pick the TAGE allocation from the candidates read
  // This sits after the RAM read, so it stays a flat priority pick over the
  // tables and one data select per table.
  always_comb begin
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_candidate[i][j] = write_entry.tage.alloc[i].valid
            && TAGE_TABLE_W'(j) >= write_entry.tage.alloc[i].first;
        tage_free[i][j] = tage_candidate[i][j] && tage_rdata[i][j].u == '0;
        tage_provider_sel[i][j] = write_entry.tage.provider[i].we
            && write_entry.tage.provider[i].provider == TAGE_TABLE_W'(j);
      end
      tage_any_free[i]  = tage_free[i] != '0;
      tage_shorter_free = 1'b0;
      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_chosen[i][j] = tage_free[i][j] && !tage_shorter_free;
        tage_shorter_free |= tage_free[i][j];
      end

      for (int j = 0; j < TAGE_TABLES; j++) begin
        tage_alloc_we[i][j] = tage_any_free[i] ? tage_chosen[i][j] : tage_candidate[i][j];
        if (tage_any_free[i]) begin
          tage_alloc_data[i][j] = '{
              valid: 1'b1,
              tag: write_entry.tage.tag[j],
              ctx: write_entry.ctx,
              ctr: write_entry.tage.alloc[i].taken ? TAGE_CTR_W'(4) : TAGE_CTR_W'(3),
              u: '0
          };
        end else begin
          tage_alloc_data[i][j]   = tage_rdata[i][j];
          tage_alloc_data[i][j].u = tage_rdata[i][j].u - 1'b1;
        end
      end
    end
  end

  // Write the provider entries and the allocation
  // The provider of a slot is shorter than every candidate of that slot.
  always_comb begin
    o_tage_wr.idx = write_entry.tage.idx;
    for (int i = 0; i < BR_SLOTS; i++) begin
      for (int j = 0; j < TAGE_TABLES; j++) begin
        o_tage_wr.we[i][j] = write_now && (tage_provider_sel[i][j] || tage_alloc_we[i][j]);
        o_tage_wr.data[i][j] = tage_provider_sel[i][j] ? write_entry.tage.provider[i].entry
            : tage_alloc_data[i][j];
      end
    end
  end

  // Pick the ITTAGE allocation and write the provider and the allocation
  // Without a candidate at u = 0 every candidate is written back with u cleared.
  always_comb begin
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_candidate[j] = write_entry.ittage.alloc
          && ITTAGE_TABLE_W'(j) >= write_entry.ittage.first;
      ittage_free[j] = ittage_candidate[j] && !ittage_rdata[j].u;
      ittage_provider_sel[j] = write_entry.ittage.provider == ITTAGE_TABLE_W'(j);
    end
    ittage_shorter_free = 1'b0;
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_chosen[j] = ittage_free[j] && !ittage_shorter_free;
      ittage_shorter_free |= ittage_free[j];
    end

    o_ittage_wr.idx = write_entry.ittage.idx;
    o_ittage_wr.target = write_entry.ittage.target;
    for (int j = 0; j < ITTAGE_TABLES; j++) begin
      ittage_decay[j] = ittage_candidate[j] && !ittage_shorter_free;
      o_ittage_wr.ctrl_we[j] = write_now
          && ((write_entry.ittage.ctrl_we && ittage_provider_sel[j]) || ittage_chosen[j]
              || ittage_decay[j]);
      o_ittage_wr.target_we[j] = write_now
          && ((write_entry.ittage.target_we && ittage_provider_sel[j]) || ittage_chosen[j]);
      if (ittage_chosen[j]) begin
        o_ittage_wr.ctrl[j] = '{
            valid: 1'b1,
            tag: write_entry.ittage.tag[j],
            ctx: write_entry.ctx,
            conf: '0,
            u: 1'b0
        };
      end else if (ittage_decay[j]) begin
        o_ittage_wr.ctrl[j]   = ittage_rdata[j];
        o_ittage_wr.ctrl[j].u = 1'b0;
      end else begin
        o_ittage_wr.ctrl[j] = write_entry.ittage.ctrl;
      end
    end
  end

  // Two-cycle slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending_r <= 1'b0;
      first_tid_r <= '0;
      second_pending_r <= '0;
    end else begin
      first_pending_r <= write_read;
      first_tid_r <= i_grant.write_tid;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (write_read && i_grant.write_tid == tid_t'(t)) begin
          second_pending_r[t] <= 1'b1;
        end else if (write_now && i_grant.write_tid == tid_t'(t)) begin
          second_pending_r[t] <= 1'b0;
        end
      end
    end
  end

  // Assertions
  for (genvar t = 0; t < NUM_THREADS; t++) begin : g_thread_checks
    // Partitioned second cycle in the thread's next own cycle
    a_part_second_not_next :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        partitioned && write_read && i_grant.write_tid == tid_t'(t)
    ) || !(i_grant.write_valid && i_grant.write_tid == tid_t'(t)));
    // Skip a slot that a reset cancelled in the cycle between
    a_part_second_after_two :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        rst_n, 2
    ) || !$past(
        partitioned && write_read && i_grant.write_tid == tid_t'(t), 2
    ) || (write_now && i_grant.write_tid == tid_t'(t)));
    // A second cycle follows its first in the next cycle, or two cycles later when partitioned.
    a_second_pending_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) || !$past(
        rst_n, 2
    ) || !$past(
        second_pending_r[t], 2
    ) || !$past(
        second_pending_r[t]
    ) || !second_pending_r[t]);
  end

  // The second cycle of a started slot goes on under a walk hold.
  a_write_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || i_write_request[i_grant.write_tid]
      || (write_now && second_pending_r[i_grant.write_tid]));
  a_no_write_while_walking :
  assert property (@(posedge clk) disable iff (!rst_n) !i_walk.active || !i_grant.write_valid);
  a_write_has_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_now || o_btb_wr.way_we != '0 || o_bim_wr.we || o_tage_wr.we != '0
      || o_ittage_wr.ctrl_we != '0 || o_ittage_wr.target_we != '0);

  // Two-cycle slots
  a_first_needs_two :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_read || i_write_two[i_grant.write_tid]);
  a_first_then_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pending_r || partitioned || (write_now && i_grant.write_tid == first_tid_r));
  a_second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_now && write_entry.two) || (second_pending_r[i_grant.write_tid]
      && (partitioned || (first_pending_r && first_tid_r == i_grant.write_tid))));
  a_no_first_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      !write_read || !second_pending_r[i_grant.write_tid]);
  a_no_walk_in_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_pending_r || partitioned || !i_walk.active);

  // Writes only in the writing cycle of a write slot, reads only in the first
  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_btb_wr.way_we == '0 && !o_bim_wr.we && o_tage_wr.we == '0
      && o_ittage_wr.ctrl_we == '0 && o_ittage_wr.target_we == '0) || write_now);
  a_read_in_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_tage_rd.re == '0 && !o_ittage_rd.re) || write_read);
  a_no_provider_allocation_overlap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (tage_provider_sel & tage_alloc_we) == '0
      && (ittage_provider_sel & ittage_chosen & {ITTAGE_TABLES{write_entry.ittage.ctrl_we
      || write_entry.ittage.target_we}}) == '0);
  a_write_own_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      !i_grant.write_valid || write_entry.ctx.tid == i_grant.write_tid);

endmodule
