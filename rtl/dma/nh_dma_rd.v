// nh_dma_rd: AXI read data path of the DMA. R beats are registered and
// routed by RID to their burst context (channel, destination, first and last
// byte, sequence number, address, staging slot). A DMA beat is written to
// the burst's space in the read staging buffer (nh_dma_rbuf); when its last
// beat arrives the burst is queued there to be drained into the scratchpad
// through the realignment stage (nh_dma_ralign), or, if any of its beats
// failed, queued as a discard, so that no data of an errored burst is
// written. DIR 2 beats of the builder enter the realignment stage directly.
// R beats of the command processor's ID go to the cp_rd_data port.
// Latency: R handshake to the R register 1 cycle, context lookup and staging
// write 1; last beat to the first drained beat 2 cycles, then one beat per
// cycle; drained beat to the lane issuer's FIFO 2 cycles.
// Handshakes: RREADY from a flop, high after reset: every DMA burst has its
// staging space reserved at the AR grant (rb_free, aq_room), so no beat is
// ever refused. A beat with SLVERR or DECERR, every later beat of its burst,
// beats of a timed-out burst and all beats during abort write nothing.
// Error, timeout and done reports are pulses from flops.
`include "nh_defs.vh"
module nh_dma_rd #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer AXI_ID_W     = 5,
    parameter integer RD_BURSTS    = 16,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer SEQ_W        = 12,
    parameter integer MAIN_DEPTH   = 8,
    parameter integer TAIL_DEPTH   = 8,
    parameter integer RB_DEPTH     = 256,
    parameter integer AQ_DEPTH     = 20
) (
    // Clock, reset and abort
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   abort_req,
    // Burst contexts written when the AR arbiter grants an ID
    input  wire                                   iss_valid,
    input  wire [         $clog2(RD_BURSTS+1)-1:0] iss_id,
    input  wire [                            1:0] iss_chan,
    input  wire [             SPAD_WADDR_W+2:0] iss_sbase,
    input  wire [      $clog2(AXI_DATA_W/8)-1:0] iss_first,
    input  wire [      $clog2(AXI_DATA_W/8)-1:0] iss_last,
    input  wire [                      SEQ_W-1:0] iss_seq,
    input  wire [             `NH_AXI_ADDR_W-1:0] iss_addr,
    input  wire [                            7:0] iss_len,
    output wire [       $clog2(RB_DEPTH+1)-1:0] rb_free,
    output wire                                   aq_room,
    input  wire                                   ar_hs,
    input  wire [         $clog2(RD_BURSTS+1)-1:0] ar_hs_id,
    output wire [                    RD_BURSTS:0] id_busy,
    output wire [                    RD_BURSTS:0] tmr_eligible,
    // Response timer report
    input  wire                                   tmo_valid,
    input  wire [         $clog2(RD_BURSTS+1)-1:0] tmo_id,
    // AXI R channel
    input  wire                                   m_axi_rvalid,
    output wire                                   m_axi_rready,
    input  wire [                   AXI_ID_W-1:0] m_axi_rid,
    input  wire [                 AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                            1:0] m_axi_rresp,
    input  wire                                   m_axi_rlast,
    // Scratchpad-to-scratchpad beats
    input  wire                                   s_s2s_valid,
    output wire                                   s_s2s_ready,
    input  wire [                 AXI_DATA_W-1:0] s_s2s_data,
    input  wire [               AXI_DATA_W/8-1:0] s_s2s_mask,
    input  wire [             SPAD_WADDR_W+2:0] s_s2s_dst,
    input  wire                                   s_s2s_last,
    input  wire [                            1:0] s_s2s_chan,
    // Word groups to the lane issuer
    output wire                                   m_main_valid,
    output wire [                            1:0] m_main_chan,
    output wire [               AXI_DATA_W/64-1:0] m_main_lane,
    output wire [(AXI_DATA_W/64)*SPAD_WADDR_W-1:0] m_main_addr,
    output wire [                 AXI_DATA_W-1:0] m_main_data,
    output wire [               AXI_DATA_W/8-1:0] m_main_mask,
    output wire                                   m_tail_valid,
    output wire [                            1:0] m_tail_chan,
    output wire [               SPAD_WADDR_W-1:0] m_tail_addr,
    output wire [                           63:0] m_tail_data,
    output wire [                            7:0] m_tail_mask,
    input  wire [       $clog2(MAIN_DEPTH+1)-1:0] main_free,
    input  wire [       $clog2(TAIL_DEPTH+1)-1:0] tail_free,
    // Reports to the channels
    output wire                                   done_valid,
    output wire [                            1:0] done_chan,
    output wire                                   err_valid,
    output wire [                            1:0] err_chan,
    output wire [                      SEQ_W-1:0] err_seq,
    output wire [                   `NH_ST_W-1:0] err_status,
    output wire [             `NH_AXI_ADDR_W-1:0] err_addr,
    output wire                                   tmo_err_valid,
    output wire [                            1:0] tmo_err_chan,
    output wire [                      SEQ_W-1:0] tmo_err_seq,
    output wire [             `NH_AXI_ADDR_W-1:0] tmo_err_addr,
    // Command processor read data
    output wire                                   cp_rd_data_valid,
    output wire [                 AXI_DATA_W-1:0] cp_rd_data,
    output wire                                   cp_rd_data_last,
    output wire [                            1:0] cp_rd_data_resp,
    // Nothing outstanding
    output wire                                   idle
);
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer NID = RD_BURSTS + 1;
  localparam integer ID_W = $clog2(RD_BURSTS + 1);
  localparam integer RP_W = $clog2(RB_DEPTH);
  localparam integer SL_W = $clog2(AQ_DEPTH);
  localparam integer CP_I = RD_BURSTS;
  localparam [ID_W-1:0] CP_ID = CP_I[ID_W-1:0];
  localparam [AXI_ID_W-1:0] CP_RID = CP_I[AXI_ID_W-1:0];
  generate
    if (AXI_DATA_W < 64 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 || RD_BURSTS < 1 ||
        AXI_ID_W < ID_W || AQ_DEPTH < RD_BURSTS) begin : g_check_params
      $fatal(1, "nh_dma_rd: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Burst contexts and per-ID state
  // ---------------------------------------------------------------------------
  reg  [       1:0] ctx_chan_reg  [0:NID-1];
  reg  [  BB_W-1:0] ctx_first_reg [0:NID-1];
  reg  [  BB_W-1:0] ctx_last_reg  [0:NID-1];
  reg  [ SEQ_W-1:0] ctx_seq_reg   [0:NID-1];
  reg  [    AW-1:0] ctx_addr_reg  [0:NID-1];
  reg  [ SBA_W-1:0] ctx_sbase_reg [0:NID-1];
  reg  [       7:0] ctx_len_reg   [0:NID-1];
  reg  [  RP_W-1:0] ctx_base_reg  [0:NID-1];
  reg  [  SL_W-1:0] ctx_slot_reg  [0:NID-1];
  reg  [  RP_W-1:0] wptr_reg      [0:NID-1];
  reg  [   NID-1:0] err_reg;
  reg  [   NID-1:0] err_next;
  reg  [   NID-1:0] busy_reg;
  reg  [   NID-1:0] busy_next;
  reg  [   NID-1:0] armed_reg;
  reg  [   NID-1:0] armed_next;
  reg  [   NID-1:0] tout_reg;
  reg  [   NID-1:0] tout_next;
  wire              iss_dma;
  wire [  RP_W-1:0] alloc_base;
  wire [  SL_W-1:0] alloc_slot;

  assign iss_dma = iss_valid && (iss_id != CP_ID);

  // R register; RREADY is high from the first cycle after reset.
  reg               r_valid_reg;
  reg  [AXI_ID_W-1:0] r_id_reg;
  reg  [AXI_DATA_W-1:0] r_data_reg;
  reg  [       1:0] r_resp_reg;
  reg               r_last_reg;
  reg               rready_reg;
  wire              r_acc;

  assign r_acc = m_axi_rvalid & rready_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
      rready_reg  <= 1'b0;
    end else begin
      r_valid_reg <= r_acc;
      rready_reg  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (r_acc) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_resp_reg <= m_axi_rresp;
      r_last_reg <= m_axi_rlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: context, drop decision, staging write, end of burst
  // ---------------------------------------------------------------------------
  wire              a_is_cp;
  wire              a_is_dma;
  wire [  ID_W-1:0] a_id;
  wire              a_bad;
  wire              a_drop;
  wire              a_err_new;
  wire              a_end;
  wire              tmo_take;

  assign a_is_cp   = r_valid_reg && (r_id_reg == CP_RID);
  assign a_is_dma  = r_valid_reg && (r_id_reg < CP_RID);
  assign a_id      = r_id_reg[ID_W-1:0];
  assign a_bad     = r_resp_reg[1];
  assign a_drop    = err_reg[a_id] | tout_reg[a_id] | a_bad | abort_req;
  assign a_err_new = a_is_dma & a_bad & ~err_reg[a_id] & ~tout_reg[a_id] & ~abort_req;
  // The last beat of a burst that has not timed out ends it: outside abort
  // it is queued for the drain (as a discard if any beat failed); during
  // abort its slot is freed at once.
  assign a_end     = a_is_dma && r_last_reg && !tout_reg[a_id];

  // A timeout report is taken only while its burst still waits and no beat
  // of the same ID is in stage A (the report repeats on the next scan).
  assign tmo_take = tmo_valid && busy_reg[tmo_id] && armed_reg[tmo_id] && !tout_reg[tmo_id] &&
      !(r_valid_reg && (a_id == tmo_id) && (r_id_reg <= CP_RID));

  // Per-ID state updates: issue, beats, timeouts, release at the last beat.
  always @* begin
    busy_next  = busy_reg;
    armed_next = armed_reg;
    tout_next  = tout_reg;
    err_next   = err_reg;
    if (iss_valid) begin
      busy_next[iss_id]  = 1'b1;
      armed_next[iss_id] = 1'b0;
      tout_next[iss_id]  = 1'b0;
      err_next[iss_id]   = 1'b0;
    end
    if (ar_hs) begin
      armed_next[ar_hs_id] = 1'b1;
    end
    if (tmo_take) begin
      tout_next[tmo_id] = 1'b1;
    end
    if (a_is_dma && a_bad) begin
      err_next[a_id] = 1'b1;
    end
    if ((a_is_dma || a_is_cp) && r_last_reg) begin
      busy_next[a_id]  = 1'b0;
      armed_next[a_id] = 1'b0;
      tout_next[a_id]  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= {NID{1'b0}};
      armed_reg <= {NID{1'b0}};
      tout_reg  <= {NID{1'b0}};
      err_reg   <= {NID{1'b0}};
    end else begin
      busy_reg  <= busy_next;
      armed_reg <= armed_next;
      tout_reg  <= tout_next;
      err_reg   <= err_next;
    end
  end

  // Contexts (datapath, written at issue) and staging write pointers.
  always @(posedge clk) begin
    if (iss_dma) begin
      ctx_chan_reg[iss_id]  <= iss_chan;
      ctx_first_reg[iss_id] <= iss_first;
      ctx_last_reg[iss_id]  <= iss_last;
      ctx_seq_reg[iss_id]   <= iss_seq;
      ctx_addr_reg[iss_id]  <= iss_addr;
      ctx_sbase_reg[iss_id] <= iss_sbase;
      ctx_len_reg[iss_id]   <= iss_len;
      ctx_base_reg[iss_id]  <= alloc_base;
      ctx_slot_reg[iss_id]  <= alloc_slot;
    end
  end

  always @(posedge clk) begin
    if (iss_dma) begin
      wptr_reg[iss_id] <= alloc_base;
    end
    if (a_is_dma) begin
      wptr_reg[a_id] <= wptr_reg[a_id] + 1'b1;
    end
  end

  assign id_busy      = busy_reg;
  assign tmr_eligible = busy_reg & armed_reg & ~tout_reg;

  // ---------------------------------------------------------------------------
  // Staging buffer and realignment
  // ---------------------------------------------------------------------------
  wire              drain_credit;
  wire              drain_issue;
  wire              dr_valid;
  wire [AXI_DATA_W-1:0] dr_data;
  wire [    BB-1:0] dr_mask;
  wire [ SBA_W-1:0] dr_ptr;
  wire              dr_last;
  wire              dr_drop;
  wire [       1:0] dr_chan;
  wire              rbuf_idle;
  wire              ralign_idle;
  wire              tmo_dma;

  assign tmo_dma = tmo_take && (tmo_id != CP_ID);

  nh_dma_rbuf #(
      .AXI_DATA_W  (AXI_DATA_W),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .RB_DEPTH    (RB_DEPTH),
      .AQ_DEPTH    (AQ_DEPTH)
  ) u_rbuf (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .rb_free     (rb_free),
      .aq_room     (aq_room),
      .alloc       (iss_dma),
      .alloc_beats ({1'b0, iss_len} + 9'd1),
      .alloc_base  (alloc_base),
      .alloc_slot  (alloc_slot),
      .wr_en       (a_is_dma && !a_drop),
      .wr_addr     (wptr_reg[a_id]),
      .wr_data     (r_data_reg),
      .cmp_valid   (a_end && !abort_req),
      .cmp_discard (a_drop),
      .cmp_slot    (ctx_slot_reg[a_id]),
      .cmp_base    (ctx_base_reg[a_id]),
      .cmp_len     (ctx_len_reg[a_id]),
      .cmp_chan    (ctx_chan_reg[a_id]),
      .cmp_first   (ctx_first_reg[a_id]),
      .cmp_last    (ctx_last_reg[a_id]),
      .cmp_sbase   (ctx_sbase_reg[a_id]),
      .rel_a_valid (a_end && abort_req),
      .rel_a_slot  (ctx_slot_reg[a_id]),
      .rel_b_valid (tmo_dma),
      .rel_b_slot  (ctx_slot_reg[tmo_id]),
      .drain_credit(drain_credit),
      .drain_issue (drain_issue),
      .m_beat_valid(dr_valid),
      .m_beat_data (dr_data),
      .m_beat_mask (dr_mask),
      .m_beat_ptr  (dr_ptr),
      .m_beat_last (dr_last),
      .m_beat_drop (dr_drop),
      .m_beat_chan (dr_chan),
      .idle        (rbuf_idle)
  );

  nh_dma_ralign #(
      .AXI_DATA_W  (AXI_DATA_W),
      .SPAD_WADDR_W(SPAD_WADDR_W),
      .MAIN_DEPTH  (MAIN_DEPTH),
      .TAIL_DEPTH  (TAIL_DEPTH)
  ) u_ralign (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .drain_credit(drain_credit),
      .drain_issue (drain_issue),
      .s_beat_valid(dr_valid),
      .s_beat_data (dr_data),
      .s_beat_mask (dr_mask),
      .s_beat_ptr  (dr_ptr),
      .s_beat_last (dr_last),
      .s_beat_drop (dr_drop),
      .s_beat_chan (dr_chan),
      .s_s2s_valid (s_s2s_valid),
      .s_s2s_ready (s_s2s_ready),
      .s_s2s_data  (s_s2s_data),
      .s_s2s_mask  (s_s2s_mask),
      .s_s2s_dst   (s_s2s_dst),
      .s_s2s_last  (s_s2s_last),
      .s_s2s_chan  (s_s2s_chan),
      .m_main_valid(m_main_valid),
      .m_main_chan (m_main_chan),
      .m_main_lane (m_main_lane),
      .m_main_addr (m_main_addr),
      .m_main_data (m_main_data),
      .m_main_mask (m_main_mask),
      .m_tail_valid(m_tail_valid),
      .m_tail_chan (m_tail_chan),
      .m_tail_addr (m_tail_addr),
      .m_tail_data (m_tail_data),
      .m_tail_mask (m_tail_mask),
      .main_free   (main_free),
      .tail_free   (tail_free),
      .done_valid  (done_valid),
      .done_chan   (done_chan),
      .idle        (ralign_idle)
  );

  // ---------------------------------------------------------------------------
  // Reports (flops)
  // ---------------------------------------------------------------------------
  reg               err_valid_reg;
  reg  [       1:0] err_chan_reg;
  reg  [ SEQ_W-1:0] err_seq_reg;
  reg  [`NH_ST_W-1:0] err_status_reg;
  reg  [    AW-1:0] err_addr_reg;
  reg               tmo_err_valid_reg;
  reg  [       1:0] tmo_err_chan_reg;
  reg  [ SEQ_W-1:0] tmo_err_seq_reg;
  reg  [    AW-1:0] tmo_err_addr_reg;
  reg               cp_valid_reg;
  reg  [AXI_DATA_W-1:0] cp_data_reg;
  reg               cp_last_reg;
  reg  [       1:0] cp_resp_reg;
  wire              tmo_cp;
  wire              cp_beat;

  assign tmo_cp  = tmo_take && (tmo_id == CP_ID);
  assign cp_beat = a_is_cp && !tout_reg[CP_ID];

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg     <= 1'b0;
      tmo_err_valid_reg <= 1'b0;
      cp_valid_reg      <= 1'b0;
    end else begin
      err_valid_reg     <= a_err_new;
      tmo_err_valid_reg <= tmo_dma;
      cp_valid_reg      <= cp_beat | tmo_cp;
    end
  end

  always @(posedge clk) begin
    if (a_err_new) begin
      err_chan_reg   <= ctx_chan_reg[a_id];
      err_seq_reg    <= ctx_seq_reg[a_id];
      err_status_reg <= (r_resp_reg == `NH_RESP_DECERR) ? `NH_ST_AXI_DECERR : `NH_ST_AXI_SLVERR;
      err_addr_reg   <= ctx_addr_reg[a_id];
    end
    if (tmo_dma) begin
      tmo_err_chan_reg <= ctx_chan_reg[tmo_id];
      tmo_err_seq_reg  <= ctx_seq_reg[tmo_id];
      tmo_err_addr_reg <= ctx_addr_reg[tmo_id];
    end
    if (cp_beat) begin
      cp_data_reg <= r_data_reg;
      cp_last_reg <= r_last_reg;
      cp_resp_reg <= r_resp_reg;
    end else if (tmo_cp) begin
      cp_data_reg <= {AXI_DATA_W{1'b0}};
      cp_last_reg <= 1'b1;
      cp_resp_reg <= `NH_RESP_SLVERR;
    end
  end

  assign err_valid        = err_valid_reg;
  assign err_chan         = err_chan_reg;
  assign err_seq          = err_seq_reg;
  assign err_status       = err_status_reg;
  assign err_addr         = err_addr_reg;
  assign tmo_err_valid    = tmo_err_valid_reg;
  assign tmo_err_chan     = tmo_err_chan_reg;
  assign tmo_err_seq      = tmo_err_seq_reg;
  assign tmo_err_addr     = tmo_err_addr_reg;
  assign cp_rd_data_valid = cp_valid_reg;
  assign cp_rd_data       = cp_data_reg;
  assign cp_rd_data_last  = cp_last_reg;
  assign cp_rd_data_resp  = cp_resp_reg;
  assign m_axi_rready     = rready_reg;
  assign idle = (busy_reg == {NID{1'b0}}) && !r_valid_reg && rbuf_idle && ralign_idle;
endmodule
