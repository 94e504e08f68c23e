// Gate-level replay of one unit

`timescale 1ns / 10ps

module tb_gls;

  localparam IN_W = `GLS_IN_W;
  localparam OUT_W = `GLS_OUT_W;
  localparam PORTS = `GLS_PORTS;
  localparam GROUPS = `GLS_GROUPS;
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

  // Don't-care fields of the unit and their qualifiers
  chj_gls_masks masks ();

  // Reset is the first input after clk
  wire                 rst_n = in_bits[IN_W-1];

  integer              port;
  integer              port_msb;
  integer              bit_index;
  integer              group;
  integer              pass;
  integer              port_x                  [0:PORTS-1];
  integer              port_x_qualified        [0:PORTS-1];
  integer              port_differ             [0:PORTS-1];
  integer              port_first              [0:PORTS-1];
  reg     [ OUT_W-1:0] port_x_bits             [0:PORTS-1];
  reg     [ OUT_W-1:0] port_differ_bits        [0:PORTS-1];
  integer              group_masked            [ 0:GROUPS];
  integer              group_unknown           [ 0:GROUPS];
  integer              group_first_unknown     [ 0:GROUPS];
  integer              bad_bit;
  reg                  bit_x;
  reg                  bit_x_qualified;
  reg                  bit_differ;
  reg     [ OUT_W-1:0] expected_value;
  reg     [ OUT_W-1:0] netlist_value;

  // Care masks of this cycle and the previous one, and the qualifier state of each group
  reg     [ OUT_W-1:0] care;
  reg     [ OUT_W-1:0] asserted_fields;
  reg     [ OUT_W-1:0] previous_care;
  reg     [ OUT_W-1:0] previous_out;
  reg     [  IN_W-1:0] previous_in;
  reg     [ OUT_W-1:0] source_out;
  reg     [ OUT_W-1:0] source_care;
  reg     [  IN_W-1:0] source_in;
  reg     [ OUT_W-1:0] qualifier_out;
  reg     [  IN_W-1:0] qualifier_in;
  reg     [ OUT_W-1:0] all_out;
  reg     [  IN_W-1:0] all_in;
  reg     [ OUT_W-1:0] none_out;
  reg     [  IN_W-1:0] none_in;
  reg                  has_or;
  reg                  group_x                 [ 0:GROUPS];
  reg                  changed;
  reg                  cycle_failed;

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
  integer              masked_cycles;
  reg                  seen_reset;

  // Mask every group whose qualifier is known low or itself don't-care, until nothing changes.
  // The care mask only shrinks, so a qualifier found asserted early is tested again once its
  // own bits may have become don't-care.
  task find_care;
    begin
      care = {OUT_W{1'b1}};
      changed = 1'b1;
      for (pass = 0; changed && pass <= GROUPS; pass = pass + 1) begin
        changed = 1'b0;
        for (group = 0; group < GROUPS; group = group + 1) begin
          group_x[group] = 1'b0;
          if ((care & masks.field[group]) != {OUT_W{1'b0}}) begin
            if (masks.previous[group]) begin
              source_out  = previous_out;
              source_care = previous_care;
              source_in   = previous_in;
            end else begin
              source_out  = out_bits;
              source_care = care;
              source_in   = in_bits;
            end
            has_or = (masks.qualifier_out[group] != {OUT_W{1'b0}}) ||
                     (masks.qualifier_in[group] != {IN_W{1'b0}});
            qualifier_out = masks.qualifier_out[group] & source_care;
            qualifier_in = masks.qualifier_in[group];
            all_out = masks.all_out[group];
            all_in = masks.all_in[group];
            none_out = masks.none_out[group];
            none_in = masks.none_in[group];

            // Mask the field when its qualifier is itself don't-care, or known and not asserted
            if ((has_or && qualifier_out == {OUT_W{1'b0}} && qualifier_in == {IN_W{1'b0}}) ||
                ((all_out | none_out) & ~source_care) != {OUT_W{1'b0}}) begin
              care = care & ~masks.field[group];
              changed = 1'b1;
            end else if ((^(source_out & (qualifier_out | all_out | none_out))) === 1'bx ||
                         (^(source_in & (qualifier_in | all_in | none_in))) === 1'bx) begin
              group_x[group] = 1'b1;
            end else if ((has_or && (source_out & qualifier_out) == {OUT_W{1'b0}} &&
                          (source_in & qualifier_in) == {IN_W{1'b0}}) ||
                         (source_out & all_out) != all_out || (source_in & all_in) != all_in ||
                         (source_out & none_out) != {OUT_W{1'b0}} ||
                         (source_in & none_in) != {IN_W{1'b0}}) begin
              care = care & ~masks.field[group];
              changed = 1'b1;
            end
          end
        end
      end

      // Collect the fields whose qualifier is asserted
      asserted_fields = {OUT_W{1'b0}};
      for (group = 0; group < GROUPS; group = group + 1) begin
        if ((care & masks.field[group]) != {OUT_W{1'b0}}) begin
          asserted_fields = asserted_fields | masks.field[group];
        end
      end
    end
  endtask

  // Tally the groups of a compared cycle: masked, or with an unknown qualifier
  task check_groups;
    begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        if ((care & masks.field[group]) == {OUT_W{1'b0}}) begin
          group_masked[group] = group_masked[group] + 1;
        end else if (group_x[group]) begin
          if (group_unknown[group] == 0) begin
            group_first_unknown[group] = cycle;
          end
          group_unknown[group] = group_unknown[group] + 1;
          cycle_failed = 1'b1;
          if (errors < MAX_REPORTS) begin
            $display("gls: cycle %0d, the qualifier of %0s is unknown", cycle, masks.name[group]);
          end
        end
      end
    end
  endtask

  // Tally each output port of a compared cycle over its cared bits, and print the first few
  task check_ports;
    begin
      port_msb = OUT_W - 1;
      for (port = 0; port < PORTS; port = port + 1) begin
        bit_x = 1'b0;
        bit_x_qualified = 1'b0;
        bit_differ = 1'b0;
        bad_bit = -1;
        expected_value = {OUT_W{1'b0}};
        netlist_value = {OUT_W{1'b0}};
        for (bit_index = 0; bit_index < unit.port_width[port]; bit_index = bit_index + 1) begin
          expected_value[bit_index] = trace_out[port_msb-unit.port_width[port]+1+bit_index];
          netlist_value[bit_index]  = out_bits[port_msb-unit.port_width[port]+1+bit_index];
          if (care[port_msb-unit.port_width[port]+1+bit_index] === 1'b1) begin
            if (netlist_value[bit_index] !== 1'b0 && netlist_value[bit_index] !== 1'b1) begin
              port_x_bits[port][bit_index] = 1'b1;
              if (asserted_fields[port_msb-unit.port_width[port]+1+bit_index] === 1'b1) begin
                bit_x_qualified = 1'b1;
              end else begin
                bit_x = 1'b1;
              end
              bad_bit = bit_index;
            end else if (netlist_value[bit_index] !== expected_value[bit_index]) begin
              bit_differ = 1'b1;
              port_differ_bits[port][bit_index] = 1'b1;
              bad_bit = bit_index;
            end
          end
        end
        if (bit_x || bit_x_qualified || bit_differ) begin
          if (port_x[port] == 0 && port_x_qualified[port] == 0 && port_differ[port] == 0) begin
            port_first[port] = cycle;
          end

          // Count unknown and known differences apart, so that an unknown cycle cannot hide a
          // difference
          if (bit_x) begin
            port_x[port] = port_x[port] + 1;
          end
          if (bit_x_qualified) begin
            port_x_qualified[port] = port_x_qualified[port] + 1;
          end
          if (bit_differ) begin
            port_differ[port] = port_differ[port] + 1;
          end
          cycle_failed = 1'b1;
          if (errors < MAX_REPORTS) begin
            $display(
                {"gls: cycle %0d, %0s expected %0h, netlist %0h, highest bad bit %0d", " (%0s)"},
                  cycle, unit.port_name[port], expected_value, netlist_value, bad_bit,
                  bit_differ ? "known bit differs" : bit_x ? "unknown in an unqualified field" : "unknown in a field whose qualifier is asserted");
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
    masked_cycles = 0;
    seen_reset = 1'b0;
    previous_care = {OUT_W{1'b1}};
    previous_out = {OUT_W{1'bx}};
    previous_in = {IN_W{1'bx}};
    for (port = 0; port < PORTS; port = port + 1) begin
      port_x[port] = 0;
      port_x_qualified[port] = 0;
      port_differ[port] = 0;
      port_first[port] = 0;
      port_x_bits[port] = {OUT_W{1'b0}};
      port_differ_bits[port] = {OUT_W{1'b0}};
    end
    for (group = 0; group <= GROUPS; group = group + 1) begin
      group_masked[group] = 0;
      group_unknown[group] = 0;
      group_first_unknown[group] = 0;
    end

    // Check that the masks were made for this port layout
    if (`GLS_MASK_IN_W != IN_W || `GLS_MASK_OUT_W != OUT_W) begin
      $display("gls: FAIL, the don't-care masks are for %0d and %0d bits, the unit has %0d and %0d",
               `GLS_MASK_IN_W, `GLS_MASK_OUT_W, IN_W, OUT_W);
      $finish_and_return(1);
    end
    $display("gls: %0d don't-care field elements from the interface table", GROUPS);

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
      find_care;
      if (seen_reset && rst_n === 1'b1) begin
        compared = compared + 1;
        cycle_failed = 1'b0;
        check_groups;

        // Walk the ports bit by bit only when a cared bit is unknown or differs
        if ((out_bits & care) !== (trace_out & care)) begin
          check_ports;
        end
        if (care !== {OUT_W{1'b1}}) begin
          masked_cycles = masked_cycles + 1;
        end
        if (cycle_failed) begin
          errors = errors + 1;
        end
      end
      if (rst_n !== 1'b1) begin
        seen_reset = 1'b1;
      end
      previous_care = care;
      previous_out  = out_bits;
      previous_in   = in_bits;
      #1 clk = 1'b1;
      #5 clk = 1'b0;
      cycle = cycle + 1;
      if (cycle % 5000 == 0) begin
        $display("gls: %0d cycles, %0d compared, %0d failing", cycle, compared, errors);
      end
    end

    // Summarize by port and by don't-care group
    if (compared == 0) begin
      $display("gls: FAIL, no cycle after reset in %0s", path);
      $finish_and_return(1);
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      if (group_unknown[group] != 0) begin
        $display("gls: the qualifier of %0s is unknown in %0d cycles, first in cycle %0d",
                 masks.name[group], group_unknown[group], group_first_unknown[group]);
      end
    end
    for (group = 0; group < GROUPS; group = group + 1) begin
      $display("gls: %0s masked in %0d of %0d compared cycles", masks.name[group],
               group_masked[group], compared);
    end
    if (errors != 0) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (port_x[port] != 0 || port_x_qualified[port] != 0 || port_differ[port] != 0) begin
          $display({"gls: %0s holds unknown bits in %0d cycles unqualified and %0d cycles",
                    " qualified (bit mask %0h) and differs in %0d cycles (bit mask %0h),",
                    " first in cycle %0d"}, unit.port_name[port], port_x[port],
                     port_x_qualified[port], port_x_bits[port], port_differ[port],
                     port_differ_bits[port], port_first[port]);
        end
      end
      $display(
          "gls: FAIL, %0d of %0d cycles after reset differ, hold unknown bits or an unknown qualifier",
          errors, compared);
      $finish_and_return(1);
    end
    $display({"gls: PASS, %0d cycles, %0d compared after reset, every bit outside a masked field",
              " known and equal, %0d cycles with a field masked"}, cycle, compared, masked_cycles);
    $finish_and_return(0);
  end

endmodule
