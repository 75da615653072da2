// nh_axi4_slice: AXI4 register slice, one nh_skid_buf per channel. The
// subordinate side (s_axi_*) faces the internal manager, the manager side
// (m_axi_*) faces the interconnect. Every output of either side comes from a
// flop (the skid buffers' output registers and their ready registers), and
// every input enters a skid buffer's registers before it reaches the other
// side: no combinational path crosses the slice in either direction.
// Latency: one cycle per channel (AW, W, AR forward; B, R backward), so a
// read or write round trip takes two cycles more. Throughput: one transfer
// per cycle on every channel. Handshakes: AXI4 valid/ready on both sides;
// transfer order within each channel is kept (the slice never reorders or
// merges), so AXI ordering rules hold unchanged. ar_stall counts AR stall
// cycles of the manager side for the performance counters.
// Reset: every ready output (AWREADY, WREADY, ARREADY to the DMA; BREADY,
// RREADY to the interconnect) is low while rst is asserted and in the cycle
// after it, so no transfer is taken while the slice is in reset.
`include "nh_defs.vh"

module nh_axi4_slice #(
    parameter integer ADDR_W = 40,
    parameter integer DATA_W = 256,
    parameter integer ID_W   = 5
) (
    // Clock and reset
    input  wire                clk,
    input  wire                rst,
    // Subordinate side, write address (from the internal manager)
    input  wire [    ID_W-1:0] s_axi_awid,
    input  wire [  ADDR_W-1:0] s_axi_awaddr,
    input  wire [         7:0] s_axi_awlen,
    input  wire [         2:0] s_axi_awsize,
    input  wire [         1:0] s_axi_awburst,
    input  wire                s_axi_awlock,
    input  wire [         3:0] s_axi_awcache,
    input  wire [         2:0] s_axi_awprot,
    input  wire [         3:0] s_axi_awqos,
    input  wire                s_axi_awvalid,
    output wire                s_axi_awready,
    // Subordinate side, write data
    input  wire [  DATA_W-1:0] s_axi_wdata,
    input  wire [DATA_W/8-1:0] s_axi_wstrb,
    input  wire                s_axi_wlast,
    input  wire                s_axi_wvalid,
    output wire                s_axi_wready,
    // Subordinate side, write response
    output wire [    ID_W-1:0] s_axi_bid,
    output wire [         1:0] s_axi_bresp,
    output wire                s_axi_bvalid,
    input  wire                s_axi_bready,
    // Subordinate side, read address
    input  wire [    ID_W-1:0] s_axi_arid,
    input  wire [  ADDR_W-1:0] s_axi_araddr,
    input  wire [         7:0] s_axi_arlen,
    input  wire [         2:0] s_axi_arsize,
    input  wire [         1:0] s_axi_arburst,
    input  wire                s_axi_arlock,
    input  wire [         3:0] s_axi_arcache,
    input  wire [         2:0] s_axi_arprot,
    input  wire [         3:0] s_axi_arqos,
    input  wire                s_axi_arvalid,
    output wire                s_axi_arready,
    // Subordinate side, read data
    output wire [    ID_W-1:0] s_axi_rid,
    output wire [  DATA_W-1:0] s_axi_rdata,
    output wire [         1:0] s_axi_rresp,
    output wire                s_axi_rlast,
    output wire                s_axi_rvalid,
    input  wire                s_axi_rready,
    // Manager side, write address (to the interconnect)
    output wire [    ID_W-1:0] m_axi_awid,
    output wire [  ADDR_W-1:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire                m_axi_awlock,
    output wire [         3:0] m_axi_awcache,
    output wire [         2:0] m_axi_awprot,
    output wire [         3:0] m_axi_awqos,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    // Manager side, write data
    output wire [  DATA_W-1:0] m_axi_wdata,
    output wire [DATA_W/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    // Manager side, write response
    input  wire [    ID_W-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    // Manager side, read address
    output wire [    ID_W-1:0] m_axi_arid,
    output wire [  ADDR_W-1:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire                m_axi_arlock,
    output wire [         3:0] m_axi_arcache,
    output wire [         2:0] m_axi_arprot,
    output wire [         3:0] m_axi_arqos,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    // Manager side, read data
    input  wire [    ID_W-1:0] m_axi_rid,
    input  wire [  DATA_W-1:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready,
    // Performance pulse: a cycle with m_axi_arvalid high and m_axi_arready
    // low at the manager side, registered (one cycle later)
    output wire                ar_stall
);

  // Address channel payload: id, address, len, size, burst, lock, cache,
  // prot, qos.
  localparam integer AX_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  localparam integer W_W = DATA_W + DATA_W / 8 + 1;
  localparam integer B_W = ID_W + 2;
  localparam integer R_W = ID_W + DATA_W + 2 + 1;

  generate
    if (ADDR_W < 12 || DATA_W < 32 || (DATA_W & (DATA_W - 1)) != 0 || ID_W < 1) begin : g_check
      $fatal(1, "nh_axi4_slice: ADDR_W >= 12, DATA_W a power of two >= 32, ID_W >= 1");
    end
  endgenerate

  nh_skid_buf #(
      .W(AX_W)
  ) u_aw (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axi_awvalid),
      .s_ready(s_axi_awready),
      .s_data ({
        s_axi_awid,
        s_axi_awaddr,
        s_axi_awlen,
        s_axi_awsize,
        s_axi_awburst,
        s_axi_awlock,
        s_axi_awcache,
        s_axi_awprot,
        s_axi_awqos
      }),
      .m_valid(m_axi_awvalid),
      .m_ready(m_axi_awready),
      .m_data ({
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awqos
      })
  );

  nh_skid_buf #(
      .W(W_W)
  ) u_w (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axi_wvalid),
      .s_ready(s_axi_wready),
      .s_data ({s_axi_wdata, s_axi_wstrb, s_axi_wlast}),
      .m_valid(m_axi_wvalid),
      .m_ready(m_axi_wready),
      .m_data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  nh_skid_buf #(
      .W(B_W)
  ) u_b (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_bvalid),
      .s_ready(m_axi_bready),
      .s_data ({m_axi_bid, m_axi_bresp}),
      .m_valid(s_axi_bvalid),
      .m_ready(s_axi_bready),
      .m_data ({s_axi_bid, s_axi_bresp})
  );

  nh_skid_buf #(
      .W(AX_W)
  ) u_ar (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_axi_arvalid),
      .s_ready(s_axi_arready),
      .s_data ({
        s_axi_arid,
        s_axi_araddr,
        s_axi_arlen,
        s_axi_arsize,
        s_axi_arburst,
        s_axi_arlock,
        s_axi_arcache,
        s_axi_arprot,
        s_axi_arqos
      }),
      .m_valid(m_axi_arvalid),
      .m_ready(m_axi_arready),
      .m_data ({
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot,
        m_axi_arqos
      })
  );

  nh_skid_buf #(
      .W(R_W)
  ) u_r (
      .clk    (clk),
      .rst    (rst),
      .s_valid(m_axi_rvalid),
      .s_ready(m_axi_rready),
      .s_data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .m_valid(s_axi_rvalid),
      .m_ready(s_axi_rready),
      .m_data ({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast})
  );

  // AR stall cycles are counted where the interconnect sees them: the
  // DMA's own AR port rarely stalls, because the slice takes its request.
  reg ar_stall_reg;

  always @(posedge clk) begin
    if (rst) begin
      ar_stall_reg <= 1'b0;
    end else begin
      ar_stall_reg <= m_axi_arvalid & ~m_axi_arready;
    end
  end

  assign ar_stall = ar_stall_reg;

endmodule
