// nh_dma_rbuf: read staging buffer of the DMA. Every DIR 0 burst reserves
// space for all its beats when the AR arbiter grants it; its R beats are
// written there and nothing reaches the scratchpad until the burst's last
// beat has shown that no beat failed. A good burst is then queued and
// drained in completion order, one beat per cycle, towards the realignment
// stage; an errored burst is queued as a discard (no data, only its done).
// Space is returned in allocation order (a ring of allocation slots).
// Latency: last beat written to drain queue visible 1 cycle; drain queue head
// to first beat read 1 cycle; RAM read to m_beat_valid 1 cycle.
// Handshakes: alloc is a pulse with alloc_beats (room checked by the caller
// against rb_free and aq_room); complete/release inputs are pulses; the
// drain issues a beat only when drain_credit is high (the caller's FIFOs
// have room for every beat in flight); m_beat_* has no back-pressure.
// abort_req drains the queue without reading and frees every slot whose
// burst has ended.
`include "nh_defs.vh"
module nh_dma_rbuf #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer RB_DEPTH     = 256,
    parameter integer AQ_DEPTH     = 20
) (
    // Clock, reset and abort
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                abort_req,
    // Allocation at the AR grant
    output wire [    $clog2(RB_DEPTH+1)-1:0] rb_free,
    output wire                                aq_room,
    input  wire                                alloc,
    input  wire [                         8:0] alloc_beats,
    output wire [      $clog2(RB_DEPTH)-1:0] alloc_base,
    output wire [      $clog2(AQ_DEPTH)-1:0] alloc_slot,
    // Beat writes from the R path
    input  wire                                wr_en,
    input  wire [      $clog2(RB_DEPTH)-1:0] wr_addr,
    input  wire [              AXI_DATA_W-1:0] wr_data,
    // Burst ended: drain it (or discard it) in this order
    input  wire                                cmp_valid,
    input  wire                                cmp_discard,
    input  wire [      $clog2(AQ_DEPTH)-1:0] cmp_slot,
    input  wire [      $clog2(RB_DEPTH)-1:0] cmp_base,
    input  wire [                         7:0] cmp_len,
    input  wire [                         1:0] cmp_chan,
    input  wire [    $clog2(AXI_DATA_W/8)-1:0] cmp_first,
    input  wire [    $clog2(AXI_DATA_W/8)-1:0] cmp_last,
    input  wire [            SPAD_WADDR_W+2:0] cmp_sbase,
    // Slots freed without a drain (timeout, end of a burst during abort)
    input  wire                                rel_a_valid,
    input  wire [      $clog2(AQ_DEPTH)-1:0] rel_a_slot,
    input  wire                                rel_b_valid,
    input  wire [      $clog2(AQ_DEPTH)-1:0] rel_b_slot,
    // Drained beats
    input  wire                                drain_credit,
    output wire                                drain_issue,
    output wire                                m_beat_valid,
    output wire [              AXI_DATA_W-1:0] m_beat_data,
    output wire [            AXI_DATA_W/8-1:0] m_beat_mask,
    output wire [            SPAD_WADDR_W+2:0] m_beat_ptr,
    output wire                                m_beat_last,
    output wire                                m_beat_drop,
    output wire [                         1:0] m_beat_chan,
    // Nothing allocated, queued or in flight
    output wire                                idle
);
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer RP_W = $clog2(RB_DEPTH);
  localparam integer RC_W = $clog2(RB_DEPTH + 1);
  localparam integer SL_W = $clog2(AQ_DEPTH);
  localparam integer AC_W = $clog2(AQ_DEPTH + 1);
  localparam integer DQ_W = 1 + SL_W + RP_W + 8 + 2 + BB_W * 2 + SBA_W;
  localparam integer SLOT_LAST_I = AQ_DEPTH - 1;
  localparam [SL_W-1:0] SLOT_LAST = SLOT_LAST_I[SL_W-1:0];
  localparam [RC_W-1:0] RB_DEPTH_C = RB_DEPTH[RC_W-1:0];
  localparam [AC_W-1:0] AQ_DEPTH_C = AQ_DEPTH[AC_W-1:0];
  localparam integer BB_LAST_I = BB - 1;
  localparam [BB_W-1:0] BB_LAST = BB_LAST_I[BB_W-1:0];
  localparam [SBA_W-1:0] BB_S = BB[SBA_W-1:0];
  generate
    if ((RB_DEPTH & (RB_DEPTH - 1)) != 0 || RB_DEPTH < 2 || AQ_DEPTH < 2 ||
        AXI_DATA_W < 64) begin : g_check_params
      $fatal(1, "nh_dma_rbuf: RB_DEPTH must be a power of two, AQ_DEPTH at least 2");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Staging RAM: written by the R path, read by the drain
  // ---------------------------------------------------------------------------
  wire [  RP_W-1:0] rd_addr;
  wire [AXI_DATA_W-1:0] rd_data;

  // A flop register file up to the RAM wrappers' flop limit (the smallcell:
  // gated word clocks, one-hot read), an nh_ram_1r1w macro above it.
  nh_rf_1r1w #(
      .WORDS(RB_DEPTH),
      .W    (AXI_DATA_W)
  ) u_stage (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (drain_issue),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Allocation ring: slots in grant order, freed from the oldest
  // ---------------------------------------------------------------------------
  reg  [  RP_W-1:0] head_ptr_reg;
  reg  [  RP_W-1:0] head_ptr_next;
  reg  [  RC_W-1:0] used_reg;
  reg  [  RC_W-1:0] used_next;
  reg  [  SL_W-1:0] aq_wr_reg;
  reg  [  SL_W-1:0] aq_wr_next;
  reg  [  SL_W-1:0] aq_rd_reg;
  reg  [  SL_W-1:0] aq_rd_next;
  reg  [  AC_W-1:0] aq_cnt_reg;
  reg  [  AC_W-1:0] aq_cnt_next;
  reg  [       8:0] aq_beats_reg [0:AQ_DEPTH-1];
  reg  [AQ_DEPTH-1:0] aq_rel_reg;
  reg  [AQ_DEPTH-1:0] aq_rel_next;
  wire              aq_pop;
  wire [       8:0] pop_beats;
  wire [      15:0] alloc_16;
  wire [      15:0] pop_16;
  wire              dr_rel;
  wire [  SL_W-1:0] dr_rel_slot;

  assign alloc_16  = {7'd0, alloc_beats};
  assign pop_beats = aq_beats_reg[aq_rd_reg];
  assign pop_16    = {7'd0, pop_beats};
  assign aq_pop    = (aq_cnt_reg != {AC_W{1'b0}}) && aq_rel_reg[aq_rd_reg];

  always @* begin
    used_next = used_reg + (alloc ? alloc_16[RC_W-1:0] : {RC_W{1'b0}}) -
        (aq_pop ? pop_16[RC_W-1:0] : {RC_W{1'b0}});
    aq_cnt_next = aq_cnt_reg + {{(AC_W - 1) {1'b0}}, alloc} - {{(AC_W - 1) {1'b0}}, aq_pop};
  end

  // Ring pointers: the allocation side advances by the burst's beats and one
  // slot per grant; the release side one slot per pop.
  always @* begin
    head_ptr_next = head_ptr_reg;
    aq_wr_next    = aq_wr_reg;
    aq_rd_next    = aq_rd_reg;
    if (alloc) begin
      head_ptr_next = head_ptr_reg + alloc_16[RP_W-1:0];
      aq_wr_next    = (aq_wr_reg == SLOT_LAST) ? {SL_W{1'b0}} : aq_wr_reg + 1'b1;
    end
    if (aq_pop) begin
      aq_rd_next = (aq_rd_reg == SLOT_LAST) ? {SL_W{1'b0}} : aq_rd_reg + 1'b1;
    end
  end

  // Release flags: set by the drain, a timeout or an end during abort;
  // cleared when the slot is popped. A slot is set at most once per burst.
  always @* begin
    aq_rel_next = aq_rel_reg;
    if (aq_pop) begin
      aq_rel_next[aq_rd_reg] = 1'b0;
    end
    if (dr_rel) begin
      aq_rel_next[dr_rel_slot] = 1'b1;
    end
    if (rel_a_valid) begin
      aq_rel_next[rel_a_slot] = 1'b1;
    end
    if (rel_b_valid) begin
      aq_rel_next[rel_b_slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_ptr_reg <= {RP_W{1'b0}};
      used_reg     <= {RC_W{1'b0}};
      aq_wr_reg    <= {SL_W{1'b0}};
      aq_rd_reg    <= {SL_W{1'b0}};
      aq_cnt_reg   <= {AC_W{1'b0}};
      aq_rel_reg   <= {AQ_DEPTH{1'b0}};
    end else begin
      head_ptr_reg <= head_ptr_next;
      used_reg     <= used_next;
      aq_wr_reg    <= aq_wr_next;
      aq_rd_reg    <= aq_rd_next;
      aq_cnt_reg   <= aq_cnt_next;
      aq_rel_reg   <= aq_rel_next;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      aq_beats_reg[aq_wr_reg] <= alloc_beats;
    end
  end

  assign rb_free    = RB_DEPTH_C - used_reg;
  assign aq_room    = (aq_cnt_reg != AQ_DEPTH_C);
  assign alloc_base = head_ptr_reg;
  assign alloc_slot = aq_wr_reg;

  // ---------------------------------------------------------------------------
  // Drain queue: ended bursts in the order of their last beats
  // ---------------------------------------------------------------------------
  wire              dq_valid;
  wire [  DQ_W-1:0] dq_head;
  wire              dq_pop;
  wire              dq_s_ready;
  wire [  AC_W-1:0] dq_count;
  wire              dh_discard;
  wire [  SL_W-1:0] dh_slot;
  wire [  RP_W-1:0] dh_base;
  wire [       7:0] dh_len;
  wire [       1:0] dh_chan;
  wire [  BB_W-1:0] dh_first;
  wire [  BB_W-1:0] dh_last;
  wire [ SBA_W-1:0] dh_sbase;

  // At most one entry per allocated slot: the queue never overflows.
  nh_fifo_rf #(
      .W    (DQ_W),
      .DEPTH(AQ_DEPTH)
  ) u_drain_q (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cmp_valid),
      .s_ready(dq_s_ready),
      .s_data ({
        cmp_discard, cmp_slot, cmp_base, cmp_len, cmp_chan, cmp_first, cmp_last, cmp_sbase
      }),
      .m_valid(dq_valid),
      .m_ready(dq_pop),
      .m_data (dq_head),
      .count  (dq_count)
  );

  assign {dh_discard, dh_slot, dh_base, dh_len, dh_chan, dh_first, dh_last, dh_sbase} = dq_head;

  // ---------------------------------------------------------------------------
  // Drain reader (stage D0): one beat per cycle of the burst at the head
  // ---------------------------------------------------------------------------
  reg  [       7:0] dk_reg;
  reg  [       7:0] dk_next;
  reg  [  RP_W-1:0] daddr_reg;
  reg  [  RP_W-1:0] daddr_next;
  reg  [ SBA_W-1:0] dptr_reg;
  reg  [ SBA_W-1:0] dptr_next;
  wire              d_first;
  wire              d_lastbeat;
  wire [  BB_W-1:0] d_lo;
  wire [  BB_W-1:0] d_hi;
  reg  [    BB-1:0] d_mask;
  wire [  RP_W-1:0] d_addr;
  wire [ SBA_W-1:0] d_ptr;
  integer           j;

  // The first beat of a burst takes its address from the queue head.
  assign d_first    = (dk_reg == 8'd0);
  assign d_addr     = d_first ? dh_base : daddr_reg;
  assign d_ptr      = d_first ? dh_sbase : dptr_reg;
  assign d_lastbeat = (dk_reg == dh_len) || dh_discard;
  assign d_lo       = d_first ? dh_first : {BB_W{1'b0}};
  assign d_hi       = (dk_reg == dh_len) ? dh_last : BB_LAST;

  always @* begin
    for (j = 0; j < BB; j = j + 1) begin
      d_mask[j] = (j[BB_W-1:0] >= d_lo) && (j[BB_W-1:0] <= d_hi);
    end
  end

  // A discard takes one slot of the stream (its done token) and reads
  // nothing; during abort the queue is emptied without any token.
  assign drain_issue = dq_valid && !abort_req && drain_credit && !dh_discard;
  assign dq_pop      = dq_valid && (abort_req || (drain_credit && d_lastbeat));
  assign dr_rel      = dq_pop;
  assign dr_rel_slot = dh_slot;
  assign rd_addr     = d_addr;

  always @* begin
    dk_next    = dk_reg;
    daddr_next = daddr_reg;
    dptr_next  = dptr_reg;
    if (dq_pop) begin
      dk_next = 8'd0;
    end else if (drain_issue) begin
      dk_next    = dk_reg + 8'd1;
      daddr_next = d_addr + 1'b1;
      dptr_next  = d_ptr + BB_S;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dk_reg <= 8'd0;
    end else begin
      dk_reg <= dk_next;
    end
  end

  // Beat address and destination (datapath): advance with each beat read.
  always @(posedge clk) begin
    if (drain_issue) begin
      daddr_reg <= daddr_next;
      dptr_reg  <= dptr_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D1: RAM data with the beat's destination and mask
  // ---------------------------------------------------------------------------
  reg               d1_valid_reg;
  reg               d1_valid_next;
  reg  [    BB-1:0] d1_mask_reg;
  reg  [ SBA_W-1:0] d1_ptr_reg;
  reg               d1_last_reg;
  reg               d1_drop_reg;
  reg  [       1:0] d1_chan_reg;
  wire              d_token;

  assign d_token = dq_valid && !abort_req && drain_credit;

  always @* begin
    d1_valid_next = d_token;
  end

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= d1_valid_next;
    end
  end

  always @(posedge clk) begin
    if (d_token) begin
      d1_mask_reg <= d_mask;
      d1_ptr_reg  <= d_ptr;
      d1_last_reg <= d_lastbeat;
      d1_drop_reg <= dh_discard;
      d1_chan_reg <= dh_chan;
    end
  end

  assign m_beat_valid = d1_valid_reg;
  assign m_beat_data  = rd_data;
  assign m_beat_mask  = d1_mask_reg;
  assign m_beat_ptr   = d1_ptr_reg;
  assign m_beat_last  = d1_last_reg;
  assign m_beat_drop  = d1_drop_reg;
  assign m_beat_chan  = d1_chan_reg;
  assign idle = (aq_cnt_reg == {AC_W{1'b0}}) && !dq_valid && !d1_valid_reg;

  wire unused_rbuf;
  assign unused_rbuf = ^{alloc_16[15:RC_W], pop_16[15:RC_W], dq_s_ready, dq_count};
endmodule
