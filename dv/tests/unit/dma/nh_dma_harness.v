// nh_dma_harness: unit test harness of the DMA. nh_dma with the real
// nh_spad behind its scratchpad client port; the testbench reaches the
// scratchpad through the vector client lanes (tb_*), and the operand and
// selector lanes are idle. The AXI4 manager port, the engine issue ports,
// the command processor memory port, the fault event ports of both units
// and the scratchpad control inputs are ports of the harness.
// Latency and handshakes: those of nh_dma and nh_spad; no logic is added.
// rst_n is active low and synchronous (the AXI checker samples it).
`include "nh_defs.vh"
module nh_dma_harness #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer AXI_ID_W     = 5,
    parameter integer RD_BURSTS    = 16,
    parameter integer WR_BURSTS    = 8,
    parameter integer SPAD_KB      = 512,
    parameter integer SPAD_BANKS   = 16,
    parameter integer OPA_LANES    = 4,
    parameter integer OPB_LANES    = 3,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_BURST_BEATS = 256
) (
    // Clock and reset
    input  wire                                            clk,
    input  wire                                            rst_n,
    // Engine issue ports DMA0..DMA3
    input  wire [                                     3:0] cmd_valid,
    output wire [                                     3:0] cmd_ready,
    input  wire [                        4*`NH_DESC_W-1:0] cmd_desc,
    input  wire [                                  4*4-1:0] cmd_tag,
    output wire [                                     3:0] cpl_valid,
    output wire [                          4*`NH_ST_W-1:0] cpl_status,
    output wire [                                     3:0] busy,
    output wire [                                     3:0] progress,
    input  wire                                            abort_req,
    output wire [                                     3:0] quiesced,
    // Keep-list slot location (registers KL_BASE and KL_SHIFT)
    input  wire [                  $clog2(SPAD_KB*1024)-1:0] kl_base,
    input  wire [                                     4:0] kl_shift,
    // DMA fault event port
    output wire                                            flt_valid,
    output wire [                            `NH_FLT_W-1:0] flt_src,
    output wire [                                     7:0] flt_job,
    output wire [                       `NH_FLT_INFO_W-1:0] flt_info,
    // Command processor memory port
    input  wire                                            cp_rd_valid,
    output wire                                            cp_rd_ready,
    input  wire [                      `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    input  wire [                                     7:0] cp_rd_len,
    output wire                                            cp_rd_data_valid,
    output wire [                          AXI_DATA_W-1:0] cp_rd_data,
    output wire                                            cp_rd_data_last,
    output wire [                                     1:0] cp_rd_data_resp,
    input  wire                                            cp_wr_valid,
    output wire                                            cp_wr_ready,
    input  wire [                      `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    input  wire [                                     7:0] cp_wr_len,
    input  wire [                        2*AXI_DATA_W-1:0] cp_wr_data,
    input  wire [                      2*AXI_DATA_W/8-1:0] cp_wr_strb,
    output wire                                            cp_wr_resp_valid,
    output wire [                                     1:0] cp_wr_resp,
    // Register file: response timer limit and performance pulses
    input  wire [                                    31:0] axi_timeout,
    output wire                                            axi_rd_beat,
    output wire                                            axi_wr_beat,
    output wire                                            axi_ar_stall,
    // Testbench scratchpad lanes (the vector client port)
    input  wire [                        VEC_SP_LANES-1:0] tb_req_valid,
    output wire [                        VEC_SP_LANES-1:0] tb_req_ready,
    input  wire [                        VEC_SP_LANES-1:0] tb_req_write,
    input  wire [         VEC_SP_LANES*$clog2(SPAD_KB*128)-1:0] tb_req_addr,
    input  wire [            VEC_SP_LANES*`NH_SPAD_WORD_W-1:0] tb_req_wdata,
    input  wire [            VEC_SP_LANES*`NH_SPAD_MASK_W-1:0] tb_req_wmask,
    output wire [                        VEC_SP_LANES-1:0] tb_rsp_valid,
    output wire [            VEC_SP_LANES*`NH_SPAD_WORD_W-1:0] tb_rsp_rdata,
    output wire [                        VEC_SP_LANES-1:0] tb_rsp_poison,
    // Scratchpad control and its fault event port
    input  wire                                            scrub_en,
    input  wire                                            inj_arm,
    input  wire                                            inj_double,
    input  wire [                                     6:0] inj_bit0,
    input  wire [                                     6:0] inj_bit1,
    input  wire [                                    31:0] inj_addr,
    output wire                                            inj_done,
    output wire                                            spad_init_done,
    output wire                                            spad_flt_valid,
    output wire [                            `NH_FLT_W-1:0] spad_flt_src,
    output wire [                       `NH_FLT_INFO_W-1:0] spad_flt_info,
    // AXI4 manager
    output wire [                            AXI_ID_W-1:0] m_axi_awid,
    output wire [                      `NH_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                                     7:0] m_axi_awlen,
    output wire [                                     2:0] m_axi_awsize,
    output wire [                                     1:0] m_axi_awburst,
    output wire                                            m_axi_awlock,
    output wire [                                     3:0] m_axi_awcache,
    output wire [                                     2:0] m_axi_awprot,
    output wire [                                     3:0] m_axi_awqos,
    output wire                                            m_axi_awvalid,
    input  wire                                            m_axi_awready,
    output wire [                          AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                        AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                                            m_axi_wlast,
    output wire                                            m_axi_wvalid,
    input  wire                                            m_axi_wready,
    input  wire [                            AXI_ID_W-1:0] m_axi_bid,
    input  wire [                                     1:0] m_axi_bresp,
    input  wire                                            m_axi_bvalid,
    output wire                                            m_axi_bready,
    output wire [                            AXI_ID_W-1:0] m_axi_arid,
    output wire [                      `NH_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                                     7:0] m_axi_arlen,
    output wire [                                     2:0] m_axi_arsize,
    output wire [                                     1:0] m_axi_arburst,
    output wire                                            m_axi_arlock,
    output wire [                                     3:0] m_axi_arcache,
    output wire [                                     2:0] m_axi_arprot,
    output wire [                                     3:0] m_axi_arqos,
    output wire                                            m_axi_arvalid,
    input  wire                                            m_axi_arready,
    input  wire [                            AXI_ID_W-1:0] m_axi_rid,
    input  wire [                          AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                                     1:0] m_axi_rresp,
    input  wire                                            m_axi_rlast,
    input  wire                                            m_axi_rvalid,
    output wire                                            m_axi_rready
);
  localparam integer DMA_LANES = AXI_DATA_W / 64;
  localparam integer WADDR_W = $clog2(SPAD_KB * 128);
  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer MASK_W = `NH_SPAD_MASK_W;
  // SPAD_PRIO reset value of the specification: DMA 2, OPA 3, OPB 3, VEC 2,
  // SEL 1 (2 bits per client in NH_SC_* order).
  localparam [11:0] PRIO_RESET = 12'b00_01_10_11_11_10;

  generate
    if (VEC_SP_LANES < 1 || DMA_LANES < 1) begin : g_check_lanes
      $fatal(1, "nh_dma_harness: at least one testbench lane and one DMA lane");
    end
  endgenerate

  wire                         rst;
  wire [        DMA_LANES-1:0] dma_req_valid;
  wire [        DMA_LANES-1:0] dma_req_ready;
  wire [        DMA_LANES-1:0] dma_req_write;
  wire [DMA_LANES*WADDR_W-1:0] dma_req_addr;
  wire [       AXI_DATA_W-1:0] dma_req_wdata;
  wire [     AXI_DATA_W/8-1:0] dma_req_wmask;
  wire [        DMA_LANES-1:0] dma_rsp_valid;
  wire [       AXI_DATA_W-1:0] dma_rsp_rdata;
  wire [        DMA_LANES-1:0] dma_rsp_poison;
  wire [                  7:0] unused_spad_flt_job;
  wire                         unused_ecc_sbe;
  wire                         unused_ecc_dbe;
  wire [        OPA_LANES-1:0] unused_opa_ready;
  wire [        OPA_LANES-1:0] unused_opa_rsp_valid;
  wire [ OPA_LANES*DATA_W-1:0] unused_opa_rsp_rdata;
  wire [        OPA_LANES-1:0] unused_opa_rsp_poison;
  wire [        OPB_LANES-1:0] unused_opb_ready;
  wire [        OPB_LANES-1:0] unused_opb_rsp_valid;
  wire [ OPB_LANES*DATA_W-1:0] unused_opb_rsp_rdata;
  wire [        OPB_LANES-1:0] unused_opb_rsp_poison;
  wire                         unused_sel_ready;
  wire                         unused_sel_rsp_valid;
  wire [           DATA_W-1:0] unused_sel_rsp_rdata;
  wire                         unused_sel_rsp_poison;

  assign rst = ~rst_n;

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
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_desc        (cmd_desc),
      .cmd_tag         (cmd_tag),
      .cpl_valid       (cpl_valid),
      .cpl_status      (cpl_status),
      .busy            (busy),
      .progress        (progress),
      .abort_req       (abort_req),
      .quiesced        (quiesced),
      .kl_base         (kl_base),
      .kl_shift        (kl_shift),
      .flt_valid       (flt_valid),
      .flt_src         (flt_src),
      .flt_job         (flt_job),
      .flt_info        (flt_info),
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
      .axi_ar_stall    (axi_ar_stall),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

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
      .opa_req_valid ({OPA_LANES{1'b0}}),
      .opa_req_ready (unused_opa_ready),
      .opa_req_write ({OPA_LANES{1'b0}}),
      .opa_req_addr  ({(OPA_LANES * WADDR_W) {1'b0}}),
      .opa_req_wdata ({(OPA_LANES * DATA_W) {1'b0}}),
      .opa_req_wmask ({(OPA_LANES * MASK_W) {1'b0}}),
      .opa_rsp_valid (unused_opa_rsp_valid),
      .opa_rsp_rdata (unused_opa_rsp_rdata),
      .opa_rsp_poison(unused_opa_rsp_poison),
      .opb_req_valid ({OPB_LANES{1'b0}}),
      .opb_req_ready (unused_opb_ready),
      .opb_req_write ({OPB_LANES{1'b0}}),
      .opb_req_addr  ({(OPB_LANES * WADDR_W) {1'b0}}),
      .opb_req_wdata ({(OPB_LANES * DATA_W) {1'b0}}),
      .opb_req_wmask ({(OPB_LANES * MASK_W) {1'b0}}),
      .opb_rsp_valid (unused_opb_rsp_valid),
      .opb_rsp_rdata (unused_opb_rsp_rdata),
      .opb_rsp_poison(unused_opb_rsp_poison),
      .vec_req_valid (tb_req_valid),
      .vec_req_ready (tb_req_ready),
      .vec_req_write (tb_req_write),
      .vec_req_addr  (tb_req_addr),
      .vec_req_wdata (tb_req_wdata),
      .vec_req_wmask (tb_req_wmask),
      .vec_rsp_valid (tb_rsp_valid),
      .vec_rsp_rdata (tb_rsp_rdata),
      .vec_rsp_poison(tb_rsp_poison),
      .sel_req_valid (1'b0),
      .sel_req_ready (unused_sel_ready),
      .sel_req_write (1'b0),
      .sel_req_addr  ({WADDR_W{1'b0}}),
      .sel_req_wdata ({DATA_W{1'b0}}),
      .sel_req_wmask ({MASK_W{1'b0}}),
      .sel_rsp_valid (unused_sel_rsp_valid),
      .sel_rsp_rdata (unused_sel_rsp_rdata),
      .sel_rsp_poison(unused_sel_rsp_poison),
      .scrub_en      (scrub_en),
      .scrub_interval(24'd0),
      .inj_arm       (inj_arm),
      .inj_bank_mode (1'b0),
      .inj_double    (inj_double),
      .inj_bit0      (inj_bit0),
      .inj_bit1      (inj_bit1),
      .inj_addr      (inj_addr),
      .spad_prio     (PRIO_RESET),
      .inj_done      (inj_done),
      .ecc_sbe       (unused_ecc_sbe),
      .ecc_dbe       (unused_ecc_dbe),
      .spad_init_done(spad_init_done),
      .flt_valid     (spad_flt_valid),
      .flt_src       (spad_flt_src),
      .flt_job       (unused_spad_flt_job),
      .flt_info      (spad_flt_info)
  );
endmodule
