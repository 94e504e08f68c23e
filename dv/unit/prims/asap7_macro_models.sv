// Test models of the ASAP7 fakeram and fakeregfile macros

// An idle macro drives random data, so that a wrong bank select in a
// wrapper shows up as a data mismatch.
`define CHJ_FAKERAM_MODEL(NAME, DEPTH, WIDTH) \
module NAME ( \
    input  logic                     clk, \
    input  logic                     ce_in, \
    input  logic                     we_in, \
    input  logic [$clog2(DEPTH)-1:0] addr_in, \
    input  logic [        WIDTH-1:0] wd_in, \
    output logic [        WIDTH-1:0] rd_out \
); \
  logic [WIDTH-1:0] memory[DEPTH]; \
  always_ff @(posedge clk) begin \
    if (ce_in && we_in) begin \
      memory[addr_in] <= wd_in; \
    end \
    if (ce_in && !we_in) begin \
      rd_out <= memory[addr_in]; \
    end else begin \
      rd_out <= WIDTH'({8{$urandom}}); \
    end \
  end \
endmodule

`define CHJ_FAKEREGFILE_MODEL(NAME, DEPTH, WIDTH) \
module NAME ( \
    input  logic                     rclk, \
    input  logic                     wclk, \
    input  logic                     ren_in, \
    input  logic                     wen_in, \
    input  logic [$clog2(DEPTH)-1:0] raddr_in, \
    input  logic [$clog2(DEPTH)-1:0] waddr_in, \
    input  logic [        WIDTH-1:0] wdata_in, \
    input  logic [        WIDTH-1:0] wmask_in, \
    output logic [        WIDTH-1:0] rdata_out \
); \
  logic [WIDTH-1:0] memory[DEPTH]; \
  always_ff @(posedge wclk) begin \
    if (wen_in) begin \
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in); \
    end \
  end \
  always_ff @(posedge rclk) begin \
    if (ren_in) begin \
      rdata_out <= memory[raddr_in]; \
    end else begin \
      rdata_out <= WIDTH'({8{$urandom}}); \
    end \
  end \
endmodule

`CHJ_FAKERAM_MODEL(fakeram7_2048x39, 2048, 39)
`CHJ_FAKERAM_MODEL(fakeram7_256x256, 256, 256)
`CHJ_FAKERAM_MODEL(fakeram7_256x32, 256, 32)
`CHJ_FAKERAM_MODEL(fakeram7_256x34, 256, 34)
`CHJ_FAKERAM_MODEL(fakeram7_128x64, 128, 64)
`CHJ_FAKERAM_MODEL(fakeram7_64x256, 64, 256)
`CHJ_FAKERAM_MODEL(fakeram7_64x21, 64, 21)
`CHJ_FAKERAM_MODEL(fakeram7_64x25, 64, 25)
`CHJ_FAKERAM_MODEL(fakeram7_64x28, 64, 28)
`CHJ_FAKERAM_MODEL(fakeram_256x64, 256, 64)
`CHJ_FAKERAM_MODEL(fakeram_256x128, 256, 128)
`CHJ_FAKERAM_MODEL(fakeram_32x46, 32, 46)
`CHJ_FAKERAM_MODEL(fakeram_512x8, 512, 8)
`CHJ_FAKEREGFILE_MODEL(fakeregfile_64x64, 64, 64)
`CHJ_FAKEREGFILE_MODEL(fakeregfile_128x64, 128, 64)
`CHJ_FAKEREGFILE_MODEL(fakeregfile_32x46, 32, 46)
