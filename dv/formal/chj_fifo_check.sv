// FIFO order and occupancy checker

module chj_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       i_flush,
    input logic                       i_push_valid,
    input logic                       o_push_ready,
    input logic [          WIDTH-1:0] i_push_data,
    input logic                       o_pop_valid,
    input logic                       i_pop_ready,
    input logic [          WIDTH-1:0] o_pop_data,
    input logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic               push_fire;
  logic               pop_fire;
  logic [COUNT_W-1:0] count_r;
  logic               choose;
  logic               tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [  WIDTH-1:0] tracked_data_r;

  assign push_fire = i_push_valid && o_push_ready;
  assign pop_fire  = o_pop_valid && i_pop_ready;

  // Pick the tracked entry freely in formal, at random in simulation
`ifdef FORMAL
  (* anyseq *) logic choose_free;
  assign choose = choose_free;
`else
  logic choose_r;
  always_ff @(posedge clk) choose_r <= ($urandom_range(3) == 0);
  assign choose = choose_r;
`endif

  // Count entries from the handshakes
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // Follow one pushed entry to its pop, counting the entries ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      tracked_r <= 1'b0;
      ahead_r   <= '0;
    end else if (tracked_r) begin
      if (pop_fire) begin
        tracked_r <= ahead_r != '0;
        ahead_r   <= ahead_r - COUNT_W'(ahead_r != '0);
      end
    end else if (push_fire && choose) begin
      tracked_r      <= 1'b1;
      ahead_r        <= count_r - COUNT_W'(pop_fire);
      tracked_data_r <= i_push_data;
    end
  end

  // Occupancy, ready and valid follow the count
  logic count_ok;
  logic flags_ok;
  logic reset_ok;
  logic order_ok;
  assign count_ok = o_count == count_r && count_r <= COUNT_W'(DEPTH);
  assign flags_ok = o_push_ready == (count_r < COUNT_W'(DEPTH)) && o_pop_valid == (count_r != '0);
  assign reset_ok = !o_push_ready && !o_pop_valid;

  // The tracked entry is the next pop once nothing is ahead of it
  assign order_ok = !(tracked_r && ahead_r == '0) || (o_pop_valid && o_pop_data == tracked_data_r);

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  ap_count: assert property (@(posedge clk) !rst_n || count_ok);
  ap_flags: assert property (@(posedge clk) !rst_n || flags_ok);
  ap_reset: assert property (@(posedge clk) rst_n || reset_ok);
  ap_order: assert property (@(posedge clk) !rst_n || order_ok);
  ap_tracked_in: assert property (@(posedge clk) !rst_n || !tracked_r || ahead_r < count_r);
`else
  ap_count: assert property (@(posedge clk) disable iff (!rst_n) o_count == count_r);
  ap_flags: assert property (@(posedge clk) disable iff (!rst_n)
      o_pop_valid == (count_r != '0) && o_push_ready == (count_r < COUNT_W'(DEPTH)));
  ap_reset: assert property (@(posedge clk) !rst_n |-> !o_push_ready && !o_pop_valid);
  ap_order: assert property (@(posedge clk) disable iff (!rst_n)
      tracked_r && ahead_r == '0 |-> o_pop_valid && o_pop_data == tracked_data_r);
  ap_tracked_in: assert property (@(posedge clk) disable iff (!rst_n) tracked_r |-> ahead_r < count_r);
`endif

endmodule
