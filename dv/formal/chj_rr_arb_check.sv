// Round-robin arbiter grant order checker

module chj_rr_arb_check #(
    parameter int N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] i_request,
    input logic                 i_advance,
    input logic                 o_valid,
    input logic [        N-1:0] o_grant,
    input logic [$clog2(N)-1:0] o_grant_index
);

  localparam int INDEX_W = $clog2(N);
  localparam int WAIT_W = $clog2(N + 1);

  logic [INDEX_W-1:0] pointer_r;
  logic [INDEX_W-1:0] expected_index;
  logic               expected_valid;
  logic [ WAIT_W-1:0] wait_r        [N];

  // Search upward from the pointer for the first request
  always_comb begin
    expected_valid = 1'b0;
    expected_index = '0;
    for (int step = N - 1; step >= 0; step--) begin
      if (i_request[(32'(pointer_r) + step) % N]) begin
        expected_valid = 1'b1;
        expected_index = INDEX_W'((32'(pointer_r) + step) % N);
      end
    end
  end

  // Move the pointer past each used grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer_r <= '0;
    end else if (i_advance && o_valid) begin
      pointer_r <= (32'(o_grant_index) == N - 1) ? '0 : o_grant_index + INDEX_W'(1);
    end
  end

  // Count the used grants that pass over a waiting requester
  for (genvar r = 0; r < N; r++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !i_request[r] || (i_advance && o_grant[r])) begin
        wait_r[r] <= '0;
      end else if (i_advance && o_valid) begin
        wait_r[r] <= wait_r[r] + WAIT_W'(1);
      end
    end
  end

  logic grant_ok;
  logic wait_ok;
  assign grant_ok = o_valid == expected_valid
      && (!o_valid || (o_grant_index == expected_index && o_grant == N'(1) << o_grant_index));
  always_comb begin
    wait_ok = 1'b1;
    for (int r = 0; r < N; r++) begin
      wait_ok = wait_ok && 32'(wait_r[r]) < N;
    end
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!rst_n);

  // Input contract: a grant is used only while it is shown
  always_comb assume (!i_advance || o_valid);

  ap_grant: assert property (@(posedge clk) !rst_n || grant_ok);
  ap_no_starve: assert property (@(posedge clk) !rst_n || wait_ok);
`else
  ap_grant_valid: assert property (@(posedge clk) disable iff (!rst_n)
      o_valid == (i_request != '0));
  ap_grant: assert property (@(posedge clk) disable iff (!rst_n)
      o_valid |-> o_grant_index == expected_index && o_grant == N'(1) << o_grant_index);
  for (genvar r = 0; r < N; r++) begin : g_starve
    ap_no_starve: assert property (@(posedge clk) disable iff (!rst_n)
        i_request[r] |-> 32'(wait_r[r]) < N);
  end
`endif

endmodule
