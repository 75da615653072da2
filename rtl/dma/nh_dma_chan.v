// nh_dma_chan: one DMA channel. A one-entry command queue, descriptor
// checks, and the 3-D walk of the active descriptor: destination rows of
// each plane (top pad rows, data rows with their left and right pads,
// bottom pad rows), each data row split into AXI-sized bursts that never
// cross 4 KiB and never exceed min(MAX_LEN + 1, MAX_BURST_BEATS) beats.
// Bursts and fill operations leave through registered outputs, one per
// cycle; the channel counts what is outstanding, keeps the first error in
// burst order and retires its descriptors in order, each with at most one
// fault event: at completion, or as an abort drops it after a burst failed.
// A keep-list descriptor (gather, scatter, head mask) waits at the queue
// head for the shared keep-list reader (nh_dma_klist: kl_req until kl_gnt),
// starts it (kl_start) and takes the slot header and row addresses from it.
// Latency: five cycles from the queue head to the first burst; then one
// burst per cycle while m_bst_ready is high (a halo pad takes one more
// cycle). Completion follows the last outstanding event by three cycles; a
// dropped descriptor's event is in flt_valid three cycles after the abort.
// Handshakes: s_cmd_valid/s_cmd_ready (ready from a flop); m_bst and m_fill
// valid/ready with flop outputs; done and error inputs are pulses; the
// fault event waits in flt_valid until flt_ready.
`include "nh_defs.vh"
module nh_dma_chan #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer SPAD_WADDR_W    = 16,
    parameter integer SEQ_W           = 12,
    parameter integer CNT_W           = 10,
    parameter integer NERR            = 5,
    parameter integer MAX_BURST_BEATS = 256
) (
    // Clock, reset and abort
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   abort_req,
    // Engine issue port
    input  wire                                   s_cmd_valid,
    output wire                                   s_cmd_ready,
    input  wire [                 `NH_DESC_W-1:0] s_cmd_desc,
    output wire                                   cpl_valid,
    output wire [                    `NH_ST_W-1:0] cpl_status,
    output wire                                   busy,
    output wire                                   progress,
    // Bursts (DIR 0 to the AR arbiter, DIR 1 and 2 to the builder)
    output wire                                   m_bst_valid,
    input  wire                                   m_bst_ready,
    output wire [                            1:0] m_bst_dir,
    output wire [                 `NH_AXI_ADDR_W-1:0] m_bst_addr,
    output wire [                            7:0] m_bst_len,
    output wire [      $clog2(AXI_DATA_W/8)-1:0] m_bst_first,
    output wire [      $clog2(AXI_DATA_W/8)-1:0] m_bst_last,
    output wire [                SPAD_WADDR_W+2:0] m_bst_sbase,
    output wire [                      SEQ_W-1:0] m_bst_seq,
    // Halo fill operations
    output wire                                   m_fill_valid,
    input  wire                                   m_fill_ready,
    output wire [                SPAD_WADDR_W+2:0] m_fill_addr,
    output wire [                           17:0] m_fill_bytes,
    output wire [                            7:0] m_fill_byte,
    // Completion events of this channel's bursts and fills
    input  wire                                   rd_done,
    input  wire                                   rd_tmo,
    input  wire                                   wr_done,
    input  wire                                   wr_tmo,
    input  wire                                   fill_done,
    input  wire                                   wr_idle,
    // Failing bursts of this channel (pulses)
    input  wire [                       NERR-1:0] err_valid,
    input  wire [                 NERR*SEQ_W-1:0] err_seq,
    input  wire [              NERR*`NH_ST_W-1:0] err_status,
    input  wire [       NERR*`NH_AXI_ADDR_W-1:0] err_addr,
    // Fault event of a failed descriptor
    output wire                                   flt_valid,
    input  wire                                   flt_ready,
    output wire [                   `NH_FLT_W-1:0] flt_src,
    output wire [                            7:0] flt_job,
    output wire [              `NH_FLT_INFO_W-1:0] flt_info,
    // Shared keep-list reader: request and grant, start with the queue
    // head's fields, the walk's state (the reader stops when it has ended)
    output wire                                   kl_req,
    input  wire                                   kl_gnt,
    output wire                                   kl_start,
    output wire [                            3:0] kl_h_slot,
    output wire                                   kl_h_tokens,
    output wire                                   kl_h_heads,
    output wire [                           15:0] kl_h_rows,
    output wire [                           15:0] kl_h_planes,
    output wire [             `NH_AXI_ADDR_W-1:0] kl_h_mem,
    output wire [                           31:0] kl_h_mrs,
    output wire [                           31:0] kl_h_mps,
    output wire                                   kl_h_window,
    output wire [                           15:0] kl_h_first,
    output wire [                           15:0] kl_h_num,
    output wire                                   kl_walk_busy,
    // Keep-list reader's slot header and row addresses (valid only while
    // the reader is this channel's)
    input  wire                                   kl_hdr_valid,
    input  wire                                   kl_hdr_poison,
    input  wire [                           15:0] kl_hdr_count,
    input  wire [                           15:0] kl_hdr_rows,
    input  wire [                           15:0] kl_hdr_mask,
    input  wire                                   kl_row_valid,
    output wire                                   kl_row_pop,
    input  wire [             `NH_AXI_ADDR_W-1:0] kl_row_addr,
    input  wire                                   kl_row_derr,
    input  wire                                   kl_row_poison,
    input  wire [                SPAD_WADDR_W+2:0] kl_poison_addr,
    input  wire                                   kl_idle,
    // Idle state for quiesce
    output wire                                   idle
);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer ST_W = `NH_ST_W;
  localparam integer Q_W = 2 + 8 + 8 + AW + SBA_W + 16 * 3 + 32 * 2 + SBA_W * 2 + 16 * 4 + 8 + 1 +
      4 + 3 + 1 + 16 * 2;
  // Failure inputs of the error merge: the NERR data-path reports and the
  // keep-list failure of the walk.
  localparam integer NERR_ALL = NERR + 1;
  // KL_HEADS covers planes 0..15.
  localparam [15:0] HM_PLANES = 16'd16;
  // Descriptor states
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_WALK = 2'd1;
  localparam [1:0] S_DRAIN = 2'd2;
  localparam [1:0] S_CPL = 2'd3;
  // DIR encoding 3 is reserved (the defined ones are NH_DIR_RD, _WR, _S2S).
  localparam [1:0] DIR_RSV = 2'd3;
  // Reserved bits of the DMA body, which must be zero: word 2 bits 7 and
  // 31:24, word 4 bits 31:8 (memory address bits 63:40), word 7 bits 31:16,
  // word 15 (word 14 is the window, zero without WINDOW).
  localparam [31:0] W2_RSV_MASK = 32'hFF00_0080;
  localparam [31:0] W4_RSV_MASK = 32'hFFFF_FF00;
  localparam [31:0] W7_RSV_MASK = 32'hFFFF_0000;
  localparam integer RSV_WORD_B = 15;
  generate
    if (AXI_DATA_W < 64 || AXI_DATA_W > 1024 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 ||
        SEQ_W < 4 || CNT_W < 4 || NERR != 5 || MAX_BURST_BEATS < 1 || MAX_BURST_BEATS > 256)
        begin : g_check_params
      $fatal(1, "nh_dma_chan: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Command queue with descriptor checks at entry
  // ---------------------------------------------------------------------------
  wire [      31:0] w1;
  wire [      31:0] w2;
  wire [      31:0] w4;
  wire [      31:0] w6;
  wire [      31:0] w7;
  wire [      31:0] w12;
  wire [      31:0] w13;
  wire [      31:0] w14;
  wire [      31:0] w15;
  wire              halo_set;
  wire              desc_bad;
  wire [   Q_W-1:0] q_in;
  wire [   Q_W-1:0] q_out;
  wire              q_m_valid;
  reg               q_valid_reg;
  reg               q_valid_next;
  reg  [   Q_W-1:0] q_data_reg;
  wire              q_push;
  wire              q_pop;
  reg               cmd_ready_reg;
  reg               cmd_ready_next;

  assign w1  = s_cmd_desc[`NH_DW(1)];
  assign w2  = s_cmd_desc[`NH_DW(`NH_DMA_CTRL_WORD)];
  assign w4  = s_cmd_desc[`NH_DW(`NH_DMA_MEM_HI_WORD)];
  assign w6  = s_cmd_desc[`NH_DW(`NH_DMA_SIZE_WORD)];
  assign w7  = s_cmd_desc[`NH_DW(`NH_DMA_PLANE_WORD)];
  assign w12 = s_cmd_desc[`NH_DW(`NH_DMA_HALO_TB_WORD)];
  assign w13 = s_cmd_desc[`NH_DW(`NH_DMA_HALO_LR_WORD)];
  assign w14 = s_cmd_desc[`NH_DW(`NH_DMA_WIN_WORD)];
  assign w15 = s_cmd_desc[`NH_DW(RSV_WORD_B)];

  // Descriptor bits not held in the queue (header, CHAN, address bits above
  // the scratchpad size) are intentionally not used.
  wire unused_desc;
  assign unused_desc = ^s_cmd_desc;

  wire d_gather;
  wire d_scatter;
  wire d_kl_en;
  wire d_kl_tokens;
  wire d_kl_heads;
  wire d_window;
  wire kl_bad;
  wire win_bad;

  assign halo_set    = (w12 != 32'd0) || (w13 != 32'd0);
  assign d_gather    = w2[`NH_DMA_GATHER];
  assign d_scatter   = w2[`NH_DMA_SCATTER];
  assign d_kl_en     = w1[`NH_HDR_KL_EN];
  assign d_kl_tokens = w1[`NH_HDR_KL_TOKENS];
  assign d_kl_heads  = w1[`NH_HDR_KL_HEADS];
  assign d_window    = w2[`NH_DMA_WINDOW];
  // Keep-list flag combinations: GATHER only on DIR 0 without halo, SCATTER
  // only on DIR 1, not both, either only with KL_EN and KL_TOKENS; KL_TOKENS
  // only with one of them; KL_TOKENS or KL_HEADS only with KL_EN; KL_HEADS
  // with at most 16 planes.
  assign kl_bad = (d_gather && ((w2[`NH_DMA_DIR] != `NH_DIR_RD) || halo_set)) ||
      (d_scatter && (w2[`NH_DMA_DIR] != `NH_DIR_WR)) || (d_gather && d_scatter) ||
      ((d_gather || d_scatter) != d_kl_tokens) || ((d_kl_tokens || d_kl_heads) && !d_kl_en) ||
      (d_kl_heads && (w7[`NH_DMA_PLANES] > HM_PLANES));
  // WINDOW only with GATHER or SCATTER and a nonzero NUM; word 14 zero
  // without WINDOW.
  assign win_bad = d_window ? (!(d_gather || d_scatter) || (w14[`NH_DMA_WIN_NUM] == 16'd0)) :
      (w14 != 32'd0);
  // Zero sizes, DIR 3, halo outside DIR 0, bad keep-list flags and nonzero
  // reserved fields are descriptor errors.
  assign desc_bad = (w6[`NH_DMA_ROW_BYTES] == 16'd0) || (w6[`NH_DMA_ROWS] == 16'd0) ||
      (w7[`NH_DMA_PLANES] == 16'd0) || (w2[`NH_DMA_DIR] == DIR_RSV) || kl_bad || win_bad ||
      (halo_set && (w2[`NH_DMA_DIR] != `NH_DIR_RD)) ||
      ((w2 & W2_RSV_MASK) != 32'd0) || ((w4 & W4_RSV_MASK) != 32'd0) ||
      ((w7 & W7_RSV_MASK) != 32'd0) || (w15 != 32'd0);

  assign q_in = {
    w2[`NH_DMA_DIR],
    w2[`NH_DMA_PAD_BYTE],
    w2[`NH_DMA_MAX_LEN],
    w4[7:0],
    s_cmd_desc[`NH_DW(`NH_DMA_MEM_LO_WORD)],
    s_cmd_desc[`NH_DMA_SPAD_WORD*32+:SBA_W],
    w6[`NH_DMA_ROW_BYTES],
    w6[`NH_DMA_ROWS],
    w7[`NH_DMA_PLANES],
    s_cmd_desc[`NH_DW(`NH_DMA_MEM_RS_WORD)],
    s_cmd_desc[`NH_DW(`NH_DMA_MEM_PS_WORD)],
    s_cmd_desc[`NH_DMA_SPAD_RS_WORD*32+:SBA_W],
    s_cmd_desc[`NH_DMA_SPAD_PS_WORD*32+:SBA_W],
    w12[`NH_DMA_PAD_TOP],
    w12[`NH_DMA_PAD_BOTTOM],
    w13[`NH_DMA_PAD_LEFT],
    w13[`NH_DMA_PAD_RIGHT],
    s_cmd_desc[`NH_HDR_JOB],
    desc_bad,
    w1[`NH_HDR_KL_SLOT],
    d_kl_en && (d_kl_tokens || d_kl_heads),
    d_kl_tokens,
    d_kl_heads,
    d_window,
    w14[`NH_DMA_WIN_FIRST],
    w14[`NH_DMA_WIN_NUM]
  };

  assign q_push = s_cmd_valid & cmd_ready_reg;

  // One-entry queue: a holding register in front of the active descriptor
  // (the walk's registers), so one descriptor waits while another is walked
  // and is at the queue head when the active one completes. A push needs
  // cmd_ready, which is high only while the register is empty after the
  // cycle's pop, so a push and a pop never meet.
  always @* begin
    q_valid_next = q_valid_reg;
    if (q_push) begin
      q_valid_next = 1'b1;
    end else if (q_pop) begin
      q_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      q_valid_reg <= 1'b0;
    end else begin
      q_valid_reg <= q_valid_next;
    end
  end

  always @(posedge clk) begin
    if (q_push) begin
      q_data_reg <= q_in;
    end
  end

  assign q_m_valid = q_valid_reg;
  assign q_out     = q_data_reg;

  // Ready from a flop: the queue empty after this cycle's push and pop, no
  // abort.
  always @* begin
    cmd_ready_next = !abort_req && !q_valid_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      cmd_ready_reg <= 1'b0;
    end else begin
      cmd_ready_reg <= cmd_ready_next;
    end
  end

  assign s_cmd_ready = cmd_ready_reg;

  // Fields of the queue head
  wire [       1:0] h_dir;
  wire [       7:0] h_pad;
  wire [       7:0] h_maxlen;
  wire [    AW-1:0] h_mem;
  wire [ SBA_W-1:0] h_spad;
  wire [      15:0] h_rb;
  wire [      15:0] h_rows;
  wire [      15:0] h_planes;
  wire [      31:0] h_mrs;
  wire [      31:0] h_mps;
  wire [ SBA_W-1:0] h_srs;
  wire [ SBA_W-1:0] h_sps;
  wire [      15:0] h_pt;
  wire [      15:0] h_pb;
  wire [      15:0] h_pl;
  wire [      15:0] h_pr;
  wire [       7:0] h_job;
  wire              h_bad;
  wire [       3:0] h_slot;
  wire              h_klhdr;
  wire              h_tokens;
  wire              h_heads;
  wire              h_window;
  wire [      15:0] h_first;
  wire [      15:0] h_num;

  assign {h_dir, h_pad, h_maxlen, h_mem, h_spad, h_rb, h_rows, h_planes, h_mrs, h_mps, h_srs,
          h_sps, h_pt, h_pb, h_pl, h_pr, h_job, h_bad, h_slot, h_klhdr, h_tokens,
          h_heads, h_window, h_first, h_num} = q_out;

  // ---------------------------------------------------------------------------
  // Active descriptor: fields the channel keeps, and the walk
  // ---------------------------------------------------------------------------
  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  reg  [       1:0] a_dir_reg;
  reg  [       7:0] a_pad_reg;
  reg  [    AW-1:0] a_mem_reg;
  reg  [       7:0] a_job_reg;
  reg               a_bad_reg;
  wire              take;
  wire              walk_busy;
  wire              err_v;
  wire [  ST_W-1:0] err_st;
  wire [    AW-1:0] err_a;

  // A keep-list descriptor is taken only with the shared reader granted to
  // the channel; a failed descriptor needs no reader.
  // ab_busy: the event of a descriptor dropped by an abort is being decided
  // or waits for the event register; no descriptor is taken meanwhile.
  wire              ab_busy;

  assign kl_req = (state_reg == S_IDLE) && q_m_valid && !abort_req && !h_bad && h_klhdr &&
      !ab_busy;
  assign take   = (state_reg == S_IDLE) && q_m_valid && !abort_req && !ab_busy &&
      (h_bad || !h_klhdr || kl_gnt);
  assign q_pop = take | (abort_req & q_m_valid);

  always @(posedge clk) begin
    if (take) begin
      a_dir_reg <= h_dir;
      a_pad_reg <= h_pad;
      a_mem_reg <= h_mem;
      a_job_reg <= h_job;
      a_bad_reg <= h_bad;
    end
  end

  // Shared keep-list reader: started with the queue head's fields in the
  // cycle the descriptor is taken; it stops when the walk has ended.
  wire              kl_err_valid;
  wire              kl_err_poison;
  wire [ SEQ_W-1:0] kl_err_seq;

  assign kl_start     = take && !h_bad && h_klhdr;
  assign kl_h_slot    = h_slot;
  assign kl_h_tokens  = h_tokens;
  assign kl_h_heads   = h_heads;
  assign kl_h_rows    = h_rows;
  assign kl_h_planes  = h_planes;
  assign kl_h_mem     = h_mem;
  assign kl_h_mrs     = h_mrs;
  assign kl_h_mps     = h_mps;
  assign kl_h_window  = h_window;
  assign kl_h_first   = h_first;
  assign kl_h_num     = h_num;
  assign kl_walk_busy = walk_busy;

  nh_dma_walk #(
      .AXI_DATA_W     (AXI_DATA_W),
      .SPAD_WADDR_W   (SPAD_WADDR_W),
      .SEQ_W          (SEQ_W),
      .MAX_BURST_BEATS(MAX_BURST_BEATS)
  ) u_walk (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .stop_req    (err_v),
      .start       (take && !h_bad),
      .h_maxlen    (h_maxlen),
      .h_mem       (h_mem),
      .h_spad      (h_spad),
      .h_rb        (h_rb),
      .h_rows      (h_rows),
      .h_planes    (h_planes),
      .h_mrs       (h_mrs),
      .h_mps       (h_mps),
      .h_srs       (h_srs),
      .h_sps       (h_sps),
      .h_pt        (h_pt),
      .h_pb        (h_pb),
      .h_pl        (h_pl),
      .h_pr        (h_pr),
      .h_klhdr     (h_klhdr),
      .h_tokens    (h_tokens),
      .h_heads     (h_heads),
      .busy        (walk_busy),
      .kl_hdr_valid (kl_hdr_valid),
      .kl_hdr_poison(kl_hdr_poison),
      .kl_hdr_count (kl_hdr_count),
      .kl_hdr_rows  (kl_hdr_rows),
      .kl_hdr_mask  (kl_hdr_mask),
      .kl_row_valid (kl_row_valid),
      .kl_row_pop   (kl_row_pop),
      .kl_row_addr  (kl_row_addr),
      .kl_row_derr  (kl_row_derr),
      .kl_row_poison(kl_row_poison),
      .kl_err_valid (kl_err_valid),
      .kl_err_poison(kl_err_poison),
      .kl_err_seq   (kl_err_seq),
      .m_bst_valid (m_bst_valid),
      .m_bst_ready (m_bst_ready),
      .m_bst_addr  (m_bst_addr),
      .m_bst_len   (m_bst_len),
      .m_bst_first (m_bst_first),
      .m_bst_last  (m_bst_last),
      .m_bst_sbase (m_bst_sbase),
      .m_bst_seq   (m_bst_seq),
      .m_fill_valid(m_fill_valid),
      .m_fill_ready(m_fill_ready),
      .m_fill_addr (m_fill_addr),
      .m_fill_bytes(m_fill_bytes)
  );

  assign m_bst_dir   = a_dir_reg;
  assign m_fill_byte = a_pad_reg;

  // The first failure of the descriptor in burst order; a keep-list failure
  // takes the place of the failed row's first burst. Its fault info is the
  // MEM field (DESC_ERR) or the poisoned slot word's byte address (POISON).
  wire [AW-1:0] kl_err_addr;
  wire          err_mask;

  assign kl_err_addr = kl_err_poison ? {{(AW - SBA_W) {1'b0}}, kl_poison_addr} : a_mem_reg;

  // Failures count only if reported before the abort. The data paths'
  // reports are flops, so a pulse in the abort's first cycle belongs to
  // a burst that failed before it; from the next cycle until the dropped
  // descriptor's event is out, reports are masked. The held failure is not
  // cleared by the abort: the reports of the first cycle still reach it.
  reg abort_seen_reg;

  assign err_mask = (abort_req && abort_seen_reg) || ab_busy;

  nh_dma_err #(
      .SEQ_W(SEQ_W),
      .NERR (NERR_ALL)
  ) u_err (
      .clk       (clk),
      .rst       (rst),
      .dir       (a_dir_reg),
      .clear     (take),
      .err_valid ({kl_err_valid, err_valid} & {NERR_ALL{!err_mask}}),
      .err_seq   ({kl_err_seq, err_seq}),
      .err_status({kl_err_poison ? `NH_ST_POISON : `NH_ST_DESC_ERR, err_status}),
      .err_addr  ({kl_err_addr, err_addr}),
      .err_v     (err_v),
      .err_st    (err_st),
      .err_a     (err_a)
  );

  // ---------------------------------------------------------------------------
  // Outstanding work: bursts and fill operations handed over, not yet done
  // ---------------------------------------------------------------------------
  reg  [ CNT_W-1:0] out_cnt_reg;
  reg  [ CNT_W-1:0] out_cnt_next;
  reg  [ CNT_W-1:0] fill_cnt_reg;
  reg  [ CNT_W-1:0] fill_cnt_next;
  wire              bst_hs;
  wire              fill_hs;
  wire [ CNT_W-1:0] out_inc;
  wire [ CNT_W-1:0] out_dec;

  assign bst_hs  = m_bst_valid & m_bst_ready;
  assign fill_hs = m_fill_valid & m_fill_ready;
  assign out_inc = {{(CNT_W - 1) {1'b0}}, bst_hs};
  assign out_dec = {{(CNT_W - 1) {1'b0}}, rd_done} + {{(CNT_W - 1) {1'b0}}, rd_tmo} +
      {{(CNT_W - 1) {1'b0}}, wr_done} + {{(CNT_W - 1) {1'b0}}, wr_tmo};

  always @* begin
    out_cnt_next  = out_cnt_reg + out_inc - out_dec;
    fill_cnt_next = fill_cnt_reg + {{(CNT_W - 1) {1'b0}}, fill_hs} -
        {{(CNT_W - 1) {1'b0}}, fill_done};
    if (abort_req) begin
      out_cnt_next  = {CNT_W{1'b0}};
      fill_cnt_next = {CNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_cnt_reg  <= {CNT_W{1'b0}};
      fill_cnt_reg <= {CNT_W{1'b0}};
    end else begin
      out_cnt_reg  <= out_cnt_next;
      fill_cnt_reg <= fill_cnt_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Descriptor state machine and completion
  // ---------------------------------------------------------------------------
  wire              drained;
  wire [  ST_W-1:0] final_status;
  wire              cpl_fire;
  reg               cpl_valid_reg;
  reg  [  ST_W-1:0] cpl_status_reg;
  reg               flt_valid_reg;
  reg               flt_valid_next;
  reg  [`NH_FLT_W-1:0] flt_src_reg;
  reg  [`NH_FLT_W-1:0] flt_src_next;
  reg  [       7:0] flt_job_reg;
  reg  [    AW-1:0] flt_info_reg;
  reg               busy_reg;
  reg               progress_reg;
  // Event of a descriptor dropped by an abort: the channel held an active
  // descriptor without DESC_ERR in the abort's first cycle (ab1, ab2: the
  // reports of that cycle reach the held failure in two cycles); ab_dec: the
  // held failure is complete and one was reported; ab_pend: waiting for the
  // event register.
  reg               ab1_reg;
  reg               ab2_reg;
  reg               ab_pend_reg;
  wire              ab_first;
  wire              ab_dec;
  wire              ab_fire;

  assign drained = !m_bst_valid && !m_fill_valid && (out_cnt_reg == {CNT_W{1'b0}}) &&
      (fill_cnt_reg == {CNT_W{1'b0}}) && wr_idle && kl_idle;
  assign final_status = a_bad_reg ? `NH_ST_DESC_ERR : (err_v ? err_st : `NH_ST_OK);
  assign cpl_fire = (state_reg == S_CPL) && !abort_req &&
      (!flt_valid_reg || (final_status == `NH_ST_OK));

  assign ab_first = abort_req && !abort_seen_reg && (state_reg != S_IDLE) && !a_bad_reg;
  assign ab_dec   = ab2_reg && err_v;
  assign ab_fire  = (ab_dec || ab_pend_reg) && !flt_valid_reg;
  assign ab_busy  = ab1_reg || ab2_reg || ab_pend_reg;

  always @(posedge clk) begin
    if (rst) begin
      abort_seen_reg <= 1'b0;
      ab1_reg        <= 1'b0;
      ab2_reg        <= 1'b0;
      ab_pend_reg    <= 1'b0;
    end else begin
      abort_seen_reg <= abort_req;
      ab1_reg        <= ab_first;
      ab2_reg        <= ab1_reg;
      ab_pend_reg    <= (ab_dec || ab_pend_reg) && !ab_fire;
    end
  end

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (take) begin
          state_next = h_bad ? S_CPL : S_WALK;
        end
      end
      // The walk ends after its last row or at the first failure.
      S_WALK: begin
        if (!walk_busy) begin
          state_next = drained ? S_CPL : S_DRAIN;
        end
      end
      S_DRAIN: begin
        if (drained) begin
          state_next = S_CPL;
        end
      end
      S_CPL: begin
        if (cpl_fire) begin
          state_next = S_IDLE;
        end
      end
      default: state_next = S_IDLE;
    endcase
    if (abort_req) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Fault source of a failing descriptor (a dropped one: a_bad_reg is low and
  // err_v high, so final_status is the held failure's).
  always @* begin
    case (final_status)
      `NH_ST_DESC_ERR:   flt_src_next = `NH_FLT_DESC;
      `NH_ST_AXI_TIMEOUT: flt_src_next = `NH_FLT_DMA_TIMEOUT;
      `NH_ST_POISON:     flt_src_next = `NH_FLT_POISON;
      default: flt_src_next = (a_dir_reg == `NH_DIR_WR) ? `NH_FLT_DMA_WR : `NH_FLT_DMA_RD;
    endcase
  end

  always @* begin
    flt_valid_next = flt_valid_reg;
    if ((cpl_fire && (final_status != `NH_ST_OK)) || ab_fire) begin
      flt_valid_next = 1'b1;
    end else if (flt_ready) begin
      flt_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid_reg  <= 1'b0;
      cpl_valid_reg  <= 1'b0;
      busy_reg       <= 1'b0;
      progress_reg   <= 1'b0;
    end else begin
      flt_valid_reg  <= flt_valid_next;
      cpl_valid_reg  <= cpl_fire;
      busy_reg       <= (state_next != S_IDLE) || (q_valid_reg && !abort_req) || q_push;
      progress_reg   <= bst_hs | fill_hs | rd_done | wr_done | fill_done;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl_status_reg <= final_status;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire || ab_fire) begin
      flt_src_reg  <= flt_src_next;
      flt_job_reg  <= a_job_reg;
      flt_info_reg <= a_bad_reg ? a_mem_reg : err_a;
    end
  end

  assign cpl_valid  = cpl_valid_reg;
  assign cpl_status = cpl_status_reg;
  assign busy       = busy_reg;
  assign progress   = progress_reg;
  assign flt_valid  = flt_valid_reg;
  assign flt_src    = flt_src_reg;
  assign flt_job    = flt_job_reg;
  assign flt_info   = flt_info_reg;
  // Quiesce also waits for a dropped descriptor's event to leave the channel,
  // so it reaches the fault manager before the abort ends.
  assign idle       = (state_reg == S_IDLE) && !m_bst_valid && !m_fill_valid && kl_idle &&
      !ab_busy && !flt_valid_reg;


  // CHAN (w2[1:0]) is routed by the command processor, and header word 1
  // bits 31:7 are checked there; neither is used here.
  wire unused_ext;
  assign unused_ext = ^{w2[1:0], w1[31:7]};
endmodule
