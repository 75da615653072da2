// nh_axil_slice: AXI4-Lite register slice, one nh_skid_buf per channel
// (32-bit data). The subordinate side (s_axil_*) faces the external
// manager, the manager side (m_axil_*) faces the register port's
// subordinate logic. Every output of either side comes from a flop, and
// every input enters a skid buffer's registers before it reaches the other
// side.
// Latency: one cycle per channel (AW, W, AR forward; B, R backward).
// Throughput: one transfer per cycle on every channel. Handshakes: AXI4-Lite
// valid/ready on both sides; order within each channel is kept.
// Reset: every ready output (AWREADY, WREADY, ARREADY to the external
// manager; BREADY, RREADY to the register port) is low while rst is asserted
// and in the cycle after it, so no access is taken while the slice is in
// reset.
`include "nh_defs.vh"

module nh_axil_slice #(
    parameter integer ADDR_W = 12
) (
    // Clock and reset (the register clock domain)
    input  wire              clk,
    input  wire              rst,
    // Subordinate side, write address (from the external manager)
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire [       2:0] s_axil_awprot,
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    // Subordinate side, write data
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    // Subordinate side, write response
    output wire [       1:0] s_axil_bresp,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    // Subordinate side, read address
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire [       2:0] s_axil_arprot,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    // Subordinate side, read data
    output wire [      31:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,
    // Manager side, write address (to the register port)
    output wire [ADDR_W-1:0] m_axil_awaddr,
    output wire [       2:0] m_axil_awprot,
    output wire              m_axil_awvalid,
    input  wire              m_axil_awready,
    // Manager side, write data
    output wire [      31:0] m_axil_wdata,
    output wire [       3:0] m_axil_wstrb,
    output wire              m_axil_wvalid,
    input  wire              m_axil_wready,
    // Manager side, write response
    input  wire [       1:0] m_axil_bresp,
    input  wire              m_axil_bvalid,
    output wire              m_axil_bready,
    // Manager side, read address
    output wire [ADDR_W-1:0] m_axil_araddr,
    output wire [       2:0] m_axil_arprot,
    output wire              m_axil_arvalid,
    input  wire              m_axil_arready,
    // Manager side, read data
    input  wire [      31:0] m_axil_rdata,
    input  wire [       1:0] m_axil_rresp,
    input  wire              m_axil_rvalid,
    output wire              m_axil_rready
);

  localparam integer AX_W = ADDR_W + 3;
  localparam integer W_W = 32 + 4;
  localparam integer B_W = 2;
  localparam integer R_W = 32 + 2;

  generate
    if (ADDR_W < 2) begin : g_check
      $fatal(1, "nh_axil_slice: ADDR_W must be at least 2");
    end
  endgenerate

  nh_skid_buf #(
      .W(AX_W)
  ) u_aw (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axil_awvalid),
      .s_ready(s_axil_awready),
      .s_data ({s_axil_awaddr, s_axil_awprot}),
      .m_valid(m_axil_awvalid),
      .m_ready(m_axil_awready),
      .m_data ({m_axil_awaddr, m_axil_awprot})
  );

  nh_skid_buf #(
      .W(W_W)
  ) u_w (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axil_wvalid),
      .s_ready(s_axil_wready),
      .s_data ({s_axil_wdata, s_axil_wstrb}),
      .m_valid(m_axil_wvalid),
      .m_ready(m_axil_wready),
      .m_data ({m_axil_wdata, m_axil_wstrb})
  );

  nh_skid_buf #(
      .W(B_W)
  ) u_b (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axil_bvalid),
      .s_ready(m_axil_bready),
      .s_data (m_axil_bresp),
      .m_valid(s_axil_bvalid),
      .m_ready(s_axil_bready),
      .m_data (s_axil_bresp)
  );

  nh_skid_buf #(
      .W(AX_W)
  ) u_ar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axil_arvalid),
      .s_ready(s_axil_arready),
      .s_data ({s_axil_araddr, s_axil_arprot}),
      .m_valid(m_axil_arvalid),
      .m_ready(m_axil_arready),
      .m_data ({m_axil_araddr, m_axil_arprot})
  );

  nh_skid_buf #(
      .W(R_W)
  ) u_r (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axil_rvalid),
      .s_ready(m_axil_rready),
      .s_data ({m_axil_rdata, m_axil_rresp}),
      .m_valid(s_axil_rvalid),
      .m_ready(s_axil_rready),
      .m_data ({s_axil_rdata, s_axil_rresp})
  );

endmodule
