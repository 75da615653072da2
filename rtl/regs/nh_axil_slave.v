// nh_axil_slave: AXI4-Lite subordinate of the register port (clk_reg
// domain, 32-bit data, NH_REG_ADDR_W-bit byte addresses), one access at a
// time: AW and W in either order then one B, or AR then one R.
// Each of AW, W and AR has a one-entry holding register. While no access is
// open, the offer register selects whether AW/W or AR is ready; it moves to
// the other kind when only that kind is waiting, and after each access to
// the other kind if it is waiting, so reads and writes alternate. Every
// ready is a function of registers only, never of a valid in the same cycle.
// A write is launched on m_req when both AW and W are held, a read when AR
// is held (valid and payload from registers); m_rsp_valid is a pulse with
// read data and error flag. The B or R handshake closes the access.
// Latency: the request leaves one clk_reg edge after the last of AW/W (or
// AR) is accepted; B or R is valid one edge after m_rsp_valid. An error
// answers SLVERR with read data zero.
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_axil_slave (
    // Register clock and its synchronous reset
    input  wire                      clk,
    input  wire                      rst,
    // AXI4-Lite write address channel
    input  wire [`NH_REG_ADDR_W-1:0] s_axil_awaddr,
    input  wire [               2:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    // AXI4-Lite write data channel
    input  wire [              31:0] s_axil_wdata,
    input  wire [               3:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    // AXI4-Lite write response channel
    output wire [               1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    // AXI4-Lite read address channel
    input  wire [`NH_REG_ADDR_W-1:0] s_axil_araddr,
    input  wire [               2:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    // AXI4-Lite read data channel
    output wire [              31:0] s_axil_rdata,
    output wire [               1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    // Register access request toward the core-domain bridge
    output wire                      m_req_valid,
    input  wire                      m_req_ready,
    output wire                      m_req_write,
    output wire [`NH_REG_ADDR_W-1:0] m_req_addr,
    output wire [              31:0] m_req_wdata,
    output wire [               3:0] m_req_wstrb,
    // Response of the launched access (pulse)
    input  wire                      m_rsp_valid,
    input  wire [              31:0] m_rsp_rdata,
    input  wire                      m_rsp_err
);

  localparam integer AW = `NH_REG_ADDR_W;

  // Channel holding registers
  reg          aw_full_reg;
  reg          aw_full_next;
  reg [AW-1:0] aw_addr_reg;
  reg          w_full_reg;
  reg          w_full_next;
  reg [  31:0] w_data_reg;
  reg [   3:0] w_strb_reg;
  reg          ar_full_reg;
  reg          ar_full_next;
  reg [AW-1:0] ar_addr_reg;
  // Launched access
  reg          req_valid_reg;
  reg          req_valid_next;
  reg          req_write_reg;
  reg          busy_reg;
  reg          busy_next;
  // While no access is open: 1 offers AW and W, 0 offers AR
  reg          offer_write_reg;
  reg          offer_write_next;
  // Responses
  reg          b_valid_reg;
  reg          b_valid_next;
  reg [   1:0] b_resp_reg;
  reg          r_valid_reg;
  reg          r_valid_next;
  reg [  31:0] r_data_reg;
  reg [   1:0] r_resp_reg;

  wire         aw_fire;
  wire         w_fire;
  wire         ar_fire;
  wire         b_fire;
  wire         r_fire;
  wire         wr_waiting;
  wire         rd_waiting;
  wire         idle;
  wire         wr_pending;
  reg          launch;
  reg          launch_write;
  wire         req_fire;
  wire         rsp_write;
  wire         rsp_read;
  wire [   1:0] rsp_resp;

  // PROT carries no meaning for this register port.
  wire         unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};

  // No access open: nothing held. The readies depend on registers only.
  assign idle           = ~aw_full_reg & ~w_full_reg & ~ar_full_reg;
  assign s_axil_awready = ~aw_full_reg & ~ar_full_reg & (w_full_reg | offer_write_reg);
  assign s_axil_wready  = ~w_full_reg & ~ar_full_reg & (aw_full_reg | offer_write_reg);
  assign s_axil_arready = idle & ~offer_write_reg;

  assign aw_fire  = s_axil_awvalid & s_axil_awready;
  assign w_fire   = s_axil_wvalid & s_axil_wready;
  assign ar_fire  = s_axil_arvalid & s_axil_arready;
  assign b_fire   = b_valid_reg & s_axil_bready;
  assign r_fire   = r_valid_reg & s_axil_rready;
  assign req_fire = req_valid_reg & m_req_ready;

  // A held access waits for the bridge and for its own response channel.
  assign wr_waiting = aw_full_reg & w_full_reg & ~b_valid_reg;
  assign rd_waiting = ar_full_reg & ~r_valid_reg;

  // Only one kind of access is ever held, so at most one is waiting.
  always @* begin
    launch       = ~busy_reg & (wr_waiting | rd_waiting);
    launch_write = wr_waiting;
  end

  // Offer: after an access, the other kind if it is waiting; while idle,
  // the other kind when only it is waiting.
  assign wr_pending = s_axil_awvalid | s_axil_wvalid;

  always @* begin
    offer_write_next = offer_write_reg;
    if (b_fire) begin
      offer_write_next = ~s_axil_arvalid;
    end else if (r_fire) begin
      offer_write_next = wr_pending;
    end else if (idle) begin
      if (offer_write_reg && !wr_pending && s_axil_arvalid) begin
        offer_write_next = 1'b0;
      end else if (!offer_write_reg && !s_axil_arvalid && wr_pending) begin
        offer_write_next = 1'b1;
      end
    end
  end

  // busy covers launch to response; the held registers stay full until the
  // B or R handshake, which keeps a finished access from launching again.
  always @* begin
    busy_next = busy_reg;
    if (launch) begin
      busy_next = 1'b1;
    end else if (m_rsp_valid) begin
      busy_next = 1'b0;
    end
  end

  always @* begin
    req_valid_next = req_valid_reg;
    if (launch) begin
      req_valid_next = 1'b1;
    end else if (req_fire) begin
      req_valid_next = 1'b0;
    end
  end

  always @* begin
    aw_full_next = aw_full_reg;
    if (aw_fire) begin
      aw_full_next = 1'b1;
    end else if (b_fire) begin
      aw_full_next = 1'b0;
    end
  end

  always @* begin
    w_full_next = w_full_reg;
    if (w_fire) begin
      w_full_next = 1'b1;
    end else if (b_fire) begin
      w_full_next = 1'b0;
    end
  end

  always @* begin
    ar_full_next = ar_full_reg;
    if (ar_fire) begin
      ar_full_next = 1'b1;
    end else if (r_fire) begin
      ar_full_next = 1'b0;
    end
  end

  assign rsp_write = m_rsp_valid & req_write_reg;
  assign rsp_read  = m_rsp_valid & ~req_write_reg;
  assign rsp_resp  = m_rsp_err ? `NH_RESP_SLVERR : `NH_RESP_OKAY;

  always @* begin
    b_valid_next = b_valid_reg;
    if (rsp_write) begin
      b_valid_next = 1'b1;
    end else if (b_fire) begin
      b_valid_next = 1'b0;
    end
  end

  always @* begin
    r_valid_next = r_valid_reg;
    if (rsp_read) begin
      r_valid_next = 1'b1;
    end else if (r_fire) begin
      r_valid_next = 1'b0;
    end
  end

  // Control state
  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg    <= 1'b0;
      w_full_reg     <= 1'b0;
      ar_full_reg    <= 1'b0;
      req_valid_reg  <= 1'b0;
      busy_reg       <= 1'b0;
      offer_write_reg <= 1'b1;
      b_valid_reg    <= 1'b0;
      r_valid_reg    <= 1'b0;
    end else begin
      aw_full_reg    <= aw_full_next;
      w_full_reg     <= w_full_next;
      ar_full_reg    <= ar_full_next;
      req_valid_reg  <= req_valid_next;
      busy_reg       <= busy_next;
      b_valid_reg    <= b_valid_next;
      r_valid_reg    <= r_valid_next;
      offer_write_reg <= offer_write_next;
    end
  end

  // Held payloads
  always @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_reg <= s_axil_awaddr;
    end
  end

  always @(posedge clk) begin
    if (w_fire) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      req_write_reg <= launch_write;
    end
  end

  always @(posedge clk) begin
    if (rsp_write) begin
      b_resp_reg <= rsp_resp;
    end
  end

  always @(posedge clk) begin
    if (rsp_read) begin
      r_data_reg <= m_rsp_err ? 32'h0000_0000 : m_rsp_rdata;
      r_resp_reg <= rsp_resp;
    end
  end

  assign s_axil_bresp   = b_resp_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = r_resp_reg;
  assign s_axil_rvalid  = r_valid_reg;

  // The request payload is the held channel registers, stable while
  // m_req_valid is high (they change only after the B or R handshake).
  assign m_req_valid = req_valid_reg;
  assign m_req_write = req_write_reg;
  assign m_req_addr  = req_write_reg ? aw_addr_reg : ar_addr_reg;
  assign m_req_wdata = w_data_reg;
  assign m_req_wstrb = w_strb_reg;

endmodule
