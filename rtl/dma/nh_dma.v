// nh_dma: DMA engine of Nuthatch-NPU. Four channels (engines DMA0..DMA3)
// move 3-D strided tiles between memory and the scratchpad (DIR 0 and 1)
// and within the scratchpad (DIR 2), with halo padding on DIR 0, over one
// AXI4 manager shared with the command processor's memory port. Bursts are
// at most min(MAX_LEN + 1, MAX_BURST_BEATS) beats and never cross 4 KiB.
// Structure: nh_dma_ctl (channels, shared keep-list reader, fault events),
// nh_dma_dp (burst issue, timers, read path, W builder and write side, fill,
// lanes); here the keep-list reader's owner, quiesce, performance pulses and
// the constant AXI attributes.
// Latency: descriptor handshake to the first ARVALID 7 cycles; AR issue up
// to one per cycle; a read burst's last R handshake to the scratchpad
// request of its first beat 6 cycles.
// Handshakes: engine, scratchpad and command processor ports as the unit
// interface specification; every output from a flop; RREADY and BREADY
// high after reset (staging room is reserved at the AR grant). abort_req
// stops all new work; quiesced rises when no burst and no scratchpad read
// is outstanding.
`include "nh_defs.vh"
module nh_dma #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer AXI_ID_W        = 5,
    parameter integer RD_BURSTS       = 16,
    parameter integer WR_BURSTS       = 8,
    parameter integer SPAD_KB         = 512,
    parameter integer MAX_BURST_BEATS = 256
) (
    // Clock and reset
    input  wire                                        clk,
    input  wire                                        rst,
    // Engine issue ports DMA0..DMA3
    input  wire [                                 3:0] cmd_valid,
    output wire [                                 3:0] cmd_ready,
    input  wire [                    4*`NH_DESC_W-1:0] cmd_desc,
    input  wire [                              4*4-1:0] cmd_tag,
    output wire [                                 3:0] cpl_valid,
    output wire [                      4*`NH_ST_W-1:0] cpl_status,
    output wire [                                 3:0] busy,
    output wire [                                 3:0] progress,
    input  wire                                        abort_req,
    output wire [                                 3:0] quiesced,
    // Keep-list slots: slot s is at scratchpad byte address kl_base + (s << kl_shift)
    input  wire [               $clog2(SPAD_KB*128)+2:0] kl_base,
    input  wire [                                 4:0] kl_shift,
    // Fault event port
    output wire                                        flt_valid,
    output wire [                        `NH_FLT_W-1:0] flt_src,
    output wire [                                 7:0] flt_job,
    output wire [                   `NH_FLT_INFO_W-1:0] flt_info,
    // Scratchpad DMA client port
    output wire [                   AXI_DATA_W/64-1:0] dma_req_valid,
    input  wire [                   AXI_DATA_W/64-1:0] dma_req_ready,
    output wire [                   AXI_DATA_W/64-1:0] dma_req_write,
    output wire [(AXI_DATA_W/64)*$clog2(SPAD_KB*128)-1:0] dma_req_addr,
    output wire [                      AXI_DATA_W-1:0] dma_req_wdata,
    output wire [                    AXI_DATA_W/8-1:0] dma_req_wmask,
    input  wire [                   AXI_DATA_W/64-1:0] dma_rsp_valid,
    input  wire [                      AXI_DATA_W-1:0] dma_rsp_rdata,
    input  wire [                   AXI_DATA_W/64-1:0] dma_rsp_poison,
    // Command processor memory port
    input  wire                                        cp_rd_valid,
    output wire                                        cp_rd_ready,
    input  wire [                  `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    input  wire [                                 7:0] cp_rd_len,
    output wire                                        cp_rd_data_valid,
    output wire [                      AXI_DATA_W-1:0] cp_rd_data,
    output wire                                        cp_rd_data_last,
    output wire [                                 1:0] cp_rd_data_resp,
    input  wire                                        cp_wr_valid,
    output wire                                        cp_wr_ready,
    input  wire [                  `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    input  wire [                                 7:0] cp_wr_len,
    input  wire [                    2*AXI_DATA_W-1:0] cp_wr_data,
    input  wire [                  2*AXI_DATA_W/8-1:0] cp_wr_strb,
    output wire                                        cp_wr_resp_valid,
    output wire [                                 1:0] cp_wr_resp,
    // Register file: response timer limit and performance pulses
    input  wire [                                31:0] axi_timeout,
    output wire                                        axi_rd_beat,
    output wire                                        axi_wr_beat,
    output wire                                        axi_ar_stall,
    // AXI4 manager
    output wire [                        AXI_ID_W-1:0] m_axi_awid,
    output wire [                  `NH_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                                 7:0] m_axi_awlen,
    output wire [                                 2:0] m_axi_awsize,
    output wire [                                 1:0] m_axi_awburst,
    output wire                                        m_axi_awlock,
    output wire [                                 3:0] m_axi_awcache,
    output wire [                                 2:0] m_axi_awprot,
    output wire [                                 3:0] m_axi_awqos,
    output wire                                        m_axi_awvalid,
    input  wire                                        m_axi_awready,
    output wire [                      AXI_DATA_W-1:0] m_axi_wdata,
    output wire [                    AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                                        m_axi_wlast,
    output wire                                        m_axi_wvalid,
    input  wire                                        m_axi_wready,
    input  wire [                        AXI_ID_W-1:0] m_axi_bid,
    input  wire [                                 1:0] m_axi_bresp,
    input  wire                                        m_axi_bvalid,
    output wire                                        m_axi_bready,
    output wire [                        AXI_ID_W-1:0] m_axi_arid,
    output wire [                  `NH_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                                 7:0] m_axi_arlen,
    output wire [                                 2:0] m_axi_arsize,
    output wire [                                 1:0] m_axi_arburst,
    output wire                                        m_axi_arlock,
    output wire [                                 3:0] m_axi_arcache,
    output wire [                                 2:0] m_axi_arprot,
    output wire [                                 3:0] m_axi_arqos,
    output wire                                        m_axi_arvalid,
    input  wire                                        m_axi_arready,
    input  wire [                        AXI_ID_W-1:0] m_axi_rid,
    input  wire [                      AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                                 1:0] m_axi_rresp,
    input  wire                                        m_axi_rlast,
    input  wire                                        m_axi_rvalid,
    output wire                                        m_axi_rready
);
  localparam integer NCH = 4;
  localparam integer SPAD_WADDR_W = $clog2(SPAD_KB * 128);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer ST_W = `NH_ST_W;
  localparam integer SEQ_W = 12;
  localparam integer CNT_W = 10;
  localparam integer NERR = 5;
  localparam integer MAIN_DEPTH = 8;
  localparam integer TAIL_DEPTH = 8;
  // Byte count of one fill operation: a full pad row (left pad, row and
  // right pad, each up to 65535 bytes) fits in 18 bits.
  localparam integer FB_W = 18;
  // Largest burst: the 4 KiB page or the configuration's burst cap.
  localparam integer MAXB = (4096 / BB < MAX_BURST_BEATS) ? 4096 / BB : MAX_BURST_BEATS;
  // Buffer sizing: one largest burst per ID of the pool, at most 256 beats
  // (more than a 100-cycle read latency plus one burst waiting for its
  // drain), never less than one largest burst; rounded up to a power of
  // two. The staging buffer must hold whole bursts (a read burst is written
  // only after its last beat) and the W buffer too (AW waits for the whole
  // burst's data). Macrocell: 256 beats each (RAM); smallcell with 16-beat
  // bursts: 64 x 64 bits of staging and 32 x 72 bits of W buffer (flops).
  localparam integer BUF_MIN = (MAXB < 2) ? 2 : MAXB;
  localparam integer RB_WANT = (RD_BURSTS * MAXB < 256) ? RD_BURSTS * MAXB : 256;
  localparam integer WB_WANT = (WR_BURSTS * MAXB < 256) ? WR_BURSTS * MAXB : 256;
  localparam integer RB_DEPTH = 1 << $clog2((RB_WANT < BUF_MIN) ? BUF_MIN : RB_WANT);
  localparam integer WB_DEPTH = 1 << $clog2((WB_WANT < BUF_MIN) ? BUF_MIN : WB_WANT);
  // Allocation slots of the staging buffer: one per read ID in flight and
  // four for bursts that have ended and wait for the drain.
  localparam integer AQ_DEPTH = RD_BURSTS + 4;
  localparam integer RID_W = $clog2(RD_BURSTS + 1);
  localparam integer WID_W = $clog2(WR_BURSTS + 1);
  localparam [2:0] AX_SIZE = BB_W[2:0];
  localparam [3:0] AX_CACHE = 4'b0011;
  generate
    if (AXI_DATA_W < 64 || AXI_DATA_W > 1024 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0) begin :
        g_check_data_w
      $fatal(1, "nh_dma: AXI_DATA_W must be a power of two from 64 to 1024");
    end
    if (RD_BURSTS < 1 || RD_BURSTS > 64 || WR_BURSTS < 1 || WR_BURSTS > 64) begin : g_check_bursts
      $fatal(1, "nh_dma: RD_BURSTS and WR_BURSTS must be 1..64");
    end
    if (AXI_ID_W < RID_W || AXI_ID_W < WID_W) begin : g_check_id_w
      $fatal(1, "nh_dma: AXI_ID_W below clog2(RD_BURSTS+1) or clog2(WR_BURSTS+1)");
    end
    if (SPAD_KB < 1 || (SPAD_KB & (SPAD_KB - 1)) != 0 || SBA_W > 32) begin : g_check_spad
      $fatal(1, "nh_dma: SPAD_KB must be a power of two with byte addresses of 32 bits at most");
    end
    if (MAX_BURST_BEATS < 1 || MAX_BURST_BEATS > 256) begin : g_check_burst_cap
      $fatal(1, "nh_dma: MAX_BURST_BEATS must be 1..256");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Wires between the control side and the data side
  // ---------------------------------------------------------------------------
  wire [       NCH-1:0] ch_bst_valid;
  wire [       NCH-1:0] ch_bst_ready;
  wire [     NCH*2-1:0] ch_bst_dir;
  wire [    NCH*AW-1:0] ch_bst_addr;
  wire [     NCH*8-1:0] ch_bst_len;
  wire [  NCH*BB_W-1:0] ch_bst_first;
  wire [  NCH*BB_W-1:0] ch_bst_last;
  wire [ NCH*SBA_W-1:0] ch_bst_sbase;
  wire [ NCH*SEQ_W-1:0] ch_bst_seq;
  wire [       NCH-1:0] ch_fill_valid;
  wire [       NCH-1:0] ch_fill_ready;
  wire [ NCH*SBA_W-1:0] ch_fill_addr;
  wire [  NCH*FB_W-1:0] ch_fill_bytes;
  wire [     NCH*8-1:0] ch_fill_byte;
  wire                  rd_done_valid;
  wire [           1:0] rd_done_chan;
  wire                  rd_err_valid;
  wire [           1:0] rd_err_chan;
  wire [     SEQ_W-1:0] rd_err_seq;
  wire [      ST_W-1:0] rd_err_status;
  wire [        AW-1:0] rd_err_addr;
  wire                  rd_tmo_valid;
  wire [           1:0] rd_tmo_chan;
  wire [     SEQ_W-1:0] rd_tmo_seq;
  wire [        AW-1:0] rd_tmo_addr;
  wire                  wr_done_valid;
  wire [           1:0] wr_done_chan;
  wire                  wr_err_valid;
  wire [           1:0] wr_err_chan;
  wire [     SEQ_W-1:0] wr_err_seq;
  wire [      ST_W-1:0] wr_err_status;
  wire [        AW-1:0] wr_err_addr;
  wire                  wr_tmo_valid;
  wire [           1:0] wr_tmo_chan;
  wire [     SEQ_W-1:0] wr_tmo_seq;
  wire [        AW-1:0] wr_tmo_addr;
  wire                  ps_err_valid;
  wire [           1:0] ps_err_chan;
  wire [     SEQ_W-1:0] ps_err_seq;
  wire [        AW-1:0] ps_err_addr;
  wire                  fill_done;
  wire [           1:0] fill_done_chan;
  wire [       NCH-1:0] lanes_wr_idle;
  wire                  klr_valid;
  wire                  klr_ready;
  wire [SPAD_WADDR_W-1:0] klr_addr;
  wire                  klr_rsp_valid;
  wire [       NCH-1:0] ch_idle;
  wire                  dp_idle;
  // Shared keep-list reader: requests, starts, walks and reader state
  wire [       NCH-1:0] ch_kl_req;
  wire [       NCH-1:0] ch_kl_start;
  wire [       NCH-1:0] ch_kl_walk_busy;
  wire                  kl_idle;
  reg  [       NCH-1:0] kl_own_reg;
  // Observed by the bound checker: issue, builder input, staging room, lane
  // FIFOs, the DIR 2 path and the fault event grant
  wire [         NCH:0] ar_grant;
  wire                  ar_load;
  wire [       NCH-1:0] bl_grant;
  wire [   RD_BURSTS:0] rd_id_busy;
  wire [     RID_W-1:0] rd_free_id;
  wire [           7:0] iss_len;
  wire                  bl_valid;
  wire [           7:0] bl_len;
  wire [$clog2(RB_DEPTH+1)-1:0] rb_free;
  wire                  aq_room;
  wire                  main_valid;
  wire [$clog2(MAIN_DEPTH+1)-1:0] main_free;
  wire                  tail_valid;
  wire [$clog2(TAIL_DEPTH+1)-1:0] tail_free;
  wire                  s2s_valid;
  wire                  s2s_ready;
  wire [       NCH-1:0] flt_grant;

  // ---------------------------------------------------------------------------
  // Control side: channels, keep-list reader, fault events
  // ---------------------------------------------------------------------------
  nh_dma_ctl #(
      .AXI_DATA_W     (AXI_DATA_W),
      .SPAD_WADDR_W   (SPAD_WADDR_W),
      .SEQ_W          (SEQ_W),
      .CNT_W          (CNT_W),
      .NERR           (NERR),
      .FB_W           (FB_W),
      .MAX_BURST_BEATS(MAX_BURST_BEATS)
  ) u_ctl (
      .clk            (clk),
      .rst            (rst),
      .abort_req      (abort_req),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd_desc       (cmd_desc),
      .cpl_valid      (cpl_valid),
      .cpl_status     (cpl_status),
      .busy           (busy),
      .progress       (progress),
      .kl_base        (kl_base),
      .kl_shift       (kl_shift),
      .ch_kl_req      (ch_kl_req),
      .kl_own         (kl_own_reg),
      .ch_kl_start    (ch_kl_start),
      .ch_kl_walk_busy(ch_kl_walk_busy),
      .kl_idle        (kl_idle),
      .ch_bst_valid   (ch_bst_valid),
      .ch_bst_ready   (ch_bst_ready),
      .ch_bst_dir     (ch_bst_dir),
      .ch_bst_addr    (ch_bst_addr),
      .ch_bst_len     (ch_bst_len),
      .ch_bst_first   (ch_bst_first),
      .ch_bst_last    (ch_bst_last),
      .ch_bst_sbase   (ch_bst_sbase),
      .ch_bst_seq     (ch_bst_seq),
      .ch_fill_valid  (ch_fill_valid),
      .ch_fill_ready  (ch_fill_ready),
      .ch_fill_addr   (ch_fill_addr),
      .ch_fill_bytes  (ch_fill_bytes),
      .ch_fill_byte   (ch_fill_byte),
      .rd_done_valid  (rd_done_valid),
      .rd_done_chan   (rd_done_chan),
      .rd_err_valid   (rd_err_valid),
      .rd_err_chan    (rd_err_chan),
      .rd_err_seq     (rd_err_seq),
      .rd_err_status  (rd_err_status),
      .rd_err_addr    (rd_err_addr),
      .rd_tmo_valid   (rd_tmo_valid),
      .rd_tmo_chan    (rd_tmo_chan),
      .rd_tmo_seq     (rd_tmo_seq),
      .rd_tmo_addr    (rd_tmo_addr),
      .wr_done_valid  (wr_done_valid),
      .wr_done_chan   (wr_done_chan),
      .wr_err_valid   (wr_err_valid),
      .wr_err_chan    (wr_err_chan),
      .wr_err_seq     (wr_err_seq),
      .wr_err_status  (wr_err_status),
      .wr_err_addr    (wr_err_addr),
      .wr_tmo_valid   (wr_tmo_valid),
      .wr_tmo_chan    (wr_tmo_chan),
      .wr_tmo_seq     (wr_tmo_seq),
      .wr_tmo_addr    (wr_tmo_addr),
      .ps_err_valid   (ps_err_valid),
      .ps_err_chan    (ps_err_chan),
      .ps_err_seq     (ps_err_seq),
      .ps_err_addr    (ps_err_addr),
      .fill_done      (fill_done),
      .fill_done_chan (fill_done_chan),
      .lanes_wr_idle  (lanes_wr_idle),
      .klr_valid      (klr_valid),
      .klr_ready      (klr_ready),
      .klr_addr       (klr_addr),
      .klr_rsp_valid  (klr_rsp_valid),
      .klr_rsp_data   (dma_rsp_rdata[63:0]),
      .klr_rsp_poison (dma_rsp_poison[0]),
      .flt_valid      (flt_valid),
      .flt_src        (flt_src),
      .flt_job        (flt_job),
      .flt_info       (flt_info),
      .flt_grant      (flt_grant),
      .ch_idle        (ch_idle)
  );

  // ---------------------------------------------------------------------------
  // Data side: issue, timers, read path, write side, fill, lanes
  // ---------------------------------------------------------------------------
  nh_dma_dp #(
      .AXI_DATA_W  (AXI_DATA_W),
      .AXI_ID_W    (AXI_ID_W),
      .RD_BURSTS   (RD_BURSTS),
      .WR_BURSTS   (WR_BURSTS),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .SEQ_W       (SEQ_W),
      .FB_W        (FB_W),
      .MAIN_DEPTH  (MAIN_DEPTH),
      .TAIL_DEPTH  (TAIL_DEPTH),
      .RB_DEPTH    (RB_DEPTH),
      .AQ_DEPTH    (AQ_DEPTH),
      .WB_DEPTH    (WB_DEPTH)
  ) u_dp (
      .clk             (clk),
      .rst             (rst),
      .abort_req       (abort_req),
      .axi_timeout     (axi_timeout),
      .ch_bst_valid    (ch_bst_valid),
      .ch_bst_ready    (ch_bst_ready),
      .ch_bst_dir      (ch_bst_dir),
      .ch_bst_addr     (ch_bst_addr),
      .ch_bst_len      (ch_bst_len),
      .ch_bst_first    (ch_bst_first),
      .ch_bst_last     (ch_bst_last),
      .ch_bst_sbase    (ch_bst_sbase),
      .ch_bst_seq      (ch_bst_seq),
      .ch_fill_valid   (ch_fill_valid),
      .ch_fill_ready   (ch_fill_ready),
      .ch_fill_addr    (ch_fill_addr),
      .ch_fill_bytes   (ch_fill_bytes),
      .ch_fill_byte    (ch_fill_byte),
      .rd_done_valid   (rd_done_valid),
      .rd_done_chan    (rd_done_chan),
      .rd_err_valid    (rd_err_valid),
      .rd_err_chan     (rd_err_chan),
      .rd_err_seq      (rd_err_seq),
      .rd_err_status   (rd_err_status),
      .rd_err_addr     (rd_err_addr),
      .rd_tmo_valid    (rd_tmo_valid),
      .rd_tmo_chan     (rd_tmo_chan),
      .rd_tmo_seq      (rd_tmo_seq),
      .rd_tmo_addr     (rd_tmo_addr),
      .wr_done_valid   (wr_done_valid),
      .wr_done_chan    (wr_done_chan),
      .wr_err_valid    (wr_err_valid),
      .wr_err_chan     (wr_err_chan),
      .wr_err_seq      (wr_err_seq),
      .wr_err_status   (wr_err_status),
      .wr_err_addr     (wr_err_addr),
      .wr_tmo_valid    (wr_tmo_valid),
      .wr_tmo_chan     (wr_tmo_chan),
      .wr_tmo_seq      (wr_tmo_seq),
      .wr_tmo_addr     (wr_tmo_addr),
      .ps_err_valid    (ps_err_valid),
      .ps_err_chan     (ps_err_chan),
      .ps_err_seq      (ps_err_seq),
      .ps_err_addr     (ps_err_addr),
      .fill_done       (fill_done),
      .fill_done_chan  (fill_done_chan),
      .lanes_wr_idle   (lanes_wr_idle),
      .klr_valid       (klr_valid),
      .klr_ready       (klr_ready),
      .klr_addr        (klr_addr),
      .klr_rsp_valid   (klr_rsp_valid),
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
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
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
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .ar_grant        (ar_grant),
      .ar_load         (ar_load),
      .bl_grant        (bl_grant),
      .rd_id_busy      (rd_id_busy),
      .rd_free_id      (rd_free_id),
      .iss_len         (iss_len),
      .bl_valid        (bl_valid),
      .bl_len          (bl_len),
      .rb_free         (rb_free),
      .aq_room         (aq_room),
      .main_valid      (main_valid),
      .main_free       (main_free),
      .tail_valid      (tail_valid),
      .tail_free       (tail_free),
      .s2s_valid       (s2s_valid),
      .s2s_ready       (s2s_ready),
      .idle            (dp_idle)
  );

  // ---------------------------------------------------------------------------
  // Shared keep-list reader
  // ---------------------------------------------------------------------------
  // A channel whose queue head reads a keep-list slot requests the reader;
  // a free reader is granted round robin (kl_own_reg, one-hot), the owner
  // takes its descriptor in the first cycle of the grant and starts the
  // reader, and the reader is free again once it has started, the owner's
  // walk has ended and the reader is idle (its reads have returned). Other
  // channels' keep-list descriptors wait at their queue heads; their plain
  // transfers go on. Abort frees the reader.
  wire [     NCH-1:0] kl_pick;
  wire                kl_free;
  wire                kl_release;
  reg                 kl_started_reg;
  reg  [     NCH-1:0] kl_own_next;

  assign kl_free    = (kl_own_reg == {NCH{1'b0}});
  assign kl_release = kl_started_reg && kl_idle && ((ch_kl_walk_busy & kl_own_reg) == {NCH{1'b0}});

  nh_arb_rr #(
      .N(NCH)
  ) u_kl_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (ch_kl_req & {NCH{kl_free}}),
      .grant  (kl_pick),
      .advance(kl_free)
  );

  always @* begin
    kl_own_next = kl_own_reg;
    if (abort_req || kl_release) begin
      kl_own_next = {NCH{1'b0}};
    end else if (kl_free) begin
      kl_own_next = kl_pick;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      kl_own_reg     <= {NCH{1'b0}};
      kl_started_reg <= 1'b0;
    end else begin
      kl_own_reg <= kl_own_next;
      if (abort_req || kl_release) begin
        kl_started_reg <= 1'b0;
      end else if (ch_kl_start != {NCH{1'b0}}) begin
        kl_started_reg <= 1'b1;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Quiesce and performance pulses
  // ---------------------------------------------------------------------------
  reg quiesced_reg;
  reg rd_beat_reg;
  reg wr_beat_reg;
  reg ar_stall_reg;

  always @(posedge clk) begin
    if (rst) begin
      quiesced_reg <= 1'b0;
      rd_beat_reg  <= 1'b0;
      wr_beat_reg  <= 1'b0;
      ar_stall_reg <= 1'b0;
    end else begin
      quiesced_reg <= abort_req && dp_idle && kl_idle && (ch_idle == {NCH{1'b1}});
      rd_beat_reg  <= m_axi_rvalid & m_axi_rready;
      wr_beat_reg  <= m_axi_wvalid & m_axi_wready;
      ar_stall_reg <= m_axi_arvalid & ~m_axi_arready;
    end
  end

  assign quiesced      = {NCH{quiesced_reg}};
  assign axi_rd_beat   = rd_beat_reg;
  assign axi_wr_beat   = wr_beat_reg;
  assign axi_ar_stall  = ar_stall_reg;

  // AXI address channel attributes and payload.
  assign m_axi_arsize  = AX_SIZE;
  assign m_axi_arburst = `NH_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AX_CACHE;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;
  assign m_axi_awsize  = AX_SIZE;
  assign m_axi_awburst = `NH_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AX_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;

  // The queue slot tag is not needed: completions are returned in order.
  // Grant vectors are observed by the bound checker.

  // The queue slot tag is not needed: completions are returned in order.
  // Grant vectors, the builder input and the lane FIFO levels are observed
  // by the bound checker.
  wire unused_top;
  assign unused_top = ^{cmd_tag, bl_grant, ar_grant, rd_free_id, ar_load, rd_id_busy, iss_len,
                        bl_valid, bl_len, rb_free, aq_room, main_valid, main_free, tail_valid,
                        tail_free, s2s_valid, s2s_ready, flt_grant};
endmodule
