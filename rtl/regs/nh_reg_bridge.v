// nh_reg_bridge: register access bridge from the clk_reg domain to the core
// domain through nh_cdc_req_ack. The request (write flag, address, data,
// strobes) is held by the crossing cell until the response returns, and the
// response (read data, error) crosses back the same way.
// Latency: reg_req_valid three clk edges after the toggle flips (about
// three core cycles after the clk_reg edge that accepts the request); the
// response pulse on s_rsp_valid three clk_reg edges after reg_rsp_valid.
// Handshakes: s_req_valid/s_req_ready (clk_reg); reg_req_valid and
// reg_rsp_valid are core-domain pulses, one response per request;
// s_rsp_valid is a clk_reg pulse. One access in flight.
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_reg_bridge (
    // Register clock domain
    input  wire                      clk_reg,
    input  wire                      rst_reg,
    input  wire                      s_req_valid,
    output wire                      s_req_ready,
    input  wire                      s_req_write,
    input  wire [`NH_REG_ADDR_W-1:0] s_req_addr,
    input  wire [              31:0] s_req_wdata,
    input  wire [               3:0] s_req_wstrb,
    output wire                      s_rsp_valid,
    output wire [              31:0] s_rsp_rdata,
    output wire                      s_rsp_err,
    // Core clock domain
    input  wire                      clk,
    input  wire                      rst,
    output wire                      reg_req_valid,
    output wire                      reg_req_write,
    output wire [`NH_REG_ADDR_W-1:0] reg_req_addr,
    output wire [              31:0] reg_req_wdata,
    output wire [               3:0] reg_req_wstrb,
    input  wire                      reg_rsp_valid,
    input  wire [              31:0] reg_rsp_rdata,
    input  wire                      reg_rsp_err
);

  // Request word: {write, addr, wdata, wstrb}; response word: {err, rdata}.
  localparam integer REQ_W = 1 + `NH_REG_ADDR_W + 32 + 4;
  localparam integer RSP_W = 1 + 32;

  wire [REQ_W-1:0] s_req_word;
  wire [REQ_W-1:0] d_req_word;
  wire [RSP_W-1:0] s_rsp_word;
  wire [RSP_W-1:0] d_rsp_word;

  assign s_req_word = {s_req_write, s_req_addr, s_req_wdata, s_req_wstrb};
  assign d_rsp_word = {reg_rsp_err, reg_rsp_rdata};

  nh_cdc_req_ack #(
      .W    (REQ_W),
      .ACK_W(RSP_W)
  ) u_cdc (
      .s_clk     (clk_reg),
      .s_rst     (rst_reg),
      .s_valid   (s_req_valid),
      .s_ready   (s_req_ready),
      .s_data    (s_req_word),
      .s_ack     (s_rsp_valid),
      .s_ack_data(s_rsp_word),
      .d_clk     (clk),
      .d_rst     (rst),
      .d_valid   (reg_req_valid),
      .d_data    (d_req_word),
      .d_ack     (reg_rsp_valid),
      .d_ack_data(d_rsp_word)
  );

  assign {reg_req_write, reg_req_addr, reg_req_wdata, reg_req_wstrb} = d_req_word;
  assign {s_rsp_err, s_rsp_rdata} = s_rsp_word;

endmodule
