// nh_dma_fill: halo pad writer of the DMA. Takes fill operations (a
// scratchpad byte range and a pad byte) from the four channels, round
// robin, and turns each into groups of up to DMA_LANES word writes with
// byte masks for the partial first and last words.
// Latency: an accepted operation presents its first group two cycles later;
// then one group per cycle while m_ready is high.
// Handshakes: s_valid/s_ready per channel (s_ready is the grant of a
// loading cycle); m_valid/m_ready towards the lane issuer, m_* from flops.
// m_op_last marks the last group of an operation; m_chan names the channel.
// abort_req drops the operation in progress and every waiting one.
`include "nh_defs.vh"
module nh_dma_fill #(
    parameter integer NCH          = 4,
    parameter integer LANES        = 4,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer FB_W         = 18
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          abort_req,
    // Fill operations from the channels
    input  wire [                NCH-1:0] s_valid,
    output wire [                NCH-1:0] s_ready,
    input  wire [NCH*(SPAD_WADDR_W+3)-1:0] s_addr,
    input  wire [            NCH*FB_W-1:0] s_bytes,
    input  wire [               NCH*8-1:0] s_byte,
    // Word groups to the lane issuer
    output wire                          m_valid,
    input  wire                          m_ready,
    output wire [                  LANES-1:0] m_lane,
    output wire [LANES*SPAD_WADDR_W-1:0] m_addr,
    output wire [             LANES*8-1:0] m_mask,
    output wire [                    7:0] m_byte,
    output wire [                    1:0] m_chan,
    output wire                          m_op_last
);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer REM_W = FB_W - 2;
  localparam [REM_W-1:0] REM_LANES = LANES[REM_W-1:0];
  localparam integer MASK_W = `NH_SPAD_MASK_W;
  localparam [MASK_W-1:0] MASK_ALL = {MASK_W{1'b1}};
  generate
    if (NCH != 4 || LANES < 1 || FB_W < 4) begin : g_check_params
      $fatal(1, "nh_dma_fill: NCH must be 4, LANES and FB_W positive");
    end
  endgenerate

  // Operation register (accepted, not yet started)
  reg               op_valid_reg;
  reg               op_valid_next;
  reg  [ SBA_W-1:0] op_addr_reg;
  reg  [  FB_W-1:0] op_bytes_reg;
  reg  [       7:0] op_byte_reg;
  reg  [       1:0] op_chan_reg;
  // Walk state of the operation being written
  reg               walk_valid_reg;
  reg               walk_valid_next;
  reg  [  WA_W-1:0] walk_word_reg;
  reg  [  WA_W-1:0] walk_word_next;
  reg  [ REM_W-1:0] walk_rem_reg;
  reg  [ REM_W-1:0] walk_rem_next;
  reg               walk_first_reg;
  reg               walk_first_next;
  reg  [       2:0] walk_off_reg;
  reg  [       2:0] walk_eoff_reg;
  reg  [       7:0] walk_byte_reg;
  reg  [       1:0] walk_chan_reg;
  // Output group register
  reg               out_valid_reg;
  reg               out_valid_next;
  reg  [ LANES-1:0] out_lane_reg;
  reg  [ LANES-1:0] out_lane_next;
  reg  [LANES*WA_W-1:0] out_addr_reg;
  reg  [LANES*WA_W-1:0] out_addr_next;
  reg  [LANES*8-1:0] out_mask_reg;
  reg  [LANES*8-1:0] out_mask_next;
  reg  [       7:0] out_byte_reg;
  reg  [       1:0] out_chan_reg;
  reg               out_last_reg;
  reg               out_last_next;

  wire [   NCH-1:0] grant;
  wire              op_load;
  wire              walk_start;
  wire              out_room;
  wire              out_load;
  wire [    FB_W:0] op_end;
  reg  [ SBA_W-1:0] sel_addr;
  reg  [  FB_W-1:0] sel_bytes;
  reg  [       7:0] sel_byte;
  reg  [       1:0] sel_chan;
  integer           i;
  integer           c;

  // Accept an operation when the operation register is free or starts now.
  assign out_room   = ~out_valid_reg | m_ready;
  assign walk_start = op_valid_reg & ~walk_valid_reg & ~abort_req;
  assign op_load    = (~op_valid_reg | walk_start) & (s_valid != {NCH{1'b0}}) & ~abort_req;

  nh_arb_rr #(
      .N(NCH)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (s_valid),
      .grant  (grant),
      .advance(op_load)
  );

  assign s_ready = op_load ? grant : {NCH{1'b0}};

  always @* begin
    sel_addr  = {SBA_W{1'b0}};
    sel_bytes = {FB_W{1'b0}};
    sel_byte  = 8'd0;
    sel_chan  = 2'd0;
    for (c = 0; c < NCH; c = c + 1) begin
      sel_addr  = sel_addr | (s_addr[c*SBA_W+:SBA_W] & {SBA_W{grant[c]}});
      sel_bytes = sel_bytes | (s_bytes[c*FB_W+:FB_W] & {FB_W{grant[c]}});
      sel_byte  = sel_byte | (s_byte[c*8+:8] & {8{grant[c]}});
      sel_chan  = sel_chan | (c[1:0] & {2{grant[c]}});
    end
  end

  always @* begin
    op_valid_next = op_valid_reg;
    if (abort_req) begin
      op_valid_next = 1'b0;
    end else if (op_load) begin
      op_valid_next = 1'b1;
    end else if (walk_start) begin
      op_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      op_valid_reg <= 1'b0;
    end else begin
      op_valid_reg <= op_valid_next;
    end
  end

  always @(posedge clk) begin
    if (op_load) begin
      op_addr_reg  <= sel_addr;
      op_bytes_reg <= sel_bytes;
      op_byte_reg  <= sel_byte;
      op_chan_reg  <= sel_chan;
    end
  end

  // Offset of the last byte from the first word's start: words = end/8 + 1.
  assign op_end = {{(FB_W - 2) {1'b0}}, op_addr_reg[2:0]} + {1'b0, op_bytes_reg} - 1'b1;

  // Walk: one group of consecutive words per cycle.
  always @* begin
    walk_valid_next = walk_valid_reg;
    walk_word_next  = walk_word_reg;
    walk_rem_next   = walk_rem_reg;
    walk_first_next = walk_first_reg;
    if (abort_req) begin
      walk_valid_next = 1'b0;
    end else if (walk_start) begin
      walk_valid_next = 1'b1;
      walk_word_next  = op_addr_reg[SBA_W-1:3];
      walk_rem_next   = op_end[REM_W+2:3] + 1'b1;
      walk_first_next = 1'b1;
    end else if (walk_valid_reg && out_room) begin
      walk_word_next  = walk_word_reg + LANES[WA_W-1:0];
      walk_first_next = 1'b0;
      if (walk_rem_reg <= REM_LANES) begin
        walk_valid_next = 1'b0;
        walk_rem_next   = {REM_W{1'b0}};
      end else begin
        walk_rem_next = walk_rem_reg - REM_LANES;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      walk_valid_reg <= 1'b0;
    end else begin
      walk_valid_reg <= walk_valid_next;
    end
  end

  always @(posedge clk) begin
    walk_word_reg  <= walk_word_next;
    walk_rem_reg   <= walk_rem_next;
    walk_first_reg <= walk_first_next;
    if (walk_start) begin
      walk_off_reg  <= op_addr_reg[2:0];
      walk_eoff_reg <= op_end[2:0];
      walk_byte_reg <= op_byte_reg;
      walk_chan_reg <= op_chan_reg;
    end
  end

  // Group of the current walk position.
  assign out_load = walk_valid_reg & out_room & ~abort_req;

  always @* begin
    out_lane_next = {LANES{1'b0}};
    out_addr_next = {LANES * WA_W{1'b0}};
    out_mask_next = {LANES * 8{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      out_addr_next[i*WA_W+:WA_W] = walk_word_reg + i[WA_W-1:0];
      if (i[REM_W-1:0] < walk_rem_reg) begin
        out_lane_next[i]       = 1'b1;
        out_mask_next[i*8+:8] = MASK_ALL;
        if (i == 0 && walk_first_reg) begin
          out_mask_next[i*8+:8] = MASK_ALL << walk_off_reg;
        end
        if (i[REM_W-1:0] == walk_rem_reg - 1'b1) begin
          out_mask_next[i*8+:8] = out_mask_next[i*8+:8] & (MASK_ALL >> (3'd7 - walk_eoff_reg));
        end
      end
    end
    out_last_next = (walk_rem_reg <= REM_LANES);
  end

  always @* begin
    out_valid_next = out_valid_reg;
    if (abort_req) begin
      out_valid_next = 1'b0;
    end else if (out_load) begin
      out_valid_next = 1'b1;
    end else if (m_ready) begin
      out_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      out_lane_reg <= out_lane_next;
      out_addr_reg <= out_addr_next;
      out_mask_reg <= out_mask_next;
      out_byte_reg <= walk_byte_reg;
      out_chan_reg <= walk_chan_reg;
      out_last_reg <= out_last_next;
    end
  end

  assign m_valid   = out_valid_reg;
  assign m_lane    = out_lane_reg;
  assign m_addr    = out_addr_reg;
  assign m_mask    = out_mask_reg;
  assign m_byte    = out_byte_reg;
  assign m_chan    = out_chan_reg;
  assign m_op_last = out_last_reg;
endmodule
