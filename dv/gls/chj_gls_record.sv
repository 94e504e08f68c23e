// Port recorder for gate-level replay

// A run with +gls_unit=NAME +gls_trace=FILE writes one line per clock edge with the values that
// the unit saw in the cycle that the edge ends: inputs, then outputs, each in hex. Every other
// recorder writes nothing.
module chj_gls_record #(
    parameter string UNIT  = "unit",
    parameter int    IN_W  = 1,
    parameter int    OUT_W = 1
) (
    input logic             clk,
    input logic [ IN_W-1:0] i_bits,
    input logic [OUT_W-1:0] o_bits
);

  string unit;
  string path;
  int    file = 0;

  // Open the trace of the selected unit and name it and its widths in the first line
  initial begin
    if ($value$plusargs("gls_unit=%s", unit) && unit == UNIT) begin
      if (!$value$plusargs("gls_trace=%s", path)) begin
        $fatal(1, "gls record: +gls_unit=%s without +gls_trace=FILE", unit);
      end
      chj_gls_pkg::recording++;

      // Refuse a unit with several instances, whose traces would mix in one file
      if (chj_gls_pkg::recording > 1) begin
        $fatal(1, "gls record: %s has more than one instance, %m is the second", UNIT);
      end
      file = $fopen(path, "w");
      if (file == 0) begin
        $fatal(1, "gls record: cannot open %s", path);
      end
      $fwrite(file, "# %s %0d %0d\n", UNIT, IN_W, OUT_W);
      $display("gls record: %s (%m) into %s", UNIT, path);
    end
  end

  // Sample before the edge updates the registers
  always @(posedge clk) begin
    if (file != 0) begin
      $fwrite(file, "%h %h\n", i_bits, o_bits);
    end
  end

  final begin
    if (file != 0) begin
      $fclose(file);
    end
  end

endmodule
