// nh_dma_dp: data side of the DMA. Burst issue (nh_dma_issue: AR
// arbitration with the read ID pool and the staging room, builder input),
// the response timers of the read and write ID pools (nh_dma_tmr), the read
// path (nh_dma_rd: R routing, staging, realignment), the W builder and the
// write side (nh_dma_wbld, nh_dma_wr: W buffer, AW, W, B), the halo pad
// writer (nh_dma_fill) and the scratchpad lane issuer (nh_dma_lanes).
// Latency: that of its instances (nh_dma: descriptor to the first ARVALID
// 7 cycles, last R beat to the scratchpad request of its first beat 6).
// Handshakes: ch_bst_*/ch_fill_* valid/ready per channel; reports are
// one-cycle pulses; klr_valid/klr_ready keep-list word reads answered in
// order by klr_rsp_valid; AXI4 and scratchpad ports as the unit interface
// specification. Outputs named after nh_dma's wires (ar_grant .. s2s_ready)
// are observed by the DMA's bound checker only. idle: nothing in flight.
`include "nh_defs.vh"
module nh_dma_dp #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer AXI_ID_W        = 5,
    parameter integer RD_BURSTS       = 16,
    parameter integer WR_BURSTS       = 8,
    parameter integer SPAD_WADDR_W    = 16,
    parameter integer SEQ_W           = 12,
    parameter integer FB_W            = 18,
    // Buffer depths derived by nh_dma (lane FIFOs, staging buffer and its
    // allocation slots, W buffer)
    parameter integer MAIN_DEPTH      = 8,
    parameter integer TAIL_DEPTH      = 8,
    parameter integer RB_DEPTH        = 256,
    parameter integer AQ_DEPTH        = 20,
    parameter integer WB_DEPTH        = 256
) (
    // Clock, reset, abort and the response timer limit
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      abort_req,
    input  wire [                              31:0] axi_timeout,
    // Bursts of the channels
    input  wire [                               3:0] ch_bst_valid,
    output wire [                               3:0] ch_bst_ready,
    input  wire [                             4*2-1:0] ch_bst_dir,
    input  wire [               4*`NH_AXI_ADDR_W-1:0] ch_bst_addr,
    input  wire [                             4*8-1:0] ch_bst_len,
    input  wire [       4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_first,
    input  wire [       4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_last,
    input  wire [              4*(SPAD_WADDR_W+3)-1:0] ch_bst_sbase,
    input  wire [                         4*SEQ_W-1:0] ch_bst_seq,
    // Fill operations of the channels
    input  wire [                               3:0] ch_fill_valid,
    output wire [                               3:0] ch_fill_ready,
    input  wire [              4*(SPAD_WADDR_W+3)-1:0] ch_fill_addr,
    input  wire [                          4*FB_W-1:0] ch_fill_bytes,
    input  wire [                             4*8-1:0] ch_fill_byte,
    // Reports to the channels (pulses naming a channel)
    output wire                                      rd_done_valid,
    output wire [                               1:0] rd_done_chan,
    output wire                                      rd_err_valid,
    output wire [                               1:0] rd_err_chan,
    output wire [                         SEQ_W-1:0] rd_err_seq,
    output wire [                        `NH_ST_W-1:0] rd_err_status,
    output wire [                  `NH_AXI_ADDR_W-1:0] rd_err_addr,
    output wire                                      rd_tmo_valid,
    output wire [                               1:0] rd_tmo_chan,
    output wire [                         SEQ_W-1:0] rd_tmo_seq,
    output wire [                  `NH_AXI_ADDR_W-1:0] rd_tmo_addr,
    output wire                                      wr_done_valid,
    output wire [                               1:0] wr_done_chan,
    output wire                                      wr_err_valid,
    output wire [                               1:0] wr_err_chan,
    output wire [                         SEQ_W-1:0] wr_err_seq,
    output wire [                        `NH_ST_W-1:0] wr_err_status,
    output wire [                  `NH_AXI_ADDR_W-1:0] wr_err_addr,
    output wire                                      wr_tmo_valid,
    output wire [                               1:0] wr_tmo_chan,
    output wire [                         SEQ_W-1:0] wr_tmo_seq,
    output wire [                  `NH_AXI_ADDR_W-1:0] wr_tmo_addr,
    output wire                                      ps_err_valid,
    output wire [                               1:0] ps_err_chan,
    output wire [                         SEQ_W-1:0] ps_err_seq,
    output wire [                  `NH_AXI_ADDR_W-1:0] ps_err_addr,
    output wire                                      fill_done,
    output wire [                               1:0] fill_done_chan,
    output wire [                               3:0] lanes_wr_idle,
    // Keep-list word reads of the shared reader (lane 0)
    input  wire                                      klr_valid,
    output wire                                      klr_ready,
    input  wire [                      SPAD_WADDR_W-1:0] klr_addr,
    output wire                                      klr_rsp_valid,
    // Scratchpad DMA client port
    output wire [                   AXI_DATA_W/64-1:0] dma_req_valid,
    input  wire [                   AXI_DATA_W/64-1:0] dma_req_ready,
    output wire [                   AXI_DATA_W/64-1:0] dma_req_write,
    output wire [  (AXI_DATA_W/64)*SPAD_WADDR_W-1:0] dma_req_addr,
    output wire [                      AXI_DATA_W-1:0] dma_req_wdata,
    output wire [                    AXI_DATA_W/8-1:0] dma_req_wmask,
    input  wire [                   AXI_DATA_W/64-1:0] dma_rsp_valid,
    input  wire [                      AXI_DATA_W-1:0] dma_rsp_rdata,
    input  wire [                   AXI_DATA_W/64-1:0] dma_rsp_poison,
    // Command processor memory port
    input  wire                                      cp_rd_valid,
    output wire                                      cp_rd_ready,
    input  wire [                  `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    input  wire [                               7:0] cp_rd_len,
    output wire                                      cp_rd_data_valid,
    output wire [                      AXI_DATA_W-1:0] cp_rd_data,
    output wire                                      cp_rd_data_last,
    output wire [                               1:0] cp_rd_data_resp,
    input  wire                                      cp_wr_valid,
    output wire                                      cp_wr_ready,
    input  wire [                  `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    input  wire [                               7:0] cp_wr_len,
    input  wire [                    2*AXI_DATA_W-1:0] cp_wr_data,
    input  wire [                  2*AXI_DATA_W/8-1:0] cp_wr_strb,
    output wire                                      cp_wr_resp_valid,
    output wire [                               1:0] cp_wr_resp,
    // AXI4 manager: the signals that are not constant
    output wire [                        AXI_ID_W-1:0] m_axi_awid,
    output wire [                  `NH_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                               7:0] m_axi_awlen,
    output wire                                      m_axi_awvalid,
    input  wire                                      m_axi_awready,
    output wire [                      AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                    AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                                      m_axi_wlast,
    output wire                                      m_axi_wvalid,
    input  wire                                      m_axi_wready,
    input  wire [                        AXI_ID_W-1:0] m_axi_bid,
    input  wire [                               1:0] m_axi_bresp,
    input  wire                                      m_axi_bvalid,
    output wire                                      m_axi_bready,
    output wire [                        AXI_ID_W-1:0] m_axi_arid,
    output wire [                  `NH_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                               7:0] m_axi_arlen,
    output wire                                      m_axi_arvalid,
    input  wire                                      m_axi_arready,
    input  wire [                        AXI_ID_W-1:0] m_axi_rid,
    input  wire [                      AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                               1:0] m_axi_rresp,
    input  wire                                      m_axi_rlast,
    input  wire                                      m_axi_rvalid,
    output wire                                      m_axi_rready,
    // Observed by the bound checker of nh_dma
    output wire [                               4:0] ar_grant,
    output wire                                      ar_load,
    output wire [                               3:0] bl_grant,
    output wire [                         RD_BURSTS:0] rd_id_busy,
    output wire [              $clog2(RD_BURSTS+1)-1:0] rd_free_id,
    output wire [                               7:0] iss_len,
    output wire                                      bl_valid,
    output wire [                               7:0] bl_len,
    output wire [            $clog2(RB_DEPTH+1)-1:0] rb_free,
    output wire                                      aq_room,
    output wire                                      main_valid,
    output wire [          $clog2(MAIN_DEPTH+1)-1:0] main_free,
    output wire                                      tail_valid,
    output wire [          $clog2(TAIL_DEPTH+1)-1:0] tail_free,
    output wire                                      s2s_valid,
    output wire                                      s2s_ready,
    // Nothing in flight (the quiesce condition of the data side)
    output wire                                      idle
);
  localparam integer NCH = 4;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer DMA_LANES = AXI_DATA_W / 64;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer RB_CNT_W = $clog2(RB_DEPTH + 1);
  localparam integer WB_CNT_W = $clog2(WB_DEPTH + 1);
  localparam integer RID_W = $clog2(RD_BURSTS + 1);
  localparam integer WID_W = $clog2(WR_BURSTS + 1);
  generate
    if (AXI_DATA_W < 64 || SPAD_WADDR_W < 4 || AXI_ID_W < RID_W || AXI_ID_W < WID_W ||
        RB_DEPTH < 2 || WB_DEPTH < 2 || AQ_DEPTH < RD_BURSTS) begin : g_check_params
      $fatal(1, "nh_dma_dp: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Burst issue: AR arbitration with the read ID pool, builder input
  // ---------------------------------------------------------------------------
  wire [  RD_BURSTS:0] rd_tmr_eligible;
  wire                ar_valid;
  wire [AXI_ID_W-1:0] ar_id_full;
  wire [      AW-1:0] ar_addr;
  wire [         7:0] ar_len;
  wire                ar_hs;
  wire [   RID_W-1:0] iss_id;
  wire [         1:0] iss_chan;
  wire [   SBA_W-1:0] iss_sbase;
  wire [    BB_W-1:0] iss_first;
  wire [    BB_W-1:0] iss_last;
  wire [   SEQ_W-1:0] iss_seq;
  wire [      AW-1:0] iss_addr;
  wire                bl_load;
  wire                bl_ready;
  wire                bl_s2s;
  wire [      AW-1:0] bl_addr;
  wire [    BB_W-1:0] bl_first;
  wire [    BB_W-1:0] bl_last;
  wire [   SBA_W-1:0] bl_sbase;
  wire [   SEQ_W-1:0] bl_seq;
  wire [         1:0] bl_chan;

  nh_dma_issue #(
      .AXI_DATA_W  (AXI_DATA_W),
      .AXI_ID_W    (AXI_ID_W),
      .RD_BURSTS   (RD_BURSTS),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .SEQ_W       (SEQ_W),
      .RB_CNT_W    (RB_CNT_W)
  ) u_issue (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .ch_bst_valid(ch_bst_valid),
      .ch_bst_ready(ch_bst_ready),
      .ch_bst_dir  (ch_bst_dir),
      .ch_bst_addr (ch_bst_addr),
      .ch_bst_len  (ch_bst_len),
      .ch_bst_first(ch_bst_first),
      .ch_bst_last (ch_bst_last),
      .ch_bst_sbase(ch_bst_sbase),
      .ch_bst_seq  (ch_bst_seq),
      .rd_id_busy  (rd_id_busy),
      .rd_free_id  (rd_free_id),
      .rb_free     (rb_free),
      .aq_room     (aq_room),
      .cp_rd_valid (cp_rd_valid),
      .cp_rd_ready (cp_rd_ready),
      .cp_rd_addr  (cp_rd_addr),
      .cp_rd_len   (cp_rd_len),
      .ar_valid    (ar_valid),
      .ar_ready    (m_axi_arready),
      .ar_id_full  (ar_id_full),
      .ar_addr     (ar_addr),
      .ar_len      (ar_len),
      .ar_hs       (ar_hs),
      .ar_load     (ar_load),
      .ar_grant    (ar_grant),
      .iss_id      (iss_id),
      .iss_chan    (iss_chan),
      .iss_sbase   (iss_sbase),
      .iss_first   (iss_first),
      .iss_last    (iss_last),
      .iss_seq     (iss_seq),
      .iss_addr    (iss_addr),
      .iss_len     (iss_len),
      .bl_valid    (bl_valid),
      .bl_ready    (bl_ready),
      .bl_s2s      (bl_s2s),
      .bl_addr     (bl_addr),
      .bl_len      (bl_len),
      .bl_first    (bl_first),
      .bl_last     (bl_last),
      .bl_sbase    (bl_sbase),
      .bl_seq      (bl_seq),
      .bl_chan     (bl_chan),
      .bl_load     (bl_load),
      .bl_grant    (bl_grant)
  );


  // ---------------------------------------------------------------------------
  // Response timers
  // ---------------------------------------------------------------------------
  reg  [        31:0] now_reg;
  wire                rd_exp_valid;
  wire [   RID_W-1:0] rd_exp_id;
  wire                wr_exp_valid;
  wire [   WID_W-1:0] wr_exp_id;
  wire                aw_hs;
  wire [   WID_W-1:0] aw_hs_id;
  wire [  WR_BURSTS:0] wr_tmr_eligible;

  always @(posedge clk) begin
    if (rst) begin
      now_reg <= 32'd0;
    end else begin
      now_reg <= now_reg + 32'd1;
    end
  end

  nh_dma_tmr #(
      .N   (RD_BURSTS + 1),
      .ID_W(RID_W)
  ) u_rd_tmr (
      .clk        (clk),
      .rst        (rst),
      .now        (now_reg),
      .timeout    (axi_timeout),
      .stamp_valid(ar_hs),
      .stamp_id   (ar_id_full[RID_W-1:0]),
      .eligible   (rd_tmr_eligible),
      .exp_valid  (rd_exp_valid),
      .exp_id     (rd_exp_id)
  );

  nh_dma_tmr #(
      .N   (WR_BURSTS + 1),
      .ID_W(WID_W)
  ) u_wr_tmr (
      .clk        (clk),
      .rst        (rst),
      .now        (now_reg),
      .timeout    (axi_timeout),
      .stamp_valid(aw_hs),
      .stamp_id   (aw_hs_id),
      .eligible   (wr_tmr_eligible),
      .exp_valid  (wr_exp_valid),
      .exp_id     (wr_exp_id)
  );

  // ---------------------------------------------------------------------------
  // Read data path, builder, write side, fill and lanes
  // ---------------------------------------------------------------------------
  wire [ AXI_DATA_W-1:0] s2s_data;
  wire [         BB-1:0] s2s_mask;
  wire [      SBA_W-1:0] s2s_dst;
  wire                 s2s_last;
  wire [            1:0] s2s_chan;
  wire [            1:0] main_chan;
  wire [  DMA_LANES-1:0] main_lane;
  wire [DMA_LANES*WA_W-1:0] main_addr;
  wire [ AXI_DATA_W-1:0] main_data;
  wire [         BB-1:0] main_mask;
  wire [            1:0] tail_chan;
  wire [       WA_W-1:0] tail_addr;
  wire [           63:0] tail_data;
  wire [            7:0] tail_mask;
  wire                 rd_idle;
  wire                 wr_idle;
  wire                 bld_idle;
  wire [ DMA_LANES-1:0] bld_rsp_valid;
  wire                 reads_busy;
  wire                 lanes_idle;
  wire [   WB_CNT_W-1:0] wb_free;
  wire                 rq_room;
  wire                 wb_alloc;
  wire [            8:0] wb_alloc_beats;
  wire                 rq_push;
  wire [         AW-1:0] rq_addr;
  wire [            7:0] rq_len;
  wire [            1:0] rq_chan;
  wire [      SEQ_W-1:0] rq_seq;
  wire                 wb_we;
  wire [ AXI_DATA_W-1:0] wb_data;
  wire [         BB-1:0] wb_strb;
  wire                 rq_done;
  wire                 rdg_valid;
  wire                 rdg_ready;
  wire [  DMA_LANES-1:0] rdg_lane;
  wire [DMA_LANES*WA_W-1:0] rdg_addr;
  wire                 fl_valid;
  wire                 fl_ready;
  wire [  DMA_LANES-1:0] fl_lane;
  wire [DMA_LANES*WA_W-1:0] fl_addr;
  wire [DMA_LANES*8-1:0] fl_mask;
  wire [            7:0] fl_byte;
  wire [            1:0] fl_chan;
  wire                 fl_op_last;

  nh_dma_rd #(
      .AXI_DATA_W  (AXI_DATA_W),
      .AXI_ID_W    (AXI_ID_W),
      .RD_BURSTS   (RD_BURSTS),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .SEQ_W       (SEQ_W),
      .MAIN_DEPTH  (MAIN_DEPTH),
      .TAIL_DEPTH  (TAIL_DEPTH),
      .RB_DEPTH    (RB_DEPTH),
      .AQ_DEPTH    (AQ_DEPTH)
  ) u_rd (
      .clk             (clk),
      .rst             (rst),
      .abort_req       (abort_req),
      .iss_valid       (ar_load),
      .iss_id          (iss_id),
      .iss_chan        (iss_chan),
      .iss_sbase       (iss_sbase),
      .iss_first       (iss_first),
      .iss_last        (iss_last),
      .iss_seq         (iss_seq),
      .iss_addr        (iss_addr),
      .iss_len         (iss_len),
      .rb_free         (rb_free),
      .aq_room         (aq_room),
      .ar_hs           (ar_hs),
      .ar_hs_id        (ar_id_full[RID_W-1:0]),
      .id_busy         (rd_id_busy),
      .tmr_eligible    (rd_tmr_eligible),
      .tmo_valid       (rd_exp_valid),
      .tmo_id          (rd_exp_id),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .s_s2s_valid     (s2s_valid),
      .s_s2s_ready     (s2s_ready),
      .s_s2s_data      (s2s_data),
      .s_s2s_mask      (s2s_mask),
      .s_s2s_dst       (s2s_dst),
      .s_s2s_last      (s2s_last),
      .s_s2s_chan      (s2s_chan),
      .m_main_valid    (main_valid),
      .m_main_chan     (main_chan),
      .m_main_lane     (main_lane),
      .m_main_addr     (main_addr),
      .m_main_data     (main_data),
      .m_main_mask     (main_mask),
      .m_tail_valid    (tail_valid),
      .m_tail_chan     (tail_chan),
      .m_tail_addr     (tail_addr),
      .m_tail_data     (tail_data),
      .m_tail_mask     (tail_mask),
      .main_free       (main_free),
      .tail_free       (tail_free),
      .done_valid      (rd_done_valid),
      .done_chan       (rd_done_chan),
      .err_valid       (rd_err_valid),
      .err_chan        (rd_err_chan),
      .err_seq         (rd_err_seq),
      .err_status      (rd_err_status),
      .err_addr        (rd_err_addr),
      .tmo_err_valid   (rd_tmo_valid),
      .tmo_err_chan    (rd_tmo_chan),
      .tmo_err_seq     (rd_tmo_seq),
      .tmo_err_addr    (rd_tmo_addr),
      .cp_rd_data_valid(cp_rd_data_valid),
      .cp_rd_data      (cp_rd_data),
      .cp_rd_data_last (cp_rd_data_last),
      .cp_rd_data_resp (cp_rd_data_resp),
      .idle            (rd_idle)
  );

  nh_dma_wbld #(
      .AXI_DATA_W  (AXI_DATA_W),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .SEQ_W       (SEQ_W),
      .WB_CNT_W    (WB_CNT_W),
      .TAG_DEPTH   (8),
      .S2S_DEPTH   (4)
  ) u_wbld (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .s_bst_valid   (bl_valid),
      .s_bst_ready   (bl_ready),
      .s_bst_s2s     (bl_s2s),
      .s_bst_addr    (bl_addr),
      .s_bst_len     (bl_len),
      .s_bst_first   (bl_first),
      .s_bst_last    (bl_last),
      .s_bst_sbase   (bl_sbase),
      .s_bst_seq     (bl_seq),
      .s_bst_chan    (bl_chan),
      .wb_free       (wb_free),
      .rq_room       (rq_room),
      .wb_alloc      (wb_alloc),
      .wb_alloc_beats(wb_alloc_beats),
      .rq_push       (rq_push),
      .rq_addr       (rq_addr),
      .rq_len        (rq_len),
      .rq_chan       (rq_chan),
      .rq_seq        (rq_seq),
      .wb_we         (wb_we),
      .wb_data       (wb_data),
      .wb_strb       (wb_strb),
      .rq_done       (rq_done),
      .m_rdg_valid   (rdg_valid),
      .m_rdg_ready   (rdg_ready),
      .m_rdg_lane    (rdg_lane),
      .m_rdg_addr    (rdg_addr),
      .rsp_valid     (bld_rsp_valid),
      .rsp_rdata     (dma_rsp_rdata),
      .rsp_poison    (dma_rsp_poison),
      .m_s2s_valid   (s2s_valid),
      .m_s2s_ready   (s2s_ready),
      .m_s2s_data    (s2s_data),
      .m_s2s_mask    (s2s_mask),
      .m_s2s_dst     (s2s_dst),
      .m_s2s_last    (s2s_last),
      .m_s2s_chan    (s2s_chan),
      .err_valid     (ps_err_valid),
      .err_chan      (ps_err_chan),
      .err_seq       (ps_err_seq),
      .err_addr      (ps_err_addr),
      .idle          (bld_idle)
  );

  nh_dma_wr #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ID_W  (AXI_ID_W),
      .WR_BURSTS (WR_BURSTS),
      .SEQ_W     (SEQ_W),
      .WB_DEPTH  (WB_DEPTH),
      .RQ_DEPTH  (4)
  ) u_wr (
      .clk             (clk),
      .rst             (rst),
      .abort_req       (abort_req),
      .wb_free         (wb_free),
      .rq_room         (rq_room),
      .wb_alloc        (wb_alloc),
      .wb_alloc_beats  (wb_alloc_beats),
      .rq_push         (rq_push),
      .rq_addr         (rq_addr),
      .rq_len          (rq_len),
      .rq_chan         (rq_chan),
      .rq_seq          (rq_seq),
      .wb_we           (wb_we),
      .wb_data         (wb_data),
      .wb_strb         (wb_strb),
      .rq_done         (rq_done),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_ready     (cp_wr_ready),
      .cp_wr_addr      (cp_wr_addr),
      .cp_wr_len       (cp_wr_len),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_strb      (cp_wr_strb),
      .cp_wr_resp_valid(cp_wr_resp_valid),
      .cp_wr_resp      (cp_wr_resp),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .aw_hs           (aw_hs),
      .aw_hs_id        (aw_hs_id),
      .tmr_eligible    (wr_tmr_eligible),
      .tmo_valid       (wr_exp_valid),
      .tmo_id          (wr_exp_id),
      .done_valid      (wr_done_valid),
      .done_chan       (wr_done_chan),
      .err_valid       (wr_err_valid),
      .err_chan        (wr_err_chan),
      .err_seq         (wr_err_seq),
      .err_status      (wr_err_status),
      .err_addr        (wr_err_addr),
      .tmo_err_valid   (wr_tmo_valid),
      .tmo_err_chan    (wr_tmo_chan),
      .tmo_err_seq     (wr_tmo_seq),
      .tmo_err_addr    (wr_tmo_addr),
      .idle            (wr_idle)
  );

  nh_dma_fill #(
      .NCH         (NCH),
      .LANES       (DMA_LANES),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .FB_W        (FB_W)
  ) u_fill (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .s_valid  (ch_fill_valid),
      .s_ready  (ch_fill_ready),
      .s_addr   (ch_fill_addr),
      .s_bytes  (ch_fill_bytes),
      .s_byte   (ch_fill_byte),
      .m_valid  (fl_valid),
      .m_ready  (fl_ready),
      .m_lane   (fl_lane),
      .m_addr   (fl_addr),
      .m_mask   (fl_mask),
      .m_byte   (fl_byte),
      .m_chan   (fl_chan),
      .m_op_last(fl_op_last)
  );

  wire [1:0] klr_rsp_chan;

  assign bld_rsp_valid = dma_rsp_valid & ~{{(DMA_LANES - 1) {1'b0}}, klr_rsp_valid};

  nh_dma_lanes #(
      .NCH         (NCH),
      .LANES       (DMA_LANES),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .MAIN_DEPTH  (MAIN_DEPTH),
      .TAIL_DEPTH  (TAIL_DEPTH)
  ) u_lanes (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .s_main_valid  (main_valid),
      .s_main_chan   (main_chan),
      .s_main_lane   (main_lane),
      .s_main_addr   (main_addr),
      .s_main_data   (main_data),
      .s_main_mask   (main_mask),
      .s_tail_valid  (tail_valid),
      .s_tail_chan   (tail_chan),
      .s_tail_addr   (tail_addr),
      .s_tail_data   (tail_data),
      .s_tail_mask   (tail_mask),
      .main_free     (main_free),
      .tail_free     (tail_free),
      .s_fill_valid  (fl_valid),
      .s_fill_ready  (fl_ready),
      .s_fill_lane   (fl_lane),
      .s_fill_addr   (fl_addr),
      .s_fill_mask   (fl_mask),
      .s_fill_byte   (fl_byte),
      .s_fill_chan   (fl_chan),
      .s_fill_op_last(fl_op_last),
      .s_rdg_valid   (rdg_valid),
      .s_rdg_ready   (rdg_ready),
      .s_rdg_lane    (rdg_lane),
      .s_rdg_addr    (rdg_addr),
      .s_klr_valid   (klr_valid),
      .s_klr_ready   (klr_ready),
      .s_klr_addr    (klr_addr),
      .s_klr_chan    (2'd0),
      .klr_rsp_valid (klr_rsp_valid),
      .klr_rsp_chan  (klr_rsp_chan),
      .dma_req_valid (dma_req_valid),
      .dma_req_ready (dma_req_ready),
      .dma_req_write (dma_req_write),
      .dma_req_addr  (dma_req_addr),
      .dma_req_wdata (dma_req_wdata),
      .dma_req_wmask (dma_req_wmask),
      .fill_done     (fill_done),
      .fill_done_chan(fill_done_chan),
      .wr_idle       (lanes_wr_idle),
      .reads_busy    (reads_busy),
      .idle          (lanes_idle)
  );

  assign m_axi_arvalid = ar_valid;
  assign m_axi_arid    = ar_id_full;
  assign m_axi_araddr  = ar_addr;
  assign m_axi_arlen   = ar_len;

  // Quiesce condition of the data side: no burst, read group, fill or lane
  // access in flight and nothing waiting in the issue or builder registers.
  assign idle = rd_idle && wr_idle && bld_idle && !reads_busy && !ar_valid && lanes_idle &&
      !bl_valid && !fl_valid;

  // The builder's load pulse and the keep-list response channel are not
  // needed (one reader, responses in order).
  wire unused_dp;
  assign unused_dp = ^{bl_load, klr_rsp_chan};
endmodule
