// Lowest-first priority encoder

module chj_prio_enc #(
    parameter int WIDTH = 8
) (
    input  logic [        WIDTH-1:0] i_request,
    output logic                     o_valid,
    output logic [$clog2(WIDTH)-1:0] o_index,
    output logic [        WIDTH-1:0] o_onehot
);

  localparam int INDEX_WIDTH = $clog2(WIDTH);

  if (WIDTH < 2) begin : g_width_check
    $error("chj_prio_enc needs WIDTH of at least 2");
  end

  // Isolate the lowest set bit
  assign o_valid  = |i_request;
  assign o_onehot = i_request & (~i_request + WIDTH'(1));

  // Encode the one-hot bit
  always_comb begin
    o_index = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (o_onehot[i]) begin
        o_index = o_index | INDEX_WIDTH'(i);
      end
    end
  end

  // Assertions
  always_comb begin
    a_onehot :
    assert final ((o_onehot & (o_onehot - WIDTH'(1))) == '0 && o_valid == (o_onehot != '0));
    a_lowest : assert final (((o_onehot - WIDTH'(1)) & i_request) == '0);
    a_index : assert final (!o_valid || o_onehot == WIDTH'(1) << o_index);
  end

endmodule
