// nh_npu_top: Nuthatch-NPU inference engine. Instantiates and connects the
// register port (clk_reg) with its bridge into the core domain, the fault
// manager, the command processor (a lockstep pair with CP_LOCKSTEP), the
// four-channel DMA with its AXI4 manager, the SECDED scratchpad, the
// operand sequencer, the MAC array, the accumulator drain with the checksum
// compare, the vector unit and the SELECT engine (importance tables and
// top-k selector). Every
// unit boundary is a registered valid/ready or pulse interface of the
// specification's unit interfaces; this module holds no logic besides the
// reset synchronizers and the wiring.
// Latency: descriptor to completion depends on the command (see the unit
// pages). Handshakes: AXI4 manager on clk, AXI4-Lite subordinate on clk_reg,
// level interrupt outputs irq_done, irq_fault and fault_fatal on clk.
`include "nh_defs.vh"
`include "nh_regs.vh"
`include "nh_attn_defs.vh"

module nh_npu_top #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer AXI_DATA_W = 256,
    parameter integer AXI_ID_W   = 5,
    parameter integer SPAD_KB    = 512,
    parameter integer SPAD_BANKS = 16,
    parameter integer RD_BURSTS  = 16,
    parameter integer WR_BURSTS  = 8,
    parameter integer SEL_CMPS   = 8,
    parameter integer VEC_LANES  = 32,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    // Longest DMA burst in beats (1..256)
    parameter integer MAX_BURST_BEATS = 256,
    // 1: the command processor issues ATTN to the attention sequencer;
    // 0: ATTN completes with NO_ENGINE (the sequencer is wired but idle)
    parameter integer ATTN_PRESENT = 0,
    // 1: the command processor is a lockstep pair (shadow copy and
    // comparator); 0: a single copy
    parameter integer CP_LOCKSTEP = 1
) (

    // Clocks and resets
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               clk_reg,
    input  wire                               rst_reg_n,
    // AXI4 manager: write address
    output wire [AXI_ID_W-1:0]     m_axi_awid,
    output wire [`NH_AXI_ADDR_W-1:0]          m_axi_awaddr,
    output wire [                  7:0]       m_axi_awlen,
    output wire [                  2:0]       m_axi_awsize,
    output wire [                  1:0]       m_axi_awburst,
    output wire                               m_axi_awlock,
    output wire [                  3:0]       m_axi_awcache,
    output wire [                  2:0]       m_axi_awprot,
    output wire [                  3:0]       m_axi_awqos,
    output wire                               m_axi_awvalid,
    input  wire                               m_axi_awready,
    // AXI4 manager: write data
    output wire [AXI_DATA_W-1:0]       m_axi_wdata,
    output wire [AXI_DATA_W/8-1:0]         m_axi_wstrb,
    output wire                               m_axi_wlast,
    output wire                               m_axi_wvalid,
    input  wire                               m_axi_wready,
    // AXI4 manager: write response
    input  wire [AXI_ID_W-1:0]     m_axi_bid,
    input  wire [                  1:0]       m_axi_bresp,
    input  wire                               m_axi_bvalid,
    output wire                               m_axi_bready,
    // AXI4 manager: read address
    output wire [AXI_ID_W-1:0]     m_axi_arid,
    output wire [`NH_AXI_ADDR_W-1:0]          m_axi_araddr,
    output wire [                  7:0]       m_axi_arlen,
    output wire [                  2:0]       m_axi_arsize,
    output wire [                  1:0]       m_axi_arburst,
    output wire                               m_axi_arlock,
    output wire [                  3:0]       m_axi_arcache,
    output wire [                  2:0]       m_axi_arprot,
    output wire [                  3:0]       m_axi_arqos,
    output wire                               m_axi_arvalid,
    input  wire                               m_axi_arready,
    // AXI4 manager: read data
    input  wire [AXI_ID_W-1:0]     m_axi_rid,
    input  wire [AXI_DATA_W-1:0]       m_axi_rdata,
    input  wire [                  1:0]       m_axi_rresp,
    input  wire                               m_axi_rlast,
    input  wire                               m_axi_rvalid,
    output wire                               m_axi_rready,
    // AXI4-Lite register port (clk_reg)
    input  wire [`NH_REG_ADDR_W-1:0]          s_axil_awaddr,
    input  wire [                  2:0]       s_axil_awprot,
    input  wire                               s_axil_awvalid,
    output wire                               s_axil_awready,
    input  wire [                 31:0]       s_axil_wdata,
    input  wire [                  3:0]       s_axil_wstrb,
    input  wire                               s_axil_wvalid,
    output wire                               s_axil_wready,
    output wire [                  1:0]       s_axil_bresp,
    output wire                               s_axil_bvalid,
    input  wire                               s_axil_bready,
    input  wire [`NH_REG_ADDR_W-1:0]          s_axil_araddr,
    input  wire [                  2:0]       s_axil_arprot,
    input  wire                               s_axil_arvalid,
    output wire                               s_axil_arready,
    output wire [                 31:0]       s_axil_rdata,
    output wire [                  1:0]       s_axil_rresp,
    output wire                               s_axil_rvalid,
    input  wire                               s_axil_rready,
    // Interrupts and fatal fault (clk)
    output wire                               irq_done,
    output wire                               irq_fault,
    output wire                               fault_fatal
);

  // -------------------------------------------------------------------------
  // Derived sizes
  // -------------------------------------------------------------------------
  localparam integer SPAD_WADDR_W = $clog2(SPAD_KB * 128);
  localparam integer SPAD_BADDR_W = SPAD_WADDR_W + 3;
  localparam integer DMA_LANES = AXI_DATA_W / 64;
  localparam integer OPA_LANES = (ARRAY_ROWS >= 8) ? ARRAY_ROWS / 8 : 1;
  // B operand lanes plus one lane for the B zero points of each column block
  localparam integer OPB_LANES = ((ARRAY_COLS >= 8) ? ARRAY_COLS / 8 : 1) + 1;
  localparam integer VEC_SP_LANES = (VEC_LANES >= 8) ? VEC_LANES / 8 : 1;
  localparam integer DR_ROWS = VEC_LANES / ARRAY_COLS;
  localparam integer ENG_PORTS = `NH_ENG_NUM - 1;
  localparam integer FLT_PORTS = 8;
  // Fault event port indices
  localparam integer FP_CMDPROC = 0;
  localparam integer FP_DMA = 1;
  localparam integer FP_SPAD = 2;
  localparam integer FP_OPSEQ = 3;
  localparam integer FP_VECTOR = 4;
  localparam integer FP_SELECT = 5;
  localparam integer FP_ATTN = 6;
  localparam integer FP_LOCKSTEP = 7;
  // Engine indices (NH_ENG_*) as integers for constant part-selects
  localparam integer E_DMA0 = {28'd0, `NH_ENG_DMA0};
  localparam integer E_DMA3 = {28'd0, `NH_ENG_DMA3};
  localparam integer E_ARRAY = {28'd0, `NH_ENG_ARRAY};
  localparam integer E_VECTOR = {28'd0, `NH_ENG_VECTOR};
  localparam integer E_SELECT = {28'd0, `NH_ENG_SELECT};
  localparam integer E_ATTN = {28'd0, `NH_ENG_ATTN};
  // Engines present: DMA0..3, ARRAY, VECTOR, SELECT and CTRL, and ATTN with
  // ATTN_PRESENT
  localparam [`NH_ENG_NUM-1:0] ENG_PRESENT = (ATTN_PRESENT != 0) ? 9'h1FF : 9'h17F;

  // -------------------------------------------------------------------------
  // Parameter checks
  // -------------------------------------------------------------------------
  generate
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128 && AXI_DATA_W != 256) begin : g_bad_axi_w
      $fatal(1, "AXI_DATA_W must be 64, 128 or 256");
    end
    if ((1 << AXI_ID_W) < RD_BURSTS + 1 || (1 << AXI_ID_W) < WR_BURSTS + 1) begin : g_bad_id_w
      $fatal(1, "AXI_ID_W too narrow for the burst ID pools and the command processor ID");
    end
    if (VEC_LANES % ARRAY_COLS != 0) begin : g_bad_lanes
      $fatal(1, "VEC_LANES must be a multiple of ARRAY_COLS");
    end
    if ((SPAD_BANKS & (SPAD_BANKS - 1)) != 0 || SPAD_BANKS < 2) begin : g_bad_banks
      $fatal(1, "SPAD_BANKS must be a power of two of at least 2");
    end
    if ((SPAD_KB & (SPAD_KB - 1)) != 0) begin : g_bad_spad
      $fatal(1, "SPAD_KB must be a power of two");
    end
    if (SEL_CMPS < 1 || MAX_TOKENS < 1 || MAX_HEADS < 1) begin : g_bad_sel
      $fatal(1, "SEL_CMPS, MAX_TOKENS and MAX_HEADS must be positive");
    end
    if (CP_LOCKSTEP != 0 && CP_LOCKSTEP != 1) begin : g_bad_lockstep
      $fatal(1, "CP_LOCKSTEP must be 0 or 1");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Resets: each synchronized in its own domain
  // -------------------------------------------------------------------------
  wire rst;
  wire rst_reg;

  nh_reset_sync u_rst_core (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst        (rst)
  );

  nh_reset_sync u_rst_reg (
      .clk        (clk_reg),
      .rst_n_async(rst_reg_n),
      .rst        (rst_reg)
  );

  // -------------------------------------------------------------------------
  // AXI boundary: register slices between the units and the ports
  // -------------------------------------------------------------------------
  // Every m_axi_* and s_axil_* input enters a skid buffer's registers before
  // it reaches the DMA's arbitration and channel state or the register
  // port's access logic, and every output leaves from a register. Each
  // channel gains one cycle of latency (see the integration page).
  // AR stall cycles for the performance counter, counted at the port; the
  // DMA's own count (of its side of the slice) is not used.
  wire axi_ar_stall;
  wire dma_ar_stall;
  wire unused_dma_ar_stall = dma_ar_stall;
  // DMA side of the AXI4 slice
  wire [AXI_ID_W-1:0] dma_axi_awid;
  wire [`NH_AXI_ADDR_W-1:0] dma_axi_awaddr;
  wire [7:0] dma_axi_awlen;
  wire [2:0] dma_axi_awsize;
  wire [1:0] dma_axi_awburst;
  wire dma_axi_awlock;
  wire [3:0] dma_axi_awcache;
  wire [2:0] dma_axi_awprot;
  wire [3:0] dma_axi_awqos;
  wire dma_axi_awvalid;
  wire dma_axi_awready;
  wire [AXI_ID_W-1:0] dma_axi_arid;
  wire [`NH_AXI_ADDR_W-1:0] dma_axi_araddr;
  wire [7:0] dma_axi_arlen;
  wire [2:0] dma_axi_arsize;
  wire [1:0] dma_axi_arburst;
  wire dma_axi_arlock;
  wire [3:0] dma_axi_arcache;
  wire [2:0] dma_axi_arprot;
  wire [3:0] dma_axi_arqos;
  wire dma_axi_arvalid;
  wire dma_axi_arready;
  wire [AXI_DATA_W-1:0] dma_axi_wdata;
  wire [AXI_DATA_W/8-1:0] dma_axi_wstrb;
  wire dma_axi_wlast;
  wire dma_axi_wvalid;
  wire dma_axi_wready;
  wire [AXI_ID_W-1:0] dma_axi_bid;
  wire [1:0] dma_axi_bresp;
  wire dma_axi_bvalid;
  wire dma_axi_bready;
  wire [AXI_ID_W-1:0] dma_axi_rid;
  wire [AXI_DATA_W-1:0] dma_axi_rdata;
  wire [1:0] dma_axi_rresp;
  wire dma_axi_rlast;
  wire dma_axi_rvalid;
  wire dma_axi_rready;
  // Register-port side of the AXI4-Lite slice
  wire [`NH_REG_ADDR_W-1:0] reg_axil_awaddr;
  wire [2:0] reg_axil_awprot;
  wire reg_axil_awvalid;
  wire reg_axil_awready;
  wire [31:0] reg_axil_wdata;
  wire [3:0] reg_axil_wstrb;
  wire reg_axil_wvalid;
  wire reg_axil_wready;
  wire [1:0] reg_axil_bresp;
  wire reg_axil_bvalid;
  wire reg_axil_bready;
  wire [`NH_REG_ADDR_W-1:0] reg_axil_araddr;
  wire [2:0] reg_axil_arprot;
  wire reg_axil_arvalid;
  wire reg_axil_arready;
  wire [31:0] reg_axil_rdata;
  wire [1:0] reg_axil_rresp;
  wire reg_axil_rvalid;
  wire reg_axil_rready;

  nh_axi4_slice #(
      .ADDR_W(`NH_AXI_ADDR_W),
      .DATA_W(AXI_DATA_W),
      .ID_W  (AXI_ID_W)
  ) u_axi_slice (
      .clk          (clk),
      .rst          (rst),
      .s_axi_awid (dma_axi_awid),
      .s_axi_awaddr (dma_axi_awaddr),
      .s_axi_awlen (dma_axi_awlen),
      .s_axi_awsize (dma_axi_awsize),
      .s_axi_awburst (dma_axi_awburst),
      .s_axi_awlock (dma_axi_awlock),
      .s_axi_awcache (dma_axi_awcache),
      .s_axi_awprot (dma_axi_awprot),
      .s_axi_awqos (dma_axi_awqos),
      .s_axi_awvalid (dma_axi_awvalid),
      .s_axi_awready (dma_axi_awready),
      .s_axi_wdata (dma_axi_wdata),
      .s_axi_wstrb (dma_axi_wstrb),
      .s_axi_wlast (dma_axi_wlast),
      .s_axi_wvalid (dma_axi_wvalid),
      .s_axi_wready (dma_axi_wready),
      .s_axi_bid (dma_axi_bid),
      .s_axi_bresp (dma_axi_bresp),
      .s_axi_bvalid (dma_axi_bvalid),
      .s_axi_bready (dma_axi_bready),
      .s_axi_arid (dma_axi_arid),
      .s_axi_araddr (dma_axi_araddr),
      .s_axi_arlen (dma_axi_arlen),
      .s_axi_arsize (dma_axi_arsize),
      .s_axi_arburst (dma_axi_arburst),
      .s_axi_arlock (dma_axi_arlock),
      .s_axi_arcache (dma_axi_arcache),
      .s_axi_arprot (dma_axi_arprot),
      .s_axi_arqos (dma_axi_arqos),
      .s_axi_arvalid (dma_axi_arvalid),
      .s_axi_arready (dma_axi_arready),
      .s_axi_rid (dma_axi_rid),
      .s_axi_rdata (dma_axi_rdata),
      .s_axi_rresp (dma_axi_rresp),
      .s_axi_rlast (dma_axi_rlast),
      .s_axi_rvalid (dma_axi_rvalid),
      .s_axi_rready (dma_axi_rready),
      .m_axi_awid (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata (m_axi_wdata),
      .m_axi_wstrb (m_axi_wstrb),
      .m_axi_wlast (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid (m_axi_bid),
      .m_axi_bresp (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid (m_axi_rid),
      .m_axi_rdata (m_axi_rdata),
      .m_axi_rresp (m_axi_rresp),
      .m_axi_rlast (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .ar_stall     (axi_ar_stall)
  );

  nh_axil_slice #(
      .ADDR_W(`NH_REG_ADDR_W)
  ) u_axil_slice (
      .clk           (clk_reg),
      .rst           (rst_reg),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata (s_axil_wdata),
      .s_axil_wstrb (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata (s_axil_rdata),
      .s_axil_rresp (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axil_awaddr (reg_axil_awaddr),
      .m_axil_awprot (reg_axil_awprot),
      .m_axil_awvalid (reg_axil_awvalid),
      .m_axil_awready (reg_axil_awready),
      .m_axil_wdata (reg_axil_wdata),
      .m_axil_wstrb (reg_axil_wstrb),
      .m_axil_wvalid (reg_axil_wvalid),
      .m_axil_wready (reg_axil_wready),
      .m_axil_bresp (reg_axil_bresp),
      .m_axil_bvalid (reg_axil_bvalid),
      .m_axil_bready (reg_axil_bready),
      .m_axil_araddr (reg_axil_araddr),
      .m_axil_arprot (reg_axil_arprot),
      .m_axil_arvalid (reg_axil_arvalid),
      .m_axil_arready (reg_axil_arready),
      .m_axil_rdata (reg_axil_rdata),
      .m_axil_rresp (reg_axil_rresp),
      .m_axil_rvalid (reg_axil_rvalid),
      .m_axil_rready (reg_axil_rready)
  );

  // -------------------------------------------------------------------------
  // Interconnect
  // -------------------------------------------------------------------------
  // Register file to command processor and back
  wire                                 ctrl_enable;
  wire                                 sw_abort;
  wire [       2*`NH_AXI_ADDR_W-1:0]   ring_base;
  wire [                   2*16-1:0]   ring_size;
  wire [                   2*16-1:0]   ring_prod;
  wire [                        1:0]   ring_enable;
  wire [                        1:0]   ring_restart;
  wire                                 cmdq_inj_arm;
  wire [                        3:0]   cmdq_inj_word;
  wire [                        4:0]   cmdq_inj_bit;
  wire [                       31:0]   quiesce_limit;
  wire [                   2*16-1:0]   ring_cons;
  wire [                    2*2-1:0]   ring_state;
  wire                                 cp_busy;
  wire                                 cp_job_active;
  wire [                        7:0]   cp_job_id;
  wire                                 cp_aborting;
  wire                                 cp_irq_done;
  wire                                 cmdq_inj_done;
  wire                                 cp_progress;
  // Lockstep comparator self-test
  wire                                 ls_inj_arm;
  wire [             `NH_LS_GRP_W-1:0] ls_inj_grp;
  wire                                 ls_inj_done;
  // Fault manager
  wire [                FLT_PORTS-1:0] flt_valid;
  wire [      FLT_PORTS*`NH_FLT_W-1:0] flt_src;
  wire [              FLT_PORTS*8-1:0] flt_job;
  // Events raised outside a job (only the scratchpad's port can say so)
  wire [                FLT_PORTS-1:0] flt_no_job;
  wire                                 spad_flt_no_job;

  // The other units raise events for a command of the running job (or, in
  // the command processor, name the last job), so only the scratchpad port
  // marks an event outside a job.
  assign flt_no_job = {{(FLT_PORTS - FP_SPAD - 1) {1'b0}}, spad_flt_no_job, {FP_SPAD{1'b0}}};
  wire [FLT_PORTS*`NH_FLT_INFO_W-1:0]  flt_info;
  wire                                 flt_abort;
  wire                                 flt_fatal;
  // Engine issue ports, engine e at index e (NH_ENG_*), on the engines'
  // side of the attention sequencer's routing. Each engine reads only the
  // descriptor and tag fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                ENG_PORTS-1:0] eng_cmd_valid;
  wire [                ENG_PORTS-1:0] eng_cmd_ready;
  wire [     ENG_PORTS*`NH_DESC_W-1:0] eng_cmd_desc;
  wire [              ENG_PORTS*4-1:0] eng_cmd_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                ENG_PORTS-1:0] eng_cpl_valid;
  wire [       ENG_PORTS*`NH_ST_W-1:0] eng_cpl_status;
  wire [                ENG_PORTS-1:0] eng_quiesced;
  wire [              `NH_ENG_NUM-1:0] eng_busy;
  wire [              `NH_ENG_NUM-1:0] eng_progress;
  wire                                 abort_req;
  // DMA
  wire [                        3:0]   dma_busy;
  wire [                        3:0]   dma_progress;
  wire [                        3:0]   dma_quiesced;
  wire [                       31:0]   axi_timeout;
  wire                                 axi_rd_beat;
  wire                                 axi_wr_beat;
  // Command processor memory port
  wire                                 cp_rd_valid;
  wire                                 cp_rd_ready;
  wire [        `NH_AXI_ADDR_W-1:0]    cp_rd_addr;
  wire [                        7:0]   cp_rd_len;
  wire                                 cp_rd_data_valid;
  wire [             AXI_DATA_W-1:0]   cp_rd_data;
  wire                                 cp_rd_data_last;
  wire [                        1:0]   cp_rd_data_resp;
  wire                                 cp_wr_valid;
  wire                                 cp_wr_ready;
  wire [        `NH_AXI_ADDR_W-1:0]    cp_wr_addr;
  wire [                        7:0]   cp_wr_len;
  wire [           2*AXI_DATA_W-1:0]   cp_wr_data;
  wire [         2*AXI_DATA_W/8-1:0]   cp_wr_strb;
  wire                                 cp_wr_resp_valid;
  wire [                        1:0]   cp_wr_resp;
  // Scratchpad control
  wire                                 scrub_en;
  wire [                       23:0]   scrub_interval;
  wire                                 inj_arm;
  wire                                 inj_bank_mode;
  wire                                 inj_double;
  wire [                        6:0]   inj_bit0;
  wire [                        6:0]   inj_bit1;
  wire [                       31:0]   inj_addr;
  wire [                       11:0]   spad_prio;
  // Keep-list slots (registers KL_BASE, KL_SHIFT): slot s is at scratchpad
  // byte address kl_base + (s << kl_shift)
  wire [               SPAD_BADDR_W-1:0] kl_base;
  wire [                        4:0]   kl_shift;
  wire                                 inj_done;
  wire                                 ecc_sbe;
  wire                                 ecc_dbe;
  wire                                 spad_init_done;
  // Scratchpad client ports
  wire [              DMA_LANES-1:0]   dma_req_valid;
  wire [              DMA_LANES-1:0]   dma_req_ready;
  wire [              DMA_LANES-1:0]   dma_req_write;
  wire [DMA_LANES*SPAD_WADDR_W-1:0]    dma_req_addr;
  wire [             AXI_DATA_W-1:0]   dma_req_wdata;
  wire [           AXI_DATA_W/8-1:0]   dma_req_wmask;
  wire [              DMA_LANES-1:0]   dma_rsp_valid;
  wire [             AXI_DATA_W-1:0]   dma_rsp_rdata;
  wire [              DMA_LANES-1:0]   dma_rsp_poison;
  wire [              OPA_LANES-1:0]   opa_req_valid;
  wire [              OPA_LANES-1:0]   opa_req_ready;
  wire [              OPA_LANES-1:0]   opa_req_write;
  wire [OPA_LANES*SPAD_WADDR_W-1:0]    opa_req_addr;
  wire [           OPA_LANES*64-1:0]   opa_req_wdata;
  wire [            OPA_LANES*8-1:0]   opa_req_wmask;
  wire [              OPA_LANES-1:0]   opa_rsp_valid;
  wire [           OPA_LANES*64-1:0]   opa_rsp_rdata;
  wire [              OPA_LANES-1:0]   opa_rsp_poison;
  wire [              OPB_LANES-1:0]   opb_req_valid;
  wire [              OPB_LANES-1:0]   opb_req_ready;
  wire [              OPB_LANES-1:0]   opb_req_write;
  wire [OPB_LANES*SPAD_WADDR_W-1:0]    opb_req_addr;
  wire [           OPB_LANES*64-1:0]   opb_req_wdata;
  wire [            OPB_LANES*8-1:0]   opb_req_wmask;
  wire [              OPB_LANES-1:0]   opb_rsp_valid;
  wire [           OPB_LANES*64-1:0]   opb_rsp_rdata;
  wire [              OPB_LANES-1:0]   opb_rsp_poison;
  wire [           VEC_SP_LANES-1:0]   vec_req_valid;
  wire [           VEC_SP_LANES-1:0]   vec_req_ready;
  wire [           VEC_SP_LANES-1:0]   vec_req_write;
  wire [VEC_SP_LANES*SPAD_WADDR_W-1:0] vec_req_addr;
  wire [        VEC_SP_LANES*64-1:0]   vec_req_wdata;
  wire [         VEC_SP_LANES*8-1:0]   vec_req_wmask;
  wire [           VEC_SP_LANES-1:0]   vec_rsp_valid;
  wire [        VEC_SP_LANES*64-1:0]   vec_rsp_rdata;
  wire [           VEC_SP_LANES-1:0]   vec_rsp_poison;
  // SELECT engine: scratchpad lane, status, job start, importance streams
  wire                                 sel_req_valid;
  wire                                 sel_req_ready;
  wire                                 sel_req_write;
  wire [           SPAD_WADDR_W-1:0]   sel_req_addr;
  wire [                       63:0]   sel_req_wdata;
  wire [                        7:0]   sel_req_wmask;
  wire                                 sel_rsp_valid;
  wire [                       63:0]   sel_rsp_rdata;
  wire                                 sel_rsp_poison;
  wire                                 sel_busy;
  wire                                 sel_progress;
  wire                                 cp_job_begin;
  // Importance streams of the vector unit: ATT_IMP token sums, IMP_HEAD
  // head sums. ATT_FLAG results and the loaded table regions go to the
  // attention sequencer.
  wire                                 imp_tok_valid;
  wire                                 imp_tok_ready;
  wire [$clog2(MAX_TOKENS / 2)-1:0]    imp_tok_pair;
  wire [                        1:0]   imp_tok_mask;
  wire [                       63:0]   imp_tok_data;
  wire                                 att_flag_valid;
  wire [MAX_HEADS-1:0]                 att_flag;
  wire [`NH_FTAB_REGIONS-1:0]          vec_ftab_loaded;
  wire                                 imp_head_valid;
  wire                                 imp_head_ready;
  wire [((MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1)-1:0] imp_head_index;
  wire [                       31:0]   imp_head_data;
  wire                                 imp_cleared;
  wire                                 imp_layer_done;
  // The selector's own lane before the attention sequencer's merge
  wire                                 selc_req_valid;
  wire                                 selc_req_ready;
  wire                                 selc_req_write;
  wire [           SPAD_WADDR_W-1:0]   selc_req_addr;
  wire [                       63:0]   selc_req_wdata;
  wire [                        7:0]   selc_req_wmask;
  wire                                 selc_rsp_valid;
  // Attention sequencer: owned engine ports, scratchpad lane, status
  wire [           `NH_AT_OWN_W-1:0]   att_own;
  wire [           `NH_AT_OWN_W-1:0]   att_cmd_valid;
  wire [           `NH_AT_OWN_W-1:0]   att_cmd_ready;
  wire [             `NH_DESC_W-1:0]   att_cmd_desc;
  wire [                        3:0]   att_cmd_tag;
  wire [           `NH_AT_OWN_W-1:0]   att_cpl_valid;
  wire [                      6*8-1:0] att_cpl_status;
  wire                                 att_req_valid;
  wire                                 att_req_ready;
  wire                                 att_req_write;
  wire [           SPAD_WADDR_W-1:0]   att_req_addr;
  wire [                       63:0]   att_req_wdata;
  wire [                        7:0]   att_req_wmask;
  wire                                 att_rsp_valid;
  wire                                 attn_busy;
  wire                                 attn_progress;
  wire                                 attn_quiesced;
  // Command processor side of the engine issue ports (before the
  // attention sequencer's routing)
  wire [                ENG_PORTS-1:0] cp_cmd_valid;
  wire [                ENG_PORTS-1:0] cp_cmd_ready;
  wire [     ENG_PORTS*`NH_DESC_W-1:0] cp_cmd_desc;
  wire [              ENG_PORTS*4-1:0] cp_cmd_tag;
  wire [                ENG_PORTS-1:0] cp_cpl_valid;
  // Compute path
  wire                                 opseq_busy;
  wire                                 opseq_progress;
  wire                                 opseq_quiesced;
  wire                                 accum_quiesced;
  wire                                 vec_busy;
  wire                                 vec_progress;
  wire                                 vec_quiesced;
  wire                                 vec_array_busy;
  wire                                 vec_array_progress;
  wire                                 array_cpl_valid;
  wire [                 `NH_ST_W-1:0] array_cpl_status;
  wire                                 ti_valid;
  wire                                 ti_ready;
  wire [           SPAD_WADDR_W+2:0]   ti_c_addr;
  wire [           SPAD_WADDR_W+2:0]   ti_c_stride;
  wire [           SPAD_WADDR_W+2:0]   ti_p_addr;
  wire [  $clog2(ARRAY_ROWS+1)-1:0]    ti_rows;
  wire [  $clog2(ARRAY_COLS+1)-1:0]    ti_cols;
  wire [                        1:0]   ti_out_fmt;
  wire                                 ti_out_f8;
  wire                                 ti_out_e5;
  wire                                 ti_out_signed;
  wire                                 ti_bias_en;
  wire                                 ti_clip_en;
  wire [                        7:0]   ti_out_zp;
  wire [                        7:0]   ti_clip_lo;
  wire [                        7:0]   ti_clip_hi;
  wire                                 ti_last;
  wire                                 ti_poison;
  wire [                        7:0]   ti_job;
  wire                                 ti_desc_err;
  wire [                        3:0]   ti_in_fmt;
  // Transposed output, written columns, the ACC_C partial, the floating-
  // point output path of INT8 and INT32 outputs, the head sums and the
  // tile's first column (MATMUL mode word), to the vector unit
  wire                                 ti_c_trans;
  wire [                 ARRAY_COLS-1:0] ti_col_mask;
  wire                                 ti_acc_en;
  wire [               SPAD_BADDR_W-1:0] ti_acc_addr;
  wire [               SPAD_BADDR_W-1:0] ti_acc_stride;
  wire                                 ti_fp_path;
  wire                                 ti_imp_head;
  wire                                 ti_imp_one;
  wire [                          7:0] ti_imp_hidx;
  wire [                          15:0] ti_col0;
  wire                                 csum_inj_arm;
  wire                                 csum_inj_tgt;
  wire [                        4:0]   csum_inj_row;
  wire [                        4:0]   csum_inj_col;
  wire [                       31:0]   csum_inj_mask;
  wire                                 csum_inj_taken;
  wire [            ARRAY_ROWS-1:0]    arr_k_fp;
  wire [            ARRAY_ROWS-1:0]    arr_k_hi;
  wire [            ARRAY_ROWS-1:0]    arr_k_inj;
  wire [            ARRAY_ROWS-1:0]    arr_k_i4;
  wire                                 tile_done_i4;
  wire                                 tile_done_wide;
  wire [                        4:0]   arr_inj_col;
  wire                                 arr_inj_tgt;
  wire [                       31:0]   arr_inj_mask;
  wire                                 tile_done_fp;
  wire [         VEC_LANES*32-1:0]     arr_dr_data_odd;
  wire                                 dr_fp;
  wire [          ARRAY_ROWS*9-1:0]    arr_a;
  wire [            ARRAY_ROWS-1:0]    arr_a_valid;
  wire [            ARRAY_ROWS-1:0]    arr_k_valid;
  wire [            ARRAY_ROWS-1:0]    arr_k_first;
  wire [            ARRAY_ROWS-1:0]    arr_k_last;
  wire [            ARRAY_ROWS-1:0]    arr_k_bank;
  // B operand: an INT8 or BF16 byte's 9-bit operand, or two INT4 weights
  wire [         ARRAY_COLS*10-1:0]    arr_b;
  wire [            ARRAY_COLS-1:0]    arr_b_valid;
  wire                                 tile_done;
  wire                                 tile_done_bank;
  wire [            ARRAY_COLS-1:0]    arr_dr_shift;
  wire [            ARRAY_COLS-1:0]    arr_dr_bank;
  wire [         VEC_LANES*32-1:0]     arr_dr_data;
  wire                                 credit_ret;
  wire                                 dr_sum_valid;
  wire [                         31:0] dr_sum;
  wire                                 dr_valid;
  wire                                 dr_ready;
  wire [         VEC_LANES*32-1:0]     dr_data;
  wire [  $clog2(ARRAY_ROWS)-1:0]      dr_row0;
  wire                                 dr_last;

  // Engine status vectors (NH_ENG_* order). The ARRAY engine is the operand
  // sequencer, the accumulator drain and the post-processing path of the
  // vector unit together.
  assign eng_busy = {cp_busy, attn_busy, sel_busy, vec_busy, opseq_busy | vec_array_busy,
                     dma_busy};
  assign eng_progress = {cp_progress, attn_progress, sel_progress, vec_progress,
                         opseq_progress | vec_array_progress, dma_progress};
  assign eng_quiesced[E_ATTN] = attn_quiesced;
  assign eng_quiesced[E_DMA3:E_DMA0] = dma_quiesced;
  assign eng_quiesced[E_ARRAY] = opseq_quiesced & accum_quiesced & vec_quiesced;
  assign eng_quiesced[E_VECTOR] = vec_quiesced;
  assign eng_cpl_valid[E_ARRAY] = array_cpl_valid;
  assign eng_cpl_status[E_ARRAY*`NH_ST_W+:`NH_ST_W] = array_cpl_status;

  // -------------------------------------------------------------------------
  // Register port, register file and fault manager
  // -------------------------------------------------------------------------
  nh_regs #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .AXI_DATA_W(AXI_DATA_W),
      .SPAD_KB   (SPAD_KB),
      .SPAD_BANKS(SPAD_BANKS),
      .RD_BURSTS (RD_BURSTS),
      .WR_BURSTS (WR_BURSTS),
      .SEL_CMPS  (SEL_CMPS),
      .VEC_LANES (VEC_LANES),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .FLT_PORTS (FLT_PORTS),
      .SPAD_BADDR_W(SPAD_BADDR_W),
      .CP_LOCKSTEP (CP_LOCKSTEP)
  ) u_regs (
      .clk           (clk),
      .rst           (rst),
      .clk_reg       (clk_reg),
      .rst_reg       (rst_reg),
      .s_axil_awaddr (reg_axil_awaddr),
      .s_axil_awprot (reg_axil_awprot),
      .s_axil_awvalid(reg_axil_awvalid),
      .s_axil_awready(reg_axil_awready),
      .s_axil_wdata  (reg_axil_wdata),
      .s_axil_wstrb  (reg_axil_wstrb),
      .s_axil_wvalid (reg_axil_wvalid),
      .s_axil_wready (reg_axil_wready),
      .s_axil_bresp  (reg_axil_bresp),
      .s_axil_bvalid (reg_axil_bvalid),
      .s_axil_bready (reg_axil_bready),
      .s_axil_araddr (reg_axil_araddr),
      .s_axil_arprot (reg_axil_arprot),
      .s_axil_arvalid(reg_axil_arvalid),
      .s_axil_arready(reg_axil_arready),
      .s_axil_rdata  (reg_axil_rdata),
      .s_axil_rresp  (reg_axil_rresp),
      .s_axil_rvalid (reg_axil_rvalid),
      .s_axil_rready (reg_axil_rready),
      .ctrl_enable   (ctrl_enable),
      .sw_abort      (sw_abort),
      .ring_base     (ring_base),
      .ring_size     (ring_size),
      .ring_prod     (ring_prod),
      .ring_enable   (ring_enable),
      .ring_restart  (ring_restart),
      .cmdq_inj_arm  (cmdq_inj_arm),
      .cmdq_inj_word (cmdq_inj_word),
      .cmdq_inj_bit  (cmdq_inj_bit),
      .quiesce_limit (quiesce_limit),
      .ring_cons     (ring_cons),
      .ring_state    (ring_state),
      .cp_busy       (cp_busy),
      .cp_job_active (cp_job_active),
      .cp_job_id     (cp_job_id),
      .cp_aborting   (cp_aborting),
      .cp_irq_done   (cp_irq_done),
      .cmdq_inj_done (cmdq_inj_done),
      .csum_inj_arm  (csum_inj_arm),
      .csum_inj_tgt  (csum_inj_tgt),
      .csum_inj_row  (csum_inj_row),
      .csum_inj_col  (csum_inj_col),
      .csum_inj_mask (csum_inj_mask),
      .csum_inj_taken(csum_inj_taken),
      .ls_inj_arm    (ls_inj_arm),
      .ls_inj_grp    (ls_inj_grp),
      .ls_inj_done   (ls_inj_done),
      .axi_timeout   (axi_timeout),
      .axi_rd_beat   (axi_rd_beat),
      .axi_wr_beat   (axi_wr_beat),
      .axi_ar_stall  (axi_ar_stall),
      .eng_busy      (eng_busy),
      .eng_progress  (eng_progress),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .inj_arm       (inj_arm),
      .inj_bank_mode (inj_bank_mode),
      .inj_double    (inj_double),
      .inj_bit0      (inj_bit0),
      .inj_bit1      (inj_bit1),
      .inj_addr      (inj_addr),
      .spad_prio     (spad_prio),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift),
      .inj_done      (inj_done),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe),
      .spad_init_done(spad_init_done),
      .flt_valid     (flt_valid),
      .flt_src       (flt_src),
      .flt_job       (flt_job),
      .flt_no_job    (flt_no_job),
      .flt_info      (flt_info),
      .flt_abort     (flt_abort),
      .flt_fatal     (flt_fatal),
      .irq_done      (irq_done),
      .irq_fault     (irq_fault),
      .fault_fatal   (fault_fatal)
  );

  // -------------------------------------------------------------------------
  // Command processor (lockstep pair)
  // -------------------------------------------------------------------------
  nh_cp_lockstep #(
      .AXI_DATA_W (AXI_DATA_W),
      .ENG_PRESENT(ENG_PRESENT),
      .LOCKSTEP   (CP_LOCKSTEP)
  ) u_cmdproc (
      .clk             (clk),
      .rst             (rst),
      .ctrl_enable     (ctrl_enable),
      .sw_abort        (sw_abort),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_prod       (ring_prod),
      .ring_enable     (ring_enable),
      .ring_restart    (ring_restart),
      .cmdq_inj_arm    (cmdq_inj_arm),
      .cmdq_inj_word   (cmdq_inj_word),
      .cmdq_inj_bit    (cmdq_inj_bit),
      .quiesce_limit   (quiesce_limit),
      .ring_cons       (ring_cons),
      .ring_state      (ring_state),
      .cp_busy         (cp_busy),
      .cp_job_active   (cp_job_active),
      .cp_job_id       (cp_job_id),
      .cp_aborting     (cp_aborting),
      .cp_irq_done     (cp_irq_done),
      .cp_job_begin    (cp_job_begin),
      .cmdq_inj_done   (cmdq_inj_done),
      .cp_progress     (cp_progress),
      .ls_inj_arm      (ls_inj_arm),
      .ls_inj_grp      (ls_inj_grp),
      .ls_inj_done     (ls_inj_done),
      .spad_init_done  (spad_init_done),
      .cmd_valid       (cp_cmd_valid),
      .cmd_ready       (cp_cmd_ready),
      .cmd_desc        (cp_cmd_desc),
      .cmd_tag         (cp_cmd_tag),
      .cpl_valid       (cp_cpl_valid),
      .cpl_status      (eng_cpl_status),
      .abort_req       (abort_req),
      .quiesced        (eng_quiesced),
      .flt_valid       (flt_valid[FP_CMDPROC]),
      .flt_src         (flt_src[FP_CMDPROC*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job         (flt_job[FP_CMDPROC*8+:8]),
      .flt_info        (flt_info[FP_CMDPROC*`NH_FLT_INFO_W+:`NH_FLT_INFO_W]),
      .flt_abort       (flt_abort),
      .flt_fatal       (flt_fatal),
      .ls_flt_valid    (flt_valid[FP_LOCKSTEP]),
      .ls_flt_src      (flt_src[FP_LOCKSTEP*`NH_FLT_W+:`NH_FLT_W]),
      .ls_flt_job      (flt_job[FP_LOCKSTEP*8+:8]),
      .ls_flt_info     (flt_info[FP_LOCKSTEP*`NH_FLT_INFO_W+:`NH_FLT_INFO_W]),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_ready     (cp_rd_ready),
      .cp_rd_addr      (cp_rd_addr),
      .cp_rd_len       (cp_rd_len),
      .cp_rd_data_valid(cp_rd_data_valid),
      .cp_rd_data      (cp_rd_data),
      .cp_rd_data_last (cp_rd_data_last),
      .cp_rd_data_resp (cp_rd_data_resp),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_ready     (cp_wr_ready),
      .cp_wr_addr      (cp_wr_addr),
      .cp_wr_len       (cp_wr_len),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_strb      (cp_wr_strb),
      .cp_wr_resp_valid(cp_wr_resp_valid),
      .cp_wr_resp      (cp_wr_resp)
  );

  // -------------------------------------------------------------------------
  // DMA and AXI4 manager
  // -------------------------------------------------------------------------
  nh_dma #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .RD_BURSTS (RD_BURSTS),
      .WR_BURSTS (WR_BURSTS),
      .SPAD_KB   (SPAD_KB),
      .MAX_BURST_BEATS(MAX_BURST_BEATS)
  ) u_dma (
      .clk             (clk),
      .rst             (rst),
      .cmd_valid       (eng_cmd_valid[E_DMA3:E_DMA0]),
      .cmd_ready       (eng_cmd_ready[E_DMA3:E_DMA0]),
      .cmd_desc        (eng_cmd_desc[4*`NH_DESC_W-1:0]),
      .cmd_tag         (eng_cmd_tag[4*4-1:0]),
      .cpl_valid       (eng_cpl_valid[E_DMA3:E_DMA0]),
      .cpl_status      (eng_cpl_status[4*`NH_ST_W-1:0]),
      .busy            (dma_busy),
      .progress        (dma_progress),
      .abort_req       (abort_req),
      .kl_base         (kl_base),
      .kl_shift        (kl_shift),
      .quiesced        (dma_quiesced),
      .flt_valid       (flt_valid[FP_DMA]),
      .flt_src         (flt_src[FP_DMA*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job         (flt_job[FP_DMA*8+:8]),
      .flt_info        (flt_info[FP_DMA*`NH_FLT_INFO_W+:`NH_FLT_INFO_W]),
      .dma_req_valid   (dma_req_valid),
      .dma_req_ready   (dma_req_ready),
      .dma_req_write   (dma_req_write),
      .dma_req_addr    (dma_req_addr),
      .dma_req_wdata   (dma_req_wdata),
      .dma_req_wmask   (dma_req_wmask),
      .dma_rsp_valid   (dma_rsp_valid),
      .dma_rsp_rdata   (dma_rsp_rdata),
      .dma_rsp_poison  (dma_rsp_poison),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_ready     (cp_rd_ready),
      .cp_rd_addr      (cp_rd_addr),
      .cp_rd_len       (cp_rd_len),
      .cp_rd_data_valid(cp_rd_data_valid),
      .cp_rd_data      (cp_rd_data),
      .cp_rd_data_last (cp_rd_data_last),
      .cp_rd_data_resp (cp_rd_data_resp),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_ready     (cp_wr_ready),
      .cp_wr_addr      (cp_wr_addr),
      .cp_wr_len       (cp_wr_len),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_strb      (cp_wr_strb),
      .cp_wr_resp_valid(cp_wr_resp_valid),
      .cp_wr_resp      (cp_wr_resp),
      .axi_timeout     (axi_timeout),
      .axi_rd_beat     (axi_rd_beat),
      .axi_wr_beat     (axi_wr_beat),
      .axi_ar_stall    (dma_ar_stall),
      .m_axi_awid      (dma_axi_awid),
      .m_axi_awaddr    (dma_axi_awaddr),
      .m_axi_awlen     (dma_axi_awlen),
      .m_axi_awsize    (dma_axi_awsize),
      .m_axi_awburst   (dma_axi_awburst),
      .m_axi_awlock    (dma_axi_awlock),
      .m_axi_awcache   (dma_axi_awcache),
      .m_axi_awprot    (dma_axi_awprot),
      .m_axi_awqos     (dma_axi_awqos),
      .m_axi_awvalid   (dma_axi_awvalid),
      .m_axi_awready   (dma_axi_awready),
      .m_axi_wdata     (dma_axi_wdata),
      .m_axi_wstrb     (dma_axi_wstrb),
      .m_axi_wlast     (dma_axi_wlast),
      .m_axi_wvalid    (dma_axi_wvalid),
      .m_axi_wready    (dma_axi_wready),
      .m_axi_bid       (dma_axi_bid),
      .m_axi_bresp     (dma_axi_bresp),
      .m_axi_bvalid    (dma_axi_bvalid),
      .m_axi_bready    (dma_axi_bready),
      .m_axi_arid      (dma_axi_arid),
      .m_axi_araddr    (dma_axi_araddr),
      .m_axi_arlen     (dma_axi_arlen),
      .m_axi_arsize    (dma_axi_arsize),
      .m_axi_arburst   (dma_axi_arburst),
      .m_axi_arlock    (dma_axi_arlock),
      .m_axi_arcache   (dma_axi_arcache),
      .m_axi_arprot    (dma_axi_arprot),
      .m_axi_arqos     (dma_axi_arqos),
      .m_axi_arvalid   (dma_axi_arvalid),
      .m_axi_arready   (dma_axi_arready),
      .m_axi_rid       (dma_axi_rid),
      .m_axi_rdata     (dma_axi_rdata),
      .m_axi_rresp     (dma_axi_rresp),
      .m_axi_rlast     (dma_axi_rlast),
      .m_axi_rvalid    (dma_axi_rvalid),
      .m_axi_rready    (dma_axi_rready)
  );

  // -------------------------------------------------------------------------
  // Scratchpad
  // -------------------------------------------------------------------------
  nh_spad #(
      .SPAD_KB     (SPAD_KB),
      .SPAD_BANKS  (SPAD_BANKS),
      .DMA_LANES   (DMA_LANES),
      .OPA_LANES   (OPA_LANES),
      .OPB_LANES   (OPB_LANES),
      .VEC_SP_LANES(VEC_SP_LANES)
  ) u_spad (
      .clk           (clk),
      .rst           (rst),
      .dma_req_valid (dma_req_valid),
      .dma_req_ready (dma_req_ready),
      .dma_req_write (dma_req_write),
      .dma_req_addr  (dma_req_addr),
      .dma_req_wdata (dma_req_wdata),
      .dma_req_wmask (dma_req_wmask),
      .dma_rsp_valid (dma_rsp_valid),
      .dma_rsp_rdata (dma_rsp_rdata),
      .dma_rsp_poison(dma_rsp_poison),
      .opa_req_valid (opa_req_valid),
      .opa_req_ready (opa_req_ready),
      .opa_req_write (opa_req_write),
      .opa_req_addr  (opa_req_addr),
      .opa_req_wdata (opa_req_wdata),
      .opa_req_wmask (opa_req_wmask),
      .opa_rsp_valid (opa_rsp_valid),
      .opa_rsp_rdata (opa_rsp_rdata),
      .opa_rsp_poison(opa_rsp_poison),
      .opb_req_valid (opb_req_valid),
      .opb_req_ready (opb_req_ready),
      .opb_req_write (opb_req_write),
      .opb_req_addr  (opb_req_addr),
      .opb_req_wdata (opb_req_wdata),
      .opb_req_wmask (opb_req_wmask),
      .opb_rsp_valid (opb_rsp_valid),
      .opb_rsp_rdata (opb_rsp_rdata),
      .opb_rsp_poison(opb_rsp_poison),
      .vec_req_valid (vec_req_valid),
      .vec_req_ready (vec_req_ready),
      .vec_req_write (vec_req_write),
      .vec_req_addr  (vec_req_addr),
      .vec_req_wdata (vec_req_wdata),
      .vec_req_wmask (vec_req_wmask),
      .vec_rsp_valid (vec_rsp_valid),
      .vec_rsp_rdata (vec_rsp_rdata),
      .vec_rsp_poison(vec_rsp_poison),
      .sel_req_valid (sel_req_valid),
      .sel_req_ready (sel_req_ready),
      .sel_req_write (sel_req_write),
      .sel_req_addr  (sel_req_addr),
      .sel_req_wdata (sel_req_wdata),
      .sel_req_wmask (sel_req_wmask),
      .sel_rsp_valid (sel_rsp_valid),
      .sel_rsp_rdata (sel_rsp_rdata),
      .sel_rsp_poison(sel_rsp_poison),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .inj_arm       (inj_arm),
      .inj_bank_mode (inj_bank_mode),
      .inj_double    (inj_double),
      .inj_bit0      (inj_bit0),
      .inj_bit1      (inj_bit1),
      .inj_addr      (inj_addr),
      .spad_prio     (spad_prio),
      .job_active    (cp_job_active),
      .job_id        (cp_job_id),
      .inj_done      (inj_done),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe),
      .spad_init_done(spad_init_done),
      .flt_valid     (flt_valid[FP_SPAD]),
      .flt_src       (flt_src[FP_SPAD*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job       (flt_job[FP_SPAD*8+:8]),
      .flt_no_job    (spad_flt_no_job),
      .flt_info      (flt_info[FP_SPAD*`NH_FLT_INFO_W+:`NH_FLT_INFO_W])
  );

  // -------------------------------------------------------------------------
  // Operand sequencer
  // -------------------------------------------------------------------------
  nh_opseq #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .SPAD_BANKS(SPAD_BANKS),
      .OPA_LANES (OPA_LANES),
      .OPB_LANES (OPB_LANES)
  ) u_opseq (
      .clk           (clk),
      .rst           (rst),
      .cmd_valid     (eng_cmd_valid[E_ARRAY]),
      .cmd_ready     (eng_cmd_ready[E_ARRAY]),
      .cmd_desc      (eng_cmd_desc[E_ARRAY*`NH_DESC_W+:`NH_DESC_W]),
      .cmd_tag       (eng_cmd_tag[E_ARRAY*4+:4]),
      .busy          (opseq_busy),
      .progress      (opseq_progress),
      .abort_req     (abort_req),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift),
      .quiesced      (opseq_quiesced),
      .opa_req_valid (opa_req_valid),
      .opa_req_ready (opa_req_ready),
      .opa_req_write (opa_req_write),
      .opa_req_addr  (opa_req_addr),
      .opa_req_wdata (opa_req_wdata),
      .opa_req_wmask (opa_req_wmask),
      .opa_rsp_valid (opa_rsp_valid),
      .opa_rsp_rdata (opa_rsp_rdata),
      .opa_rsp_poison(opa_rsp_poison),
      .opb_req_valid (opb_req_valid),
      .opb_req_ready (opb_req_ready),
      .opb_req_write (opb_req_write),
      .opb_req_addr  (opb_req_addr),
      .opb_req_wdata (opb_req_wdata),
      .opb_req_wmask (opb_req_wmask),
      .opb_rsp_valid (opb_rsp_valid),
      .opb_rsp_rdata (opb_rsp_rdata),
      .opb_rsp_poison(opb_rsp_poison),
      .flt_valid     (flt_valid[FP_OPSEQ]),
      .flt_src       (flt_src[FP_OPSEQ*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job       (flt_job[FP_OPSEQ*8+:8]),
      .flt_info      (flt_info[FP_OPSEQ*`NH_FLT_INFO_W+:`NH_FLT_INFO_W]),
      .ti_valid      (ti_valid),
      .ti_ready      (ti_ready),
      .ti_c_addr     (ti_c_addr),
      .ti_c_stride   (ti_c_stride),
      .ti_p_addr     (ti_p_addr),
      .ti_rows       (ti_rows),
      .ti_cols       (ti_cols),
      .ti_out_fmt    (ti_out_fmt),
      .ti_out_f8     (ti_out_f8),
      .ti_out_e5     (ti_out_e5),
      .ti_out_signed (ti_out_signed),
      .ti_bias_en    (ti_bias_en),
      .ti_clip_en    (ti_clip_en),
      .ti_out_zp     (ti_out_zp),
      .ti_clip_lo    (ti_clip_lo),
      .ti_clip_hi    (ti_clip_hi),
      .ti_last       (ti_last),
      .ti_poison     (ti_poison),
      .ti_job        (ti_job),
      .ti_desc_err   (ti_desc_err),
      .ti_in_fmt     (ti_in_fmt),
      .ti_c_trans    (ti_c_trans),
      .ti_col_mask   (ti_col_mask),
      .ti_acc_en     (ti_acc_en),
      .ti_acc_addr   (ti_acc_addr),
      .ti_acc_stride (ti_acc_stride),
      .ti_fp_path    (ti_fp_path),
      .ti_imp_head   (ti_imp_head),
      .ti_imp_one    (ti_imp_one),
      .ti_imp_hidx   (ti_imp_hidx),
      .ti_col0       (ti_col0),
      .csum_inj_arm  (csum_inj_arm),
      .csum_inj_tgt  (csum_inj_tgt),
      .csum_inj_row  (csum_inj_row),
      .csum_inj_col  (csum_inj_col),
      .csum_inj_mask (csum_inj_mask),
      .csum_inj_taken(csum_inj_taken),
      .arr_a         (arr_a),
      .arr_a_valid   (arr_a_valid),
      .arr_k_valid   (arr_k_valid),
      .arr_k_first   (arr_k_first),
      .arr_k_last    (arr_k_last),
      .arr_k_bank    (arr_k_bank),
      .arr_k_fp      (arr_k_fp),
      .arr_k_hi      (arr_k_hi),
      .arr_k_inj     (arr_k_inj),
      .arr_k_i4      (arr_k_i4),
      .arr_inj_col   (arr_inj_col),
      .arr_inj_tgt   (arr_inj_tgt),
      .arr_inj_mask  (arr_inj_mask),
      .arr_b         (arr_b),
      .arr_b_valid   (arr_b_valid),
      .credit_ret    (credit_ret),
      .dr_sum_valid  (dr_sum_valid),
      .dr_sum        (dr_sum)
  );

  // -------------------------------------------------------------------------
  // MAC array
  // -------------------------------------------------------------------------
  nh_mac_array #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .DR_ROWS   (DR_ROWS)
  ) u_array (
      .clk           (clk),
      .rst           (rst),
      .a_edge        (arr_a),
      .a_valid_edge  (arr_a_valid),
      .k_valid_edge  (arr_k_valid),
      .k_first_edge  (arr_k_first),
      .k_last_edge   (arr_k_last),
      .k_bank_edge   (arr_k_bank),
      .k_fp_edge     (arr_k_fp),
      .k_hi_edge     (arr_k_hi),
      .k_inj_edge    (arr_k_inj),
      .k_i4_edge     (arr_k_i4),
      .inj_col       (arr_inj_col),
      .inj_tgt       (arr_inj_tgt),
      .inj_mask      (arr_inj_mask),
      .b_edge        (arr_b),
      .b_valid_edge  (arr_b_valid),
      .tile_done     (tile_done),
      .tile_done_bank(tile_done_bank),
      .tile_done_fp  (tile_done_fp),
      .tile_done_i4  (tile_done_i4),
      .tile_done_wide(tile_done_wide),
      .dr_shift      (arr_dr_shift),
      .dr_bank       (arr_dr_bank),
      .dr_data       (arr_dr_data),
      .dr_data_odd   (arr_dr_data_odd)
  );

  // -------------------------------------------------------------------------
  // Accumulator drain
  // -------------------------------------------------------------------------
  nh_accum #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES)
  ) u_accum (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .quiesced      (accum_quiesced),
      .tile_done     (tile_done),
      .tile_done_bank(tile_done_bank),
      .tile_done_fp  (tile_done_fp),
      .tile_done_i4  (tile_done_i4),
      .tile_done_wide(tile_done_wide),
      .arr_dr_shift  (arr_dr_shift),
      .arr_dr_bank   (arr_dr_bank),
      .arr_dr_data   (arr_dr_data),
      .arr_dr_data_odd(arr_dr_data_odd),
      .credit_ret    (credit_ret),
      .dr_valid      (dr_valid),
      .dr_ready      (dr_ready),
      .dr_data       (dr_data),
      .dr_row0       (dr_row0),
      .dr_last       (dr_last),
      .dr_fp         (dr_fp),
      .dr_sum_valid  (dr_sum_valid),
      .dr_sum        (dr_sum)
  );

  // -------------------------------------------------------------------------
  // Vector unit
  // -------------------------------------------------------------------------
  nh_vector #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .MAX_HEADS   (MAX_HEADS),
      .MAX_TOKENS  (MAX_TOKENS)
  ) u_vector (
      .clk             (clk),
      .rst             (rst),
      .cmd_valid       (eng_cmd_valid[E_VECTOR]),
      .cmd_ready       (eng_cmd_ready[E_VECTOR]),
      .cmd_desc        (eng_cmd_desc[E_VECTOR*`NH_DESC_W+:`NH_DESC_W]),
      .cmd_tag         (eng_cmd_tag[E_VECTOR*4+:4]),
      .cpl_valid       (eng_cpl_valid[E_VECTOR]),
      .cpl_status      (eng_cpl_status[E_VECTOR*`NH_ST_W+:`NH_ST_W]),
      .busy            (vec_busy),
      .progress        (vec_progress),
      .abort_req       (abort_req),
      .quiesced        (vec_quiesced),
      .array_cpl_valid (array_cpl_valid),
      .array_cpl_status(array_cpl_status),
      .array_busy      (vec_array_busy),
      .array_progress  (vec_array_progress),
      .ti_valid        (ti_valid),
      .ti_ready        (ti_ready),
      .ti_c_addr       (ti_c_addr),
      .ti_c_stride     (ti_c_stride),
      .ti_p_addr       (ti_p_addr),
      .ti_rows         (ti_rows),
      .ti_cols         (ti_cols),
      .ti_out_fmt      (ti_out_fmt),
      .ti_out_f8       (ti_out_f8),
      .ti_out_e5       (ti_out_e5),
      .ti_in_fmt       (ti_in_fmt),
      .ti_out_signed   (ti_out_signed),
      .ti_bias_en      (ti_bias_en),
      .ti_clip_en      (ti_clip_en),
      .ti_out_zp       (ti_out_zp),
      .ti_clip_lo      (ti_clip_lo),
      .ti_clip_hi      (ti_clip_hi),
      .ti_last         (ti_last),
      .ti_poison       (ti_poison),
      .ti_job          (ti_job),
      .ti_desc_err     (ti_desc_err),
      .ti_c_trans      (ti_c_trans),
      .ti_col_mask     (ti_col_mask),
      .ti_acc_en       (ti_acc_en),
      .ti_acc_addr     (ti_acc_addr),
      .ti_acc_stride   (ti_acc_stride),
      .ti_fp_path      (ti_fp_path),
      .ti_imp_head     (ti_imp_head),
      .ti_imp_one      (ti_imp_one),
      .ti_imp_hidx     (ti_imp_hidx),
      .ti_col0         (ti_col0),
      .dr_valid        (dr_valid),
      .dr_ready        (dr_ready),
      .dr_data         (dr_data),
      .dr_row0         (dr_row0),
      .dr_fp           (dr_fp),
      .dr_last         (dr_last),
      .vec_req_valid   (vec_req_valid),
      .vec_req_ready   (vec_req_ready),
      .vec_req_write   (vec_req_write),
      .vec_req_addr    (vec_req_addr),
      .vec_req_wdata   (vec_req_wdata),
      .vec_req_wmask   (vec_req_wmask),
      .vec_rsp_valid   (vec_rsp_valid),
      .vec_rsp_rdata   (vec_rsp_rdata),
      .vec_rsp_poison  (vec_rsp_poison),
      .imp_head_valid  (imp_head_valid),
      .imp_head_ready  (imp_head_ready),
      .imp_head_index  (imp_head_index),
      .imp_head_data   (imp_head_data),
      .imp_tok_valid   (imp_tok_valid),
      .imp_tok_ready   (imp_tok_ready),
      .imp_tok_pair    (imp_tok_pair),
      .imp_tok_mask    (imp_tok_mask),
      .imp_tok_data    (imp_tok_data),
      .att_flag_valid  (att_flag_valid),
      .att_flag        (att_flag),
      .ftab_loaded     (vec_ftab_loaded),
      .flt_valid       (flt_valid[FP_VECTOR]),
      .flt_src         (flt_src[FP_VECTOR*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job         (flt_job[FP_VECTOR*8+:8]),
      .flt_info        (flt_info[FP_VECTOR*`NH_FLT_INFO_W+:`NH_FLT_INFO_W])
  );

  // -------------------------------------------------------------------------
  // SELECT engine: importance tables and top-k selector
  // -------------------------------------------------------------------------
  nh_select #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .SPAD_KB   (SPAD_KB)
  ) u_select (
      .clk           (clk),
      .rst           (rst),
      .cmd_valid     (eng_cmd_valid[E_SELECT]),
      .cmd_ready     (eng_cmd_ready[E_SELECT]),
      .cmd_desc      (eng_cmd_desc[E_SELECT*`NH_DESC_W+:`NH_DESC_W]),
      .cmd_tag       (eng_cmd_tag[E_SELECT*4+:4]),
      .cpl_valid     (eng_cpl_valid[E_SELECT]),
      .cpl_status    (eng_cpl_status[E_SELECT*`NH_ST_W+:`NH_ST_W]),
      .busy          (sel_busy),
      .progress      (sel_progress),
      .abort_req     (abort_req),
      .quiesced      (eng_quiesced[E_SELECT]),
      .job_begin     (cp_job_begin),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift),
      .sel_req_valid (selc_req_valid),
      .sel_req_ready (selc_req_ready),
      .sel_req_write (selc_req_write),
      .sel_req_addr  (selc_req_addr),
      .sel_req_wdata (selc_req_wdata),
      .sel_req_wmask (selc_req_wmask),
      .sel_rsp_valid (selc_rsp_valid),
      .sel_rsp_rdata (sel_rsp_rdata),
      .sel_rsp_poison(sel_rsp_poison),
      .imp_tok_valid (imp_tok_valid),
      .imp_tok_ready (imp_tok_ready),
      .imp_tok_pair  (imp_tok_pair),
      .imp_tok_mask  (imp_tok_mask),
      .imp_tok_data  (imp_tok_data),
      .imp_head_valid(imp_head_valid),
      .imp_head_ready(imp_head_ready),
      .imp_head_index(imp_head_index),
      .imp_head_data (imp_head_data),
      .imp_layer_done(imp_layer_done),
      .imp_cleared   (imp_cleared),
      .flt_valid     (flt_valid[FP_SELECT]),
      .flt_src       (flt_src[FP_SELECT*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job       (flt_job[FP_SELECT*8+:8]),
      .flt_info      (flt_info[FP_SELECT*`NH_FLT_INFO_W+:`NH_FLT_INFO_W])
  );

  // -------------------------------------------------------------------------
  // Attention sequencer and the routing of the engines it owns
  // -------------------------------------------------------------------------
  // While att_own[e] (a register of the sequencer) the issue port of engine
  // e is the sequencer's; the command processor's reservation leaves it no
  // command on that engine then.
  genvar ge;
  generate
    for (ge = 0; ge < ENG_PORTS; ge = ge + 1) begin : g_route
      if (ge < `NH_AT_OWN_W) begin : g_owned
        assign eng_cmd_valid[ge] = att_own[ge] ? att_cmd_valid[ge] : cp_cmd_valid[ge];
        assign eng_cmd_desc[ge*`NH_DESC_W+:`NH_DESC_W] = att_own[ge] ? att_cmd_desc :
            cp_cmd_desc[ge*`NH_DESC_W+:`NH_DESC_W];
        assign eng_cmd_tag[ge*4+:4] = att_own[ge] ? att_cmd_tag : cp_cmd_tag[ge*4+:4];
        assign cp_cmd_ready[ge] = eng_cmd_ready[ge] & ~att_own[ge];
        assign cp_cpl_valid[ge] = eng_cpl_valid[ge] & ~att_own[ge];
        assign att_cmd_ready[ge] = eng_cmd_ready[ge] & att_own[ge];
        assign att_cpl_valid[ge] = eng_cpl_valid[ge] & att_own[ge];
        assign att_cpl_status[ge*8+:8] = eng_cpl_status[ge*`NH_ST_W+:`NH_ST_W];
      end else begin : g_cp
        assign eng_cmd_valid[ge] = cp_cmd_valid[ge];
        assign eng_cmd_desc[ge*`NH_DESC_W+:`NH_DESC_W] = cp_cmd_desc[ge*`NH_DESC_W+:`NH_DESC_W];
        assign eng_cmd_tag[ge*4+:4] = cp_cmd_tag[ge*4+:4];
        assign cp_cmd_ready[ge] = eng_cmd_ready[ge];
        assign cp_cpl_valid[ge] = eng_cpl_valid[ge];
      end
    end
  endgenerate

  nh_attn_spmux #(
      .WADDR_W(SPAD_WADDR_W)
  ) u_attn_spmux (
      .clk          (clk),
      .rst          (rst),
      .att_req_valid(att_req_valid),
      .att_req_ready(att_req_ready),
      .att_req_write(att_req_write),
      .att_req_addr (att_req_addr),
      .att_req_wdata(att_req_wdata),
      .att_req_wmask(att_req_wmask),
      .att_rsp_valid(att_rsp_valid),
      .sel_req_valid(selc_req_valid),
      .sel_req_ready(selc_req_ready),
      .sel_req_write(selc_req_write),
      .sel_req_addr (selc_req_addr),
      .sel_req_wdata(selc_req_wdata),
      .sel_req_wmask(selc_req_wmask),
      .sel_rsp_valid(selc_rsp_valid),
      .m_req_valid  (sel_req_valid),
      .m_req_ready  (sel_req_ready),
      .m_req_write  (sel_req_write),
      .m_req_addr   (sel_req_addr),
      .m_req_wdata  (sel_req_wdata),
      .m_req_wmask  (sel_req_wmask),
      .m_rsp_valid  (sel_rsp_valid)
  );

  nh_attn #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .SPAD_KB   (SPAD_KB),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .WADDR_W   (SPAD_WADDR_W),
      .BADDR_W   (SPAD_BADDR_W)
  ) u_attn (
      .clk           (clk),
      .rst           (rst),
      .cmd_valid     (eng_cmd_valid[E_ATTN]),
      .cmd_ready     (eng_cmd_ready[E_ATTN]),
      .cmd_desc      (eng_cmd_desc[E_ATTN*`NH_DESC_W+:`NH_DESC_W]),
      .cmd_tag       (eng_cmd_tag[E_ATTN*4+:4]),
      .cpl_valid     (eng_cpl_valid[E_ATTN]),
      .cpl_status    (eng_cpl_status[E_ATTN*`NH_ST_W+:`NH_ST_W]),
      .busy          (attn_busy),
      .progress      (attn_progress),
      .abort_req     (abort_req),
      .quiesced      (attn_quiesced),
      .att_own       (att_own),
      .att_cmd_valid (att_cmd_valid),
      .att_cmd_ready (att_cmd_ready),
      .att_cmd_desc  (att_cmd_desc),
      .att_cmd_tag   (att_cmd_tag),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .att_req_valid (att_req_valid),
      .att_req_ready (att_req_ready),
      .att_req_write (att_req_write),
      .att_req_addr  (att_req_addr),
      .att_req_wdata (att_req_wdata),
      .att_req_wmask (att_req_wmask),
      .att_rsp_valid (att_rsp_valid),
      .att_rsp_rdata (sel_rsp_rdata),
      .att_rsp_poison(sel_rsp_poison),
      .flt_valid     (flt_valid[FP_ATTN]),
      .flt_src       (flt_src[FP_ATTN*`NH_FLT_W+:`NH_FLT_W]),
      .flt_job       (flt_job[FP_ATTN*8+:8]),
      .flt_info      (flt_info[FP_ATTN*`NH_FLT_INFO_W+:`NH_FLT_INFO_W]),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .ftab_loaded   (vec_ftab_loaded),
      .imp_cleared   (imp_cleared),
      .imp_layer_done(imp_layer_done),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift)
  );

endmodule
