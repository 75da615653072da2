// nh_dma_ctl: control side of the DMA. The four channels (nh_dma_chan:
// queue, descriptor checks, walk, error order, completion), the routing of
// the data paths' done and error reports to their channels, the KLR
// keep-list readers (nh_dma_klist) with the start fields of each reader's
// owner, the merge of their word reads onto one lane source (round robin,
// tagged with the reader) and the fault events of the channels, one per
// cycle round robin. The readers' owner registers are nh_dma's.
// Latency: a channel's fault event to flt_valid 1 cycle (registered);
// every other path is that of its instance.
// Handshakes: engine issue ports as the unit interface specification;
// ch_bst_*/ch_fill_* valid/ready per channel; reports are one-cycle pulses;
// klr_valid/klr_ready scratchpad word reads of the keep-list readers (klr_chan
// names the reader), answered in order by klr_rsp_valid with the reader in
// klr_rsp_chan; ch_kl_req held until kl_own, ch_kl_start a pulse.
`include "nh_defs.vh"
module nh_dma_ctl #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer SPAD_WADDR_W    = 16,
    parameter integer SEQ_W           = 12,
    parameter integer CNT_W           = 10,
    parameter integer NERR            = 5,
    parameter integer FB_W            = 18,
    parameter integer MAX_BURST_BEATS = 256,
    parameter integer KLR             = 2
) (
    // Clock, reset and abort
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               abort_req,
    // Engine issue ports DMA0..DMA3
    input  wire [                        3:0] cmd_valid,
    output wire [                        3:0] cmd_ready,
    input  wire [           4*`NH_DESC_W-1:0] cmd_desc,
    output wire [                        3:0] cpl_valid,
    output wire [             4*`NH_ST_W-1:0] cpl_status,
    output wire [                        3:0] busy,
    output wire [                        3:0] progress,
    // Keep-list slot location (registers KL_BASE, KL_SHIFT)
    input  wire [         SPAD_WADDR_W+2:0] kl_base,
    input  wire [                        4:0] kl_shift,
    // Keep-list readers: requests, owners (nh_dma's registers, reader r's
    // one-hot owner in bits 4r+3:4r), starts, walks, readers idle
    output wire [                        3:0] ch_kl_req,
    input  wire [                    KLR*4-1:0] kl_own,
    output wire [                        3:0] ch_kl_start,
    output wire [                        3:0] ch_kl_walk_busy,
    output wire [                      KLR-1:0] kl_idle,
    // Bursts of the channels
    output wire [                        3:0] ch_bst_valid,
    input  wire [                        3:0] ch_bst_ready,
    output wire [                      4*2-1:0] ch_bst_dir,
    output wire [        4*`NH_AXI_ADDR_W-1:0] ch_bst_addr,
    output wire [                      4*8-1:0] ch_bst_len,
    output wire [4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_first,
    output wire [4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_last,
    output wire [       4*(SPAD_WADDR_W+3)-1:0] ch_bst_sbase,
    output wire [                  4*SEQ_W-1:0] ch_bst_seq,
    // Fill operations of the channels
    output wire [                        3:0] ch_fill_valid,
    input  wire [                        3:0] ch_fill_ready,
    output wire [       4*(SPAD_WADDR_W+3)-1:0] ch_fill_addr,
    output wire [                   4*FB_W-1:0] ch_fill_bytes,
    output wire [                      4*8-1:0] ch_fill_byte,
    // Reports of the data paths (pulses naming a channel)
    input  wire                               rd_done_valid,
    input  wire [                        1:0] rd_done_chan,
    input  wire                               rd_err_valid,
    input  wire [                        1:0] rd_err_chan,
    input  wire [                  SEQ_W-1:0] rd_err_seq,
    input  wire [                 `NH_ST_W-1:0] rd_err_status,
    input  wire [           `NH_AXI_ADDR_W-1:0] rd_err_addr,
    input  wire                               rd_tmo_valid,
    input  wire [                        1:0] rd_tmo_chan,
    input  wire [                  SEQ_W-1:0] rd_tmo_seq,
    input  wire [           `NH_AXI_ADDR_W-1:0] rd_tmo_addr,
    input  wire                               wr_done_valid,
    input  wire [                        1:0] wr_done_chan,
    input  wire                               wr_err_valid,
    input  wire [                        1:0] wr_err_chan,
    input  wire [                  SEQ_W-1:0] wr_err_seq,
    input  wire [                 `NH_ST_W-1:0] wr_err_status,
    input  wire [           `NH_AXI_ADDR_W-1:0] wr_err_addr,
    input  wire                               wr_tmo_valid,
    input  wire [                        1:0] wr_tmo_chan,
    input  wire [                  SEQ_W-1:0] wr_tmo_seq,
    input  wire [           `NH_AXI_ADDR_W-1:0] wr_tmo_addr,
    input  wire                               ps_err_valid,
    input  wire [                        1:0] ps_err_chan,
    input  wire [                  SEQ_W-1:0] ps_err_seq,
    input  wire [           `NH_AXI_ADDR_W-1:0] ps_err_addr,
    input  wire                               fill_done,
    input  wire [                        1:0] fill_done_chan,
    input  wire [                        3:0] lanes_wr_idle,
    // Keep-list word reads and their responses (scratchpad lane 0)
    output wire                               klr_valid,
    input  wire                               klr_ready,
    output wire [               SPAD_WADDR_W-1:0] klr_addr,
    output wire [                        1:0] klr_chan,
    input  wire                               klr_rsp_valid,
    input  wire [                        1:0] klr_rsp_chan,
    input  wire [                       63:0] klr_rsp_data,
    input  wire                               klr_rsp_poison,
    // Fault event port; flt_grant is observed by the bound checker
    output wire                               flt_valid,
    output wire [                `NH_FLT_W-1:0] flt_src,
    output wire [                        7:0] flt_job,
    output wire [           `NH_FLT_INFO_W-1:0] flt_info,
    output wire [                        3:0] flt_grant,
    // Channels idle
    output wire [                        3:0] ch_idle
);
  localparam integer NCH = 4;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer ST_W = `NH_ST_W;
  generate
    if (SPAD_WADDR_W < 4 || SBA_W > 32 || NERR != 5 || FB_W < 18 || KLR < 1 || KLR > 4)
    begin : g_check_params
      $fatal(1, "nh_dma_ctl: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------
  wire [     NCH-1:0] ch_flt_valid;
  wire [     NCH-1:0] ch_flt_ready;
  wire [NCH*`NH_FLT_W-1:0] ch_flt_src;
  wire [   NCH*8-1:0] ch_flt_job;
  wire [  NCH*AW-1:0] ch_flt_info;
  // Start fields of the channels for the shared keep-list reader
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
  wire [     NCH-1:0] ch_kl_row_pop;
  // Reader outputs, reader r in slice r
  wire [     KLR-1:0] r_hdr_valid;
  wire [     KLR-1:0] r_hdr_poison;
  wire [  KLR*16-1:0] r_hdr_count;
  wire [  KLR*16-1:0] r_hdr_rows;
  wire [  KLR*16-1:0] r_hdr_mask;
  wire [     KLR-1:0] r_row_valid;
  wire [  KLR*AW-1:0] r_row_addr;
  wire [     KLR-1:0] r_row_derr;
  wire [     KLR-1:0] r_row_poison;
  wire [KLR*SBA_W-1:0] r_poison_addr;
  // Reader outputs seen by each channel: those of the reader it owns
  reg  [     NCH-1:0] c_own;
  reg  [     NCH-1:0] c_hdr_valid;
  reg  [     NCH-1:0] c_hdr_poison;
  reg  [  NCH*16-1:0] c_hdr_count;
  reg  [  NCH*16-1:0] c_hdr_rows;
  reg  [  NCH*16-1:0] c_hdr_mask;
  reg  [     NCH-1:0] c_row_valid;
  reg  [  NCH*AW-1:0] c_row_addr;
  reg  [     NCH-1:0] c_row_derr;
  reg  [     NCH-1:0] c_row_poison;
  reg  [NCH*SBA_W-1:0] c_poison_addr;
  reg  [     NCH-1:0] c_kl_idle;
  integer             sc;
  integer             sr;

  // A channel owns at most one reader (the owner registers grant a channel
  // that owns none), so each channel's view is a one-hot AND-OR over the
  // readers; a channel that owns none sees nothing valid and an idle reader.
  always @* begin
    c_own         = {NCH{1'b0}};
    c_hdr_valid   = {NCH{1'b0}};
    c_hdr_poison  = {NCH{1'b0}};
    c_hdr_count   = {NCH * 16{1'b0}};
    c_hdr_rows    = {NCH * 16{1'b0}};
    c_hdr_mask    = {NCH * 16{1'b0}};
    c_row_valid   = {NCH{1'b0}};
    c_row_addr    = {NCH * AW{1'b0}};
    c_row_derr    = {NCH{1'b0}};
    c_row_poison  = {NCH{1'b0}};
    c_poison_addr = {NCH * SBA_W{1'b0}};
    c_kl_idle     = {NCH{1'b1}};
    for (sc = 0; sc < NCH; sc = sc + 1) begin
      for (sr = 0; sr < KLR; sr = sr + 1) begin
        if (kl_own[sr*NCH+sc]) begin
          c_own[sc] = 1'b1;
          c_hdr_valid[sc] = r_hdr_valid[sr];
          c_hdr_poison[sc] = r_hdr_poison[sr];
          c_hdr_count[sc*16+:16] = r_hdr_count[sr*16+:16];
          c_hdr_rows[sc*16+:16] = r_hdr_rows[sr*16+:16];
          c_hdr_mask[sc*16+:16] = r_hdr_mask[sr*16+:16];
          c_row_valid[sc] = r_row_valid[sr];
          c_row_addr[sc*AW+:AW] = r_row_addr[sr*AW+:AW];
          c_row_derr[sc] = r_row_derr[sr];
          c_row_poison[sc] = r_row_poison[sr];
          c_poison_addr[sc*SBA_W+:SBA_W] = r_poison_addr[sr*SBA_W+:SBA_W];
          c_kl_idle[sc] = kl_idle[sr];
        end
      end
    end
  end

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
          .kl_gnt      (c_own[gc]),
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
          .kl_hdr_valid(c_hdr_valid[gc]),
          .kl_hdr_poison(c_hdr_poison[gc]),
          .kl_hdr_count(c_hdr_count[gc*16+:16]),
          .kl_hdr_rows (c_hdr_rows[gc*16+:16]),
          .kl_hdr_mask (c_hdr_mask[gc*16+:16]),
          .kl_row_valid(c_row_valid[gc]),
          .kl_row_pop  (ch_kl_row_pop[gc]),
          .kl_row_addr (c_row_addr[gc*AW+:AW]),
          .kl_row_derr (c_row_derr[gc]),
          .kl_row_poison(c_row_poison[gc]),
          .kl_poison_addr(c_poison_addr[gc*SBA_W+:SBA_W]),
          .kl_idle     (c_kl_idle[gc]),
          .idle        (ch_idle[gc])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Keep-list readers: start fields of each owner, the readers, word reads
  // ---------------------------------------------------------------------------
  // Owner register r (nh_dma) grants reader r to one channel at a time; the
  // owner takes its descriptor in the first cycle of the grant and starts
  // the reader with the fields selected here.
  wire [     KLR-1:0] r_rd_valid;
  wire [     KLR-1:0] r_rd_ready;
  wire [KLR*SPAD_WADDR_W-1:0] r_rd_addr;
  wire [     KLR-1:0] r_rd_grant;
  reg  [SPAD_WADDR_W-1:0] klr_addr_sel;
  reg  [         1:0] klr_chan_sel;
  integer             kr;

  genvar gr;
  generate
    for (gr = 0; gr < KLR; gr = gr + 1) begin : g_reader
      wire [NCH-1:0] own;
      reg  [    3:0] s_slot;
      reg            s_tokens;
      reg            s_heads;
      reg  [   15:0] s_rows;
      reg  [   15:0] s_planes;
      reg  [ AW-1:0] s_mem;
      reg  [   31:0] s_mrs;
      reg  [   31:0] s_mps;
      reg            s_window;
      reg  [   15:0] s_first;
      reg  [   15:0] s_num;
      integer        kc;

      assign own = kl_own[gr*NCH+:NCH];

      // Start fields of the owner (one-hot AND-OR; only the owner starts).
      always @* begin
        s_slot   = 4'd0;
        s_tokens = 1'b0;
        s_heads  = 1'b0;
        s_rows   = 16'd0;
        s_planes = 16'd0;
        s_mem    = {AW{1'b0}};
        s_mrs    = 32'd0;
        s_mps    = 32'd0;
        s_window = 1'b0;
        s_first  = 16'd0;
        s_num    = 16'd0;
        for (kc = 0; kc < NCH; kc = kc + 1) begin
          s_slot   = s_slot | (ch_kl_slot[kc*4+:4] & {4{own[kc]}});
          s_tokens = s_tokens | (ch_kl_tokens[kc] & own[kc]);
          s_heads  = s_heads | (ch_kl_heads[kc] & own[kc]);
          s_rows   = s_rows | (ch_kl_rows[kc*16+:16] & {16{own[kc]}});
          s_planes = s_planes | (ch_kl_planes[kc*16+:16] & {16{own[kc]}});
          s_mem    = s_mem | (ch_kl_mem[kc*AW+:AW] & {AW{own[kc]}});
          s_mrs    = s_mrs | (ch_kl_mrs[kc*32+:32] & {32{own[kc]}});
          s_mps    = s_mps | (ch_kl_mps[kc*32+:32] & {32{own[kc]}});
          s_window = s_window | (ch_kl_window[kc] & own[kc]);
          s_first  = s_first | (ch_kl_first[kc*16+:16] & {16{own[kc]}});
          s_num    = s_num | (ch_kl_num[kc*16+:16] & {16{own[kc]}});
        end
      end

      nh_dma_klist #(
          .SPAD_WADDR_W(SPAD_WADDR_W)
      ) u_klist (
          .clk         (clk),
          .rst         (rst),
          .abort_req   (abort_req),
          .start       ((ch_kl_start & own) != {NCH{1'b0}}),
          .stop        ((ch_kl_walk_busy & own) == {NCH{1'b0}}),
          .h_slot      (s_slot),
          .h_tokens    (s_tokens),
          .h_heads     (s_heads),
          .h_rows      (s_rows),
          .h_planes    (s_planes),
          .h_mem       (s_mem),
          .h_mrs       (s_mrs),
          .h_mps       (s_mps),
          .h_window    (s_window),
          .h_first     (s_first),
          .h_num       (s_num),
          .kl_base     (kl_base),
          .kl_shift    (kl_shift),
          .hdr_valid   (r_hdr_valid[gr]),
          .hdr_poison  (r_hdr_poison[gr]),
          .hdr_count   (r_hdr_count[gr*16+:16]),
          .hdr_rows    (r_hdr_rows[gr*16+:16]),
          .hdr_mask    (r_hdr_mask[gr*16+:16]),
          .row_valid   (r_row_valid[gr]),
          .row_pop     ((ch_kl_row_pop & own) != {NCH{1'b0}}),
          .row_addr    (r_row_addr[gr*AW+:AW]),
          .row_desc_err(r_row_derr[gr]),
          .row_poison  (r_row_poison[gr]),
          .poison_addr (r_poison_addr[gr*SBA_W+:SBA_W]),
          .rd_valid    (r_rd_valid[gr]),
          .rd_ready    (r_rd_ready[gr]),
          .rd_addr     (r_rd_addr[gr*SPAD_WADDR_W+:SPAD_WADDR_W]),
          .rsp_valid   (klr_rsp_valid && (klr_rsp_chan == gr)),
          .rsp_data    (klr_rsp_data),
          .rsp_poison  (klr_rsp_poison),
          .idle        (kl_idle[gr])
      );
    end
  endgenerate

  // Word reads of the readers share lane 0's keep-list source: round robin
  // over the requesting readers, the grant taken when the lane takes the
  // read; the lane carries the reader in klr_chan through the scratchpad
  // latency, so each response reaches the reader that asked for it. A
  // reader holds its read until taken, and its responses return in order.
  nh_arb_rr #(
      .N(KLR)
  ) u_klr_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (r_rd_valid),
      .grant  (r_rd_grant),
      .advance(klr_ready)
  );

  always @* begin
    klr_addr_sel = {SPAD_WADDR_W{1'b0}};
    klr_chan_sel = 2'd0;
    for (kr = 0; kr < KLR; kr = kr + 1) begin
      klr_addr_sel = klr_addr_sel |
          (r_rd_addr[kr*SPAD_WADDR_W+:SPAD_WADDR_W] & {SPAD_WADDR_W{r_rd_grant[kr]}});
      klr_chan_sel = klr_chan_sel | (kr[1:0] & {2{r_rd_grant[kr]}});
    end
  end

  assign klr_valid  = (r_rd_valid != {KLR{1'b0}});
  assign klr_addr   = klr_addr_sel;
  assign klr_chan   = klr_chan_sel;
  assign r_rd_ready = r_rd_grant & {KLR{klr_ready}};

  // ---------------------------------------------------------------------------
  // Fault events: one per cycle, round robin over the channels
  // ---------------------------------------------------------------------------
  reg                 flt_valid_reg;
  reg  [`NH_FLT_W-1:0] flt_src_reg;
  reg  [         7:0] flt_job_reg;
  reg  [      AW-1:0] flt_info_reg;
  reg  [`NH_FLT_W-1:0] flt_src_sel;
  reg  [         7:0] flt_job_sel;
  integer             c1;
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
endmodule
