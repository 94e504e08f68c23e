// RAM wrapper testbench

module tb_ram #(
    parameter bit DUAL_PORT = 1'b1,
    parameter int DEPTH = 64,
    parameter int WIDTH = 90,
    parameter int CYCLES = 20000
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int POISON_BYTES = (WIDTH + 7) / 8;
  localparam logic [POISON_BYTES*8-1:0] POISON = {POISON_BYTES{8'hA5}};

  logic                  clk;
  logic                  read_enable;
  logic                  write_enable;
  logic [ADDR_WIDTH-1:0] read_address;
  logic [ADDR_WIDTH-1:0] write_address;
  logic [     WIDTH-1:0] write_data;
  logic [     WIDTH-1:0] read_data;

  logic [     WIDTH-1:0] model         [DEPTH];
  bit                    model_written [DEPTH];
  bit                    expect_data;
  bit                    expect_poison;
  logic [     WIDTH-1:0] expected;
  int                    reads_checked;
  int                    errors;

  if (DUAL_PORT) begin : g_dut_1r1w
    chj_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .i_re   (read_enable),
        .i_raddr(read_address),
        .o_rdata(read_data),
        .i_we   (write_enable),
        .i_waddr(write_address),
        .i_wdata(write_data)
    );
  end else begin : g_dut_1p
    chj_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .i_en   (read_enable || write_enable),
        .i_we   (write_enable),
        .i_addr (write_enable ? write_address : read_address),
        .i_wdata(write_data),
        .o_rdata(read_data)
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw an address, often from a few rows so that reads meet writes
  function automatic logic [ADDR_WIDTH-1:0] draw_address();
    if ($urandom_range(3) == 0) begin
      return ADDR_WIDTH'($urandom_range(3));
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    $display("tb_ram: %s %0dx%0d, %0d cycles", DUAL_PORT ? "1r1w" : "1p", DEPTH, WIDTH, CYCLES);
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_address = '0;
    write_address = '0;
    write_data = '0;
    expect_data = 1'b0;
    expect_poison = 1'b0;
    reads_checked = 0;
    errors = 0;

    // Fill every row once so that every read has a known answer
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      write_enable = 1'b1;
      write_address = ADDR_WIDTH'(row);
      write_data = WIDTH'({16{$urandom}});
      model[row] = write_data;
      model_written[row] = 1'b1;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Drive the next operation
      read_enable  = $urandom_range(2) != 0;
      write_enable = $urandom_range(1) != 0;
      if (!DUAL_PORT && read_enable && write_enable) begin
        read_enable  = $urandom_range(1) == 0;
        write_enable = !read_enable;
      end
      read_address = draw_address();
      write_address = $urandom_range(1) == 0 ? read_address : draw_address();
      write_data = WIDTH'({16{$urandom}});
      #1;

      // Check the read issued last cycle, with the new inputs already applied
      if (expect_data && read_data !== expected) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_ram: cycle %0d read mismatch, got %h, expected %h", cycle, read_data,
                   expected);
        end
      end
      if (expect_poison && read_data !== POISON[WIDTH-1:0]) begin
        errors++;
        if (errors <= 10) begin
          $display("tb_ram: cycle %0d output after a cycle without a read is %h", cycle, read_data);
        end
      end
      reads_checked += int'(expect_data);

      // A read returns the data from before a same-cycle write
      expect_data = read_enable && model_written[read_address];
      expect_poison = !read_enable;
      expected = model[read_address];
      if (write_enable) begin
        model[write_address] = write_data;
        model_written[write_address] = 1'b1;
      end
    end

    @(negedge clk);
    read_enable  = 1'b0;
    write_enable = 1'b0;
    if (reads_checked < CYCLES / 4) begin
      $display("tb_ram: only %0d reads were checked", reads_checked);
      errors++;
    end
    if (errors != 0) begin
      $display("tb_ram: FAIL, %0d errors in %0d checked reads", errors, reads_checked);
      $fatal(1);
    end
    $display("tb_ram: PASS, %0d reads checked", reads_checked);
    $finish;
  end

endmodule
