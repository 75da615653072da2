// nh_dma_chk: concurrent assertions of the DMA, bound to nh_dma. Engine
// issue ports and abort behaviour (no command accepted, no new AR or AW, no
// scratchpad write and zero WSTRB on new W beats once abort_req has been
// seen; quiesced and completions only where allowed), AXI address-channel
// rules the DMA owns (4 KiB, the configuration's burst cap MAX_BURST_BEATS
// on every DMA burst, fixed attributes, payload stable), ID pool
// allocation, read staging room reserved at every read grant (so RREADY
// never falls), one-hot grants of the arbiters, credit rules of the read
// data FIFOs, scratchpad lane requests held stable while pending, the
// shared keep-list reader's one-hot owner (granted only when free, never
// passed directly between channels, started only by its owner in the first
// cycle of the grant), and legal fault sources and completion codes. The
// AXI4 protocol checker is bound to the same port in nh_dma_binds.
`include "nh_defs.vh"

module nh_dma_chk #(
    parameter integer AXI_DATA_W = 256,
    parameter integer AXI_ID_W   = 5,
    parameter integer RD_BURSTS  = 16,
    parameter integer WR_BURSTS  = 8,
    parameter integer SPAD_KB    = 512,
    parameter integer MAX_BURST_BEATS = 256
) (
    input logic                                        clk,
    input logic                                        rst,
    // Engine issue ports
    input logic [                                 3:0] cmd_valid,
    input logic [                                 3:0] cmd_ready,
    input logic [                                 3:0] cpl_valid,
    input logic [                      4*`NH_ST_W-1:0] cpl_status,
    input logic                                        abort_req,
    input logic [                                 3:0] quiesced,
    // Fault events
    input logic                                        flt_valid,
    input logic [                        `NH_FLT_W-1:0] flt_src,
    // Scratchpad lanes
    input logic [                   AXI_DATA_W/64-1:0] dma_req_valid,
    input logic [                   AXI_DATA_W/64-1:0] dma_req_ready,
    input logic [                   AXI_DATA_W/64-1:0] dma_req_write,
    input logic [(AXI_DATA_W/64)*$clog2(SPAD_KB*128)-1:0] dma_req_addr,
    input logic [                      AXI_DATA_W-1:0] dma_req_wdata,
    input logic [                    AXI_DATA_W/8-1:0] dma_req_wmask,
    // AXI address and write data channels
    input logic                                        m_axi_arvalid,
    input logic                                        m_axi_arready,
    input logic [                        AXI_ID_W-1:0] m_axi_arid,
    input logic [                  `NH_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [                                 7:0] m_axi_arlen,
    input logic                                        m_axi_awvalid,
    input logic                                        m_axi_awready,
    input logic [                        AXI_ID_W-1:0] m_axi_awid,
    input logic [                  `NH_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [                                 7:0] m_axi_awlen,
    input logic                                        m_axi_wvalid,
    input logic                                        m_axi_rready,
    input logic                                        m_axi_wready,
    input logic [                    AXI_DATA_W/8-1:0] m_axi_wstrb,
    // Internal: arbiters, ID pools, read data credits
    input logic [                                 4:0] ar_grant,
    input logic                                        ar_load,
    input logic [                                 3:0] bl_grant,
    input logic [                                 3:0] flt_grant,
    input logic [                         RD_BURSTS:0] rd_id_busy,
    input logic [                $clog2(RD_BURSTS+1)-1:0] rd_free_id,
    input logic [                                 7:0] iss_len,
    input logic                                        bl_valid,
    input logic [                                 7:0] bl_len,
    input logic [                                15:0] rb_free,
    input logic                                        aq_room,
    input logic                                        main_valid,
    input logic [                                 3:0] main_free,
    input logic                                        tail_valid,
    input logic [                                 3:0] tail_free,
    input logic                                        s2s_valid,
    input logic                                        s2s_ready,
    // Shared keep-list reader: requests, one-hot owner, starts
    input logic [                                 3:0] kl_req,
    input logic [                                 3:0] kl_own,
    input logic [                                 3:0] kl_start
);

  localparam integer NW = AXI_DATA_W / 64;
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer WA = $clog2(SPAD_KB * 128);
  localparam integer BB_W = $clog2(BB);

  // The properties hold from the first reset on: before it, the design
  // holds random initial values.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // ---------------------------------------------------------------------------
  // Abort behaviour
  // ---------------------------------------------------------------------------
  // cmd_ready is a flop: low from the cycle after abort_req is seen.
  a_no_cmd_in_abort :
  assert property ($past(abort_req) |-> (cmd_ready == 4'd0));

  // A new AR or AW was loaded in a cycle without abort.
  a_no_new_ar_in_abort :
  assert property ((m_axi_arvalid && !$past(
      m_axi_arvalid && !m_axi_arready
  )) |-> !$past(
      abort_req
  ));
  a_no_new_aw_in_abort :
  assert property ((m_axi_awvalid && !$past(
      m_axi_awvalid && !m_axi_awready
  )) |-> !$past(
      abort_req
  ));

  // A W beat first presented after abort_req carries no strobes.
  a_w_zero_strb_in_abort :
  assert property ((m_axi_wvalid && !$past(
      m_axi_wvalid && !m_axi_wready
  ) && $past(
      abort_req
  ) && 1'b1) |-> (m_axi_wstrb == {BB{1'b0}}));

  // No scratchpad write is presented once abort_req has been seen.
  a_no_spad_write_in_abort :
  assert property ($past(abort_req) |-> ((dma_req_valid & dma_req_write) == {NW{1'b0}}));

  // quiesced only under abort; completions not after abort is seen.
  a_quiesced_only_in_abort :
  assert property ((quiesced != 4'd0) |-> $past(abort_req));
  a_quiesced_all :
  assert property ((quiesced == 4'd0) || (quiesced == 4'hF));
  a_no_cpl_in_abort :
  assert property ((cpl_valid != 4'd0) |-> !$past(abort_req));

  // ---------------------------------------------------------------------------
  // AXI address channels owned by the DMA
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property ((m_axi_arvalid && !m_axi_arready) |=> (m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  )));
  a_aw_stable :
  assert property ((m_axi_awvalid && !m_axi_awready) |=> (m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  )));
  a_ar_4k :
  assert property (m_axi_arvalid |->
                   ((int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BB) <= 4096));
  a_aw_4k :
  assert property (m_axi_awvalid |->
                   ((int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BB) <= 4096));
  a_ar_aligned :
  assert property (m_axi_arvalid |-> (m_axi_araddr[BB_W-1:0] == '0));
  a_aw_aligned :
  assert property (m_axi_awvalid |-> (m_axi_awaddr[BB_W-1:0] == '0));
  // Burst cap of the configuration: DMA bursts (IDs below the command
  // processor's) never exceed MAX_BURST_BEATS beats, whatever MAX_LEN says;
  // the builder register covers DIR 2 bursts, which never reach AXI.
  a_ar_burst_cap :
  assert property ((m_axi_arvalid && (int'(m_axi_arid) < RD_BURSTS)) |->
                   ((int'(m_axi_arlen) + 1) <= MAX_BURST_BEATS));
  a_aw_burst_cap :
  assert property ((m_axi_awvalid && (int'(m_axi_awid) < WR_BURSTS)) |->
                   ((int'(m_axi_awlen) + 1) <= MAX_BURST_BEATS));
  a_bl_burst_cap :
  assert property (bl_valid |-> ((int'(bl_len) + 1) <= MAX_BURST_BEATS));
  a_ar_id_range :
  assert property (m_axi_arvalid |-> (int'(m_axi_arid) <= RD_BURSTS));
  a_aw_id_range :
  assert property (m_axi_awvalid |-> (int'(m_axi_awid) <= WR_BURSTS));

  // ---------------------------------------------------------------------------
  // Arbiters and the read ID pool
  // ---------------------------------------------------------------------------
  a_ar_grant_onehot :
  assert property ($onehot0(ar_grant));
  a_bl_grant_onehot :
  assert property ($onehot0(bl_grant));
  a_flt_grant_onehot :
  assert property ($onehot0(flt_grant));
  a_rd_id_free_at_grant :
  assert property ((ar_load && !ar_grant[4]) |-> !rd_id_busy[rd_free_id]);
  a_cp_rd_id_free_at_grant :
  assert property ((ar_load && ar_grant[4]) |-> !rd_id_busy[RD_BURSTS]);

  // ---------------------------------------------------------------------------
  // Read staging buffer: every DMA read burst has room for all its beats
  // when granted, so every R beat is accepted (RREADY high after reset).
  // ---------------------------------------------------------------------------
  a_rb_room_at_grant :
  assert property ((ar_load && !ar_grant[4]) |-> ((int'(rb_free) >= int'(iss_len) + 1) && aq_room));
  a_rready_high :
  assert property ($past(!rst) |-> m_axi_rready);

  // ---------------------------------------------------------------------------
  // Read data FIFO credits: a push always finds room
  // ---------------------------------------------------------------------------
  a_main_room :
  assert property (main_valid |-> (main_free != 4'd0));
  a_tail_room :
  assert property (tail_valid |-> (tail_free != 4'd0));
  a_s2s_hold :
  assert property ((s2s_valid && !s2s_ready && !abort_req) |=> s2s_valid);

  // ---------------------------------------------------------------------------
  // Scratchpad lanes: a pending request stays stable until granted (or
  // withdrawn by abort)
  // ---------------------------------------------------------------------------
  genvar l;
  generate
    for (l = 0; l < NW; l = l + 1) begin : g_lane
      a_lane_stable :
      assert property ((dma_req_valid[l] && !dma_req_ready[l] && !abort_req) |=>
                       (dma_req_valid[l] && $stable(
          dma_req_write[l]
      ) && $stable(
          dma_req_addr[l*WA+:WA]
      ) && $stable(
          dma_req_wdata[l*64+:64]
      ) && $stable(
          dma_req_wmask[l*8+:8]
      )));
      a_lane_mask :
      assert property ((dma_req_valid[l] && dma_req_write[l]) |-> (dma_req_wmask[l*8+:8] != 8'd0));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Engine ports and fault events
  // ---------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_chan
      // The command processor withdraws an offer when abort_req rises.
      a_cmd_hold :
      assert property ((cmd_valid[c] && !cmd_ready[c] && !abort_req) |=>
                       (cmd_valid[c] || abort_req));
      a_cpl_status_legal :
      assert property (cpl_valid[c] |->
                       ((cpl_status[c*8+:8] == `NH_ST_OK) ||
                        (cpl_status[c*8+:8] == `NH_ST_DESC_ERR) ||
                        (cpl_status[c*8+:8] == `NH_ST_AXI_SLVERR) ||
                        (cpl_status[c*8+:8] == `NH_ST_AXI_DECERR) ||
                        (cpl_status[c*8+:8] == `NH_ST_AXI_TIMEOUT) ||
                        (cpl_status[c*8+:8] == `NH_ST_POISON)));
    end
  endgenerate

  a_flt_src_legal :
  assert property (flt_valid |->
                   ((flt_src == `NH_FLT_DESC) || (flt_src == `NH_FLT_DMA_RD) ||
                    (flt_src == `NH_FLT_DMA_WR) || (flt_src == `NH_FLT_DMA_TIMEOUT) ||
                    (flt_src == `NH_FLT_POISON)));

  // ---------------------------------------------------------------------------
  // Shared keep-list reader
  // ---------------------------------------------------------------------------
  a_kl_own_onehot :
  assert property ($onehot0(kl_own));
  // A grant goes to a requester of a free reader, and the reader is freed
  // before it is granted again: the owner never changes in one step.
  a_kl_own_to_req :
  assert property (($past(
      kl_own
  ) == 4'd0 && kl_own != 4'd0) |-> (($past(
      kl_req
  ) & kl_own) != 4'd0));
  a_kl_own_no_switch :
  assert property (($past(kl_own) != 4'd0) |-> ((kl_own == $past(kl_own)) || (kl_own == 4'd0)));
  // Only the owner starts the reader, and it does so in the first cycle of
  // its grant (the grantee's queue head is waiting for it).
  a_kl_start_owner :
  assert property ((kl_start & ~kl_own) == 4'd0);
  a_kl_grant_taken :
  assert property (($past(
      kl_own
  ) == 4'd0 && kl_own != 4'd0 && !abort_req) |-> (kl_start == kl_own));

  // Cover points: a full-lane group, an abort that reaches quiesce, an AR stall,
  // bursts of the capped length, the reader held while another channel waits.
  c_full_group :
  cover property (dma_req_valid == {NW{1'b1}});
  c_quiesce :
  cover property (abort_req && (quiesced == 4'hF));
  c_ar_stall :
  cover property (m_axi_arvalid && !m_axi_arready);
  c_kl_wait :
  cover property ((kl_own != 4'd0) && ((kl_req & ~kl_own) != 4'd0));
  // Read and write bursts of the full capped length.
  c_ar_cap_burst :
  cover property (m_axi_arvalid && m_axi_arready && (int'(m_axi_arid) < RD_BURSTS) &&
                  ((int'(m_axi_arlen) + 1) == MAX_BURST_BEATS));
  c_aw_cap_burst :
  cover property (m_axi_awvalid && m_axi_awready && (int'(m_axi_awid) < WR_BURSTS) &&
                  ((int'(m_axi_awlen) + 1) == MAX_BURST_BEATS));
endmodule
