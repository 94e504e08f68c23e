// Main BTB unit testbench top

module tb_btb
  import chj_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup
    input logic             i_req_valid,
    input logic             i_req_tid,
    input logic [CTX_W-1:0] i_req_ctx,
    input logic [ PC_W-1:0] i_req_pc,
    input logic [      1:0] i_req_mode,

    // Row write
    input logic [            BTB_WAYS-1:0] i_wr_we,
    input logic [           BTB_SET_W-1:0] i_wr_set,
    input logic [BTB_WAYS*BTB_ENTRY_W-1:0] i_wr_data,

    // Response and struct widths for the C++ side
    output logic [$bits(btb_resp_t)-1:0] o_resp,
    output logic [                 15:0] o_width_entry,
    output logic [                 15:0] o_width_resp
);

  pred_req_t req;
  btb_wr_t   wr;
  walk_t     walk;
  btb_resp_t resp;

  // Pack the ports into the unit's structs
  always_comb begin
    req       = '0;
    req.valid = i_req_valid;
    req.tid   = i_req_tid;
    req.ctx   = ctx_t'(i_req_ctx);
    req.pc    = i_req_pc;
    req.mode  = mode_e'(i_req_mode);
  end

  assign wr.way_we = i_wr_we;
  assign wr.set    = i_wr_set;
  assign wr.data   = i_wr_data;
  assign walk      = '0;

  chj_btb u_btb (
      .clk   (clk),
      .rst_n (rst_n),
      .i_req (req),
      .o_resp(resp),
      .i_wr  (wr),
      .i_walk(walk)
  );

  assign o_resp        = resp;
  assign o_width_entry = 16'($bits(btb_entry_t));
  assign o_width_resp  = 16'($bits(btb_resp_t));

endmodule
