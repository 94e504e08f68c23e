// Round-robin arbiter and population count testbench

module tb_arb #(
    parameter int N = 5,
    parameter int CYCLES = 20000
);

  localparam int INDEX_WIDTH = $clog2(N);

  logic                   clk;
  logic                   rst_n;
  logic [          N-1:0] request;
  logic                   advance;
  logic                   valid;
  logic [          N-1:0] grant;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic [          N-1:0] bits;
  logic [$clog2(N+1)-1:0] count;

  int                     pointer;
  int                     expected_index;
  int                     expected_count;
  int                     grants         [N];
  int                     errors;

  chj_rr_arb #(
      .N(N)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_request    (request),
      .i_advance    (advance),
      .o_valid      (valid),
      .o_grant      (grant),
      .o_grant_index(grant_index)
  );

  chj_popcount #(
      .WIDTH(N)
  ) u_popcount (
      .i_bits (bits),
      .o_count(count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    $display("tb_arb: %0d requesters, %0d cycles", N, CYCLES);
    errors = 0;
    pointer = 0;
    rst_n = 1'b0;
    request = '0;
    advance = 1'b0;
    bits = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = cycle >= 2;
      request = N'($urandom);
      bits = N'($urandom);
      #1;
      if (!rst_n) begin
        pointer = 0;
        continue;
      end

      // Search upward from the pointer for the expected grant
      expected_index = -1;
      for (int step = 0; step < N && expected_index < 0; step++) begin
        if (request[(pointer+step)%N]) begin
          expected_index = (pointer + step) % N;
        end
      end
      if (valid != (expected_index >= 0) ||
          (valid && (grant != N'(1) << expected_index || int'(grant_index) != expected_index))) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_arb: cycle %0d request %b grant %b, expected index %0d", cycle, request,
                   grant, expected_index);
        end
      end

      expected_count = 0;
      for (int i = 0; i < N; i++) begin
        expected_count += int'(bits[i]);
      end
      if (int'(count) != expected_count) begin
        errors++;
        $display("tb_arb: popcount of %b is %0d, expected %0d", bits, count, expected_count);
      end

      // Use the grant in most cycles
      advance = valid && $urandom_range(3) != 0;
      if (advance) begin
        grants[expected_index]++;
        pointer = (expected_index + 1) % N;
      end
    end

    for (int i = 0; i < N; i++) begin
      if (grants[i] < CYCLES / (4 * N)) begin
        $display("tb_arb: requester %0d got only %0d grants", i, grants[i]);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("tb_arb: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("tb_arb: PASS");
    $finish;
  end

endmodule
