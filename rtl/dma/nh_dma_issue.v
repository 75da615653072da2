// nh_dma_issue: burst issue of the DMA. The channels' bursts go, by
// direction, to the AR arbiter (DIR 0, with the command processor's read
// requests, round robin, into the AR output register) or to the builder
// input arbiter (DIR 1 and DIR 2, round robin, into the builder register).
// A channel's read burst is eligible while a read ID is free (the lowest of
// 0..RD_BURSTS-1 is taken) and the read staging buffer has room for all
// its beats; the command processor's read uses ID RD_BURSTS. The grant
// delivers the burst context (iss_*) for the read data path.
// Latency: one cycle from a grant to ARVALID or to the builder register.
// Handshakes: ch_bst valid/ready per channel; cp_rd_ready from a flop, high
// while the port holds no request and its ID is free; AR valid/ready with
// the payload held until accepted, also during abort; abort_req blocks new
// grants, drops a held command processor request and empties the builder
// register.
`include "nh_defs.vh"
module nh_dma_issue #(
    parameter integer AXI_DATA_W   = 256,
    parameter integer AXI_ID_W     = 5,
    parameter integer RD_BURSTS    = 16,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer SEQ_W        = 12,
    parameter integer RB_CNT_W     = 9
) (
    // Clock, reset and abort
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      abort_req,
    // Bursts of the four channels
    input  wire [                               3:0] ch_bst_valid,
    output wire [                               3:0] ch_bst_ready,
    input  wire [                             4*2-1:0] ch_bst_dir,
    input  wire [                4*`NH_AXI_ADDR_W-1:0] ch_bst_addr,
    input  wire [                             4*8-1:0] ch_bst_len,
    input  wire [         4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_first,
    input  wire [         4*$clog2(AXI_DATA_W/8)-1:0] ch_bst_last,
    input  wire [              4*(SPAD_WADDR_W+3)-1:0] ch_bst_sbase,
    input  wire [                         4*SEQ_W-1:0] ch_bst_seq,
    // Read ID pool and staging room
    input  wire [                       RD_BURSTS:0] rd_id_busy,
    output reg  [             $clog2(RD_BURSTS+1)-1:0] rd_free_id,
    input  wire [                        RB_CNT_W-1:0] rb_free,
    input  wire                                      aq_room,
    // Command processor read requests
    input  wire                                      cp_rd_valid,
    output wire                                      cp_rd_ready,
    input  wire [                  `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    input  wire [                               7:0] cp_rd_len,
    // AR output register and grant
    output wire                                      ar_valid,
    input  wire                                      ar_ready,
    output wire [                        AXI_ID_W-1:0] ar_id_full,
    output wire [                  `NH_AXI_ADDR_W-1:0] ar_addr,
    output wire [                               7:0] ar_len,
    output wire                                      ar_hs,
    output wire                                      ar_load,
    output wire [                               4:0] ar_grant,
    output wire [             $clog2(RD_BURSTS+1)-1:0] iss_id,
    output reg  [                               1:0] iss_chan,
    output reg  [                    SPAD_WADDR_W+2:0] iss_sbase,
    output reg  [           $clog2(AXI_DATA_W/8)-1:0] iss_first,
    output reg  [           $clog2(AXI_DATA_W/8)-1:0] iss_last,
    output reg  [                         SEQ_W-1:0] iss_seq,
    output reg  [                  `NH_AXI_ADDR_W-1:0] iss_addr,
    output reg  [                               7:0] iss_len,
    // Builder register (DIR 1 and DIR 2 bursts)
    output wire                                      bl_valid,
    input  wire                                      bl_ready,
    output wire                                      bl_s2s,
    output wire [                  `NH_AXI_ADDR_W-1:0] bl_addr,
    output wire [                               7:0] bl_len,
    output wire [           $clog2(AXI_DATA_W/8)-1:0] bl_first,
    output wire [           $clog2(AXI_DATA_W/8)-1:0] bl_last,
    output wire [                    SPAD_WADDR_W+2:0] bl_sbase,
    output wire [                         SEQ_W-1:0] bl_seq,
    output wire [                               1:0] bl_chan,
    output wire                                      bl_load,
    output wire [                               3:0] bl_grant
);
  localparam integer NCH = 4;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer RID_W = $clog2(RD_BURSTS + 1);
  localparam integer ARP_W = AXI_ID_W + AW + 8;
  localparam integer BLD_W = 1 + AW + 8 + BB_W * 2 + SBA_W + SEQ_W + 2;
  localparam integer CP_RD_I = RD_BURSTS;
  localparam [RID_W-1:0] CP_RD_ID = CP_RD_I[RID_W-1:0];
  localparam [AXI_ID_W-1:0] CP_RD_AXI_ID = CP_RD_I[AXI_ID_W-1:0];
  generate
    if (AXI_DATA_W < 64 || RD_BURSTS < 1 || AXI_ID_W < RID_W || RB_CNT_W > 16) begin :
        g_check_params
      $fatal(1, "nh_dma_issue: illegal parameters");
    end
  endgenerate

  wire [ARP_W-1:0] ar_data;
  genvar gc;

  // ---------------------------------------------------------------------------
  // AR arbitration: channels 0..3 and the command processor (requester 4)
  // ---------------------------------------------------------------------------
  reg                 rd_free_any;
  wire [       NCH:0] ar_req;
  wire [       NCH:0] ar_req_ready;
  wire [(NCH+1)*ARP_W-1:0] ar_req_data;
  wire [AXI_ID_W-1:0] rd_free_axi_id;
  reg                 cp_rd_hold_reg;
  reg                 cp_rd_hold_next;
  reg  [      AW-1:0] cp_rd_addr_reg;
  reg  [         7:0] cp_rd_len_reg;
  reg                 cp_rd_ready_reg;
  reg                 cp_rd_ready_next;
  integer            i;
  integer            c;

  // Lowest free read ID.
  always @* begin
    rd_free_id  = {RID_W{1'b0}};
    rd_free_any = 1'b0;
    for (i = RD_BURSTS - 1; i >= 0; i = i - 1) begin
      if (!rd_id_busy[i]) begin
        rd_free_id  = i[RID_W-1:0];
        rd_free_any = 1'b1;
      end
    end
  end

  assign rd_free_axi_id = {{(AXI_ID_W - RID_W) {1'b0}}, rd_free_id};

  // A channel's read burst is eligible while a read ID is free and the
  // staging buffer has room for all its beats and an allocation slot.

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_ar_req
      wire [15:0] beats_16;
      wire        rb_room;
      assign beats_16 = {8'd0, ch_bst_len[gc*8+:8]} + 16'd1;
      assign rb_room = ({{(16 - RB_CNT_W) {1'b0}}, rb_free} >= beats_16) && aq_room;
      assign ar_req[gc] = ch_bst_valid[gc] && (ch_bst_dir[gc*2+:2] == `NH_DIR_RD) && rd_free_any &&
          rb_room;
      assign ar_req_data[gc*ARP_W+:ARP_W] = {
        rd_free_axi_id, ch_bst_addr[gc*AW+:AW], ch_bst_len[gc*8+:8]
      };
    end
  endgenerate
  assign ar_req[NCH] = cp_rd_hold_reg && !rd_id_busy[CP_RD_ID];
  assign ar_req_data[NCH*ARP_W+:ARP_W] = {CP_RD_AXI_ID, cp_rd_addr_reg, cp_rd_len_reg};

  nh_dma_axi_arb #(
      .N (NCH + 1),
      .PW(ARP_W)
  ) u_ar_arb (
      .clk      (clk),
      .rst      (rst),
      .req_valid(ar_req),
      .req_ready(ar_req_ready),
      .req_data (ar_req_data),
      .block    (abort_req),
      .drop     (1'b0),
      .load     (ar_load),
      .grant    (ar_grant),
      .m_valid  (ar_valid),
      .m_ready  (ar_ready),
      .m_data   (ar_data)
  );

  assign ar_hs      = ar_valid & ar_ready;
  assign ar_id_full = ar_data[ARP_W-1-:AXI_ID_W];
  assign ar_addr    = ar_data[8+:AW];
  assign ar_len     = ar_data[7:0];

  // Context of the granted channel burst.
  always @* begin
    iss_chan  = 2'd0;
    iss_sbase = {SBA_W{1'b0}};
    iss_first = {BB_W{1'b0}};
    iss_last  = {BB_W{1'b0}};
    iss_seq   = {SEQ_W{1'b0}};
    iss_addr  = {AW{1'b0}};
    iss_len   = 8'd0;
    for (c = 0; c < NCH; c = c + 1) begin
      iss_chan  = iss_chan | (c[1:0] & {2{ar_grant[c]}});
      iss_sbase = iss_sbase | (ch_bst_sbase[c*SBA_W+:SBA_W] & {SBA_W{ar_grant[c]}});
      iss_first = iss_first | (ch_bst_first[c*BB_W+:BB_W] & {BB_W{ar_grant[c]}});
      iss_last  = iss_last | (ch_bst_last[c*BB_W+:BB_W] & {BB_W{ar_grant[c]}});
      iss_seq   = iss_seq | (ch_bst_seq[c*SEQ_W+:SEQ_W] & {SEQ_W{ar_grant[c]}});
      iss_addr  = iss_addr | (ch_bst_addr[c*AW+:AW] & {AW{ar_grant[c]}});
      iss_len   = iss_len | (ch_bst_len[c*8+:8] & {8{ar_grant[c]}});
    end
  end

  // Command processor read request: one outstanding, held until granted.
  always @* begin
    cp_rd_hold_next = cp_rd_hold_reg;
    if (abort_req) begin
      cp_rd_hold_next = 1'b0;
    end else if (cp_rd_valid && cp_rd_ready_reg) begin
      cp_rd_hold_next = 1'b1;
    end else if (ar_req_ready[NCH]) begin
      cp_rd_hold_next = 1'b0;
    end
    cp_rd_ready_next = !abort_req && !cp_rd_hold_next && !rd_id_busy[CP_RD_ID] &&
        !ar_req_ready[NCH];
  end

  always @(posedge clk) begin
    if (rst) begin
      cp_rd_hold_reg  <= 1'b0;
      cp_rd_ready_reg <= 1'b0;
    end else begin
      cp_rd_hold_reg  <= cp_rd_hold_next;
      cp_rd_ready_reg <= cp_rd_ready_next;
    end
  end

  always @(posedge clk) begin
    if (cp_rd_valid && cp_rd_ready_reg) begin
      cp_rd_addr_reg <= cp_rd_addr;
      cp_rd_len_reg  <= cp_rd_len;
    end
  end

  assign cp_rd_ready = cp_rd_ready_reg;

  // ---------------------------------------------------------------------------
  // Builder input arbitration (DIR 1 and DIR 2 bursts)
  // ---------------------------------------------------------------------------
  wire [     NCH-1:0] bl_req;
  wire [     NCH-1:0] bl_req_ready;
  wire [ NCH*BLD_W-1:0] bl_req_data;
  wire [   BLD_W-1:0] bl_data;

  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_bl_req
      wire [1:0] chan_id;
      assign chan_id = gc;
      assign bl_req[gc] = ch_bst_valid[gc] && (ch_bst_dir[gc*2+:2] != `NH_DIR_RD);
      assign bl_req_data[gc*BLD_W+:BLD_W] = {
        ch_bst_dir[gc*2+:2] == `NH_DIR_S2S,
        ch_bst_addr[gc*AW+:AW],
        ch_bst_len[gc*8+:8],
        ch_bst_first[gc*BB_W+:BB_W],
        ch_bst_last[gc*BB_W+:BB_W],
        ch_bst_sbase[gc*SBA_W+:SBA_W],
        ch_bst_seq[gc*SEQ_W+:SEQ_W],
        chan_id
      };
      assign ch_bst_ready[gc] = ar_req_ready[gc] | bl_req_ready[gc];
    end
  endgenerate

  nh_dma_axi_arb #(
      .N (NCH),
      .PW(BLD_W)
  ) u_bl_arb (
      .clk      (clk),
      .rst      (rst),
      .req_valid(bl_req),
      .req_ready(bl_req_ready),
      .req_data (bl_req_data),
      .block    (abort_req),
      .drop     (abort_req),
      .load     (bl_load),
      .grant    (bl_grant),
      .m_valid  (bl_valid),
      .m_ready  (bl_ready),
      .m_data   (bl_data)
  );

  assign {bl_s2s, bl_addr, bl_len, bl_first, bl_last, bl_sbase, bl_seq, bl_chan} = bl_data;
  assign iss_id = ar_grant[NCH] ? CP_RD_ID : rd_free_id;
endmodule
