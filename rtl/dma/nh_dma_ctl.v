// nh_dma_ctl: control side of the DMA. The four channels (nh_dma_chan:
// queue, descriptor checks, walk, error order, completion), the routing of
// the data paths' done and error reports to their channels, the start
// fields of the shared keep-list reader's owner and the reader itself
// (nh_dma_klist), and the fault events of the channels, one per cycle
// round robin. The reader's owner register is nh_dma's.
// Latency: a channel's fault event to flt_valid 1 cycle (registered);
// every other path is that of its instance.
// Handshakes: engine issue ports as the unit interface specification;
// ch_bst_*/ch_fill_* valid/ready per channel; reports are one-cycle pulses;
// klr_valid/klr_ready scratchpad word reads of the keep-list reader, answered
// in order by klr_rsp_valid; ch_kl_req held until kl_own, ch_kl_start a pulse.
`include "nh_defs.vh"
module nh_dma_ctl #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer SPAD_WADDR_W    = 16,
    parameter integer SEQ_W           = 12,
    parameter integer CNT_W           = 10,
    parameter integer NERR            = 5,
    parameter integer FB_W            = 18,
    parameter integer MAX_BURST_BEATS = 256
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
    // Shared keep-list reader: requests, owner (nh_dma's register), starts
    output wire [                        3:0] ch_kl_req,
    input  wire [                        3:0] kl_own,
    output wire [                        3:0] ch_kl_start,
    output wire [                        3:0] ch_kl_walk_busy,
    output wire                               kl_idle,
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
    input  wire                               klr_rsp_valid,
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
    if (SPAD_WADDR_W < 4 || SBA_W > 32 || NERR != 5 || FB_W < 18) begin : g_check_params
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
          .kl_gnt      (kl_own[gc]),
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
          .kl_hdr_valid(kl_hdr_valid && kl_own[gc]),
          .kl_hdr_poison(kl_hdr_poison),
          .kl_hdr_count(kl_hdr_count),
          .kl_hdr_rows (kl_hdr_rows),
          .kl_hdr_mask (kl_hdr_mask),
          .kl_row_valid(kl_row_valid && kl_own[gc]),
          .kl_row_pop  (ch_kl_row_pop[gc]),
          .kl_row_addr (kl_row_addr),
          .kl_row_derr (kl_row_derr),
          .kl_row_poison(kl_row_poison),
          .kl_poison_addr(kl_poison_addr),
          .kl_idle     (kl_idle || !kl_own[gc]),
          .idle        (ch_idle[gc])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shared keep-list reader: start fields of the owner, the reader
  // ---------------------------------------------------------------------------
  // The owner register (nh_dma) grants the reader to one channel at a time;
  // the owner takes its descriptor in the first cycle of the grant and
  // starts the reader with the fields selected here.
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
      kl_s_slot   = kl_s_slot | (ch_kl_slot[kc*4+:4] & {4{kl_own[kc]}});
      kl_s_tokens = kl_s_tokens | (ch_kl_tokens[kc] & kl_own[kc]);
      kl_s_heads  = kl_s_heads | (ch_kl_heads[kc] & kl_own[kc]);
      kl_s_rows   = kl_s_rows | (ch_kl_rows[kc*16+:16] & {16{kl_own[kc]}});
      kl_s_planes = kl_s_planes | (ch_kl_planes[kc*16+:16] & {16{kl_own[kc]}});
      kl_s_mem    = kl_s_mem | (ch_kl_mem[kc*AW+:AW] & {AW{kl_own[kc]}});
      kl_s_mrs    = kl_s_mrs | (ch_kl_mrs[kc*32+:32] & {32{kl_own[kc]}});
      kl_s_mps    = kl_s_mps | (ch_kl_mps[kc*32+:32] & {32{kl_own[kc]}});
      kl_s_window = kl_s_window | (ch_kl_window[kc] & kl_own[kc]);
      kl_s_first  = kl_s_first | (ch_kl_first[kc*16+:16] & {16{kl_own[kc]}});
      kl_s_num    = kl_s_num | (ch_kl_num[kc*16+:16] & {16{kl_own[kc]}});
    end
  end

  nh_dma_klist #(
      .SPAD_WADDR_W(SPAD_WADDR_W)
  ) u_klist (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .start       ((ch_kl_start & kl_own) != {NCH{1'b0}}),
      .stop        ((ch_kl_walk_busy & kl_own) == {NCH{1'b0}}),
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
      .row_pop     ((ch_kl_row_pop & kl_own) != {NCH{1'b0}}),
      .row_addr    (kl_row_addr),
      .row_desc_err(kl_row_derr),
      .row_poison  (kl_row_poison),
      .poison_addr (kl_poison_addr),
      .rd_valid    (klr_valid),
      .rd_ready    (klr_ready),
      .rd_addr     (klr_addr),
      .rsp_valid   (klr_rsp_valid),
      .rsp_data    (klr_rsp_data),
      .rsp_poison  (klr_rsp_poison),
      .idle        (kl_idle)
  );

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
