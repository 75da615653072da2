// nh_dma_rd: AXI read data path of the DMA. R beats are registered, routed
// by RID to their burst context (channel, destination, first and last byte,
// sequence number, address), shifted to the scratchpad word alignment, and
// pushed as one group of DMA_LANES word writes per beat; the bytes that
// belong to the next beat's first word wait in a per-burst carry word, and a
// burst's final partial word goes to the tail FIFO. Scratchpad-to-scratchpad
// beats from the write-side builder use the same path when no R beat is
// present. R beats of the command processor's ID go to the cp_rd_data port.
// Latency: R handshake to the R register 1 cycle, context and byte masks 1,
// realignment and FIFO push 1; no stall inside the path.
// Handshakes: RREADY from a flop, high while the data and tail FIFOs have
// room for every beat that may still arrive (credit by FIFO free count).
// A beat with SLVERR or DECERR, every later beat of its burst, beats of a
// timed-out burst and all beats during abort are dropped (nothing written).
// Error, timeout and done reports are pulses from flops.
`include "nh_defs.vh"
module nh_dma_rd #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer AXI_ID_W     = 5,
    parameter integer RD_BURSTS    = 16,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer SEQ_W        = 12,
    parameter integer MAIN_DEPTH   = 8,
    parameter integer TAIL_DEPTH   = 8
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
  localparam integer NW = AXI_DATA_W / 64;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer NID = RD_BURSTS + 1;
  localparam integer ID_W = $clog2(RD_BURSTS + 1);
  localparam integer CP_I = RD_BURSTS;
  localparam [ID_W-1:0] CP_ID = CP_I[ID_W-1:0];
  localparam [AXI_ID_W-1:0] CP_RID = CP_I[AXI_ID_W-1:0];
  localparam integer S2S_I = RD_BURSTS;
  localparam [ID_W-1:0] S2S_SLOT = S2S_I[ID_W-1:0];
  localparam integer BB_LAST_I = BB - 1;
  localparam [BB_W-1:0] BB_LAST = BB_LAST_I[BB_W-1:0];
  localparam [SBA_W-1:0] BB_S = BB[SBA_W-1:0];
  localparam integer MF_W = $clog2(MAIN_DEPTH + 1);
  localparam integer TF_W = $clog2(TAIL_DEPTH + 1);
  generate
    if (AXI_DATA_W < 64 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 || RD_BURSTS < 1 ||
        AXI_ID_W < ID_W) begin : g_check_params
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
  reg  [ SBA_W-1:0] ptr_reg       [0:NID-1];
  reg  [   NID-1:0] first_reg;
  reg  [   NID-1:0] first_next;
  reg  [   NID-1:0] err_reg;
  reg  [   NID-1:0] err_next;
  reg  [   NID-1:0] busy_reg;
  reg  [   NID-1:0] busy_next;
  reg  [   NID-1:0] armed_reg;
  reg  [   NID-1:0] armed_next;
  reg  [   NID-1:0] tout_reg;
  reg  [   NID-1:0] tout_next;

  // R register
  reg               r_valid_reg;
  reg  [AXI_ID_W-1:0] r_id_reg;
  reg  [AXI_DATA_W-1:0] r_data_reg;
  reg  [       1:0] r_resp_reg;
  reg               r_last_reg;
  reg               rready_reg;
  reg               rready_next;
  wire              r_acc;

  assign r_acc = m_axi_rvalid & rready_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_acc;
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
  // Stage A: context, byte masks, drop decision
  // ---------------------------------------------------------------------------
  wire              a_is_cp;
  wire              a_is_dma;
  wire [  ID_W-1:0] a_id;
  wire [  BB_W-1:0] a_lo;
  wire [  BB_W-1:0] a_hi;
  wire              a_bad;
  wire              a_drop;
  wire              a_err_new;
  wire              a_first;
  reg  [    BB-1:0] a_mask;
  wire              tmo_take;
  wire              s2s_take;
  wire [       1:0] n_fly;
  integer           j;

  assign a_is_cp   = r_valid_reg && (r_id_reg == CP_RID);
  assign a_is_dma  = r_valid_reg && (r_id_reg < CP_RID);
  assign a_id      = r_id_reg[ID_W-1:0];
  assign a_first   = first_reg[a_id];
  assign a_lo      = a_first ? ctx_first_reg[a_id] : {BB_W{1'b0}};
  assign a_hi      = r_last_reg ? ctx_last_reg[a_id] : BB_LAST;
  assign a_bad     = r_resp_reg[1];
  assign a_drop    = err_reg[a_id] | tout_reg[a_id] | a_bad | abort_req;
  assign a_err_new = a_is_dma & a_bad & ~err_reg[a_id] & ~tout_reg[a_id] & ~abort_req;

  always @* begin
    for (j = 0; j < BB; j = j + 1) begin
      a_mask[j] = (j[BB_W-1:0] >= a_lo) && (j[BB_W-1:0] <= a_hi);
    end
  end

  // A timeout report is taken only while its burst still waits and no beat
  // of the same ID is in stage A (the report repeats on the next scan).
  assign tmo_take = tmo_valid && busy_reg[tmo_id] && armed_reg[tmo_id] && !tout_reg[tmo_id] &&
      !(r_valid_reg && (a_id == tmo_id) && (r_id_reg <= CP_RID));

  // Credit: every beat that can still reach the FIFOs has a free entry.
  reg ab_valid_reg;
  assign n_fly = {1'b0, ab_valid_reg} + {1'b0, r_valid_reg} + {1'b0, r_acc};
  assign s2s_take = s_s2s_valid && !r_valid_reg && !abort_req &&
      (main_free > {{(MF_W - 2) {1'b0}}, n_fly}) && (tail_free > {{(TF_W - 2) {1'b0}}, n_fly});
  assign s_s2s_ready = s2s_take;

  always @* begin
    rready_next = (main_free > ({{(MF_W - 2) {1'b0}}, n_fly} + {{(MF_W - 1) {1'b0}}, s2s_take}))
        && (tail_free > ({{(TF_W - 2) {1'b0}}, n_fly} + {{(TF_W - 1) {1'b0}}, s2s_take}));
  end

  always @(posedge clk) begin
    if (rst) begin
      rready_reg <= 1'b0;
    end else begin
      rready_reg <= rready_next;
    end
  end

  // Per-ID state updates: issue, beats, timeouts, release at the last beat.
  always @* begin
    busy_next  = busy_reg;
    armed_next = armed_reg;
    tout_next  = tout_reg;
    err_next   = err_reg;
    first_next = first_reg;
    if (iss_valid) begin
      busy_next[iss_id]  = 1'b1;
      armed_next[iss_id] = 1'b0;
      tout_next[iss_id]  = 1'b0;
      if (iss_id != CP_ID) begin
        err_next[iss_id]   = 1'b0;
        first_next[iss_id] = 1'b1;
      end
    end
    if (ar_hs) begin
      armed_next[ar_hs_id] = 1'b1;
    end
    if (tmo_take) begin
      tout_next[tmo_id] = 1'b1;
    end
    if (a_is_dma) begin
      first_next[a_id] = 1'b0;
      if (a_bad) begin
        err_next[a_id] = 1'b1;
      end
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
      first_reg <= {NID{1'b0}};
    end else begin
      busy_reg  <= busy_next;
      armed_reg <= armed_next;
      tout_reg  <= tout_next;
      err_reg   <= err_next;
      first_reg <= first_next;
    end
  end

  // Contexts (datapath, written at issue) and destination pointers.
  always @(posedge clk) begin
    if (iss_valid && (iss_id != CP_ID)) begin
      ctx_chan_reg[iss_id]  <= iss_chan;
      ctx_first_reg[iss_id] <= iss_first;
      ctx_last_reg[iss_id]  <= iss_last;
      ctx_seq_reg[iss_id]   <= iss_seq;
      ctx_addr_reg[iss_id]  <= iss_addr;
    end
  end

  always @(posedge clk) begin
    if (iss_valid && (iss_id != CP_ID)) begin
      ptr_reg[iss_id] <= iss_sbase;
    end
    if (a_is_dma) begin
      ptr_reg[a_id] <= ptr_reg[a_id] + BB_S;
    end
  end

  assign id_busy      = busy_reg;
  assign tmr_eligible = busy_reg & armed_reg & ~tout_reg;

  // ---------------------------------------------------------------------------
  // Stage A/B register
  // ---------------------------------------------------------------------------
  reg               ab_valid_next;
  reg  [  ID_W-1:0] ab_slot_reg;
  reg  [AXI_DATA_W-1:0] ab_data_reg;
  reg  [    BB-1:0] ab_mask_reg;
  reg  [ SBA_W-1:0] ab_ptr_reg;
  reg               ab_last_reg;
  reg  [       1:0] ab_chan_reg;
  reg               ab_done_reg;
  reg               ab_drop_reg;

  always @* begin
    ab_valid_next = a_is_dma | s2s_take;
  end

  always @(posedge clk) begin
    if (rst) begin
      ab_valid_reg <= 1'b0;
    end else begin
      ab_valid_reg <= ab_valid_next;
    end
  end

  always @(posedge clk) begin
    if (a_is_dma) begin
      ab_slot_reg <= a_id;
      ab_data_reg <= r_data_reg;
      ab_mask_reg <= a_mask;
      ab_ptr_reg  <= ptr_reg[a_id];
      ab_last_reg <= r_last_reg;
      ab_chan_reg <= ctx_chan_reg[a_id];
      ab_done_reg <= r_last_reg & ~tout_reg[a_id];
      ab_drop_reg <= a_drop;
    end else if (s2s_take) begin
      ab_slot_reg <= S2S_SLOT;
      ab_data_reg <= s_s2s_data;
      ab_mask_reg <= s_s2s_mask;
      ab_ptr_reg  <= s_s2s_dst;
      ab_last_reg <= s_s2s_last;
      ab_chan_reg <= s_s2s_chan;
      ab_done_reg <= s_s2s_last;
      ab_drop_reg <= abort_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: word alignment, carry merge, group and tail push
  // ---------------------------------------------------------------------------
  reg  [      63:0] carry_data_reg [0:RD_BURSTS];
  reg  [       7:0] carry_mask_reg [0:RD_BURSTS];
  reg  [RD_BURSTS:0] carry_valid_reg;
  reg  [RD_BURSTS:0] carry_valid_next;
  wire [       2:0] b_off;
  wire [AXI_DATA_W+63:0] b_xdata;
  wire [  BB+7:0] b_xmask;
  wire [      63:0] b_cdata;
  wire [       7:0] b_cmask;
  reg  [AXI_DATA_W-1:0] b_data;
  reg  [    BB-1:0] b_mask;
  reg  [    NW-1:0] b_lane;
  reg  [NW*WA_W-1:0] b_addr;
  wire [  WA_W-1:0] b_w0;
  wire [      63:0] b_hi_data;
  wire [       7:0] b_hi_mask;
  wire              b_main;
  wire              b_tail;
  integer           i;

  assign b_off     = ab_ptr_reg[2:0];
  assign b_xdata   = {64'd0, ab_data_reg} << {b_off, 3'b000};
  assign b_xmask   = {8'd0, ab_mask_reg} << b_off;
  assign b_cdata   = carry_data_reg[ab_slot_reg];
  assign b_cmask   = carry_valid_reg[ab_slot_reg] ? carry_mask_reg[ab_slot_reg] : 8'd0;
  assign b_w0      = ab_ptr_reg[SBA_W-1:3];
  assign b_hi_data = b_xdata[NW*64+:64];
  assign b_hi_mask = b_xmask[NW*8+:8];

  // Word 0 takes the carried bytes of the previous beat of the same burst.
  always @* begin
    b_data = b_xdata[AXI_DATA_W-1:0];
    b_mask = b_xmask[BB-1:0];
    for (i = 0; i < 8; i = i + 1) begin
      if (!b_xmask[i] && b_cmask[i]) begin
        b_data[i*8+:8] = b_cdata[i*8+:8];
        b_mask[i]      = 1'b1;
      end
    end
    for (i = 0; i < NW; i = i + 1) begin
      b_lane[i]             = (b_mask[i*8+:8] != 8'd0);
      b_addr[i*WA_W+:WA_W] = b_w0 + i[WA_W-1:0];
    end
  end

  assign b_main = ab_valid_reg && !ab_drop_reg && (b_lane != {NW{1'b0}});
  assign b_tail = ab_valid_reg && !ab_drop_reg && ab_last_reg && (b_hi_mask != 8'd0);

  always @* begin
    carry_valid_next = carry_valid_reg;
    if (ab_valid_reg) begin
      carry_valid_next[ab_slot_reg] = !ab_drop_reg && !ab_last_reg && (b_hi_mask != 8'd0);
    end
    if (abort_req) begin
      carry_valid_next = {(RD_BURSTS + 1) {1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      carry_valid_reg <= {(RD_BURSTS + 1) {1'b0}};
    end else begin
      carry_valid_reg <= carry_valid_next;
    end
  end

  always @(posedge clk) begin
    if (ab_valid_reg) begin
      carry_data_reg[ab_slot_reg] <= b_hi_data;
      carry_mask_reg[ab_slot_reg] <= b_hi_mask;
    end
  end

  assign m_main_valid = b_main;
  assign m_main_chan  = ab_chan_reg;
  assign m_main_lane  = b_lane;
  assign m_main_addr  = b_addr;
  assign m_main_data  = b_data;
  assign m_main_mask  = b_mask;
  assign m_tail_valid = b_tail;
  assign m_tail_chan  = ab_chan_reg;
  assign m_tail_addr  = b_w0 + NW[WA_W-1:0];
  assign m_tail_data  = b_hi_data;
  assign m_tail_mask  = b_hi_mask;

  // ---------------------------------------------------------------------------
  // Reports (flops)
  // ---------------------------------------------------------------------------
  reg               done_valid_reg;
  reg  [       1:0] done_chan_reg;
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
  wire              tmo_dma;
  wire              tmo_cp;
  wire              cp_beat;

  assign tmo_dma = tmo_take && (tmo_id != CP_ID);
  assign tmo_cp  = tmo_take && (tmo_id == CP_ID);
  assign cp_beat = a_is_cp && !tout_reg[CP_ID];

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg    <= 1'b0;
      err_valid_reg     <= 1'b0;
      tmo_err_valid_reg <= 1'b0;
      cp_valid_reg      <= 1'b0;
    end else begin
      done_valid_reg    <= ab_valid_reg & ab_done_reg;
      err_valid_reg     <= a_err_new;
      tmo_err_valid_reg <= tmo_dma;
      cp_valid_reg      <= cp_beat | tmo_cp;
    end
  end

  always @(posedge clk) begin
    if (ab_valid_reg) begin
      done_chan_reg <= ab_chan_reg;
    end
    if (a_err_new) begin
      err_chan_reg   <= ctx_chan_reg[a_id];
      err_seq_reg    <= ctx_seq_reg[a_id];
      err_status_reg <= (r_resp_reg == `NH_RESP_DECERR) ? `NH_ST_AXI_DECERR : `NH_ST_AXI_SLVERR;
      err_addr_reg   <= ctx_addr_reg[a_id];
    end
    if (tmo_dma) begin
      tmo_err_chan_reg <= ctx_chan_reg[tmo_id[ID_W-1:0]];
      tmo_err_seq_reg  <= ctx_seq_reg[tmo_id[ID_W-1:0]];
      tmo_err_addr_reg <= ctx_addr_reg[tmo_id[ID_W-1:0]];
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

  assign done_valid       = done_valid_reg;
  assign done_chan        = done_chan_reg;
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
  assign idle             = (busy_reg == {NID{1'b0}}) && !r_valid_reg && !ab_valid_reg;
endmodule
