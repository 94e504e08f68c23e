// FIFO testbench

module tb_fifo #(
    parameter int WIDTH  = 12,
    parameter int DEPTH  = 5,
    parameter int CYCLES = 20000
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic                   clk;
  logic                   rst_n;
  logic                   flush;
  logic                   push_valid;
  logic                   push_ready;
  logic [      WIDTH-1:0] push_data;
  logic                   pop_valid;
  logic                   pop_ready;
  logic [      WIDTH-1:0] pop_data;
  logic [COUNT_WIDTH-1:0] count;

  logic [      WIDTH-1:0] model       [$];
  int                     pushes;
  int                     pops;
  int                     full_cycles;
  int                     errors;

  chj_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic check(string what, bit ok);
    if (!ok) begin
      errors++;
      if (errors <= 10) begin
        $display("tb_fifo: %0t %s mismatch (model size %0d, count %0d)", $time, what, model.size(),
                 count);
      end
    end
  endtask

  initial begin
    $display("tb_fifo: %0dx%0d, %0d cycles", DEPTH, WIDTH, CYCLES);
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    errors = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Drive inputs, with the push and pop rates changing in phases
      @(negedge clk);
      rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      flush = $urandom_range(199) == 0;
      push_valid = $urandom_range(7) < 2 + 4 * ((cycle / 500) % 2);
      pop_ready = $urandom_range(7) < 2 + 4 * ((cycle / 700) % 2);
      push_data = WIDTH'({4{$urandom}});
      #1;

      // Compare the outputs with the model
      if (!rst_n) begin
        check("ready or valid in reset", !push_ready && !pop_valid);
        model.delete();
        continue;
      end
      check("count", 32'(count) == model.size());
      check("push ready", push_ready == (model.size() < DEPTH));
      check("pop valid", pop_valid == (model.size() != 0));
      if (pop_valid && model.size() != 0) begin
        check("pop data", pop_data == model[0]);
      end
      full_cycles += int'(model.size() == DEPTH);

      // Apply the handshakes, a flush drops everything
      if (flush) begin
        model.delete();
      end else begin
        if (pop_valid && pop_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
          pushes++;
        end
      end
    end

    if (pops < CYCLES / 8 || full_cycles < CYCLES / 50) begin
      $display("tb_fifo: too little traffic, %0d pops, %0d full cycles", pops, full_cycles);
      errors++;
    end
    if (errors != 0) begin
      $display("tb_fifo: FAIL, %0d errors", errors);
      $fatal(1);
    end
    $display("tb_fifo: PASS, %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
    $finish;
  end

endmodule
