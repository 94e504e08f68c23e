// Population count

module chj_popcount #(
    parameter int WIDTH = 8
) (
    input  logic [          WIDTH-1:0] i_bits,
    output logic [$clog2(WIDTH+1)-1:0] o_count
);

  localparam int COUNT_WIDTH = $clog2(WIDTH + 1);

  // Add the bits
  always_comb begin
    o_count = '0;
    for (int i = 0; i < WIDTH; i++) begin
      o_count = o_count + COUNT_WIDTH'(i_bits[i]);
    end
  end

  // Assertions
  always_comb begin
    a_count : assert final (32'(o_count) == $countones(i_bits));
  end

endmodule
