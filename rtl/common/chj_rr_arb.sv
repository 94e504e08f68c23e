// Round-robin arbiter

module chj_rr_arb #(
    parameter int N = 4
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] i_request,
    input  logic                 i_advance,
    output logic                 o_valid,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_index
);

  localparam int INDEX_WIDTH = $clog2(N);

  logic [          N-1:0] priority_mask_r;
  logic [          N-1:0] priority_mask_nxt;
  logic [          N-1:0] masked_request;
  logic                   masked_valid;
  logic [INDEX_WIDTH-1:0] masked_index;
  logic [          N-1:0] masked_onehot;
  logic                   any_valid;
  logic [INDEX_WIDTH-1:0] any_index;
  logic [          N-1:0] any_onehot;

  // Prefer requesters at or above the pointer, then wrap to the lowest
  assign masked_request = i_request & priority_mask_r;

  chj_prio_enc #(
      .WIDTH(N)
  ) u_masked_enc (
      .i_request(masked_request),
      .o_valid  (masked_valid),
      .o_index  (masked_index),
      .o_onehot (masked_onehot)
  );

  chj_prio_enc #(
      .WIDTH(N)
  ) u_any_enc (
      .i_request(i_request),
      .o_valid  (any_valid),
      .o_index  (any_index),
      .o_onehot (any_onehot)
  );

  assign o_valid           = any_valid;
  assign o_grant           = masked_valid ? masked_onehot : any_onehot;
  assign o_grant_index     = masked_valid ? masked_index : any_index;

  // Move the pointer past a used grant
  assign priority_mask_nxt = ~((o_grant << 1) - N'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priority_mask_r <= '1;
    end else if (i_advance && o_valid) begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

  // Assertions
  // verilog_format: off
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_grant & (o_grant - N'(1))) == '0 && o_valid == (o_grant != '0));
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (o_grant & ~i_request) == '0);
  a_advance_granted :
  assert property (@(posedge clk) disable iff (!rst_n) !i_advance || o_valid);
  a_pass_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$past(i_advance && o_valid && rst_n) ||
      (i_request & ~$past(o_grant)) == '0 ||
      o_grant != $past(o_grant));
  // verilog_format: on

endmodule
