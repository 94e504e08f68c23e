// Population count checker

module chj_popcount_check #(
    parameter int WIDTH = 8
) (
    input logic [          WIDTH-1:0] i_bits,
    input logic [$clog2(WIDTH+1)-1:0] o_count
);

  localparam int COUNT_W = $clog2(WIDTH + 1);

  logic [COUNT_W-1:0] expected;

  // Add the bits one at a time
  always_comb begin
    expected = '0;
    for (int i = 0; i < WIDTH; i++) begin
      expected = expected + COUNT_W'(i_bits[i]);
    end
  end

  always_comb begin
    ap_count: assert (o_count == expected);
  end

endmodule
