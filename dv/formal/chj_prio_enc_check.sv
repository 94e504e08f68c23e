// Priority encoder checker

module chj_prio_enc_check #(
    parameter int WIDTH = 8
) (
    input logic [        WIDTH-1:0] i_request,
    input logic                     o_valid,
    input logic [$clog2(WIDTH)-1:0] o_index,
    input logic [        WIDTH-1:0] o_onehot
);

  logic [WIDTH-1:0] lowest;
  logic             encode_ok;

  // Isolate the lowest request
  assign lowest = i_request & (~i_request + WIDTH'(1));
  assign encode_ok = o_valid == (i_request != '0) && o_onehot == lowest
      && (!o_valid || o_onehot == WIDTH'(1) << o_index);

  always_comb begin
    ap_encode: assert (encode_ok);
  end

endmodule
