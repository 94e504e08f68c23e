// One-read one-write RAM wrapper

module chj_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // Synthesis defines CHJ_ASAP7_MACROS to build large arrays from the ASAP7 fakeregfile
  // macros. Every array in simulation uses the behavioural memory.
`ifdef CHJ_ASAP7_MACROS
  localparam chj_ram_pkg::ram_choice_t CHOICE = chj_ram_pkg::ram_choice(
      chj_ram_pkg::RAM_1R1W, DEPTH, WIDTH
  );
  localparam int SHAPE = int'(CHOICE.shape);
  localparam bit USE_MACROS = CHOICE.use_macros;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  logic [WIDTH-1:0] array_rdata;

  if (DEPTH < 2) begin : g_depth_check
    $error("chj_ram_1r1w needs DEPTH of at least 2");
  end

  if (USE_MACROS) begin : g_macro
`ifdef CHJ_ASAP7_MACROS
    localparam int MACRO_DEPTH = int'(CHOICE.depth);
    localparam int MACRO_WIDTH = int'(CHOICE.width);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int BANK_WIDTH = BANKS > 1 ? ADDR_WIDTH - MACRO_ADDR_WIDTH : 1;
    localparam int ROW_WIDTH = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [      BANK_WIDTH-1:0] read_bank;
    logic [      BANK_WIDTH-1:0] write_bank;
    logic [      BANK_WIDTH-1:0] read_bank_r;
    logic [       ROW_WIDTH-1:0] row_wdata;
    logic [       ROW_WIDTH-1:0] bank_rdata  [BANKS];

    // Split the addresses into bank and row
    if (BANKS > 1) begin : g_banked
      assign macro_raddr = i_raddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_waddr = i_waddr[MACRO_ADDR_WIDTH-1:0];
      assign read_bank   = i_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign write_bank  = i_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_single
      assign macro_raddr = MACRO_ADDR_WIDTH'(i_raddr);
      assign macro_waddr = MACRO_ADDR_WIDTH'(i_waddr);
      assign read_bank   = '0;
      assign write_bank  = '0;
    end

    assign row_wdata = ROW_WIDTH'(i_wdata);

    // Remember the bank of the last read for the output mux
    always_ff @(posedge clk) begin
      if (i_re) begin
        read_bank_r <= read_bank;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic read_enable;
      logic write_enable;

      assign read_enable  = i_re && read_bank == BANK_WIDTH'(b);
      assign write_enable = i_we && write_bank == BANK_WIDTH'(b);

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [MACRO_WIDTH-1:0] slice_wdata;
        logic [MACRO_WIDTH-1:0] slice_rdata;

        assign slice_wdata = row_wdata[s*MACRO_WIDTH+:MACRO_WIDTH];
        assign bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH] = slice_rdata;

        case (SHAPE)
          0: begin : g_fakeregfile_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .wen_in   (write_enable),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ('1),
                .rdata_out(slice_rdata)
            );
          end
          1: begin : g_fakeregfile_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .wen_in   (write_enable),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ('1),
                .rdata_out(slice_rdata)
            );
          end
          2: begin : g_fakeregfile_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (read_enable),
                .wen_in   (write_enable),
                .raddr_in (macro_raddr),
                .waddr_in (macro_waddr),
                .wdata_in (slice_wdata),
                .wmask_in ('1),
                .rdata_out(slice_rdata)
            );
          end
        endcase
      end
    end

    // Select the bank read last cycle and drop the pad bits
    // The pad bits of the last slice are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROW_WIDTH-1:0] selected_row;
    /* verilator lint_on UNUSEDSIGNAL */

    assign selected_row = bank_rdata[read_bank_r];
    assign array_rdata  = selected_row[WIDTH-1:0];
`endif
  end else begin : g_behavioural
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // A read of the address written in the same cycle returns the old data.
    always_ff @(posedge clk) begin
      if (i_we) begin
        memory[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= memory[i_raddr];
      end
    end

    assign array_rdata = rdata_r;
  end

`ifdef SYNTHESIS
  assign o_rdata = array_rdata;
`else
  // Poison the output after a cycle without a read, so that a user who
  // relies on held data fails in simulation.
  localparam int POISON_BYTES = (WIDTH + 7) / 8;
  localparam logic [POISON_BYTES*8-1:0] POISON = {POISON_BYTES{8'hA5}};

  logic read_r;

  always_ff @(posedge clk) begin
    read_r <= i_re;
  end

  assign o_rdata = read_r ? array_rdata : POISON[WIDTH-1:0];
`endif

  // Assertions
  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    a_read_address_in_range :
    assert property (@(posedge clk) !i_re || 32'(i_raddr) < DEPTH);
    a_write_address_in_range :
    assert property (@(posedge clk) !i_we || 32'(i_waddr) < DEPTH);
  end

endmodule
