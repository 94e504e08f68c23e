// FTQ metadata arrays and training read-out

module chj_ftq_retire
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // s2 write of the metadata
    input logic                                         i_wr_valid,
    input ftq_idx_t                                     i_wr_entry,
    input logic     [FTQ_META_BANKS-1:0][FTQ_IDX_W-3:0] i_wr_row,
    input meta_t                                        i_wr_meta,

    // Retire lanes and the accepting thread pointers
    input logic     [ NUM_THREADS-1:0]                   i_thread_enable,
    input retire_t  [RETIRE_LANES-1:0]                   i_retire,
    input logic     [ NUM_THREADS-1:0][RETIRE_LANES-1:0] i_retire_accept,
    input logic     [ NUM_THREADS-1:0][RETIRE_LANES-1:0] i_retire_second,
    input ftq_idx_t [ NUM_THREADS-1:0]                   i_head_entry,
    input ftq_idx_t [ NUM_THREADS-1:0]                   i_next_entry,

    // Entry state of each lane's block
    output ftq_idx_t [RETIRE_LANES-1:0] o_lane_entry,
    output logic     [RETIRE_LANES-1:0] o_lane_accept,
    input  slot_t    [RETIRE_LANES-1:0] i_lane_start_slot,
    input  logic     [RETIRE_LANES-1:0] i_lane_redirected,
    input  slot_t    [RETIRE_LANES-1:0] i_lane_end_slot,
    input  logic     [RETIRE_LANES-1:0] i_lane_push,

    output train_rec_t [RETIRE_LANES-1:0] o_train_rec
);

  localparam int META_BANKS = FTQ_META_BANKS;
  localparam int META_ROWS = FTQ_DEPTH / META_BANKS;
  localparam int META_ROW_W = FTQ_IDX_W - 2;

  typedef logic [1:0] meta_bank_t;

  // Metadata bank: FTQ half and FSN bit 0
  function automatic meta_bank_t meta_bank(ftq_idx_t entry);
    return {entry[FTQ_IDX_W-1], entry[0]};
  endfunction

  logic       [ NUM_THREADS-1:0]                 thread_retiring;
  meta_bank_t [RETIRE_LANES-1:0]                 lane_bank;
  logic       [  META_BANKS-1:0]                 meta_re;
  logic       [  META_BANKS-1:0][META_ROW_W-1:0] meta_raddr;
  logic       [  META_BANKS-1:0]                 meta_we;
  meta_t      [  META_BANKS-1:0]                 meta_rdata;
  logic       [RETIRE_LANES-1:0]                 rec_valid_r;
  retire_t    [RETIRE_LANES-1:0]                 rec_r;
  meta_bank_t [RETIRE_LANES-1:0]                 rec_bank_r;
  slot_t      [RETIRE_LANES-1:0]                 rec_start_slot_r;
  logic       [RETIRE_LANES-1:0]                 rec_redirected_r;
  slot_t      [RETIRE_LANES-1:0]                 rec_redirect_slot_r;
  logic       [RETIRE_LANES-1:0]                 rec_ras_push_r;

  // Locate each retire lane's block
  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      o_lane_accept[lane] = i_retire_accept[i_retire[lane].tid][lane];
      o_lane_entry[lane] = i_retire_second[i_retire[lane].tid][lane]
          ? i_next_entry[i_retire[lane].tid] : i_head_entry[i_retire[lane].tid];
      lane_bank[lane] = meta_bank(o_lane_entry[lane]);
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_THREADS; t++) begin
      thread_retiring[t] = (i_retire[0].valid && i_retire[0].tid == tid_t'(t))
          || (i_retire[1].valid && i_retire[1].tid == tid_t'(t));
    end
  end

  // Metadata arrays, one per FTQ half and FSN bit 0
  // Every thread with a retire record reads both its head block and the next one. The two
  // differ in FSN bit 0 and the threads use different halves, so each bank has one reader and
  // the addresses come from the head registers only.
  for (genvar bank = 0; bank < META_BANKS; bank++) begin : g_meta
    always_comb begin
      meta_re[bank]    = 1'b0;
      meta_raddr[bank] = '0;
      for (int t = 0; t < NUM_THREADS; t++) begin
        if (i_thread_enable[t] && meta_bank(i_head_entry[t]) == meta_bank_t'(bank)) begin
          meta_re[bank]    = thread_retiring[t];
          meta_raddr[bank] = i_head_entry[t][FTQ_IDX_W-2:1];
        end
        if (i_thread_enable[t] && meta_bank(i_next_entry[t]) == meta_bank_t'(bank)) begin
          meta_re[bank]    = thread_retiring[t];
          meta_raddr[bank] = i_next_entry[t][FTQ_IDX_W-2:1];
        end
      end
    end

    assign meta_we[bank] = i_wr_valid && meta_bank(i_wr_entry) == meta_bank_t'(bank);

    chj_ram_1r1w #(
        .DEPTH(META_ROWS),
        .WIDTH(META_W)
    ) u_meta_ram (
        .clk    (clk),
        .i_re   (meta_re[bank]),
        .i_raddr(meta_raddr[bank]),
        .o_rdata(meta_rdata[bank]),
        .i_we   (meta_we[bank]),
        .i_waddr(i_wr_row[bank]),
        .i_wdata(i_wr_meta)
    );
  end

  // Register accepted retire records for the training unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_r <= '0;
    end else begin
      rec_valid_r <= o_lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      rec_r[lane] <= i_retire[lane];
      rec_bank_r[lane] <= lane_bank[lane];
      rec_start_slot_r[lane] <= i_lane_start_slot[lane];
      rec_redirected_r[lane] <= i_lane_redirected[lane];
      rec_redirect_slot_r[lane] <= i_lane_redirected[lane] ? i_lane_end_slot[lane] : '0;
      rec_ras_push_r[lane] <= i_retire[lane].block_end && i_lane_push[lane];
    end
  end

  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      o_train_rec[lane].valid         = rec_valid_r[lane];
      o_train_rec[lane].rec           = rec_r[lane];
      o_train_rec[lane].rec.valid     = rec_valid_r[lane];
      o_train_rec[lane].meta          = meta_rdata[rec_bank_r[lane]];
      o_train_rec[lane].start_slot    = rec_start_slot_r[lane];
      o_train_rec[lane].redirected    = rec_redirected_r[lane];
      o_train_rec[lane].redirect_slot = rec_redirect_slot_r[lane];
      o_train_rec[lane].ras_push      = rec_ras_push_r[lane];
    end
  end

  // Assertions
  logic    [RETIRE_LANES-1:0] past_lane_accept_r;
  retire_t [RETIRE_LANES-1:0] past_retire_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_lane_accept_r <= '0;
    end else begin
      past_lane_accept_r <= o_lane_accept;
    end
  end

  always_ff @(posedge clk) begin
    past_retire_r <= i_retire;
  end

  for (genvar lane = 0; lane < RETIRE_LANES; lane++) begin : g_lane_assert
    a_train_response :
    assert property (@(posedge clk) disable iff (!rst_n)
        o_train_rec[lane].valid == past_lane_accept_r[lane]
        && (!past_lane_accept_r[lane] || o_train_rec[lane].rec == past_retire_r[lane]));
  end

`ifndef SYNTHESIS
  logic meta_read_missing;

  always_comb begin
    meta_read_missing = 1'b0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (o_lane_accept[lane] && !(meta_re[lane_bank[lane]]
          && meta_raddr[lane_bank[lane]] == o_lane_entry[lane][FTQ_IDX_W-2:1])) begin
        meta_read_missing = 1'b1;
      end
    end
  end

  a_meta_read_for_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !meta_read_missing);

  // Each bank writes the row of the s2 write index
  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) !i_wr_valid || i_wr_row[meta_bank(
      i_wr_entry
  )] == i_wr_entry[FTQ_IDX_W-2:1]);
`endif

endmodule
