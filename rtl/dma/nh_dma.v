// nh_dma: DMA engine of Nuthatch-NPU. Four channels (engines DMA0..DMA3)
// move 3-D strided tiles between memory and the scratchpad (DIR 0 and 1)
// and within the scratchpad (DIR 2), with halo padding on DIR 0, over one
// AXI4 manager shared with the command processor's memory port. Bursts are
// at most min(MAX_LEN + 1, MAX_BURST_BEATS) beats and never cross 4 KiB.
// Structure: nh_dma_chan x4 (queue, checks, retirement; nh_dma_walk 3-D
// walk and burst split, nh_dma_err error order); nh_dma_klist, the
// keep-list reader shared by the channels (one owner at a time); nh_dma_issue and
// nh_dma_axi_arb (AR/AW arbitration, ID pools); nh_dma_rd (R routing by ID;
// nh_dma_rbuf staging, nh_dma_ralign realignment); nh_dma_wbld, nh_dma_wr
// (W build, buffer, AW, W, B); nh_dma_fill, nh_dma_lanes, nh_dma_tmr.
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
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer DMA_LANES = AXI_DATA_W / 64;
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
  localparam integer RB_CNT_W = $clog2(RB_DEPTH + 1);
  // Allocation slots of the staging buffer: one per read ID in flight and
  // four for bursts that have ended and wait for the drain.
  localparam integer AQ_DEPTH = RD_BURSTS + 4;
  localparam integer WB_CNT_W = $clog2(WB_DEPTH + 1);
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
  // Channels
  // ---------------------------------------------------------------------------
  wire [     NCH-1:0] ch_bst_valid;
  wire [     NCH-1:0] ch_bst_ready;
  wire [   NCH*2-1:0] ch_bst_dir;
  wire [  NCH*AW-1:0] ch_bst_addr;
  wire [   NCH*8-1:0] ch_bst_len;
  wire [NCH*BB_W-1:0] ch_bst_first;
  wire [NCH*BB_W-1:0] ch_bst_last;
  wire [NCH*SBA_W-1:0] ch_bst_sbase;
  wire [NCH*SEQ_W-1:0] ch_bst_seq;
  wire [     NCH-1:0] ch_fill_valid;
  wire [     NCH-1:0] ch_fill_ready;
  wire [NCH*SBA_W-1:0] ch_fill_addr;
  wire [NCH*FB_W-1:0] ch_fill_bytes;
  wire [   NCH*8-1:0] ch_fill_byte;
  wire [     NCH-1:0] ch_flt_valid;
  wire [     NCH-1:0] ch_flt_ready;
  wire [NCH*`NH_FLT_W-1:0] ch_flt_src;
  wire [   NCH*8-1:0] ch_flt_job;
  wire [  NCH*AW-1:0] ch_flt_info;
  wire [     NCH-1:0] ch_idle;
  // Shared keep-list reader: requests, owner, start fields of the channels
  wire [     NCH-1:0] ch_kl_req;
  wire [     NCH-1:0] ch_kl_start;
  wire [   NCH*4-1:0] ch_kl_slot;
  wire [     NCH-1:0] ch_kl_tokens;
  wire [     NCH-1:0] ch_kl_heads;
  wire [  NCH*16-1:0] ch_kl_rows;
  wire [  NCH*16-1:0] ch_kl_planes;
  wire [  NCH*AW-1:0] ch_kl_mem;
  wire [  NCH*32-1:0] ch_kl_mrs;
  wire [  NCH*32-1:0] ch_kl_mps;
  wire [     NCH-1:0] ch_kl_window;
  wire [  NCH*16-1:0] ch_kl_first;
  wire [  NCH*16-1:0] ch_kl_num;
  wire [     NCH-1:0] ch_kl_walk_busy;
  wire [     NCH-1:0] ch_kl_row_pop;
  reg  [     NCH-1:0] kl_own_reg;
  wire                kl_hdr_valid;
  wire                kl_hdr_poison;
  wire [        15:0] kl_hdr_count;
  wire [        15:0] kl_hdr_rows;
  wire [        15:0] kl_hdr_mask;
  wire                kl_row_valid;
  wire [      AW-1:0] kl_row_addr;
  wire                kl_row_derr;
  wire                kl_row_poison;
  wire [   SBA_W-1:0] kl_poison_addr;
  wire                kl_idle;
  wire                klr_valid;
  wire                klr_ready;
  wire [    WA_W-1:0] klr_addr;
  wire                klr_rsp_valid;
  wire [         1:0] klr_rsp_chan;

  // Reports from the data paths
  wire              rd_done_valid;
  wire [       1:0] rd_done_chan;
  wire              rd_err_valid;
  wire [       1:0] rd_err_chan;
  wire [ SEQ_W-1:0] rd_err_seq;
  wire [  ST_W-1:0] rd_err_status;
  wire [    AW-1:0] rd_err_addr;
  wire              rd_tmo_valid;
  wire [       1:0] rd_tmo_chan;
  wire [ SEQ_W-1:0] rd_tmo_seq;
  wire [    AW-1:0] rd_tmo_addr;
  wire              wr_done_valid;
  wire [       1:0] wr_done_chan;
  wire              wr_err_valid;
  wire [       1:0] wr_err_chan;
  wire [ SEQ_W-1:0] wr_err_seq;
  wire [  ST_W-1:0] wr_err_status;
  wire [    AW-1:0] wr_err_addr;
  wire              wr_tmo_valid;
  wire [       1:0] wr_tmo_chan;
  wire [ SEQ_W-1:0] wr_tmo_seq;
  wire [    AW-1:0] wr_tmo_addr;
  wire              ps_err_valid;
  wire [       1:0] ps_err_chan;
  wire [ SEQ_W-1:0] ps_err_seq;
  wire [    AW-1:0] ps_err_addr;
  wire              fill_done;
  wire [       1:0] fill_done_chan;
  wire [   NCH-1:0] lanes_wr_idle;

  genvar gc;
  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_chan
      wire [     NERR-1:0] err_v;
      wire [NERR*SEQ_W-1:0] err_s;
      wire [ NERR*ST_W-1:0] err_st;
      wire [   NERR*AW-1:0] err_a;

      assign err_v = {
        ps_err_valid && (ps_err_chan == gc),
        wr_tmo_valid && (wr_tmo_chan == gc),
        wr_err_valid && (wr_err_chan == gc),
        rd_tmo_valid && (rd_tmo_chan == gc),
        rd_err_valid && (rd_err_chan == gc)
      };
      assign err_s = {ps_err_seq, wr_tmo_seq, wr_err_seq, rd_tmo_seq, rd_err_seq};
      assign err_st = {
        `NH_ST_POISON, `NH_ST_AXI_TIMEOUT, wr_err_status, `NH_ST_AXI_TIMEOUT, rd_err_status
      };
      assign err_a = {ps_err_addr, wr_tmo_addr, wr_err_addr, rd_tmo_addr, rd_err_addr};

      nh_dma_chan #(
          .AXI_DATA_W     (AXI_DATA_W),
          .SPAD_WADDR_W   (SPAD_WADDR_W),
          .SEQ_W          (SEQ_W),
          .CNT_W          (CNT_W),
          .NERR           (NERR),
          .MAX_BURST_BEATS(MAX_BURST_BEATS)
      ) u_chan (
          .clk         (clk),
          .rst         (rst),
          .abort_req   (abort_req),
          .s_cmd_valid (cmd_valid[gc]),
          .s_cmd_ready (cmd_ready[gc]),
          .s_cmd_desc  (cmd_desc[gc*`NH_DESC_W+:`NH_DESC_W]),
          .cpl_valid   (cpl_valid[gc]),
          .cpl_status  (cpl_status[gc*ST_W+:ST_W]),
          .busy        (busy[gc]),
          .progress    (progress[gc]),
          .m_bst_valid (ch_bst_valid[gc]),
          .m_bst_ready (ch_bst_ready[gc]),
          .m_bst_dir   (ch_bst_dir[gc*2+:2]),
          .m_bst_addr  (ch_bst_addr[gc*AW+:AW]),
          .m_bst_len   (ch_bst_len[gc*8+:8]),
          .m_bst_first (ch_bst_first[gc*BB_W+:BB_W]),
          .m_bst_last  (ch_bst_last[gc*BB_W+:BB_W]),
          .m_bst_sbase (ch_bst_sbase[gc*SBA_W+:SBA_W]),
          .m_bst_seq   (ch_bst_seq[gc*SEQ_W+:SEQ_W]),
          .m_fill_valid(ch_fill_valid[gc]),
          .m_fill_ready(ch_fill_ready[gc]),
          .m_fill_addr (ch_fill_addr[gc*SBA_W+:SBA_W]),
          .m_fill_bytes(ch_fill_bytes[gc*FB_W+:FB_W]),
          .m_fill_byte (ch_fill_byte[gc*8+:8]),
          .rd_done     (rd_done_valid && (rd_done_chan == gc)),
          .rd_tmo      (rd_tmo_valid && (rd_tmo_chan == gc)),
          .wr_done     (wr_done_valid && (wr_done_chan == gc)),
          .wr_tmo      (wr_tmo_valid && (wr_tmo_chan == gc)),
          .fill_done   (fill_done && (fill_done_chan == gc)),
          .wr_idle     (lanes_wr_idle[gc]),
          .err_valid   (err_v),
          .err_seq     (err_s),
          .err_status  (err_st),
          .err_addr    (err_a),
          .flt_valid   (ch_flt_valid[gc]),
          .flt_ready   (ch_flt_ready[gc]),
          .flt_src     (ch_flt_src[gc*`NH_FLT_W+:`NH_FLT_W]),
          .flt_job     (ch_flt_job[gc*8+:8]),
          .flt_info    (ch_flt_info[gc*AW+:AW]),
          .kl_req      (ch_kl_req[gc]),
          .kl_gnt      (kl_own_reg[gc]),
          .kl_start    (ch_kl_start[gc]),
          .kl_h_slot   (ch_kl_slot[gc*4+:4]),
          .kl_h_tokens (ch_kl_tokens[gc]),
          .kl_h_heads  (ch_kl_heads[gc]),
          .kl_h_rows   (ch_kl_rows[gc*16+:16]),
          .kl_h_planes (ch_kl_planes[gc*16+:16]),
          .kl_h_mem    (ch_kl_mem[gc*AW+:AW]),
          .kl_h_mrs    (ch_kl_mrs[gc*32+:32]),
          .kl_h_mps    (ch_kl_mps[gc*32+:32]),
          .kl_h_window (ch_kl_window[gc]),
          .kl_h_first  (ch_kl_first[gc*16+:16]),
          .kl_h_num    (ch_kl_num[gc*16+:16]),
          .kl_walk_busy(ch_kl_walk_busy[gc]),
          .kl_hdr_valid(kl_hdr_valid && kl_own_reg[gc]),
          .kl_hdr_poison(kl_hdr_poison),
          .kl_hdr_count(kl_hdr_count),
          .kl_hdr_rows (kl_hdr_rows),
          .kl_hdr_mask (kl_hdr_mask),
          .kl_row_valid(kl_row_valid && kl_own_reg[gc]),
          .kl_row_pop  (ch_kl_row_pop[gc]),
          .kl_row_addr (kl_row_addr),
          .kl_row_derr (kl_row_derr),
          .kl_row_poison(kl_row_poison),
          .kl_poison_addr(kl_poison_addr),
          .kl_idle     (kl_idle || !kl_own_reg[gc]),
          .idle        (ch_idle[gc])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Burst issue: AR arbitration with the read ID pool, builder input
  // ---------------------------------------------------------------------------
  wire [  RD_BURSTS:0] rd_id_busy;
  wire [  RD_BURSTS:0] rd_tmr_eligible;
  wire [   RID_W-1:0] rd_free_id;
  wire [RB_CNT_W-1:0] rb_free;
  wire                aq_room;
  wire                ar_load;
  wire [       NCH:0] ar_grant;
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
  wire [         7:0] iss_len;
  wire                bl_load;
  wire [     NCH-1:0] bl_grant;
  wire                bl_valid;
  wire                bl_ready;
  wire                bl_s2s;
  wire [      AW-1:0] bl_addr;
  wire [         7:0] bl_len;
  wire [    BB_W-1:0] bl_first;
  wire [    BB_W-1:0] bl_last;
  wire [   SBA_W-1:0] bl_sbase;
  wire [   SEQ_W-1:0] bl_seq;
  wire [         1:0] bl_chan;
  integer             c1;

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
  wire                 s2s_valid;
  wire                 s2s_ready;
  wire [ AXI_DATA_W-1:0] s2s_data;
  wire [         BB-1:0] s2s_mask;
  wire [      SBA_W-1:0] s2s_dst;
  wire                 s2s_last;
  wire [            1:0] s2s_chan;
  wire                 main_valid;
  wire [            1:0] main_chan;
  wire [  DMA_LANES-1:0] main_lane;
  wire [DMA_LANES*WA_W-1:0] main_addr;
  wire [ AXI_DATA_W-1:0] main_data;
  wire [         BB-1:0] main_mask;
  wire                 tail_valid;
  wire [            1:0] tail_chan;
  wire [       WA_W-1:0] tail_addr;
  wire [           63:0] tail_data;
  wire [            7:0] tail_mask;
  wire [$clog2(MAIN_DEPTH+1)-1:0] main_free;
  wire [$clog2(TAIL_DEPTH+1)-1:0] tail_free;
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
  reg  [         3:0] kl_s_slot;
  reg                 kl_s_tokens;
  reg                 kl_s_heads;
  reg  [        15:0] kl_s_rows;
  reg  [        15:0] kl_s_planes;
  reg  [      AW-1:0] kl_s_mem;
  reg  [        31:0] kl_s_mrs;
  reg  [        31:0] kl_s_mps;
  reg                 kl_s_window;
  reg  [        15:0] kl_s_first;
  reg  [        15:0] kl_s_num;
  integer             kc;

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

  // Start fields of the owner (one-hot AND-OR; only the owner starts).
  always @* begin
    kl_s_slot   = 4'd0;
    kl_s_tokens = 1'b0;
    kl_s_heads  = 1'b0;
    kl_s_rows   = 16'd0;
    kl_s_planes = 16'd0;
    kl_s_mem    = {AW{1'b0}};
    kl_s_mrs    = 32'd0;
    kl_s_mps    = 32'd0;
    kl_s_window = 1'b0;
    kl_s_first  = 16'd0;
    kl_s_num    = 16'd0;
    for (kc = 0; kc < NCH; kc = kc + 1) begin
      kl_s_slot   = kl_s_slot | (ch_kl_slot[kc*4+:4] & {4{kl_own_reg[kc]}});
      kl_s_tokens = kl_s_tokens | (ch_kl_tokens[kc] & kl_own_reg[kc]);
      kl_s_heads  = kl_s_heads | (ch_kl_heads[kc] & kl_own_reg[kc]);
      kl_s_rows   = kl_s_rows | (ch_kl_rows[kc*16+:16] & {16{kl_own_reg[kc]}});
      kl_s_planes = kl_s_planes | (ch_kl_planes[kc*16+:16] & {16{kl_own_reg[kc]}});
      kl_s_mem    = kl_s_mem | (ch_kl_mem[kc*AW+:AW] & {AW{kl_own_reg[kc]}});
      kl_s_mrs    = kl_s_mrs | (ch_kl_mrs[kc*32+:32] & {32{kl_own_reg[kc]}});
      kl_s_mps    = kl_s_mps | (ch_kl_mps[kc*32+:32] & {32{kl_own_reg[kc]}});
      kl_s_window = kl_s_window | (ch_kl_window[kc] & kl_own_reg[kc]);
      kl_s_first  = kl_s_first | (ch_kl_first[kc*16+:16] & {16{kl_own_reg[kc]}});
      kl_s_num    = kl_s_num | (ch_kl_num[kc*16+:16] & {16{kl_own_reg[kc]}});
    end
  end

  nh_dma_klist #(
      .SPAD_WADDR_W(SPAD_WADDR_W)
  ) u_klist (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .start       ((ch_kl_start & kl_own_reg) != {NCH{1'b0}}),
      .stop        ((ch_kl_walk_busy & kl_own_reg) == {NCH{1'b0}}),
      .h_slot      (kl_s_slot),
      .h_tokens    (kl_s_tokens),
      .h_heads     (kl_s_heads),
      .h_rows      (kl_s_rows),
      .h_planes    (kl_s_planes),
      .h_mem       (kl_s_mem),
      .h_mrs       (kl_s_mrs),
      .h_mps       (kl_s_mps),
      .h_window    (kl_s_window),
      .h_first     (kl_s_first),
      .h_num       (kl_s_num),
      .kl_base     (kl_base),
      .kl_shift    (kl_shift),
      .hdr_valid   (kl_hdr_valid),
      .hdr_poison  (kl_hdr_poison),
      .hdr_count   (kl_hdr_count),
      .hdr_rows    (kl_hdr_rows),
      .hdr_mask    (kl_hdr_mask),
      .row_valid   (kl_row_valid),
      .row_pop     ((ch_kl_row_pop & kl_own_reg) != {NCH{1'b0}}),
      .row_addr    (kl_row_addr),
      .row_desc_err(kl_row_derr),
      .row_poison  (kl_row_poison),
      .poison_addr (kl_poison_addr),
      .rd_valid    (klr_valid),
      .rd_ready    (klr_ready),
      .rd_addr     (klr_addr),
      .rsp_valid   (klr_rsp_valid),
      .rsp_data    (dma_rsp_rdata[63:0]),
      .rsp_poison  (dma_rsp_poison[0]),
      .idle        (kl_idle)
  );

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

  // ---------------------------------------------------------------------------
  // Fault events: one per cycle, round robin over the channels
  // ---------------------------------------------------------------------------
  wire [     NCH-1:0] flt_grant;
  reg                 flt_valid_reg;
  reg  [`NH_FLT_W-1:0] flt_src_reg;
  reg  [         7:0] flt_job_reg;
  reg  [      AW-1:0] flt_info_reg;
  reg  [`NH_FLT_W-1:0] flt_src_sel;
  reg  [         7:0] flt_job_sel;
  reg  [      AW-1:0] flt_info_sel;

  nh_arb_rr #(
      .N(NCH)
  ) u_flt_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (ch_flt_valid),
      .grant  (flt_grant),
      .advance(1'b1)
  );

  assign ch_flt_ready = flt_grant;

  always @* begin
    flt_src_sel  = {`NH_FLT_W{1'b0}};
    flt_job_sel  = 8'd0;
    flt_info_sel = {AW{1'b0}};
    for (c1 = 0; c1 < NCH; c1 = c1 + 1) begin
      flt_src_sel = flt_src_sel |
          (ch_flt_src[c1*`NH_FLT_W+:`NH_FLT_W] & {`NH_FLT_W{flt_grant[c1]}});
      flt_job_sel  = flt_job_sel | (ch_flt_job[c1*8+:8] & {8{flt_grant[c1]}});
      flt_info_sel = flt_info_sel | (ch_flt_info[c1*AW+:AW] & {AW{flt_grant[c1]}});
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid_reg <= 1'b0;
    end else begin
      flt_valid_reg <= (ch_flt_valid != {NCH{1'b0}});
    end
  end

  // Event payload (datapath): loads only in a cycle with an event and is
  // qualified by flt_valid_reg at the fault manager.
  always @(posedge clk) begin
    if (ch_flt_valid != {NCH{1'b0}}) begin
      flt_src_reg  <= flt_src_sel;
      flt_job_reg  <= flt_job_sel;
      flt_info_reg <= flt_info_sel;
    end
  end

  assign flt_valid = flt_valid_reg;
  assign flt_src   = flt_src_reg;
  assign flt_job   = flt_job_reg;
  assign flt_info  = flt_info_reg;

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
      quiesced_reg <= abort_req && rd_idle && wr_idle && bld_idle && !reads_busy && !ar_valid &&
          lanes_idle && !bl_valid && !fl_valid && kl_idle &&
          (ch_idle == {NCH{1'b1}});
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
  assign m_axi_arvalid = ar_valid;
  assign m_axi_arid    = ar_id_full;
  assign m_axi_araddr  = ar_addr;
  assign m_axi_arlen   = ar_len;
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
  wire unused_top;
  assign unused_top = ^{cmd_tag, bl_load, bl_grant, ar_grant, rd_free_id, klr_rsp_chan};
endmodule
