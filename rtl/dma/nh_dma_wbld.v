// nh_dma_wbld: scratchpad-read side of the DMA (burst builder). Takes DIR 1
// bursts (scratchpad to memory) and DIR 2 bursts (scratchpad to
// scratchpad) in arbitration order, reads for each beat the scratchpad words
// that hold its valid bytes (one read group, or two when a misaligned full
// beat spans DMA_LANES + 1 words), collects the in-order read data, shifts
// it to the beat's memory-side alignment and delivers the beat: DIR 1 beats
// with their WSTRB into the W buffer, DIR 2 beats to the R path, which
// writes them to the destination. A poisoned word zeroes the strobes of its
// beat and is reported for the descriptor status.
// Latency: burst accepted to first read group 2 cycles; read data
// NH_SPAD_RD_LAT cycles after grant; beat delivered 2 cycles after its last
// word returns.
// Handshakes: s_bst valid/ready; a DIR 1 burst is taken only when the W
// buffer has room for all its beats and the ready queue has a slot (the
// room is reserved at intake); a DIR 2 beat's read is issued only when the
// beat FIFO towards the R path has a reserved entry. Read data has no
// back-pressure, as the scratchpad requires.
`include "nh_defs.vh"
module nh_dma_wbld #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer SEQ_W        = 12,
    parameter integer WB_CNT_W     = 9,
    parameter integer TAG_DEPTH    = 8,
    parameter integer S2S_DEPTH    = 4
) (
    // Clock, reset and abort
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   abort_req,
    // Bursts from the channels
    input  wire                                   s_bst_valid,
    output wire                                   s_bst_ready,
    input  wire                                   s_bst_s2s,
    input  wire [             `NH_AXI_ADDR_W-1:0] s_bst_addr,
    input  wire [                            7:0] s_bst_len,
    input  wire [      $clog2(AXI_DATA_W/8)-1:0] s_bst_first,
    input  wire [      $clog2(AXI_DATA_W/8)-1:0] s_bst_last,
    input  wire [             SPAD_WADDR_W+2:0] s_bst_sbase,
    input  wire [                      SEQ_W-1:0] s_bst_seq,
    input  wire [                            1:0] s_bst_chan,
    // W buffer and write ready queue
    input  wire [                   WB_CNT_W-1:0] wb_free,
    input  wire                                   rq_room,
    output wire                                   wb_alloc,
    output wire [                            8:0] wb_alloc_beats,
    output wire                                   rq_push,
    output wire [             `NH_AXI_ADDR_W-1:0] rq_addr,
    output wire [                            7:0] rq_len,
    output wire [                            1:0] rq_chan,
    output wire [                      SEQ_W-1:0] rq_seq,
    output wire                                   wb_we,
    output wire [                 AXI_DATA_W-1:0] wb_data,
    output wire [               AXI_DATA_W/8-1:0] wb_strb,
    output wire                                   rq_done,
    // Read groups to the lane issuer and read data
    output wire                                   m_rdg_valid,
    input  wire                                   m_rdg_ready,
    output wire [AXI_DATA_W/`NH_SPAD_WORD_W-1:0] m_rdg_lane,
    output wire [(AXI_DATA_W/`NH_SPAD_WORD_W)*SPAD_WADDR_W-1:0] m_rdg_addr,
    input  wire [AXI_DATA_W/`NH_SPAD_WORD_W-1:0] rsp_valid,
    input  wire [                 AXI_DATA_W-1:0] rsp_rdata,
    input  wire [AXI_DATA_W/`NH_SPAD_WORD_W-1:0] rsp_poison,
    // DIR 2 beats to the R path
    output wire                                   m_s2s_valid,
    input  wire                                   m_s2s_ready,
    output wire [                 AXI_DATA_W-1:0] m_s2s_data,
    output wire [               AXI_DATA_W/8-1:0] m_s2s_mask,
    output wire [             SPAD_WADDR_W+2:0] m_s2s_dst,
    output wire                                   m_s2s_last,
    output wire [                            1:0] m_s2s_chan,
    // Poisoned data report
    output wire                                   err_valid,
    output wire [                            1:0] err_chan,
    output wire [                      SEQ_W-1:0] err_seq,
    output wire [             `NH_AXI_ADDR_W-1:0] err_addr,
    // Nothing in progress
    output wire                                   idle
);
  // Scratchpad word width: the beat is NW words on NW lanes
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer NW = AXI_DATA_W / WORD_W;
  localparam integer NW_W = $clog2(NW + 1);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer BB_LAST_I = BB - 1;
  localparam [BB_W-1:0] BB_LAST = BB_LAST_I[BB_W-1:0];
  localparam [SBA_W-1:0] BB_S = BB[SBA_W-1:0];
  localparam [NW_W-1:0] NW_C = NW[NW_W-1:0];
  localparam [WA_W-1:0] NW_A = NW[WA_W-1:0];
  localparam integer TAG_W = NW + 3 + 3 + BB_W * 2 + 1 + SBA_W + 1 + 2 + SEQ_W + AW;
  localparam integer S2S_W = AXI_DATA_W + BB + SBA_W + 1 + 2;
  localparam integer SC_W = $clog2(S2S_DEPTH + 1);
  localparam integer TC_W = $clog2(TAG_DEPTH + 1);
  localparam integer TAG_ROOM_I = TAG_DEPTH - 2;
  localparam [TC_W-1:0] TAG_ROOM = TAG_ROOM_I[TC_W-1:0];
  localparam [SC_W-1:0] S2S_DEPTH_C = S2S_DEPTH[SC_W-1:0];
  generate
    if (AXI_DATA_W < WORD_W || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 || WB_CNT_W < 2 ||
        WB_CNT_W > 15 || TAG_DEPTH < 2 || S2S_DEPTH < 2) begin : g_check_params
      $fatal(1, "nh_dma_wbld: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Current burst
  // ---------------------------------------------------------------------------
  reg               cb_valid_reg;
  reg               cb_valid_next;
  reg               cb_s2s_reg;
  reg  [ SBA_W-1:0] cb_src_reg;
  reg  [ SBA_W-1:0] cb_src_next;
  reg  [ SBA_W-1:0] cb_dst_reg;
  reg  [ SBA_W-1:0] cb_dst_next;
  reg  [       7:0] cb_k_reg;
  reg  [       7:0] cb_k_next;
  reg               cb_grp2_reg;
  reg               cb_grp2_next;
  reg  [       7:0] cb_len_reg;
  reg  [  BB_W-1:0] cb_first_reg;
  reg  [  BB_W-1:0] cb_last_reg;
  reg  [       1:0] cb_chan_reg;
  reg  [ SEQ_W-1:0] cb_seq_reg;
  reg  [    AW-1:0] cb_addr_reg;
  reg  [  SC_W-1:0] s2s_resv_reg;
  reg  [  SC_W-1:0] s2s_resv_next;
  wire [  SC_W-1:0] s2s_count;
  wire              s2s_push;
  wire              s2s_fifo_ready;
  wire              intake;
  wire [       8:0] bst_beats;
  wire [      15:0] free_16;
  wire              room_wr;

  assign bst_beats = {1'b0, s_bst_len} + 9'd1;
  assign free_16   = {{(16 - WB_CNT_W) {1'b0}}, wb_free};
  assign room_wr   = ({7'd0, bst_beats} <= free_16) && rq_room;
  assign intake    = !cb_valid_reg && s_bst_valid && !abort_req && (s_bst_s2s || room_wr);
  assign s_bst_ready = intake;

  assign wb_alloc       = intake && !s_bst_s2s;
  assign wb_alloc_beats = bst_beats;
  assign rq_push        = wb_alloc;
  assign rq_addr        = s_bst_addr;
  assign rq_len         = s_bst_len;
  assign rq_chan        = s_bst_chan;
  assign rq_seq         = s_bst_seq;

  // Beat geometry of the current beat.
  wire [  BB_W-1:0] g_lo;
  wire [  BB_W-1:0] g_hi;
  wire [       2:0] g_off;
  wire [    BB_W:0] g_lo_off;
  wire [    BB_W:0] g_hi_off;
  wire [  NW_W-1:0] g_ilo;
  wire [  NW_W-1:0] g_ihi;
  wire              g_two;
  wire              g_lane0_hi;
  wire              g_lastbeat;
  wire              g_final;
  wire [  WA_W-1:0] g_ws;
  reg  [    NW-1:0] g_need;
  reg  [NW*WA_W-1:0] g_addr;
  wire              rdg_room;
  wire              rdg_load;
  wire              s2s_credit;
  integer           i;
  integer           i5;
  integer           i4;
  integer           i3;
  integer           i2;
  integer           i1;

  assign g_lastbeat = (cb_k_reg == cb_len_reg);
  assign g_lo       = (cb_k_reg == 8'd0) ? cb_first_reg : {BB_W{1'b0}};
  assign g_hi       = g_lastbeat ? cb_last_reg : BB_LAST;
  assign g_off      = cb_src_reg[2:0];
  assign g_lo_off   = {1'b0, g_lo} + {{(BB_W - 2) {1'b0}}, g_off};
  assign g_hi_off   = {1'b0, g_hi} + {{(BB_W - 2) {1'b0}}, g_off};
  assign g_ilo      = g_lo_off[BB_W:3];
  assign g_ihi      = g_hi_off[BB_W:3];
  assign g_two      = (g_ilo == {NW_W{1'b0}}) && (g_ihi == NW_C);
  assign g_lane0_hi = (g_ilo != {NW_W{1'b0}}) && (g_ihi == NW_C);
  assign g_final    = !g_two || cb_grp2_reg;
  assign g_ws       = cb_src_reg[SBA_W-1:3];

  // Lane i reads X word i; lane 0 reads X word NW when word 0 is not needed
  // or in the second group of a two-group beat.
  always @* begin
    for (i = 0; i < NW; i = i + 1) begin
      g_need[i]             = !cb_grp2_reg && (i[NW_W-1:0] >= g_ilo) && (i[NW_W-1:0] <= g_ihi);
      g_addr[i*WA_W+:WA_W] = g_ws + i[WA_W-1:0];
    end
    if (cb_grp2_reg || g_lane0_hi) begin
      g_need[0]       = 1'b1;
      g_addr[0+:WA_W] = g_ws + NW_A;
    end
  end

  // A DIR 2 beat reserves its FIFO entry with its first read group.
  assign s2s_credit = !cb_s2s_reg || cb_grp2_reg || ((s2s_count + s2s_resv_reg) < S2S_DEPTH_C);

  reg               rdg_valid_reg;
  reg               rdg_valid_next;
  reg  [    NW-1:0] rdg_lane_reg;
  reg  [NW*WA_W-1:0] rdg_addr_reg;
  reg  [ TAG_W-1:0] rdg_tag_reg;
  wire [ TAG_W-1:0] g_tag;
  wire              tag_s_ready;
  wire [  TC_W-1:0] tag_count;

  assign rdg_room = !rdg_valid_reg || m_rdg_ready;
  // The tag FIFO keeps room for the group in the register and the one in
  // the lane issuer.
  assign rdg_load = cb_valid_reg && rdg_room && s2s_credit && !abort_req &&
      (tag_count < TAG_ROOM);

  assign g_tag = {g_need, g_lane0_hi, cb_grp2_reg, g_final, g_off, g_lo, g_hi, cb_s2s_reg,
                  cb_dst_reg, g_lastbeat, cb_chan_reg, cb_seq_reg, cb_addr_reg};

  always @* begin
    cb_valid_next = cb_valid_reg;
    cb_src_next   = cb_src_reg;
    cb_dst_next   = cb_dst_reg;
    cb_k_next     = cb_k_reg;
    cb_grp2_next  = cb_grp2_reg;
    if (abort_req) begin
      cb_valid_next = 1'b0;
    end else if (intake) begin
      cb_valid_next = 1'b1;
      cb_src_next   = s_bst_s2s ? s_bst_addr[SBA_W-1:0] : s_bst_sbase;
      cb_dst_next   = s_bst_sbase;
      cb_k_next     = 8'd0;
      cb_grp2_next  = 1'b0;
    end else if (rdg_load) begin
      if (g_final) begin
        cb_grp2_next = 1'b0;
        cb_k_next    = cb_k_reg + 8'd1;
        cb_src_next  = cb_src_reg + BB_S;
        cb_dst_next  = cb_dst_reg + BB_S;
        if (g_lastbeat) begin
          cb_valid_next = 1'b0;
        end
      end else begin
        cb_grp2_next = 1'b1;
      end
    end
  end

  // The beat counter and the group flag are control state: reset.
  always @(posedge clk) begin
    if (rst) begin
      cb_valid_reg <= 1'b0;
      cb_k_reg     <= 8'd0;
      cb_grp2_reg  <= 1'b0;
    end else begin
      cb_valid_reg <= cb_valid_next;
      cb_k_reg     <= cb_k_next;
      cb_grp2_reg  <= cb_grp2_next;
    end
  end

  always @(posedge clk) begin
    cb_src_reg  <= cb_src_next;
    cb_dst_reg  <= cb_dst_next;
    if (intake) begin
      cb_s2s_reg   <= s_bst_s2s;
      cb_len_reg   <= s_bst_len;
      cb_first_reg <= s_bst_first;
      cb_last_reg  <= s_bst_last;
      cb_chan_reg  <= s_bst_chan;
      cb_seq_reg   <= s_bst_seq;
      cb_addr_reg  <= s_bst_addr;
    end
  end

  always @* begin
    s2s_resv_next = s2s_resv_reg;
    if (abort_req) begin
      s2s_resv_next = {SC_W{1'b0}};
    end else begin
      s2s_resv_next = s2s_resv_reg +
          {{(SC_W - 1) {1'b0}}, rdg_load && cb_s2s_reg && !cb_grp2_reg} -
          {{(SC_W - 1) {1'b0}}, s2s_push};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s2s_resv_reg <= {SC_W{1'b0}};
    end else begin
      s2s_resv_reg <= s2s_resv_next;
    end
  end

  // Read group register towards the lane issuer.
  always @* begin
    rdg_valid_next = rdg_valid_reg;
    if (abort_req) begin
      rdg_valid_next = 1'b0;
    end else if (rdg_load) begin
      rdg_valid_next = 1'b1;
    end else if (m_rdg_ready) begin
      rdg_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rdg_valid_reg <= 1'b0;
    end else begin
      rdg_valid_reg <= rdg_valid_next;
    end
  end

  always @(posedge clk) begin
    if (rdg_load) begin
      rdg_lane_reg <= g_need;
      rdg_addr_reg <= g_addr;
      rdg_tag_reg  <= g_tag;
    end
  end

  assign m_rdg_valid = rdg_valid_reg;
  assign m_rdg_lane  = rdg_lane_reg;
  assign m_rdg_addr  = rdg_addr_reg;

  // ---------------------------------------------------------------------------
  // Tags of issued groups and read data collection (groups return in order)
  // ---------------------------------------------------------------------------
  wire              tag_valid;
  wire [ TAG_W-1:0] tag_head;
  wire              tag_pop;
  wire [    NW-1:0] t_need;
  wire              t_lane0_hi;
  wire              t_grp2;
  wire              t_final;
  wire [       2:0] t_off;
  wire [  BB_W-1:0] t_lo;
  wire [  BB_W-1:0] t_hi;
  wire              t_s2s;
  wire [ SBA_W-1:0] t_dst;
  wire              t_lastbeat;
  wire [       1:0] t_chan;
  wire [ SEQ_W-1:0] t_seq;
  wire [    AW-1:0] t_addr;
  reg  [    NW-1:0] got_reg;
  reg  [    NW-1:0] got_next;
  reg  [WORD_W-1:0] ld_reg     [0:NW-1];
  reg  [    NW-1:0] lp_reg;
  wire [    NW-1:0] got_now;
  wire              complete;
  reg  [WORD_W-1:0] c_word     [0:NW-1];
  reg  [    NW-1:0] c_poison;
  reg               c_poison_any;

  nh_fifo_rf #(
      .W    (TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rdg_valid_reg & m_rdg_ready & ~abort_req),
      .s_ready(tag_s_ready),
      .s_data (rdg_tag_reg),
      .m_valid(tag_valid),
      .m_ready(tag_pop),
      .m_data (tag_head),
      .count  (tag_count)
  );

  assign {t_need, t_lane0_hi, t_grp2, t_final, t_off, t_lo, t_hi, t_s2s, t_dst, t_lastbeat,
          t_chan, t_seq, t_addr} = tag_head;

  assign got_now  = got_reg | rsp_valid;
  assign complete = tag_valid && !abort_req && ((t_need & ~got_now) == {NW{1'b0}});
  assign tag_pop  = complete | (abort_req & tag_valid);

  always @* begin
    c_poison_any = 1'b0;
    for (i1 = 0; i1 < NW; i1 = i1 + 1) begin
      c_word[i1]   = rsp_valid[i1] ? rsp_rdata[i1*WORD_W+:WORD_W] : ld_reg[i1];
      c_poison[i1] = rsp_valid[i1] ? rsp_poison[i1] : lp_reg[i1];
      if (t_need[i1] && c_poison[i1]) begin
        c_poison_any = 1'b1;
      end
    end
  end

  always @* begin
    got_next = got_now;
    if (complete || abort_req || !tag_valid) begin
      got_next = {NW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      got_reg <= {NW{1'b0}};
    end else begin
      got_reg <= got_next;
    end
  end

  always @(posedge clk) begin
    for (i2 = 0; i2 < NW; i2 = i2 + 1) begin
      if (rsp_valid[i2]) begin
        ld_reg[i2] <= rsp_rdata[i2*WORD_W+:WORD_W];
        lp_reg[i2] <= rsp_poison[i2];
      end
    end
  end

  // Beat words X[0..NW]; the assembly stage reads them one cycle later.
  reg  [      63:0] x_reg      [0:NW];
  reg               xp_reg;
  reg               xp_next;
  reg               asm_valid_reg;
  reg  [       2:0] asm_off_reg;
  reg  [  BB_W-1:0] asm_lo_reg;
  reg  [  BB_W-1:0] asm_hi_reg;
  reg               asm_s2s_reg;
  reg  [ SBA_W-1:0] asm_dst_reg;
  reg               asm_lastbeat_reg;
  reg  [       1:0] asm_chan_reg;
  reg  [ SEQ_W-1:0] asm_seq_reg;
  reg  [    AW-1:0] asm_addr_reg;

  always @(posedge clk) begin
    if (complete) begin
      if (t_grp2) begin
        x_reg[NW] <= c_word[0];
      end else begin
        for (i3 = 0; i3 < NW; i3 = i3 + 1) begin
          x_reg[i3] <= c_word[i3];
        end
        if (t_lane0_hi) begin
          x_reg[NW] <= c_word[0];
        end
      end
    end
  end

  always @* begin
    xp_next = xp_reg;
    if (complete) begin
      xp_next = (t_grp2 ? xp_reg : 1'b0) | c_poison_any;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      xp_reg        <= 1'b0;
      asm_valid_reg <= 1'b0;
    end else begin
      xp_reg        <= xp_next;
      asm_valid_reg <= complete & t_final;
    end
  end

  always @(posedge clk) begin
    if (complete && t_final) begin
      asm_off_reg      <= t_off;
      asm_lo_reg       <= t_lo;
      asm_hi_reg       <= t_hi;
      asm_s2s_reg      <= t_s2s;
      asm_dst_reg      <= t_dst;
      asm_lastbeat_reg <= t_lastbeat;
      asm_chan_reg     <= t_chan;
      asm_seq_reg      <= t_seq;
      asm_addr_reg     <= t_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Assembly: shift to the beat alignment, strobes, delivery
  // ---------------------------------------------------------------------------
  reg  [(NW+1)*WORD_W-1:0] x_all;
  wire [(NW+1)*WORD_W-1:0] x_shift;
  reg  [    BB-1:0] asm_strb;
  wire              asm_live;

  always @* begin
    for (i4 = 0; i4 <= NW; i4 = i4 + 1) begin
      x_all[i4*WORD_W+:WORD_W] = x_reg[i4];
    end
  end

  assign x_shift  = x_all >> {asm_off_reg, 3'b000};
  assign asm_live = asm_valid_reg && !abort_req;

  always @* begin
    for (i5 = 0; i5 < BB; i5 = i5 + 1) begin
      asm_strb[i5] = (i5[BB_W-1:0] >= asm_lo_reg) && (i5[BB_W-1:0] <= asm_hi_reg) && !xp_reg;
    end
  end

  assign wb_we   = asm_live && !asm_s2s_reg;
  assign wb_data = x_shift[AXI_DATA_W-1:0];
  assign wb_strb = asm_strb;
  assign rq_done = wb_we && asm_lastbeat_reg;

  assign s2s_push = asm_live && asm_s2s_reg;

  nh_fifo_rf #(
      .W    (S2S_W),
      .DEPTH(S2S_DEPTH)
  ) u_s2s_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s2s_push),
      .s_ready(s2s_fifo_ready),
      .s_data ({x_shift[AXI_DATA_W-1:0], asm_strb, asm_dst_reg, asm_lastbeat_reg, asm_chan_reg}),
      .m_valid(m_s2s_valid),
      .m_ready(m_s2s_ready | abort_req),
      .m_data ({m_s2s_data, m_s2s_mask, m_s2s_dst, m_s2s_last, m_s2s_chan}),
      .count  (s2s_count)
  );

  // Poison report (flop).
  reg               err_valid_reg;
  reg  [       1:0] err_chan_reg;
  reg  [ SEQ_W-1:0] err_seq_reg;
  reg  [    AW-1:0] err_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= asm_live && xp_reg;
    end
  end

  always @(posedge clk) begin
    if (asm_live && xp_reg) begin
      err_chan_reg <= asm_chan_reg;
      err_seq_reg  <= asm_seq_reg;
      err_addr_reg <= asm_addr_reg;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_chan  = err_chan_reg;
  assign err_seq   = err_seq_reg;
  assign err_addr  = err_addr_reg;
  assign idle      = !cb_valid_reg && !rdg_valid_reg && !tag_valid && !asm_valid_reg &&
      !m_s2s_valid;

  // The FIFO ready outputs are implied by the credits; kept for the checker.
  wire unused_ready;
  assign unused_ready = ^{tag_s_ready, s2s_fifo_ready, g_lo_off[2:0], g_hi_off[2:0],
                          x_shift[(NW+1)*WORD_W-1:AXI_DATA_W]};
endmodule
