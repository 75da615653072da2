// nh_dma_chan: one DMA channel. A two-entry command queue, descriptor
// checks, and the 3-D walk of the active descriptor: destination rows of
// each plane (top pad rows, data rows with their left and right pads,
// bottom pad rows), and each data row split into AXI-sized bursts that never
// cross 4 KiB and never exceed MAX_LEN + 1 beats. Bursts and fill
// operations leave through registered outputs, one per cycle; the channel
// counts what is outstanding, keeps the first error in burst order, and
// retires its descriptors in order.
// Latency: five cycles from the queue head to the first burst; then one
// burst per cycle, across row and plane boundaries, while m_bst_ready is
// high (rows with halo pads take one extra cycle per pad operation). The
// completion pulse follows the last outstanding event by three cycles
// (error merge, drain check, completion register).
// Handshakes: s_cmd_valid/s_cmd_ready (ready from a flop); m_bst and m_fill
// valid/ready with flop outputs; done and error inputs are pulses; the
// fault event waits in flt_valid until flt_ready.
`include "nh_defs.vh"
module nh_dma_chan #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer SEQ_W        = 12,
    parameter integer CNT_W        = 10,
    parameter integer NERR         = 5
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
    // Idle state for quiesce
    output wire                                   idle
);
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer PB_W = 12 - BB_W;
  localparam integer PAGE_W = AW - 12;
  localparam integer REM_W = 17;
  localparam integer FB_W = 18;
  localparam integer ST_W = `NH_ST_W;
  localparam integer Q_W = 2 + 8 + 8 + AW + SBA_W + 16 * 3 + 32 * 2 + SBA_W * 2 + 16 * 4 + 8 + 1;
  localparam integer QDEPTH = 2;
  localparam integer BB_LAST_I = BB - 1;
  localparam [BB_W-1:0] BB_LAST = BB_LAST_I[BB_W-1:0];
  localparam [REM_W-1:0] BB_LAST_R = BB_LAST_I[REM_W-1:0];
  localparam [PB_W:0] PAGE_BEATS = 1 << PB_W;
  // Walk states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_INIT0 = 4'd1;
  localparam [3:0] S_INIT1 = 4'd2;
  localparam [3:0] S_FIRST = 4'd3;
  localparam [3:0] S_PADROW = 4'd4;
  localparam [3:0] S_LPAD = 4'd5;
  localparam [3:0] S_BURST = 4'd6;
  localparam [3:0] S_RPAD = 4'd7;
  localparam [3:0] S_DRAIN = 4'd8;
  localparam [3:0] S_CPL = 4'd9;
  // Row phases of a destination plane
  localparam [1:0] PH_TOP = 2'd0;
  localparam [1:0] PH_DATA = 2'd1;
  localparam [1:0] PH_BOT = 2'd2;
  localparam [1:0] PH_END = 2'd3;
  generate
    if (AXI_DATA_W < 64 || AXI_DATA_W > 1024 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 ||
        SEQ_W < 4 || CNT_W < 4 || NERR != 5) begin : g_check_params
      $fatal(1, "nh_dma_chan: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Command queue with descriptor checks at entry
  // ---------------------------------------------------------------------------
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
  wire              q_s_ready;
  wire              q_push;
  wire              q_pop;
  wire [       1:0] q_count;
  reg               cmd_ready_reg;
  reg               cmd_ready_next;

  assign w2  = s_cmd_desc[`NH_DW(`NH_DMA_CTRL_WORD)];
  assign w4  = s_cmd_desc[`NH_DW(`NH_DMA_MEM_HI_WORD)];
  assign w6  = s_cmd_desc[`NH_DW(`NH_DMA_SIZE_WORD)];
  assign w7  = s_cmd_desc[`NH_DW(`NH_DMA_PLANE_WORD)];
  assign w12 = s_cmd_desc[`NH_DW(`NH_DMA_HALO_TB_WORD)];
  assign w13 = s_cmd_desc[`NH_DW(`NH_DMA_HALO_LR_WORD)];
  assign w14 = s_cmd_desc[`NH_DW(14)];
  assign w15 = s_cmd_desc[`NH_DW(15)];

  // Descriptor bits not held in the queue (header, CHAN, address bits above
  // the scratchpad size) are intentionally not used.
  wire unused_desc;
  assign unused_desc = ^s_cmd_desc;

  assign halo_set = (w12 != 32'd0) || (w13 != 32'd0);
  // Zero sizes, DIR 3, gather or scatter (reserved), halo outside DIR 0 and
  // nonzero reserved fields are descriptor errors.
  assign desc_bad = (w6[`NH_DMA_ROW_BYTES] == 16'd0) || (w6[`NH_DMA_ROWS] == 16'd0) ||
      (w7[`NH_DMA_PLANES] == 16'd0) || (w2[`NH_DMA_DIR] == 2'd3) || w2[`NH_DMA_GATHER] ||
      w2[`NH_DMA_SCATTER] || (halo_set && (w2[`NH_DMA_DIR] != `NH_DIR_RD)) ||
      (w2[7:6] != 2'd0) || (w2[31:24] != 8'd0) || (w4[31:8] != 24'd0) ||
      (w7[31:16] != 16'd0) || (w14 != 32'd0) || (w15 != 32'd0);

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
    desc_bad
  };

  assign q_push = s_cmd_valid & cmd_ready_reg;

  nh_fifo_flop #(
      .W    (Q_W),
      .DEPTH(QDEPTH)
  ) u_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(q_push),
      .s_ready(q_s_ready),
      .s_data (q_in),
      .m_valid(q_m_valid),
      .m_ready(q_pop),
      .m_data (q_out),
      .count  (q_count)
  );

  // Ready from a flop: room after this cycle's push and pop, no abort.
  always @* begin
    cmd_ready_next = !abort_req && q_s_ready &&
        ((q_count + {1'b0, q_push} - {1'b0, q_pop}) < QDEPTH[1:0]);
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

  assign {h_dir, h_pad, h_maxlen, h_mem, h_spad, h_rb, h_rows, h_planes, h_mrs, h_mps, h_srs,
          h_sps, h_pt, h_pb, h_pl, h_pr, h_job, h_bad} = q_out;

  // ---------------------------------------------------------------------------
  // Active descriptor
  // ---------------------------------------------------------------------------
  reg  [       3:0] state_reg;
  reg  [       3:0] state_next;
  reg  [       1:0] a_dir_reg;
  reg  [       7:0] a_pad_reg;
  reg  [       7:0] a_maxlen_reg;
  reg  [    AW-1:0] a_mem_reg;
  reg  [ SBA_W-1:0] a_spad_reg;
  reg  [      15:0] a_rb_reg;
  reg  [      15:0] a_rows_reg;
  reg  [      15:0] a_planes_reg;
  reg  [      31:0] a_mrs_reg;
  reg  [      31:0] a_mps_reg;
  reg  [ SBA_W-1:0] a_srs_reg;
  reg  [ SBA_W-1:0] a_sps_reg;
  reg  [      15:0] a_pt_reg;
  reg  [      15:0] a_pb_reg;
  reg  [      15:0] a_pl_reg;
  reg  [      15:0] a_pr_reg;
  reg  [       7:0] a_job_reg;
  reg               a_bad_reg;
  wire [      31:0] pl_32;
  wire [      31:0] rb_32;
  wire [ SBA_W-1:0] pl_s;
  wire [ SBA_W-1:0] rb_s;
  reg  [  FB_W-1:0] a_lr_reg;
  reg  [  FB_W-1:0] a_full_reg;
  wire              take;

  assign pl_32 = {16'd0, a_pl_reg};
  assign rb_32 = {16'd0, a_rb_reg};
  assign pl_s  = pl_32[SBA_W-1:0];
  assign rb_s  = rb_32[SBA_W-1:0];
  assign take  = (state_reg == S_IDLE) && q_m_valid && !abort_req;
  assign q_pop = take | (abort_req & q_m_valid);

  always @(posedge clk) begin
    if (take) begin
      a_dir_reg    <= h_dir;
      a_pad_reg    <= h_pad;
      a_maxlen_reg <= h_maxlen;
      a_mem_reg    <= h_mem;
      a_spad_reg   <= h_spad;
      a_rb_reg     <= h_rb;
      a_rows_reg   <= h_rows;
      a_planes_reg <= h_planes;
      a_mrs_reg    <= h_mrs;
      a_mps_reg    <= h_mps;
      a_srs_reg    <= h_srs;
      a_sps_reg    <= h_sps;
      a_pt_reg     <= h_pt;
      a_pb_reg     <= h_pb;
      a_pl_reg     <= h_pl;
      a_pr_reg     <= h_pr;
      a_job_reg    <= h_job;
      a_bad_reg    <= h_bad;
    end
  end

  // Pad widths: left plus data (INIT0), full row (INIT1).
  always @(posedge clk) begin
    if (state_reg == S_INIT0) begin
      a_lr_reg <= {2'b00, a_pl_reg} + {2'b00, a_rb_reg};
    end
    if (state_reg == S_INIT1) begin
      a_full_reg <= a_lr_reg + {2'b00, a_pr_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Row walk: registers describe the next row to load and the plane after it
  // ---------------------------------------------------------------------------
  reg  [    AW-1:0] m_nx_reg;
  reg  [    AW-1:0] m_nx_next;
  reg  [    AW-1:0] mplane_nx_reg;
  reg  [    AW-1:0] mplane_nx_next;
  reg  [ SBA_W-1:0] s_nx_reg;
  reg  [ SBA_W-1:0] s_nx_next;
  reg  [ SBA_W-1:0] splane_nx_reg;
  reg  [ SBA_W-1:0] splane_nx_next;
  reg  [       1:0] ph_reg;
  reg  [       1:0] ph_next;
  reg  [      15:0] ph_left_reg;
  reg  [      15:0] ph_left_next;
  reg  [      15:0] planes_left_reg;
  reg  [      15:0] planes_left_next;
  reg  [ SBA_W-1:0] cur_sdat_reg;
  // Burst walk of the current data row
  reg  [PAGE_W-1:0] bw_page_reg;
  reg  [PAGE_W-1:0] bw_page_next;
  reg  [  PB_W-1:0] bw_beat_reg;
  reg  [  PB_W-1:0] bw_beat_next;
  reg  [ REM_W-1:0] bw_rem_reg;
  reg  [ REM_W-1:0] bw_rem_next;
  reg               bw_first_reg;
  reg               bw_first_next;
  reg  [ SBA_W-1:0] bw_sb_reg;
  reg  [ SBA_W-1:0] bw_sb_next;
  reg  [  BB_W-1:0] row_f_reg;
  reg  [  BB_W-1:0] row_f_next;
  reg  [  BB_W-1:0] row_e_reg;
  reg  [  BB_W-1:0] row_e_next;
  reg  [ SEQ_W-1:0] seq_reg;
  reg  [ SEQ_W-1:0] seq_next;

  wire              adv;
  wire              last_data_row;
  wire              last_dest_row;
  wire              ph_last;
  wire [  BB_W-1:0] nx_f;
  wire [  BB_W-1:0] nx_end;
  wire [ REM_W-1:0] nx_beats;
  wire              bst_room;
  wire              fill_room;
  wire              bst_load;
  wire              fill_load;
  wire [       8:0] maxb;
  wire [    PB_W:0] b4k;
  wire [       8:0] lim_a;
  wire [      15:0] b4k_16;
  wire [      15:0] maxb_16;
  wire [      15:0] lim_16;
  wire [      15:0] beat_16;
  wire [       8:0] rem_sat;
  wire [       8:0] len_beats;
  wire              row_last_burst;
  wire [      PB_W:0] beat_sum;
  wire              stop;
  reg               err_v_reg;

  assign ph_last       = (ph_left_reg == 16'd1);
  assign last_data_row = (ph_reg == PH_DATA) && ph_last;
  assign last_dest_row = ((ph_reg == PH_DATA) && ph_last && (a_pb_reg == 16'd0)) ||
      ((ph_reg == PH_BOT) && ph_last);

  // Geometry of the next data row: first byte offset, beats, last byte.
  assign nx_f     = m_nx_reg[BB_W-1:0];
  assign nx_end   = nx_f + a_rb_reg[BB_W-1:0] - 1'b1;
  assign nx_beats = ({{(REM_W - BB_W) {1'b0}}, nx_f} + {{(REM_W - 16) {1'b0}}, a_rb_reg} +
                     BB_LAST_R) >> BB_W;

  assign bst_room  = ~m_bst_valid | m_bst_ready;
  assign fill_room = ~m_fill_valid | m_fill_ready;
  assign stop      = err_v_reg | abort_req;

  // Burst length: the first of row end, MAX_LEN + 1 beats and the 4 KiB page.
  assign maxb           = {1'b0, a_maxlen_reg} + 9'd1;
  assign b4k            = PAGE_BEATS - {1'b0, bw_beat_reg};
  assign b4k_16         = {{(15 - PB_W) {1'b0}}, b4k};
  assign maxb_16        = {7'd0, maxb};
  assign lim_16         = (b4k_16 < maxb_16) ? b4k_16 : maxb_16;
  assign lim_a          = lim_16[8:0];
  assign rem_sat        = (bw_rem_reg > {{(REM_W - 9) {1'b0}}, 9'd511}) ? 9'd511 : bw_rem_reg[8:0];
  assign row_last_burst = (rem_sat <= lim_a) && (bw_rem_reg <= {{(REM_W - 9) {1'b0}}, 9'd511});
  assign len_beats      = row_last_burst ? rem_sat : lim_a;
  assign beat_16        = {{(16 - PB_W) {1'b0}}, bw_beat_reg} + {7'd0, len_beats};
  assign beat_sum       = beat_16[PB_W:0];

  assign bst_load  = (state_reg == S_BURST) && bst_room && !stop;
  assign fill_load = ((state_reg == S_PADROW) || (state_reg == S_LPAD) ||
                      (state_reg == S_RPAD)) && fill_room && !stop;

  // A row is loaded after the first setup, after a pad row, after the last
  // burst of a data row without right pad, and after a right pad.
  assign adv = (state_reg == S_FIRST) ||
      (fill_load && ((state_reg == S_PADROW) || (state_reg == S_RPAD))) ||
      (bst_load && row_last_burst && (a_pr_reg == 16'd0));

  always @* begin
    ph_next          = ph_reg;
    ph_left_next     = ph_left_reg;
    planes_left_next = planes_left_reg;
    if (state_reg == S_INIT0) begin
      ph_next          = (a_pt_reg != 16'd0) ? PH_TOP : PH_DATA;
      ph_left_next     = (a_pt_reg != 16'd0) ? a_pt_reg : a_rows_reg;
      planes_left_next = a_planes_reg;
    end else if (adv && (ph_reg != PH_END)) begin
      if (!ph_last) begin
        ph_left_next = ph_left_reg - 16'd1;
      end else if (ph_reg == PH_TOP) begin
        ph_next      = PH_DATA;
        ph_left_next = a_rows_reg;
      end else if ((ph_reg == PH_DATA) && (a_pb_reg != 16'd0)) begin
        ph_next      = PH_BOT;
        ph_left_next = a_pb_reg;
      end else if (planes_left_reg == 16'd1) begin
        ph_next = PH_END;
      end else begin
        planes_left_next = planes_left_reg - 16'd1;
        ph_next          = (a_pt_reg != 16'd0) ? PH_TOP : PH_DATA;
        ph_left_next     = (a_pt_reg != 16'd0) ? a_pt_reg : a_rows_reg;
      end
    end
  end

  // Memory-side walk: only data rows advance it.
  always @* begin
    m_nx_next      = m_nx_reg;
    mplane_nx_next = mplane_nx_reg;
    if (state_reg == S_INIT0) begin
      m_nx_next      = a_mem_reg;
      mplane_nx_next = a_mem_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
    end else if (adv && (ph_reg == PH_DATA)) begin
      if (last_data_row) begin
        m_nx_next      = mplane_nx_reg;
        mplane_nx_next = mplane_nx_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
      end else begin
        m_nx_next = m_nx_reg + {{(AW - 32) {1'b0}}, a_mrs_reg};
      end
    end
  end

  // Scratchpad-side walk over every destination row (data positions).
  always @* begin
    s_nx_next      = s_nx_reg;
    splane_nx_next = splane_nx_reg;
    if (state_reg == S_INIT0) begin
      s_nx_next = a_spad_reg + pl_s;
    end else if (state_reg == S_INIT1) begin
      splane_nx_next = s_nx_reg + a_sps_reg;
    end else if (adv && (ph_reg != PH_END)) begin
      if (last_dest_row) begin
        s_nx_next      = splane_nx_reg;
        splane_nx_next = splane_nx_reg + a_sps_reg;
      end else begin
        s_nx_next = s_nx_reg + a_srs_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ph_reg <= PH_END;
    end else begin
      ph_reg <= ph_next;
    end
  end

  always @(posedge clk) begin
    ph_left_reg     <= ph_left_next;
    planes_left_reg <= planes_left_next;
    m_nx_reg        <= m_nx_next;
    mplane_nx_reg   <= mplane_nx_next;
    s_nx_reg        <= s_nx_next;
    splane_nx_reg   <= splane_nx_next;
    if (adv) begin
      cur_sdat_reg <= s_nx_reg;
    end
  end

  // Burst walk within a data row.
  always @* begin
    bw_page_next  = bw_page_reg;
    bw_beat_next  = bw_beat_reg;
    bw_rem_next   = bw_rem_reg;
    bw_first_next = bw_first_reg;
    bw_sb_next    = bw_sb_reg;
    row_f_next    = row_f_reg;
    row_e_next    = row_e_reg;
    if (adv && (ph_reg == PH_DATA)) begin
      bw_page_next  = m_nx_reg[AW-1:12];
      bw_beat_next  = m_nx_reg[11:BB_W];
      bw_rem_next   = nx_beats;
      bw_first_next = 1'b1;
      bw_sb_next    = s_nx_reg - {{(SBA_W - BB_W) {1'b0}}, nx_f};
      row_f_next    = nx_f;
      row_e_next    = nx_end;
    end else if (bst_load) begin
      bw_beat_next  = beat_sum[PB_W-1:0];
      bw_page_next  = bw_page_reg + {{(PAGE_W - 1) {1'b0}}, beat_sum[PB_W]};
      bw_rem_next   = bw_rem_reg - {{(REM_W - 9) {1'b0}}, len_beats};
      bw_first_next = 1'b0;
      bw_sb_next    = bw_sb_reg + ({{(SBA_W - 9) {1'b0}}, len_beats} << BB_W);
    end
  end

  always @(posedge clk) begin
    bw_page_reg  <= bw_page_next;
    bw_beat_reg  <= bw_beat_next;
    bw_rem_reg   <= bw_rem_next;
    bw_first_reg <= bw_first_next;
    bw_sb_reg    <= bw_sb_next;
    row_f_reg    <= row_f_next;
    row_e_reg    <= row_e_next;
  end

  always @* begin
    seq_next = seq_reg;
    if (take) begin
      seq_next = {SEQ_W{1'b0}};
    end else if (bst_load) begin
      seq_next = seq_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else begin
      seq_reg <= seq_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst and fill output registers
  // ---------------------------------------------------------------------------
  reg               bst_valid_reg;
  reg               bst_valid_next;
  reg  [    AW-1:0] bst_addr_reg;
  reg  [       7:0] bst_len_reg;
  reg  [  BB_W-1:0] bst_first_reg;
  reg  [  BB_W-1:0] bst_last_reg;
  reg  [ SBA_W-1:0] bst_sbase_reg;
  reg  [ SEQ_W-1:0] bst_seq_reg;
  reg               fill_valid_reg;
  reg               fill_valid_next;
  reg  [ SBA_W-1:0] fill_addr_reg;
  reg  [ SBA_W-1:0] fill_addr_next;
  reg  [  FB_W-1:0] fill_bytes_reg;
  reg  [  FB_W-1:0] fill_bytes_next;

  always @* begin
    bst_valid_next = bst_valid_reg;
    if (abort_req) begin
      bst_valid_next = 1'b0;
    end else if (bst_load) begin
      bst_valid_next = 1'b1;
    end else if (m_bst_ready) begin
      bst_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bst_valid_reg <= 1'b0;
    end else begin
      bst_valid_reg <= bst_valid_next;
    end
  end

  always @(posedge clk) begin
    if (bst_load) begin
      bst_addr_reg  <= {bw_page_reg, bw_beat_reg, {BB_W{1'b0}}};
      bst_len_reg   <= len_beats[7:0] - 8'd1;
      bst_first_reg <= bw_first_reg ? row_f_reg : {BB_W{1'b0}};
      bst_last_reg  <= row_last_burst ? row_e_reg : BB_LAST;
      bst_sbase_reg <= bw_sb_reg;
      bst_seq_reg   <= seq_reg;
    end
  end

  always @* begin
    fill_addr_next  = cur_sdat_reg - pl_s;
    fill_bytes_next = a_full_reg;
    if (state_reg == S_LPAD) begin
      fill_bytes_next = {2'b00, a_pl_reg};
    end else if (state_reg == S_RPAD) begin
      fill_addr_next  = cur_sdat_reg + rb_s;
      fill_bytes_next = {2'b00, a_pr_reg};
    end
  end

  always @* begin
    fill_valid_next = fill_valid_reg;
    if (abort_req) begin
      fill_valid_next = 1'b0;
    end else if (fill_load) begin
      fill_valid_next = 1'b1;
    end else if (m_fill_ready) begin
      fill_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= fill_valid_next;
    end
  end

  always @(posedge clk) begin
    if (fill_load) begin
      fill_addr_reg  <= fill_addr_next;
      fill_bytes_reg <= fill_bytes_next;
    end
  end

  assign m_bst_valid  = bst_valid_reg;
  assign m_bst_dir    = a_dir_reg;
  assign m_bst_addr   = bst_addr_reg;
  assign m_bst_len    = bst_len_reg;
  assign m_bst_first  = bst_first_reg;
  assign m_bst_last   = bst_last_reg;
  assign m_bst_sbase  = bst_sbase_reg;
  assign m_bst_seq    = bst_seq_reg;
  assign m_fill_valid = fill_valid_reg;
  assign m_fill_addr  = fill_addr_reg;
  assign m_fill_bytes = fill_bytes_reg;
  assign m_fill_byte  = a_pad_reg;

  // ---------------------------------------------------------------------------
  // Outstanding work and the first error in burst order
  // ---------------------------------------------------------------------------
  reg  [ CNT_W-1:0] out_cnt_reg;
  reg  [ CNT_W-1:0] out_cnt_next;
  reg  [ CNT_W-1:0] fill_cnt_reg;
  reg  [ CNT_W-1:0] fill_cnt_next;
  reg               err_v_next;
  reg  [ SEQ_W-1:0] err_seq_reg;
  reg  [ SEQ_W-1:0] err_seq_next;
  reg  [  ST_W-1:0] err_status_reg;
  reg  [  ST_W-1:0] err_status_next;
  reg  [    AW-1:0] err_addr_reg;
  reg  [    AW-1:0] err_addr_next;
  wire              bst_hs;
  wire              fill_hs;
  wire [ CNT_W-1:0] out_inc;
  wire [ CNT_W-1:0] out_dec;

  assign bst_hs  = bst_valid_reg & m_bst_ready;
  assign fill_hs = fill_valid_reg & m_fill_ready;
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

  // Candidate b replaces a when a is empty or b comes earlier in burst order
  // (sequence numbers compared modulo 2^SEQ_W; a descriptor stops issuing at
  // its first error, so the bursts in flight span far less than half that).
  function automatic earlier;
    input a_v;
    input [SEQ_W-1:0] a_seq;
    input b_v;
    input [SEQ_W-1:0] b_seq;
    reg [SEQ_W-1:0] diff;
    begin
      diff    = b_seq - a_seq;
      earlier = b_v && (!a_v || diff[SEQ_W-1]);
    end
  endfunction

  // Stage 1: the error inputs of the active direction reduced to one
  // candidate (at most two compare levels), registered. Input order: 0 read
  // response, 1 read timeout, 2 write response, 3 write timeout, 4 poison.
  reg               c01_v;
  reg  [ SEQ_W-1:0] c01_seq;
  reg  [  ST_W-1:0] c01_st;
  reg  [    AW-1:0] c01_a;
  reg               c23_v;
  reg  [ SEQ_W-1:0] c23_seq;
  reg  [  ST_W-1:0] c23_st;
  reg  [    AW-1:0] c23_a;
  reg               cw_v;
  reg  [ SEQ_W-1:0] cw_seq;
  reg  [  ST_W-1:0] cw_st;
  reg  [    AW-1:0] cw_a;
  reg               cand_v_next;
  reg  [ SEQ_W-1:0] cand_seq_next;
  reg  [  ST_W-1:0] cand_st_next;
  reg  [    AW-1:0] cand_a_next;
  reg               cand_v_reg;
  reg  [ SEQ_W-1:0] cand_seq_reg;
  reg  [  ST_W-1:0] cand_st_reg;
  reg  [    AW-1:0] cand_a_reg;

  always @* begin
    c01_v   = err_valid[0];
    c01_seq = err_seq[0+:SEQ_W];
    c01_st  = err_status[0+:ST_W];
    c01_a   = err_addr[0+:AW];
    if (earlier(c01_v, c01_seq, err_valid[1], err_seq[SEQ_W+:SEQ_W])) begin
      c01_v   = 1'b1;
      c01_seq = err_seq[SEQ_W+:SEQ_W];
      c01_st  = err_status[ST_W+:ST_W];
      c01_a   = err_addr[AW+:AW];
    end
    c23_v   = err_valid[2];
    c23_seq = err_seq[2*SEQ_W+:SEQ_W];
    c23_st  = err_status[2*ST_W+:ST_W];
    c23_a   = err_addr[2*AW+:AW];
    if (earlier(c23_v, c23_seq, err_valid[3], err_seq[3*SEQ_W+:SEQ_W])) begin
      c23_v   = 1'b1;
      c23_seq = err_seq[3*SEQ_W+:SEQ_W];
      c23_st  = err_status[3*ST_W+:ST_W];
      c23_a   = err_addr[3*AW+:AW];
    end
    cw_v   = c23_v;
    cw_seq = c23_seq;
    cw_st  = c23_st;
    cw_a   = c23_a;
    if (earlier(c23_v, c23_seq, err_valid[4], err_seq[4*SEQ_W+:SEQ_W])) begin
      cw_v   = 1'b1;
      cw_seq = err_seq[4*SEQ_W+:SEQ_W];
      cw_st  = err_status[4*ST_W+:ST_W];
      cw_a   = err_addr[4*AW+:AW];
    end
  end

  // Only the active descriptor's direction can report: DIR 0 reads, DIR 1
  // writes and poison, DIR 2 poison.
  always @* begin
    if (a_dir_reg == `NH_DIR_RD) begin
      cand_v_next   = c01_v;
      cand_seq_next = c01_seq;
      cand_st_next  = c01_st;
      cand_a_next   = c01_a;
    end else if (a_dir_reg == `NH_DIR_WR) begin
      cand_v_next   = cw_v;
      cand_seq_next = cw_seq;
      cand_st_next  = cw_st;
      cand_a_next   = cw_a;
    end else begin
      cand_v_next   = err_valid[4];
      cand_seq_next = err_seq[4*SEQ_W+:SEQ_W];
      cand_st_next  = err_status[4*ST_W+:ST_W];
      cand_a_next   = err_addr[4*AW+:AW];
    end
    if (take || abort_req) begin
      cand_v_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cand_v_reg <= 1'b0;
    end else begin
      cand_v_reg <= cand_v_next;
    end
  end

  always @(posedge clk) begin
    cand_seq_reg <= cand_seq_next;
    cand_st_reg  <= cand_st_next;
    cand_a_reg   <= cand_a_next;
  end

  // Stage 2: the candidate against the held error. The held error is
  // complete one cycle after the last event; completion comes later (the
  // drain check and the completion state take two cycles).
  always @* begin
    err_v_next      = err_v_reg;
    err_seq_next    = err_seq_reg;
    err_status_next = err_status_reg;
    err_addr_next   = err_addr_reg;
    if (earlier(err_v_reg, err_seq_reg, cand_v_reg, cand_seq_reg)) begin
      err_v_next      = 1'b1;
      err_seq_next    = cand_seq_reg;
      err_status_next = cand_st_reg;
      err_addr_next   = cand_a_reg;
    end
    if (take || abort_req) begin
      err_v_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_v_reg <= 1'b0;
    end else begin
      err_v_reg <= err_v_next;
    end
  end

  always @(posedge clk) begin
    err_seq_reg    <= err_seq_next;
    err_status_reg <= err_status_next;
    err_addr_reg   <= err_addr_next;
  end

  // ---------------------------------------------------------------------------
  // Walk state machine and completion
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

  assign drained = !bst_valid_reg && !fill_valid_reg && (out_cnt_reg == {CNT_W{1'b0}}) &&
      (fill_cnt_reg == {CNT_W{1'b0}}) && wr_idle;
  assign final_status = a_bad_reg ? `NH_ST_DESC_ERR : (err_v_reg ? err_status_reg : `NH_ST_OK);
  assign cpl_fire = (state_reg == S_CPL) && !abort_req &&
      (!flt_valid_reg || (final_status == `NH_ST_OK));

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (take) begin
          state_next = h_bad ? S_CPL : S_INIT0;
        end
      end
      S_INIT0: state_next = S_INIT1;
      S_INIT1: state_next = S_FIRST;
      S_FIRST, S_PADROW, S_LPAD, S_BURST, S_RPAD: begin
        if (stop) begin
          state_next = S_DRAIN;
        end else if (adv) begin
          case (ph_reg)
            PH_TOP, PH_BOT: state_next = S_PADROW;
            PH_DATA: state_next = (a_pl_reg != 16'd0) ? S_LPAD : S_BURST;
            default: state_next = S_DRAIN;
          endcase
        end else if (fill_load && (state_reg == S_LPAD)) begin
          state_next = S_BURST;
        end else if (bst_load && row_last_burst) begin
          state_next = S_RPAD;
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

  // Fault source of a failing descriptor.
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
    if (cpl_fire && (final_status != `NH_ST_OK)) begin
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
      busy_reg       <= (state_next != S_IDLE) || (q_count != 2'd0 && !abort_req) || q_push;
      progress_reg   <= bst_hs | fill_hs | rd_done | wr_done | fill_done;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      cpl_status_reg <= final_status;
      flt_src_reg    <= flt_src_next;
      flt_job_reg    <= a_job_reg;
      flt_info_reg   <= a_bad_reg ? a_mem_reg : err_addr_reg;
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
  assign idle       = (state_reg == S_IDLE) && !bst_valid_reg && !fill_valid_reg;

  // Bits above the scratchpad byte address width and above the largest
  // burst are not needed.
  wire unused_ext;
  assign unused_ext = ^{w2[1:0], pl_32[31:SBA_W], rb_32[31:SBA_W], lim_16[15:9],
                        beat_16[15:PB_W+1]};
endmodule
