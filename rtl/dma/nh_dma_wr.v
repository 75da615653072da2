// nh_dma_wr: AXI write side of the DMA. Holds the W buffer (nh_rf_1r1w, at
// least one largest burst) that the builder fills with whole bursts, the
// queue of filled bursts, the write ID pool, the AW arbiter (filled DMA
// bursts and the command processor port, round robin), the W sender (beats
// in AW order, from the W buffer or the command processor's two-beat hold
// register) and the B handler.
// Latency: a filled burst reaches AW in 2 cycles; its first W beat follows
// the AW handshake by 3 cycles, then one beat per cycle while WREADY is
// high; B is registered and reported one cycle later.
// Handshakes: AW and W outputs from flops, W never idles inside a burst
// because the whole burst is buffered before its AW; BREADY is always high.
// During abort no AW is started; the W beats owed for accepted AWs are sent,
// with WSTRB zero from the first abort cycle on; then the buffer and queue
// are emptied. A timed-out ID stays allocated until its B arrives; a late B
// of it is dropped.
`include "nh_defs.vh"
module nh_dma_wr #(
    parameter integer AXI_DATA_W = 256,
    parameter integer AXI_ID_W   = 5,
    parameter integer WR_BURSTS  = 8,
    parameter integer SEQ_W      = 12,
    parameter integer WB_DEPTH   = 256,
    parameter integer RQ_DEPTH   = 4
) (
    // Clock, reset and abort
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          abort_req,
    // Builder side of the W buffer and ready queue
    output wire [  $clog2(WB_DEPTH+1)-1:0] wb_free,
    output wire                          rq_room,
    input  wire                          wb_alloc,
    input  wire [                   8:0] wb_alloc_beats,
    input  wire                          rq_push,
    input  wire [    `NH_AXI_ADDR_W-1:0] rq_addr,
    input  wire [                   7:0] rq_len,
    input  wire [                   1:0] rq_chan,
    input  wire [             SEQ_W-1:0] rq_seq,
    input  wire                          wb_we,
    input  wire [        AXI_DATA_W-1:0] wb_data,
    input  wire [      AXI_DATA_W/8-1:0] wb_strb,
    input  wire                          rq_done,
    // Command processor write port
    input  wire                          cp_wr_valid,
    output wire                          cp_wr_ready,
    input  wire [    `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    input  wire [                   7:0] cp_wr_len,
    input  wire [      2*AXI_DATA_W-1:0] cp_wr_data,
    input  wire [    2*AXI_DATA_W/8-1:0] cp_wr_strb,
    output wire                          cp_wr_resp_valid,
    output wire [                   1:0] cp_wr_resp,
    // AXI AW, W and B
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [          AXI_ID_W-1:0] m_axi_awid,
    output wire [    `NH_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    output wire [        AXI_DATA_W-1:0] m_axi_wdata,
    output wire [      AXI_DATA_W/8-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    input  wire [          AXI_ID_W-1:0] m_axi_bid,
    input  wire [                   1:0] m_axi_bresp,
    // Response timer
    output wire                          aw_hs,
    output wire [$clog2(WR_BURSTS+1)-1:0] aw_hs_id,
    output wire [             WR_BURSTS:0] tmr_eligible,
    input  wire                          tmo_valid,
    input  wire [$clog2(WR_BURSTS+1)-1:0] tmo_id,
    // Reports to the channels
    output wire                          done_valid,
    output wire [                   1:0] done_chan,
    output wire                          err_valid,
    output wire [                   1:0] err_chan,
    output wire [             SEQ_W-1:0] err_seq,
    output wire [          `NH_ST_W-1:0] err_status,
    output wire [    `NH_AXI_ADDR_W-1:0] err_addr,
    output wire                          tmo_err_valid,
    output wire [                   1:0] tmo_err_chan,
    output wire [             SEQ_W-1:0] tmo_err_seq,
    output wire [    `NH_AXI_ADDR_W-1:0] tmo_err_addr,
    // Nothing outstanding
    output wire                          idle
);
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer NID = WR_BURSTS + 1;
  localparam integer ID_W = $clog2(WR_BURSTS + 1);
  localparam integer CP_I = WR_BURSTS;
  localparam [ID_W-1:0] CP_ID = CP_I[ID_W-1:0];
  localparam [AXI_ID_W-1:0] CP_BID = CP_I[AXI_ID_W-1:0];
  localparam integer WP_W = $clog2(WB_DEPTH);
  localparam integer WC_W = $clog2(WB_DEPTH + 1);
  localparam [WC_W-1:0] WB_DEPTH_C = WB_DEPTH[WC_W-1:0];
  localparam integer RQ_W = AW + 8 + 2 + SEQ_W;
  localparam integer RC_W = $clog2(RQ_DEPTH + 1);
  localparam integer RQ_ROOM_I = RQ_DEPTH - 1;
  localparam [RC_W-1:0] RQ_ROOM = RQ_ROOM_I[RC_W-1:0];
  localparam integer AWP_W = AXI_ID_W + AW + 8;
  localparam integer WO_W = 1 + 8;
  localparam integer WO_DEPTH = WR_BURSTS + 1;
  // The W path holds three beats (RAM read stage, skid, output register); a
  // beat is issued only while fewer than W_OCC_MAX of them stay occupied, so
  // the beat read in this cycle always has a place.
  localparam [1:0] W_OCC_MAX = 2'd2;
  localparam integer RAM_W = AXI_DATA_W + BB;
  generate
    if ((WB_DEPTH & (WB_DEPTH - 1)) != 0 || WB_DEPTH < 2 || WR_BURSTS < 1 ||
        AXI_ID_W < ID_W || RQ_DEPTH < 2) begin : g_check_params
      $fatal(1, "nh_dma_wr: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // W buffer
  // ---------------------------------------------------------------------------
  reg  [  WP_W-1:0] wptr_reg;
  reg  [  WP_W-1:0] wptr_next;
  reg  [  WP_W-1:0] rptr_reg;
  reg  [  WP_W-1:0] rptr_next;
  reg  [  WC_W-1:0] used_reg;
  reg  [  WC_W-1:0] used_next;
  wire              ram_rd;
  wire [ RAM_W-1:0] ram_rdata;
  wire              flush;
  wire [      15:0] alloc_16;
  wire [  WC_W-1:0] alloc_beats_w;

  assign alloc_16      = {7'd0, wb_alloc_beats};
  assign alloc_beats_w = alloc_16[WC_W-1:0];

  // A flop register file up to the RAM wrappers' flop limit (the smallcell:
  // gated word clocks, one-hot read), an nh_ram_1r1w macro above it.
  nh_rf_1r1w #(
      .WORDS(WB_DEPTH),
      .W    (RAM_W)
  ) u_wbuf (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (wb_we),
      .wr_addr(wptr_reg),
      .wr_data({wb_strb, wb_data}),
      .rd_en  (ram_rd),
      .rd_addr(rptr_reg),
      .rd_data(ram_rdata)
  );

  always @* begin
    wptr_next = wptr_reg + {{(WP_W - 1) {1'b0}}, wb_we};
    rptr_next = rptr_reg + {{(WP_W - 1) {1'b0}}, ram_rd};
    used_next = used_reg + (wb_alloc ? alloc_beats_w : {WC_W{1'b0}}) -
        {{(WC_W - 1) {1'b0}}, ram_rd};
    if (flush) begin
      wptr_next = {WP_W{1'b0}};
      rptr_next = {WP_W{1'b0}};
      used_next = {WC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wptr_reg <= {WP_W{1'b0}};
      rptr_reg <= {WP_W{1'b0}};
      used_reg <= {WC_W{1'b0}};
    end else begin
      wptr_reg <= wptr_next;
      rptr_reg <= rptr_next;
      used_reg <= used_next;
    end
  end

  assign wb_free = WB_DEPTH_C - used_reg;

  // ---------------------------------------------------------------------------
  // Ready queue of filled bursts
  // ---------------------------------------------------------------------------
  wire              rq_valid;
  wire [  RQ_W-1:0] rq_head;
  wire              rq_pop;
  wire [  RC_W-1:0] rq_count;
  wire              rq_s_ready;
  wire [    AW-1:0] rqh_addr;
  wire [       7:0] rqh_len;
  wire [       1:0] rqh_chan;
  wire [ SEQ_W-1:0] rqh_seq;
  reg  [  RC_W-1:0] rdy_cnt_reg;
  reg  [  RC_W-1:0] rdy_cnt_next;

  nh_fifo_rf #(
      .W    (RQ_W),
      .DEPTH(RQ_DEPTH)
  ) u_rq (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rq_push),
      .s_ready(rq_s_ready),
      .s_data ({rq_addr, rq_len, rq_chan, rq_seq}),
      .m_valid(rq_valid),
      .m_ready(rq_pop),
      .m_data (rq_head),
      .count  (rq_count)
  );

  assign {rqh_addr, rqh_len, rqh_chan, rqh_seq} = rq_head;
  assign rq_room = (rq_count < RQ_ROOM);

  // ---------------------------------------------------------------------------
  // Write ID pool, contexts and AW arbitration
  // ---------------------------------------------------------------------------
  reg  [   NID-1:0] busy_reg;
  reg  [   NID-1:0] busy_next;
  reg  [   NID-1:0] armed_reg;
  reg  [   NID-1:0] armed_next;
  reg  [   NID-1:0] tout_reg;
  reg  [   NID-1:0] tout_next;
  reg  [       1:0] ctx_chan_reg  [0:NID-1];
  reg  [ SEQ_W-1:0] ctx_seq_reg   [0:NID-1];
  reg  [    AW-1:0] ctx_addr_reg  [0:NID-1];
  reg  [  ID_W-1:0] free_id;
  reg               free_any;
  reg               cp_hold_reg;
  reg               cp_hold_next;
  reg  [    AW-1:0] cp_addr_reg;
  reg  [       7:0] cp_len_reg;
  reg  [2*AXI_DATA_W-1:0] cp_data_reg;
  reg  [  2*BB-1:0] cp_strb_reg;
  reg               cp_ready_reg;
  reg               cp_ready_next;
  wire [       1:0] aw_req;
  wire [       1:0] aw_req_ready;
  wire [ 2*AWP_W-1:0] aw_req_data;
  wire              aw_load;
  wire [       1:0] aw_grant;
  wire              aw_valid;
  wire [ AWP_W-1:0] aw_data;
  wire              aw_fire;
  wire [AXI_ID_W-1:0] aw_id_full;
  wire [  ID_W-1:0] aw_id_idx;
  wire [AXI_ID_W-1:0] free_axi_id;
  wire [AXI_ID_W-1:0] cp_axi_id;
  wire              b_fire;
  wire [  ID_W-1:0] bq_id;
  wire              tmo_take;
  integer           i;

  // Lowest free DMA write ID.
  always @* begin
    free_id  = {ID_W{1'b0}};
    free_any = 1'b0;
    for (i = WR_BURSTS - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        free_id  = i[ID_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  assign free_axi_id = {{(AXI_ID_W - ID_W) {1'b0}}, free_id};
  assign cp_axi_id   = CP_BID;
  assign aw_req[0]   = rq_valid && (rdy_cnt_reg != {RC_W{1'b0}}) && free_any;
  assign aw_req[1]   = cp_hold_reg && !busy_reg[CP_ID];
  assign aw_req_data = {cp_axi_id, cp_addr_reg, cp_len_reg, free_axi_id, rqh_addr, rqh_len};

  nh_dma_axi_arb #(
      .N (2),
      .PW(AWP_W)
  ) u_aw_arb (
      .clk      (clk),
      .rst      (rst),
      .req_valid(aw_req),
      .req_ready(aw_req_ready),
      .req_data (aw_req_data),
      .block    (abort_req),
      .drop     (1'b0),
      .load     (aw_load),
      .grant    (aw_grant),
      .m_valid  (aw_valid),
      .m_ready  (m_axi_awready),
      .m_data   (aw_data)
  );

  assign rq_pop = aw_req_ready[0] | (flush & rq_valid);
  assign aw_fire = aw_valid & m_axi_awready;
  assign aw_id_full = aw_data[AWP_W-1-:AXI_ID_W];
  assign aw_id_idx  = aw_id_full[ID_W-1:0];

  always @* begin
    rdy_cnt_next = rdy_cnt_reg + {{(RC_W - 1) {1'b0}}, rq_done} -
        {{(RC_W - 1) {1'b0}}, aw_req_ready[0]};
    if (flush) begin
      rdy_cnt_next = {RC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rdy_cnt_reg <= {RC_W{1'b0}};
    end else begin
      rdy_cnt_reg <= rdy_cnt_next;
    end
  end

  // Command processor hold register: one write outstanding at a time.
  always @* begin
    cp_hold_next = cp_hold_reg;
    if (abort_req) begin
      cp_hold_next = 1'b0;
    end else if (cp_wr_valid && cp_ready_reg) begin
      cp_hold_next = 1'b1;
    end else if (aw_req_ready[1]) begin
      cp_hold_next = 1'b0;
    end
    cp_ready_next = !abort_req && !cp_hold_next && !busy_next[CP_ID];
  end

  always @(posedge clk) begin
    if (rst) begin
      cp_hold_reg  <= 1'b0;
      cp_ready_reg <= 1'b0;
    end else begin
      cp_hold_reg  <= cp_hold_next;
      cp_ready_reg <= cp_ready_next;
    end
  end

  always @(posedge clk) begin
    if (cp_wr_valid && cp_ready_reg) begin
      cp_addr_reg <= cp_wr_addr;
      cp_len_reg  <= cp_wr_len;
      cp_data_reg <= cp_wr_data;
      cp_strb_reg <= cp_wr_strb;
    end
  end

  assign cp_wr_ready = cp_ready_reg;

  assign tmo_take = tmo_valid && busy_reg[tmo_id] && armed_reg[tmo_id] && !tout_reg[tmo_id] &&
      !(b_fire && (bq_id == tmo_id));

  always @* begin
    busy_next  = busy_reg;
    armed_next = armed_reg;
    tout_next  = tout_reg;
    if (aw_req_ready[0]) begin
      busy_next[free_id]  = 1'b1;
      armed_next[free_id] = 1'b0;
      tout_next[free_id]  = 1'b0;
    end
    if (aw_req_ready[1]) begin
      busy_next[CP_ID]  = 1'b1;
      armed_next[CP_ID] = 1'b0;
      tout_next[CP_ID]  = 1'b0;
    end
    if (aw_fire) begin
      armed_next[aw_id_idx] = 1'b1;
    end
    if (tmo_take) begin
      tout_next[tmo_id] = 1'b1;
    end
    if (b_fire) begin
      busy_next[bq_id]  = 1'b0;
      armed_next[bq_id] = 1'b0;
      tout_next[bq_id]  = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg  <= {NID{1'b0}};
      armed_reg <= {NID{1'b0}};
      tout_reg  <= {NID{1'b0}};
    end else begin
      busy_reg  <= busy_next;
      armed_reg <= armed_next;
      tout_reg  <= tout_next;
    end
  end

  always @(posedge clk) begin
    if (aw_req_ready[0]) begin
      ctx_chan_reg[free_id] <= rqh_chan;
      ctx_seq_reg[free_id]  <= rqh_seq;
      ctx_addr_reg[free_id] <= rqh_addr;
    end
  end

  assign aw_hs        = aw_fire;
  assign aw_hs_id     = aw_id_idx;
  assign tmr_eligible = busy_reg & armed_reg & ~tout_reg;

  // ---------------------------------------------------------------------------
  // W sender: order FIFO, read stage, output register with one skid entry
  // ---------------------------------------------------------------------------
  wire              wo_valid;
  wire [  WO_W-1:0] wo_head;
  wire              wo_pop;
  wire              wo_s_ready;
  wire [$clog2(WO_DEPTH+1)-1:0] wo_count;
  wire              wo_cp;
  wire [       7:0] wo_len;
  reg  [       7:0] wk_reg;
  reg  [       7:0] wk_next;
  reg               p_valid_reg;
  reg               p_cp_reg;
  reg               p_beat_reg;
  reg               p_last_reg;
  reg               wout_valid_reg;
  reg               wout_valid_next;
  reg  [AXI_DATA_W-1:0] wout_data_reg;
  reg  [    BB-1:0] wout_strb_reg;
  reg               wout_last_reg;
  reg               skid_valid_reg;
  reg               skid_valid_next;
  reg  [AXI_DATA_W-1:0] skid_data_reg;
  reg  [    BB-1:0] skid_strb_reg;
  reg               skid_last_reg;
  wire [       1:0] w_occ;
  wire              w_issue;
  wire              w_drain;
  wire [AXI_DATA_W-1:0] p_data;
  wire [    BB-1:0] p_strb;
  wire              wout_take;

  nh_fifo_flop #(
      .W    (WO_W),
      .DEPTH(WO_DEPTH)
  ) u_worder (
      .clk    (clk),
      .rst    (rst),
      .s_valid(aw_fire),
      .s_ready(wo_s_ready),
      .s_data ({aw_id_full == cp_axi_id, aw_data[7:0]}),
      .m_valid(wo_valid),
      .m_ready(wo_pop),
      .m_data (wo_head),
      .count  (wo_count)
  );

  assign {wo_cp, wo_len} = wo_head;

  // Entries that will be occupied next cycle; issue while one stays free.
  assign w_drain = wout_valid_reg & m_axi_wready;
  assign w_occ   = {1'b0, wout_valid_reg} + {1'b0, skid_valid_reg} + {1'b0, p_valid_reg} -
      {1'b0, w_drain};
  assign w_issue = wo_valid && (w_occ < W_OCC_MAX);
  assign wo_pop  = w_issue && (wk_reg == wo_len);
  assign ram_rd  = w_issue && !wo_cp;

  always @* begin
    wk_next = wk_reg;
    if (w_issue) begin
      wk_next = (wk_reg == wo_len) ? 8'd0 : wk_reg + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wk_reg      <= 8'd0;
      p_valid_reg <= 1'b0;
    end else begin
      wk_reg      <= wk_next;
      p_valid_reg <= w_issue;
    end
  end

  always @(posedge clk) begin
    if (w_issue) begin
      p_cp_reg   <= wo_cp;
      p_beat_reg <= wk_reg[0];
      p_last_reg <= (wk_reg == wo_len);
    end
  end

  // Beat data one cycle after issue; zero strobes from the abort on.
  assign p_data = p_cp_reg ? cp_data_reg[p_beat_reg*AXI_DATA_W+:AXI_DATA_W] :
      ram_rdata[AXI_DATA_W-1:0];
  assign p_strb = abort_req ? {BB{1'b0}} :
      (p_cp_reg ? cp_strb_reg[p_beat_reg*BB+:BB] : ram_rdata[RAM_W-1:AXI_DATA_W]);

  assign wout_take = !wout_valid_reg || m_axi_wready;

  always @* begin
    wout_valid_next = wout_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (wout_take) begin
      wout_valid_next = skid_valid_reg || p_valid_reg;
      skid_valid_next = skid_valid_reg && p_valid_reg;
    end else if (p_valid_reg) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wout_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      wout_valid_reg <= wout_valid_next;
      skid_valid_reg <= skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (wout_take) begin
      if (skid_valid_reg) begin
        wout_data_reg <= skid_data_reg;
        wout_strb_reg <= abort_req ? {BB{1'b0}} : skid_strb_reg;
        wout_last_reg <= skid_last_reg;
      end else if (p_valid_reg) begin
        wout_data_reg <= p_data;
        wout_strb_reg <= p_strb;
        wout_last_reg <= p_last_reg;
      end
    end
    if (p_valid_reg && (skid_valid_reg || !wout_take)) begin
      skid_data_reg <= p_data;
      skid_strb_reg <= p_strb;
      skid_last_reg <= p_last_reg;
    end
  end

  assign m_axi_wvalid = wout_valid_reg;
  assign m_axi_wdata  = wout_data_reg;
  assign m_axi_wstrb  = wout_strb_reg;
  assign m_axi_wlast  = wout_last_reg;

  // Buffer and queue are emptied once nothing is owed during an abort.
  assign flush = abort_req && !wo_valid && !p_valid_reg && !skid_valid_reg && !wout_valid_reg &&
      !aw_valid;

  // ---------------------------------------------------------------------------
  // B handling and reports
  // ---------------------------------------------------------------------------
  reg               b_valid_reg;
  reg  [AXI_ID_W-1:0] b_id_reg;
  reg  [       1:0] b_resp_reg;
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
  reg               cp_resp_valid_reg;
  reg  [       1:0] cp_resp_reg;
  reg               bready_reg;
  wire              b_dma;
  wire              b_cp;
  wire              b_live;
  wire              tmo_dma;
  wire              tmo_cp;

  assign b_fire = b_valid_reg && (b_id_reg <= CP_BID);
  assign bq_id  = b_id_reg[ID_W-1:0];
  assign b_dma  = b_fire && (b_id_reg != CP_BID);
  assign b_cp   = b_fire && (b_id_reg == CP_BID);
  assign b_live = !tout_reg[bq_id];
  assign tmo_dma = tmo_take && (tmo_id != CP_ID);
  assign tmo_cp  = tmo_take && (tmo_id == CP_ID);

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      bready_reg  <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid & bready_reg;
      bready_reg  <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid & bready_reg) begin
      b_id_reg   <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done_valid_reg    <= 1'b0;
      err_valid_reg     <= 1'b0;
      tmo_err_valid_reg <= 1'b0;
      cp_resp_valid_reg <= 1'b0;
    end else begin
      done_valid_reg    <= b_dma && b_live;
      err_valid_reg     <= b_dma && b_live && b_resp_reg[1];
      tmo_err_valid_reg <= tmo_dma;
      cp_resp_valid_reg <= (b_cp && b_live) || tmo_cp;
    end
  end

  always @(posedge clk) begin
    if (b_dma) begin
      done_chan_reg  <= ctx_chan_reg[bq_id];
      err_chan_reg   <= ctx_chan_reg[bq_id];
      err_seq_reg    <= ctx_seq_reg[bq_id];
      err_addr_reg   <= ctx_addr_reg[bq_id];
      err_status_reg <= (b_resp_reg == `NH_RESP_DECERR) ? `NH_ST_AXI_DECERR : `NH_ST_AXI_SLVERR;
    end
    if (tmo_dma) begin
      tmo_err_chan_reg <= ctx_chan_reg[tmo_id];
      tmo_err_seq_reg  <= ctx_seq_reg[tmo_id];
      tmo_err_addr_reg <= ctx_addr_reg[tmo_id];
    end
    if (b_cp) begin
      cp_resp_reg <= b_resp_reg;
    end else if (tmo_cp) begin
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
  assign cp_wr_resp_valid = cp_resp_valid_reg;
  assign cp_wr_resp       = cp_resp_reg;
  assign m_axi_bready     = bready_reg;
  assign m_axi_awvalid    = aw_valid;
  assign m_axi_awid       = aw_id_full;
  assign m_axi_awaddr     = aw_data[8+:AW];
  assign m_axi_awlen      = aw_data[7:0];
  // Idle includes an emptied buffer and queue (the flush of an abort).
  assign idle = (busy_reg == {NID{1'b0}}) && !wo_valid && !p_valid_reg && !skid_valid_reg &&
      !wout_valid_reg && !aw_valid && !b_valid_reg && !rq_valid && (used_reg == {WC_W{1'b0}});

  wire unused_w;
  assign unused_w = ^{alloc_16[15:WC_W], rq_s_ready, wo_s_ready, wo_count, aw_grant, aw_load};
endmodule
