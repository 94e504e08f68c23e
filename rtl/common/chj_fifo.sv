// Flop FIFO

module chj_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_flush,
    input  logic                       i_push_valid,
    output logic                       o_push_ready,
    input  logic [          WIDTH-1:0] i_push_data,
    output logic                       o_pop_valid,
    input  logic                       i_pop_ready,
    output logic [          WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int POINTER_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic [        WIDTH-1:0] entry_r         [DEPTH];
  logic [POINTER_WIDTH-1:0] write_pointer_r;
  logic [POINTER_WIDTH-1:0] read_pointer_r;
  logic [  COUNT_WIDTH-1:0] count_r;
  logic                     push;
  logic                     pop;

  function automatic logic [POINTER_WIDTH-1:0] next_pointer(logic [POINTER_WIDTH-1:0] pointer);
    return pointer == POINTER_WIDTH'(DEPTH - 1) ? '0 : pointer + POINTER_WIDTH'(1);
  endfunction

  // Accept nothing while in reset
  assign o_push_ready = rst_n && count_r != COUNT_WIDTH'(DEPTH);
  assign o_pop_valid  = rst_n && count_r != '0;
  assign o_pop_data   = entry_r[read_pointer_r];
  assign o_count      = count_r;

  assign push         = i_push_valid && o_push_ready;
  assign pop          = o_pop_valid && i_pop_ready;

  // Update pointers and count
  // A flush wins over a push in the same cycle, so that entry is dropped.
  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) begin
      write_pointer_r <= '0;
      read_pointer_r  <= '0;
      count_r         <= '0;
    end else begin
      if (push) begin
        write_pointer_r <= next_pointer(write_pointer_r);
      end
      if (pop) begin
        read_pointer_r <= next_pointer(read_pointer_r);
      end
      count_r <= count_r + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);
    end
  end

  // Store pushed data
  always_ff @(posedge clk) begin
    if (push) begin
      entry_r[write_pointer_r] <= i_push_data;
    end
  end

  // Assertions
  // verilog_format: off
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_r) <= DEPTH);
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !push || 32'(count_r) < DEPTH);
  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || count_r != '0);
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(rst_n) || $past(i_flush) ||
      count_r == $past(count_r) + COUNT_WIDTH'($past(push)) - COUNT_WIDTH'($past(pop)));
  a_pointer_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_pointer_r) == (32'(read_pointer_r) + 32'(count_r) >= DEPTH ?
          32'(read_pointer_r) + 32'(count_r) - DEPTH : 32'(read_pointer_r) + 32'(count_r)));
  // verilog_format: on

endmodule
