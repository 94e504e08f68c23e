// Port recorder for gate-level replay

// Writes one line per clock edge with the values that the unit saw in the
// cycle that the edge ends: inputs, then outputs, each in hex. A run without
// +gls_trace=FILE writes nothing.
module chj_gls_record #(
    parameter string UNIT  = "unit",
    parameter int    IN_W  = 1,
    parameter int    OUT_W = 1
) (
    input logic             clk,
    input logic [ IN_W-1:0] i_bits,
    input logic [OUT_W-1:0] o_bits
);

  string path;
  int    file = 0;

  // Open the trace and name the unit and widths in its first line
  initial begin
    if ($value$plusargs("gls_trace=%s", path)) begin
      file = $fopen(path, "w");
      if (file == 0) begin
        $fatal(1, "gls record: cannot open %s", path);
      end
      $fwrite(file, "# %s %0d %0d\n", UNIT, IN_W, OUT_W);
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
