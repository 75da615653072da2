// nh_dma_ralign: realignment stage of the DMA's scratchpad write path.
// Beats of drained read bursts (from the staging buffer) and DIR 2 beats
// (from the builder) are registered (stage AB), shifted to the scratchpad
// word alignment and pushed as one group of DMA_LANES word writes per beat;
// the bytes that belong to the next beat's first word wait in a carry word
// (one for the drained burst, one for DIR 2), and a burst's final partial
// word goes to the tail FIFO.
// Latency: a beat is pushed into the lane issuer's FIFOs one cycle after it
// enters stage AB; done_valid follows the last beat of a burst by 1 cycle.
// Handshakes: the FIFO pushes have no back-pressure: drain_credit allows a
// drained beat only while the data and tail FIFOs have room for every beat
// in flight (D1, AB and the new one), and a DIR 2 beat is taken only in a
// cycle without a drained beat and under the same credit. Beats marked
// drop (discarded bursts) and beats during abort write nothing but still
// report their burst's done outside abort.
`include "nh_defs.vh"
module nh_dma_ralign #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer MAIN_DEPTH   = 8,
    parameter integer TAIL_DEPTH   = 8
) (
    // Clock, reset and abort
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   abort_req,
    // Drained beats of the staging buffer
    output wire                                   drain_credit,
    input  wire                                   drain_issue,
    input  wire                                   s_beat_valid,
    input  wire [                 AXI_DATA_W-1:0] s_beat_data,
    input  wire [               AXI_DATA_W/8-1:0] s_beat_mask,
    input  wire [             SPAD_WADDR_W+2:0] s_beat_ptr,
    input  wire                                   s_beat_last,
    input  wire                                   s_beat_drop,
    input  wire [                            1:0] s_beat_chan,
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
    output wire [AXI_DATA_W/`NH_SPAD_WORD_W-1:0] m_main_lane,
    output wire [(AXI_DATA_W/`NH_SPAD_WORD_W)*SPAD_WADDR_W-1:0] m_main_addr,
    output wire [                 AXI_DATA_W-1:0] m_main_data,
    output wire [               AXI_DATA_W/8-1:0] m_main_mask,
    output wire                                   m_tail_valid,
    output wire [                            1:0] m_tail_chan,
    output wire [               SPAD_WADDR_W-1:0] m_tail_addr,
    output wire [                           63:0] m_tail_data,
    output wire [                            7:0] m_tail_mask,
    input  wire [       $clog2(MAIN_DEPTH+1)-1:0] main_free,
    input  wire [       $clog2(TAIL_DEPTH+1)-1:0] tail_free,
    // A burst's last beat has been pushed (or discarded)
    output wire                                   done_valid,
    output wire [                            1:0] done_chan,
    // Nothing in the stage
    output wire                                   idle
);
  // Scratchpad word width: the beat is NW words on NW lanes
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer NW = AXI_DATA_W / WORD_W;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer MF_W = $clog2(MAIN_DEPTH + 1);
  localparam integer TF_W = $clog2(TAIL_DEPTH + 1);
  // Carry slots: 0 the drained burst, 1 the DIR 2 burst.
  localparam integer SLOT_DRAIN = 0;
  localparam integer SLOT_S2S = 1;
  generate
    if (AXI_DATA_W < WORD_W || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 || MAIN_DEPTH < 4 ||
        TAIL_DEPTH < 4) begin : g_check_params
      $fatal(1, "nh_dma_ralign: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Credits: beats that can still reach the FIFOs each have a free entry
  // ---------------------------------------------------------------------------
  reg               ab_valid_reg;
  wire [       1:0] n_fly;
  wire [       1:0] n_s2s;
  wire              s2s_take;

  assign n_fly = {1'b0, ab_valid_reg} + {1'b0, s_beat_valid};
  assign drain_credit = (main_free > {{(MF_W - 2) {1'b0}}, n_fly}) &&
      (tail_free > {{(TF_W - 2) {1'b0}}, n_fly});
  // A DIR 2 beat enters AB in a cycle without a drained beat; the drain
  // beat issued in the same cycle enters one cycle later.
  assign n_s2s = {1'b0, ab_valid_reg} + {1'b0, drain_issue};
  assign s2s_take = s_s2s_valid && !s_beat_valid && !abort_req &&
      (main_free > {{(MF_W - 2) {1'b0}}, n_s2s}) && (tail_free > {{(TF_W - 2) {1'b0}}, n_s2s});
  assign s_s2s_ready = s2s_take;

  // ---------------------------------------------------------------------------
  // Stage AB register
  // ---------------------------------------------------------------------------
  reg               ab_slot_reg;
  reg  [AXI_DATA_W-1:0] ab_data_reg;
  reg  [    BB-1:0] ab_mask_reg;
  reg  [ SBA_W-1:0] ab_ptr_reg;
  reg               ab_last_reg;
  reg  [       1:0] ab_chan_reg;
  reg               ab_drop_reg;
  wire              ab_load;

  assign ab_load = s_beat_valid | s2s_take;

  always @(posedge clk) begin
    if (rst) begin
      ab_valid_reg <= 1'b0;
    end else begin
      ab_valid_reg <= ab_load;
    end
  end

  always @(posedge clk) begin
    if (s_beat_valid) begin
      ab_slot_reg <= SLOT_DRAIN[0];
      ab_data_reg <= s_beat_data;
      ab_mask_reg <= s_beat_mask;
      ab_ptr_reg  <= s_beat_ptr;
      ab_last_reg <= s_beat_last;
      ab_chan_reg <= s_beat_chan;
      ab_drop_reg <= s_beat_drop | abort_req;
    end else if (s2s_take) begin
      ab_slot_reg <= SLOT_S2S[0];
      ab_data_reg <= s_s2s_data;
      ab_mask_reg <= s_s2s_mask;
      ab_ptr_reg  <= s_s2s_dst;
      ab_last_reg <= s_s2s_last;
      ab_chan_reg <= s_s2s_chan;
      ab_drop_reg <= abort_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B: word alignment, carry merge, group and tail push
  // ---------------------------------------------------------------------------
  reg  [      63:0] carry_data_reg [0:1];
  reg  [       7:0] carry_mask_reg [0:1];
  reg  [       1:0] carry_valid_reg;
  reg  [       1:0] carry_valid_next;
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
  wire              b_live;
  wire              b_main;
  wire              b_tail;
  integer           i;

  assign b_off     = ab_ptr_reg[2:0];
  assign b_xdata   = {{WORD_W{1'b0}}, ab_data_reg} << {b_off, 3'b000};
  assign b_xmask   = {8'd0, ab_mask_reg} << b_off;
  assign b_cdata   = carry_data_reg[ab_slot_reg];
  assign b_cmask   = carry_valid_reg[ab_slot_reg] ? carry_mask_reg[ab_slot_reg] : 8'd0;
  assign b_w0      = ab_ptr_reg[SBA_W-1:3];
  assign b_hi_data = b_xdata[NW*WORD_W+:WORD_W];
  assign b_hi_mask = b_xmask[NW*8+:8];
  assign b_live    = ab_valid_reg && !ab_drop_reg && !abort_req;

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

  assign b_main = b_live && (b_lane != {NW{1'b0}});
  assign b_tail = b_live && ab_last_reg && (b_hi_mask != 8'd0);

  always @* begin
    carry_valid_next = carry_valid_reg;
    if (ab_valid_reg) begin
      carry_valid_next[ab_slot_reg] = b_live && !ab_last_reg && (b_hi_mask != 8'd0);
    end
    if (abort_req) begin
      carry_valid_next = 2'b00;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      carry_valid_reg <= 2'b00;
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
  // Burst done report (flop); not raised during abort
  // ---------------------------------------------------------------------------
  reg               done_valid_reg;
  reg  [       1:0] done_chan_reg;

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= ab_valid_reg && ab_last_reg && !abort_req;
    end
  end

  always @(posedge clk) begin
    if (ab_valid_reg) begin
      done_chan_reg <= ab_chan_reg;
    end
  end

  assign done_valid = done_valid_reg;
  assign done_chan  = done_chan_reg;
  assign idle       = !ab_valid_reg;
endmodule
