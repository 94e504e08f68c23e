// Gate-level replay of the isolation and mode control unit

`timescale 1ns / 10ps

module tb_gls_iso_ctrl;

  localparam IN_W = 214;
  localparam OUT_W = 357;
  localparam MAX_REPORTS = 10;

  reg              clk;
  reg  [ IN_W-1:0] in_bits;
  reg  [ IN_W-1:0] trace_in;
  reg  [OUT_W-1:0] trace_out;
  wire [OUT_W-1:0] out_bits;

  // Split the recorded inputs in port order
  wire             rst_n;
  wire [      9:0] i_ctrl;
  wire             i_mode_write;
  wire             i_flush_valid;
  wire [      8:0] i_flush_sel;
  wire [     15:0] i_flush_asid;
  wire [     84:0] i_ex_redirect;
  wire [     74:0] i_redirect_ex;
  wire             i_ftq_empty;
  wire [      3:0] i_pipe_inflight;
  wire             i_train_idle;
  wire             i_pcl_idle;
  wire             i_fetch_stage_empty;
  wire [      7:0] i_grant;

  assign {rst_n, i_ctrl, i_mode_write, i_flush_valid, i_flush_sel, i_flush_asid, i_ex_redirect,
          i_redirect_ex, i_ftq_empty, i_pipe_inflight, i_train_idle, i_pcl_idle,
          i_fetch_stage_empty, i_grant} = in_bits;

  // Join the netlist outputs in port order
  wire [  1:0] o_mode;
  wire [ 26:0] o_walk;
  wire [  1:0] o_pred_enable;
  wire [  1:0] o_walk_charge;
  wire [  1:0] o_walk_request;
  wire [  1:0] o_walk_hold;
  wire [  1:0] o_queue_clear;
  wire [ 19:0] o_flop_clear;
  wire         o_cycle_tid;
  wire [ 11:0] o_thread_ctx;
  wire [255:0] o_asid_map;
  wire [ 15:0] o_epoch;
  wire [  2:0] o_ex_redirect_cid;
  wire         o_ex_ctx_change;
  wire [  8:0] o_status;

  assign out_bits = {o_mode, o_walk, o_pred_enable, o_walk_charge, o_walk_request, o_walk_hold,
                     o_queue_clear, o_flop_clear, o_cycle_tid, o_thread_ctx, o_asid_map, o_epoch,
                     o_ex_redirect_cid, o_ex_ctx_change, o_status};

  chj_iso_ctrl dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .i_ctrl             (i_ctrl),
      .i_mode_write       (i_mode_write),
      .i_flush_valid      (i_flush_valid),
      .i_flush_sel        (i_flush_sel),
      .i_flush_asid       (i_flush_asid),
      .i_ex_redirect      (i_ex_redirect),
      .i_redirect_ex      (i_redirect_ex),
      .i_ftq_empty        (i_ftq_empty),
      .i_pipe_inflight    (i_pipe_inflight),
      .i_train_idle       (i_train_idle),
      .i_pcl_idle         (i_pcl_idle),
      .i_fetch_stage_empty(i_fetch_stage_empty),
      .i_grant            (i_grant),
      .o_mode             (o_mode),
      .o_walk             (o_walk),
      .o_pred_enable      (o_pred_enable),
      .o_walk_charge      (o_walk_charge),
      .o_walk_request     (o_walk_request),
      .o_walk_hold        (o_walk_hold),
      .o_queue_clear      (o_queue_clear),
      .o_flop_clear       (o_flop_clear),
      .o_cycle_tid        (o_cycle_tid),
      .o_thread_ctx       (o_thread_ctx),
      .o_asid_map         (o_asid_map),
      .o_epoch            (o_epoch),
      .o_ex_redirect_cid  (o_ex_redirect_cid),
      .o_ex_ctx_change    (o_ex_ctx_change),
      .o_status           (o_status)
  );

  // Output ports from the most significant end of out_bits
  localparam PORTS = 15;
  reg     [8*20-1:0] port_name    [0:PORTS-1];
  integer            port_width   [0:PORTS-1];
  integer            port_x       [0:PORTS-1];
  integer            port_differ  [0:PORTS-1];
  integer            port;
  integer            port_msb;
  integer            bit_index;
  reg                bit_x;
  reg                bit_differ;

  initial begin
    port_name[0] = "o_mode";
    port_width[0] = 2;
    port_name[1] = "o_walk";
    port_width[1] = 27;
    port_name[2] = "o_pred_enable";
    port_width[2] = 2;
    port_name[3] = "o_walk_charge";
    port_width[3] = 2;
    port_name[4] = "o_walk_request";
    port_width[4] = 2;
    port_name[5] = "o_walk_hold";
    port_width[5] = 2;
    port_name[6] = "o_queue_clear";
    port_width[6] = 2;
    port_name[7] = "o_flop_clear";
    port_width[7] = 20;
    port_name[8] = "o_cycle_tid";
    port_width[8] = 1;
    port_name[9] = "o_thread_ctx";
    port_width[9] = 12;
    port_name[10] = "o_asid_map";
    port_width[10] = 256;
    port_name[11] = "o_epoch";
    port_width[11] = 16;
    port_name[12] = "o_ex_redirect_cid";
    port_width[12] = 3;
    port_name[13] = "o_ex_ctx_change";
    port_width[13] = 1;
    port_name[14] = "o_status";
    port_width[14] = 9;
    for (port = 0; port < PORTS; port = port + 1) begin
      port_x[port] = 0;
      port_differ[port] = 0;
    end
  end

  // Count the cycles in which each output port holds X or differs
  task tally_ports;
    begin
      port_msb = OUT_W - 1;
      for (port = 0; port < PORTS; port = port + 1) begin
        bit_x = 1'b0;
        bit_differ = 1'b0;
        for (bit_index = port_msb; bit_index > port_msb - port_width[port];
             bit_index = bit_index - 1) begin
          if (out_bits[bit_index] !== 1'b0 && out_bits[bit_index] !== 1'b1) begin
            bit_x = 1'b1;
          end else if (out_bits[bit_index] !== trace_out[bit_index]) begin
            bit_differ = 1'b1;
          end
        end
        if (bit_x) begin
          port_x[port] = port_x[port] + 1;
        end
        if (bit_differ) begin
          port_differ[port] = port_differ[port] + 1;
        end
        port_msb = port_msb - port_width[port];
      end
    end
  endtask

  reg [8*256-1:0] path;
  reg [8*256-1:0] line;
  reg [8*64-1:0] unit;
  integer file;
  integer code;
  integer trace_in_w;
  integer trace_out_w;
  integer cycle;
  integer compared;
  integer errors;
  reg seen_reset;

  // Report the first differing or unknown bits of a cycle
  task report_cycle;
    begin
      errors = errors + 1;
      tally_ports;
      if (errors <= MAX_REPORTS) begin
        $display("gls: cycle %0d, expected %h", cycle, trace_out);
        $display("gls: cycle %0d, netlist  %h", cycle, out_bits);
        for (bit_index = OUT_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
          if (out_bits[bit_index] !== trace_out[bit_index]) begin
            $display("gls: cycle %0d, first bad output bit %0d: expected %b, netlist %b", cycle,
                     bit_index, trace_out[bit_index], out_bits[bit_index]);
            bit_index = -1;
          end
        end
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
    code = $sscanf(line, "# %s %d %d", unit, trace_in_w, trace_out_w);
    if (code != 3 || unit != "chj_iso_ctrl" || trace_in_w != IN_W || trace_out_w != OUT_W) begin
      $display("gls: FAIL, trace header '%0s' does not match chj_iso_ctrl %0d %0d", line, IN_W,
               OUT_W);
      $finish_and_return(1);
    end
    $display("gls: replaying %0s on the chj_iso_ctrl netlist", path);

    // Apply each cycle's inputs, compare the outputs before the edge, then clock
    while (!$feof(file)) begin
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
          report_cycle;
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

    if (compared == 0) begin
      $display("gls: FAIL, no cycle after reset in %0s", path);
      $finish_and_return(1);
    end
    if (errors != 0) begin
      for (port = 0; port < PORTS; port = port + 1) begin
        if (port_x[port] != 0 || port_differ[port] != 0) begin
          $display("gls: %0s holds X in %0d cycles and differs in %0d cycles", port_name[port],
                   port_x[port], port_differ[port]);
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
