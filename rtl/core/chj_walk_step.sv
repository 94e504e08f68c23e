// Walk step of one predictor array

module chj_walk_step
  import chj_bpu_pkg::*;
#(
    parameter int ROWS = 1024,
    parameter int ENTRIES = 1,
    // The array's top index bit is the thread in shared mode as well as in partitioned mode.
    parameter bit SHARED_HALVES = 1'b0,
    localparam int ROW_W = $clog2(ROWS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  walk_t                    i_walk,
    output logic                     o_clean,
    output logic                     o_step_read,
    output logic                     o_step_write,
    output logic       [  ROW_W-1:0] o_row,
    output flush_sel_t               o_cmp_sel,
    input  logic       [ENTRIES-1:0] i_match,
    output logic       [ENTRIES-1:0] o_clear
);

  logic                                      thread_top;
  logic                                      reach;
  logic                                      cmp_valid_r;
  flush_sel_t                                cmp_sel_r;
  logic       [ENTRIES-1:0]                  cmp_match;
  logic       [ENTRIES-1:0][NUM_THREADS-1:0] match_held_r;

  // Decode the clean walk row
  // The walker covers every row below ROWS and leaves the rest of its range alone.
  assign o_clean = rst_n && i_walk.active && i_walk.clean && 32'(i_walk.row) < ROWS;

  // Map the selective step to the thread's rows
  assign thread_top = i_walk.mode == MODE_PART || (SHARED_HALVES && i_walk.mode == MODE_SHARED);
  assign reach = walk_reaches(i_walk, ROWS, thread_top);
  assign o_step_read = rst_n && i_walk.active && !i_walk.clean && i_walk.rd && reach;
  assign o_step_write = rst_n && i_walk.active && !i_walk.clean && i_walk.wr && reach;
  assign o_row = i_walk.clean ? i_walk.row[ROW_W-1:0] : ROW_W'(walk_row(i_walk, ROWS, thread_top));

  // Register the selection for the compare in the cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmp_valid_r <= 1'b0;
    end else begin
      cmp_valid_r <= o_step_read;
    end
  end

  always_ff @(posedge clk) begin
    if (o_step_read) begin
      cmp_sel_r <= i_walk.sel;
    end
  end

  assign o_cmp_sel = cmp_sel_r;
  assign cmp_match = cmp_valid_r ? i_match : '0;

  // Hold each thread's compare for a partitioned write two cycles after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_held_r <= '0;
    end else if (cmp_valid_r) begin
      for (int e = 0; e < ENTRIES; e++) begin
        match_held_r[e][cmp_sel_r.tid] <= cmp_match[e];
      end
    end
  end

  // Clear the entries that matched the selection of this row
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_clear[e] = o_step_write && (i_walk.late ? match_held_r[e][i_walk.sel.tid] : cmp_match[e]);
    end
  end

  // Assertions
  a_clean_excludes_step :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_clean && (o_step_read || o_step_write)));

  a_step_read_excludes_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_step_read && o_step_write));

  a_step_write_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) o_step_write && !i_walk.late |-> $past(
      o_step_read
  ) && $past(
      o_row
  ) == o_row && $past(
      i_walk.sel
  ) == i_walk.sel);

  a_step_late_write_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) o_step_write && i_walk.late |-> $past(
      o_step_read, 2
  ) && $past(
      o_row, 2
  ) == o_row && $past(
      i_walk.sel, 2
  ) == i_walk.sel);

  a_late_only_partitioned :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(o_step_write && i_walk.late) || i_walk.mode == MODE_PART);

endmodule
