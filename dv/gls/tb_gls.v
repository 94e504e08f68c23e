// Gate-level replay of one unit

`timescale 1ns / 10ps

module tb_gls;

  localparam IN_W = `GLS_IN_W;
  localparam OUT_W = `GLS_OUT_W;
  localparam PORTS = `GLS_PORTS;
  localparam MAX_REPORTS = 10;

  reg              clk;
  reg  [ IN_W-1:0] in_bits;
  reg  [ IN_W-1:0] trace_in;
  reg  [OUT_W-1:0] trace_out;
  wire [OUT_W-1:0] out_bits;

  // Unit netlist with its ports split from the trace in declaration order
  chj_gls_unit unit (
      .clk     (clk),
      .in_bits (in_bits),
      .out_bits(out_bits)
  );

  // Reset is the first input after clk
  wire                 rst_n = in_bits[IN_W-1];

  integer              port;
  integer              port_msb;
  integer              bit_index;
  integer              port_x                  [0:PORTS-1];
  integer              port_differ             [0:PORTS-1];
  integer              port_first              [0:PORTS-1];
  reg     [ OUT_W-1:0] port_x_bits             [0:PORTS-1];
  reg     [ OUT_W-1:0] port_differ_bits        [0:PORTS-1];
  integer              bad_bit;
  reg                  bit_x;
  reg                  bit_differ;
  reg     [ OUT_W-1:0] expected_value;
  reg     [ OUT_W-1:0] netlist_value;

  reg     [8*1024-1:0] path;
  reg     [8*1024-1:0] line;
  reg     [  8*64-1:0] unit_name;
  integer              file;
  integer              code;
  integer              trace_in_w;
  integer              trace_out_w;
  integer              cycle;
  integer              max_cycles;
  integer              compared;
  integer              errors;
  reg                  seen_reset;

  // Tally each output port of a failing cycle and print its values in the first few
  task check_ports;
    begin
      port_msb = OUT_W - 1;
      for (port = 0; port < PORTS; port = port + 1) begin
        bit_x = 1'b0;
        bit_differ = 1'b0;
        bad_bit = -1;
        expected_value = {OUT_W{1'b0}};
        netlist_value = {OUT_W{1'b0}};
        for (bit_index = 0; bit_index < unit.port_width[port]; bit_index = bit_index + 1) begin
          expected_value[bit_index] = trace_out[port_msb-unit.port_width[port]+1+bit_index];
          netlist_value[bit_index]  = out_bits[port_msb-unit.port_width[port]+1+bit_index];
          if (netlist_value[bit_index] !== 1'b0 && netlist_value[bit_index] !== 1'b1) begin
            bit_x = 1'b1;
            port_x_bits[port][bit_index] = 1'b1;
          end else if (netlist_value[bit_index] !== expected_value[bit_index]) begin
            bit_differ = 1'b1;
            port_differ_bits[port][bit_index] = 1'b1;
          end
          if (netlist_value[bit_index] !== expected_value[bit_index]) begin
            bad_bit = bit_index;
          end
        end
        if (bit_x || bit_differ) begin
          if (port_x[port] == 0 && port_differ[port] == 0) begin
            port_first[port] = cycle;
          end
          // Count X and known differences apart, so that an X cycle cannot hide a difference
          if (bit_x) begin
            port_x[port] = port_x[port] + 1;
          end
          if (bit_differ) begin
            port_differ[port] = port_differ[port] + 1;
          end
          if (errors <= MAX_REPORTS) begin
            $display("gls: cycle %0d, %0s expected %0h, netlist %0h, highest bad bit %0d", cycle,
                     unit.port_name[port], expected_value, netlist_value, bad_bit);
          end
        end
        port_msb = port_msb - unit.port_width[port];
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    in_bits = {IN_W{1'b0}};
    cycle = 0;
    compared = 0;
    errors = 0;
    seen_reset = 1'b0;
    for (port = 0; port < PORTS; port = port + 1) begin
      port_x[port] = 0;
      port_differ[port] = 0;
      port_first[port] = 0;
      port_x_bits[port] = {OUT_W{1'b0}};
      port_differ_bits[port] = {OUT_W{1'b0}};
    end

    // Open the trace and check that it belongs to this unit and port layout
    if (!$value$plusargs("trace=%s", path)) begin
      $display("gls: FAIL, no +trace=FILE");
      $finish_and_return(1);
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("gls: FAIL, cannot open %0s", path);
      $finish_and_return(1);
    end
    code = $fgets(line, file);
    code = $sscanf(line, "# %s %d %d", unit_name, trace_in_w, trace_out_w);
    if (code != 3 || unit_name != `GLS_UNIT || trace_in_w != IN_W || trace_out_w != OUT_W) begin
      $display("gls: FAIL, trace header '%0s' does not match %0s %0d %0d", line, `GLS_UNIT, IN_W,
               OUT_W);
      $finish_and_return(1);
    end
    $display("gls: replaying %0s on the %0s netlist", path, `GLS_UNIT);

    // Stop after the first max_cycles lines of a long trace when asked
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 0;
    end
    if (max_cycles > 0) begin
      $display("gls: replaying the first %0d cycles of the trace", max_cycles);
    end

    // Apply each cycle's inputs, compare the outputs before the edge, then clock
    while (!$feof(
        file
    ) && (max_cycles == 0 || cycle < max_cycles)) begin
      code = $fscanf(file, "%h %h\n", trace_in, trace_out);
      if (code != 2) begin
        $display("gls: FAIL, cannot parse trace line %0d", cycle + 2);
        $finish_and_return(1);
      end
      in_bits = trace_in;
      #4;
      if (seen_reset && rst_n === 1'b1) begin
        compared = compared + 1;
        if (out_bits !== trace_out) begin
          errors = errors + 1;
          check_ports;
        end
      end
      if (rst_n !== 1'b1) begin
        seen_reset = 1'b1;
      end
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      cycle = cycle + 1;
      if (cycle % 5000 == 0) begin
        $display("gls: %0d cycles, %0d compared, %0d failing", cycle, compared, errors);
      end
    end

    // Summarize by port
    if (compared == 0) begin
      $display("gls: FAIL, no cycle after reset in %0s", path);
      $finish_and_return(1);
    end
    if (errors != 0) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (port_x[port] != 0 || port_differ[port] != 0) begin
          $display({"gls: %0s holds X in %0d cycles (bit mask %0h) and differs in %0d cycles",
                    " (bit mask %0h), first in cycle %0d"}, unit.port_name[port], port_x[port],
                     port_x_bits[port], port_differ[port], port_differ_bits[port],
                     port_first[port]);
        end
      end
      $display("gls: FAIL, %0d of %0d cycles after reset differ or hold X", errors, compared);
      $finish_and_return(1);
    end
    $display("gls: PASS, %0d cycles, %0d compared after reset, every output known and equal",
             cycle, compared);
    $finish_and_return(0);
  end

endmodule
