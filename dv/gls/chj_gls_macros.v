// ASAP7 RAM macro models for gate-level replay

`timescale 1ns / 10ps

// The flow's own macro files cannot stand in here. Some shapes are empty stubs, and the others
// OR the write data into the old word, so these models replace them in the replay.
//
// A model takes its inputs as they stood SAMPLE_DELAY before the clock edge. The netlist flops
// have no delay, so inputs read at the edge itself could already hold the next cycle's values.
// A read returns the addressed word after the edge. Every cycle without a read leaves X on the
// data output, because the RAM wrappers treat the output of such a cycle as undefined. The array
// starts unknown, and an unknown enable or address corrupts what it could have written.

// Single-port array behind the fakeram shells
module chj_gls_ram_1p #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ADDR_WIDTH = 6
) (
    input  wire                  clk,
    input  wire                  ce_in,
    input  wire                  we_in,
    input  wire [ADDR_WIDTH-1:0] addr_in,
    input  wire [     WIDTH-1:0] wd_in,
    output reg  [     WIDTH-1:0] rd_out
);

  localparam SAMPLE_DELAY = 1;

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  integer row;
  integer warnings;

  wire #SAMPLE_DELAY ce_sampled = ce_in;
  wire #SAMPLE_DELAY we_sampled = we_in;
  wire [ADDR_WIDTH-1:0] #SAMPLE_DELAY addr_sampled = addr_in;
  wire [WIDTH-1:0] #SAMPLE_DELAY wd_sampled = wd_in;

  initial begin
    rd_out   = {WIDTH{1'bx}};
    warnings = 0;
  end

  always @(posedge clk) begin
    rd_out <= {WIDTH{1'bx}};

    // Read, write, or corrupt every row that an unknown control could have written
    if (ce_sampled === 1'b1 && we_sampled === 1'b0) begin
      if (^addr_sampled !== 1'bx && addr_sampled < DEPTH) begin
        rd_out <= memory[addr_sampled];
      end
    end else if (ce_sampled === 1'b1 && we_sampled === 1'b1 && ^addr_sampled !== 1'bx) begin
      if (addr_sampled < DEPTH) begin
        memory[addr_sampled] <= wd_sampled;
      end
    end else if (ce_sampled !== 1'b0 && we_sampled !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        memory[row] <= {WIDTH{1'bx}};
      end
      if (warnings < 3) begin
        warnings = warnings + 1;
        $display("gls: %m at %0t, ce_in %b, we_in %b, addr_in %h, array corrupted", $time,
                 ce_sampled, we_sampled, addr_sampled);
      end
    end
  end

endmodule

// One-read one-write array behind the fakeregfile shells
// A read of the row written at the same edge returns the old word.
module chj_gls_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDR_WIDTH = 6
) (
    input  wire                  rclk,
    input  wire                  wclk,
    input  wire                  ren_in,
    input  wire                  wen_in,
    input  wire [ADDR_WIDTH-1:0] raddr_in,
    input  wire [ADDR_WIDTH-1:0] waddr_in,
    input  wire [     WIDTH-1:0] wdata_in,
    input  wire [     WIDTH-1:0] wmask_in,
    output reg  [     WIDTH-1:0] rdata_out
);

  localparam SAMPLE_DELAY = 1;

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  integer row;
  integer warnings;

  wire #SAMPLE_DELAY ren_sampled = ren_in;
  wire #SAMPLE_DELAY wen_sampled = wen_in;
  wire [ADDR_WIDTH-1:0] #SAMPLE_DELAY raddr_sampled = raddr_in;
  wire [ADDR_WIDTH-1:0] #SAMPLE_DELAY waddr_sampled = waddr_in;
  wire [WIDTH-1:0] #SAMPLE_DELAY wdata_sampled = wdata_in;
  wire [WIDTH-1:0] #SAMPLE_DELAY wmask_sampled = wmask_in;

  initial begin
    rdata_out = {WIDTH{1'bx}};
    warnings  = 0;
  end

  // Read port
  always @(posedge rclk) begin
    rdata_out <= {WIDTH{1'bx}};
    if (ren_sampled === 1'b1 && ^raddr_sampled !== 1'bx && raddr_sampled < DEPTH) begin
      rdata_out <= memory[raddr_sampled];
    end
  end

  // Write port, masked per bit, or corrupt every row that an unknown control could have written
  always @(posedge wclk) begin
    if (wen_sampled === 1'b1 && ^waddr_sampled !== 1'bx) begin
      if (waddr_sampled < DEPTH) begin
        memory[waddr_sampled] <= (wdata_sampled & wmask_sampled)
            | (memory[waddr_sampled] & ~wmask_sampled);
      end
    end else if (wen_sampled !== 1'b0) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        memory[row] <= {WIDTH{1'bx}};
      end
      if (warnings < 3) begin
        warnings = warnings + 1;
        $display("gls: %m at %0t, wen_in %b, waddr_in %h, array corrupted", $time, wen_sampled,
                 waddr_sampled);
      end
    end
  end

endmodule

// Shells with the pin names of the macro libraries
`define CHJ_GLS_FAKERAM(MACRO, ROWS, BITS, ADDRESS_BITS) \
module MACRO ( \
    input  wire                  clk, \
    input  wire                  ce_in, \
    input  wire                  we_in, \
    input  wire [ADDRESS_BITS-1:0] addr_in, \
    input  wire [        BITS-1:0] wd_in, \
    output wire [        BITS-1:0] rd_out \
); \
  chj_gls_ram_1p #( \
      .DEPTH(ROWS), \
      .WIDTH(BITS), \
      .ADDR_WIDTH(ADDRESS_BITS) \
  ) u_array ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define CHJ_GLS_FAKEREGFILE(MACRO, ROWS, BITS, ADDRESS_BITS) \
