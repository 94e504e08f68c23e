// Single-port RAM wrapper

module chj_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);

  // Synthesis defines CHJ_ASAP7_MACROS to build large arrays from the ASAP7 fakeram
  // macros. Every array in simulation uses the behavioural memory.
`ifdef CHJ_ASAP7_MACROS
  localparam chj_ram_pkg::ram_choice_t CHOICE = chj_ram_pkg::ram_choice(
      chj_ram_pkg::RAM_1P, DEPTH, WIDTH
  );
  localparam int SHAPE = int'(CHOICE.shape);
  localparam bit USE_MACROS = CHOICE.use_macros;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  logic             read;
  logic [WIDTH-1:0] array_rdata;

  assign read = i_en && !i_we;

  if (DEPTH < 2) begin : g_depth_check
    $error("chj_ram_1p needs DEPTH of at least 2");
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

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [      BANK_WIDTH-1:0] bank;
    logic [      BANK_WIDTH-1:0] bank_r;
    logic [       ROW_WIDTH-1:0] row_wdata;
    logic [       ROW_WIDTH-1:0] bank_rdata [BANKS];

    // Split the address into bank and row
    if (BANKS > 1) begin : g_banked
      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
      assign bank = i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
    end else begin : g_single
      assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
      assign bank = '0;
    end

    assign row_wdata = ROW_WIDTH'(i_wdata);

    // Remember the bank of the last read for the output mux
    always_ff @(posedge clk) begin
      if (read) begin
        bank_r <= bank;
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_enable;

      assign bank_enable = i_en && bank == BANK_WIDTH'(b);

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [MACRO_WIDTH-1:0] slice_wdata;
        logic [MACRO_WIDTH-1:0] slice_rdata;

        assign slice_wdata = row_wdata[s*MACRO_WIDTH+:MACRO_WIDTH];
        assign bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH] = slice_rdata;

        case (SHAPE)
          0: begin : g_fakeram7_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          1: begin : g_fakeram7_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          2: begin : g_fakeram7_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          3: begin : g_fakeram7_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          4: begin : g_fakeram7_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          5: begin : g_fakeram7_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          6: begin : g_fakeram7_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          7: begin : g_fakeram7_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          8: begin : g_fakeram7_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          9: begin : g_fakeram_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          10: begin : g_fakeram_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          11: begin : g_fakeram_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
            );
          end
          12: begin : g_fakeram_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (bank_enable),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (slice_wdata),
                .rd_out (slice_rdata)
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

    assign selected_row = bank_rdata[bank_r];
    assign array_rdata  = selected_row[WIDTH-1:0];
`endif
  end else begin : g_behavioural
    logic [WIDTH-1:0] memory  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge clk) begin
      if (i_en && i_we) begin
        memory[i_addr] <= i_wdata;
      end
      if (read) begin
        rdata_r <= memory[i_addr];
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
    read_r <= read;
  end

  assign o_rdata = read_r ? array_rdata : POISON[WIDTH-1:0];
`endif

  // Assertions
  if (DEPTH != 2 ** ADDR_WIDTH) begin : g_range_check
    a_address_in_range :
    assert property (@(posedge clk) !i_en || 32'(i_addr) < DEPTH);
  end

endmodule
