// Priority encoder testbench

module tb_prio_enc #(
    parameter int WIDTH = 8
);

  localparam int INDEX_WIDTH = $clog2(WIDTH);

  logic [      WIDTH-1:0] request;
  logic                   valid;
  logic [INDEX_WIDTH-1:0] index;
  logic [      WIDTH-1:0] onehot;

  int                     expected_index;
  int                     checked;
  int                     errors;

  chj_prio_enc #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_request(request),
      .o_valid  (valid),
      .o_index  (index),
      .o_onehot (onehot)
  );

  initial begin
    $display("tb_prio_enc: width %0d, all %0d request patterns", WIDTH, 1 << WIDTH);
    errors  = 0;
    checked = 0;

    for (int pattern = 0; pattern < (1 << WIDTH); pattern++) begin
      request = WIDTH'(pattern);
      #1;

      // Find the lowest request by a downward scan
      expected_index = -1;
      for (int i = WIDTH - 1; i >= 0; i--) begin
        if (request[i]) begin
          expected_index = i;
        end
      end

      if (valid != (expected_index >= 0) ||
          (expected_index < 0 && onehot != '0) ||
          (expected_index >= 0 &&
           (onehot != WIDTH'(1) << expected_index || int'(index) != expected_index))) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_prio_enc: request %b gave valid %b index %0d onehot %b, expected index %0d",
                   request, valid, index, onehot, expected_index);
        end
      end
      checked++;
    end

    if (errors != 0) begin
      $display("tb_prio_enc: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("tb_prio_enc: PASS, %0d patterns", checked);
    $finish;
  end

endmodule