module MACRO ( \
    input  wire                  rclk, \
    input  wire                  wclk, \
    input  wire                  ren_in, \
    input  wire                  wen_in, \
    input  wire [ADDRESS_BITS-1:0] raddr_in, \
    input  wire [ADDRESS_BITS-1:0] waddr_in, \
    input  wire [        BITS-1:0] wdata_in, \
    input  wire [        BITS-1:0] wmask_in, \
    output wire [        BITS-1:0] rdata_out \
); \
  chj_gls_ram_1r1w #( \
      .DEPTH(ROWS), \
      .WIDTH(BITS), \
      .ADDR_WIDTH(ADDRESS_BITS) \
  ) u_array ( \
      .rclk     (rclk), \
      .wclk     (wclk), \
      .ren_in   (ren_in), \
      .wen_in   (wen_in), \
      .raddr_in (raddr_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`CHJ_GLS_FAKERAM(fakeram7_2048x39, 2048, 39, 11)
`CHJ_GLS_FAKERAM(fakeram7_256x256, 256, 256, 8)
`CHJ_GLS_FAKERAM(fakeram7_256x32, 256, 32, 8)
`CHJ_GLS_FAKERAM(fakeram7_256x34, 256, 34, 8)
`CHJ_GLS_FAKERAM(fakeram7_128x64, 128, 64, 7)
`CHJ_GLS_FAKERAM(fakeram7_64x256, 64, 256, 6)
`CHJ_GLS_FAKERAM(fakeram7_64x21, 64, 21, 6)
`CHJ_GLS_FAKERAM(fakeram7_64x25, 64, 25, 6)
`CHJ_GLS_FAKERAM(fakeram7_64x28, 64, 28, 6)
`CHJ_GLS_FAKERAM(fakeram_256x64, 256, 64, 8)
`CHJ_GLS_FAKERAM(fakeram_256x128, 256, 128, 8)
`CHJ_GLS_FAKERAM(fakeram_32x46, 32, 46, 5)
`CHJ_GLS_FAKERAM(fakeram_512x8, 512, 8, 9)
`CHJ_GLS_FAKEREGFILE(fakeregfile_64x64, 64, 64, 6)
`CHJ_GLS_FAKEREGFILE(fakeregfile_128x64, 128, 64, 7)
`CHJ_GLS_FAKEREGFILE(fakeregfile_32x46, 32, 46, 5)
