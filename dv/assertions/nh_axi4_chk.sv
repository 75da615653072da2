// nh_axi4_chk: protocol checker for the AXI4 manager port m_axi_* of nh_npu_top.
// Checks, with concurrent assertions sampled on clk, from the first reset on and
// while rst_n is high: VALID held and payload stable until READY on all five
// channels; full-width AxSIZE, INCR bursts, fixed AxLOCK/AxCACHE/AxPROT/AxQOS,
// beat-aligned AxADDR and no burst across a 4 KiB boundary; the number of W beats
// and the WLAST beat of every burst against its AWLEN (W may lead or follow its
// AW); no ID reused while outstanding, responses only for outstanding IDs, RLAST
// on the last beat, B only after the burst's last W beat; IDs within the pool of
// the configuration and at most the configured bursts in flight (the pool plus
// the command-processor port). While rst_n is low: AWVALID, WVALID and ARVALID
// low from the third core clock edge of the reset on (two reset synchronizer
// stages, then the output registers' reset).
// Bookkeeping is registered; a violation is reported in the cycle it happens.
`include "nh_defs.vh"
module nh_axi4_chk #(
    parameter integer DATA_W = 64,
    parameter integer ID_W = 3,
    parameter integer ADDR_W = `NH_AXI_ADDR_W,
    parameter integer RD_BURSTS = 4,
    parameter integer WR_BURSTS = 2
) (
    input logic              clk,
    input logic              rst_n,
    // Write address
    input logic [  ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awlock,
    input logic [       3:0] awcache,
    input logic [       2:0] awprot,
    input logic [       3:0] awqos,
    input logic              awvalid,
    input logic              awready,
    // Write data
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic              wlast,
    input logic              wvalid,
    input logic              wready,
    // Write response
    input logic [  ID_W-1:0] bid,
    input logic [       1:0] bresp,
    input logic              bvalid,
    input logic              bready,
    // Read address
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arlock,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic [       3:0] arqos,
    input logic              arvalid,
    input logic              arready,
    // Read data
    input logic [  ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,
    input logic              rvalid,
    input logic              rready
);
  localparam integer BeatBytes = DATA_W / 8;
  localparam logic [2:0] FullSize = 3'($clog2(BeatBytes));
  localparam integer AlignW = $clog2(BeatBytes);
  localparam integer NumIds = 1 << ID_W;
  localparam logic [3:0] CacheValue = 4'b0011;
  // Pending AW and W-burst queues, deep enough for every write in flight plus
  // the command-processor write and one burst of slack.
  localparam integer QDepth = WR_BURSTS + 3;
  localparam integer QPtrW = $clog2(QDepth + 1);

  // The checks start with the first reset: before it the design and the
  // bookkeeping below hold random initial values. reset_seen is the one
  // checker variable given a value at time zero (simulation only); active is
  // low in reset.
  logic reset_seen;
  logic active;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  assign active = rst_n && reset_seen;

  // Core clock edges seen with rst_n low, saturating (simulation start value
  // zero, like reset_seen): the design's own reset follows rst_n through a
  // two-stage synchronizer, so its outputs are reset from the third edge on.
  localparam logic [1:0] RstSettle = 2'd3;
  logic [1:0] rst_edges;
  initial rst_edges = 2'd0;
  // An edge at time zero is not counted: it comes from the clock's initial
  // value settling, the inputs are not yet driven, and the design's reset
  // synchronizer may not have seen rst_n low at it.
  always @(posedge clk) begin
    if (rst_n) rst_edges <= 2'd0;
    else if (rst_edges != RstSettle && $time > 0) rst_edges <= rst_edges + 2'd1;
  end

  logic aw_hs, w_hs, b_hs, ar_hs, r_hs;
  assign aw_hs = awvalid && awready;
  assign w_hs  = wvalid && wready;
  assign b_hs  = bvalid && bready;
  assign ar_hs = arvalid && arready;
  assign r_hs  = rvalid && rready;

  // Outstanding read IDs with their length and beat count.
  logic [NumIds-1:0] rd_out;
  logic [       7:0] rd_len [NumIds];
  logic [       7:0] rd_cnt [NumIds];
  // Outstanding write IDs; wr_wdone marks bursts whose last W beat was seen.
  logic [NumIds-1:0] wr_out;
  logic [NumIds-1:0] wr_wdone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out <= '0;
      for (int i = 0; i < NumIds; i++) begin
        rd_cnt[i] <= '0;
        rd_len[i] <= '0;
      end
    end else begin
      if (r_hs) begin
        rd_cnt[rid] <= rd_cnt[rid] + 8'd1;
        if (rlast) begin
          rd_out[rid] <= 1'b0;
          rd_cnt[rid] <= '0;
        end
      end
      if (ar_hs) begin
        rd_out[arid] <= 1'b1;
        rd_len[arid] <= arlen;
        rd_cnt[arid] <= '0;
      end
    end
  end

  // AW queue {id, len} and queue of completed W bursts (beats - 1), matched
  // in order: the n-th W burst belongs to the n-th AW.
  logic [ID_W+7:0] awq   [QDepth];
  logic [     7:0] wq    [QDepth];
  logic [ QPtrW-1:0] awq_cnt;
  logic [ QPtrW-1:0] wq_cnt;
  logic [     8:0] w_beats;
  logic            match;
  logic [ID_W-1:0] match_id;
  logic            match_len_err;
  logic            awq_ovf;
  logic            wq_ovf;

  assign match    = (awq_cnt != 0) && (wq_cnt != 0);
  assign match_id = awq[0][ID_W+7:8];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awq_cnt       <= '0;
      wq_cnt        <= '0;
      w_beats       <= '0;
      wr_out        <= '0;
      wr_wdone      <= '0;
      match_len_err <= 1'b0;
      awq_ovf       <= 1'b0;
      wq_ovf        <= 1'b0;
    end else begin
      automatic int na = int'(awq_cnt);
      automatic int nw = int'(wq_cnt);
      match_len_err <= 1'b0;
      if (match) begin
        match_len_err <= (awq[0][7:0] != wq[0]);
        wr_wdone[match_id] <= 1'b1;
        for (int i = 0; i < QDepth - 1; i++) begin
          awq[i] <= awq[i+1];
          wq[i]  <= wq[i+1];
        end
        na = na - 1;
        nw = nw - 1;
      end
      // A B and an AW of the same ID in one cycle: the AW opens a new burst,
      // so the B update comes first.
      if (b_hs) begin
        wr_out[bid]   <= 1'b0;
        wr_wdone[bid] <= 1'b0;
      end
      if (aw_hs) begin
        if (na < QDepth) awq[na] <= {awid, awlen};
        else awq_ovf <= 1'b1;
        na = na + 1;
        wr_out[awid]   <= 1'b1;
        wr_wdone[awid] <= 1'b0;
      end
      if (w_hs) begin
        if (wlast) begin
          if (nw < QDepth) wq[nw] <= w_beats[7:0];
          else wq_ovf <= 1'b1;
          nw = nw + 1;
          w_beats <= '0;
        end else begin
          w_beats <= w_beats + 9'd1;
        end
      end
      awq_cnt <= QPtrW'(na);
      wq_cnt  <= QPtrW'(nw);
    end
  end

  // ---------------------------------------------------------------- handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!active) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("AW: AWVALID dropped or payload changed before AWREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!active) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("W: WVALID dropped or payload changed before WREADY");
  a_b_stable :
  assert property (@(posedge clk) disable iff (!active) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("B: BVALID dropped or payload changed before BREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!active) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("AR: ARVALID dropped or payload changed before ARREADY");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!active) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("R: RVALID dropped or payload changed before RREADY");
  a_valid_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {awvalid, wvalid, bready, arvalid, rready}
  ))
  else $error("AXI4: a VALID or READY output is unknown");

  a_reset_valid_low :
  assert property (@(posedge clk) reset_seen && !rst_n && rst_edges == RstSettle |->
    !awvalid && !wvalid && !arvalid)
  else $error("AXI4: a manager VALID is high during reset");

  // ---------------------------------------------------------------- bursts
  a_aw_size :
  assert property (@(posedge clk) disable iff (!active) awvalid |-> awsize == FullSize)
  else $error("AW: AWSIZE %0d is not the full data width", awsize);
  a_ar_size :
  assert property (@(posedge clk) disable iff (!active) arvalid |-> arsize == FullSize)
  else $error("AR: ARSIZE %0d is not the full data width", arsize);
  a_aw_incr :
  assert property (@(posedge clk) disable iff (!active) awvalid |-> awburst == `NH_BURST_INCR)
  else $error("AW: AWBURST is not INCR");
  a_ar_incr :
  assert property (@(posedge clk) disable iff (!active) arvalid |-> arburst == `NH_BURST_INCR)
  else $error("AR: ARBURST is not INCR");
  a_aw_attr :
  assert property (@(posedge clk) disable iff (!active)
    awvalid |-> !awlock && awcache == CacheValue && awprot == 3'b000 && awqos == 4'b0000)
  else $error("AW: AWLOCK, AWCACHE, AWPROT or AWQOS differs from the specified values");
  a_ar_attr :
  assert property (@(posedge clk) disable iff (!active)
    arvalid |-> !arlock && arcache == CacheValue && arprot == 3'b000 && arqos == 4'b0000)
  else $error("AR: ARLOCK, ARCACHE, ARPROT or ARQOS differs from the specified values");
  a_aw_align :
  assert property (@(posedge clk) disable iff (!active) awvalid |-> awaddr[AlignW-1:0] == '0)
  else $error("AW: AWADDR 0x%0h is not beat aligned", awaddr);
  a_ar_align :
  assert property (@(posedge clk) disable iff (!active) arvalid |-> araddr[AlignW-1:0] == '0)
  else $error("AR: ARADDR 0x%0h is not beat aligned", araddr);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!active)
    awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BeatBytes <= 4096)
  else $error("AW: burst at 0x%0h, AWLEN %0d crosses 4 KiB", awaddr, awlen);
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!active)
    arvalid |-> 32'(araddr[11:0]) + (32'(arlen) + 1) * BeatBytes <= 4096)
  else $error("AR: burst at 0x%0h, ARLEN %0d crosses 4 KiB", araddr, arlen);
  a_w_len :
  assert property (@(posedge clk) disable iff (!active) !match_len_err)
  else $error("W: burst beat count or WLAST position differs from its AWLEN");
  a_w_runaway :
  assert property (@(posedge clk) disable iff (!active) w_hs && !wlast |-> w_beats < 9'd255)
  else $error("W: more than 256 beats without WLAST");
  a_q_ovf :
  assert property (@(posedge clk) disable iff (!active) !awq_ovf && !wq_ovf)
  else $error("AXI4: more AW or W bursts pending than the configuration allows");

  // ---------------------------------------------------------------- IDs
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!active)
    ar_hs |-> !rd_out[arid] || (r_hs && rlast && rid == arid))
  else $error("AR: ARID %0d reused while outstanding", arid);
  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!active)
    aw_hs |-> !wr_out[awid] || (b_hs && bid == awid))
  else $error("AW: AWID %0d reused while outstanding", awid);
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!active) arvalid |-> int'(arid) <= RD_BURSTS)
  else $error("AR: ARID %0d outside the read ID pool", arid);
  a_aw_id_range :
  assert property (@(posedge clk) disable iff (!active) awvalid |-> int'(awid) <= WR_BURSTS)
  else $error("AW: AWID %0d outside the write ID pool", awid);
  a_rd_inflight :
  assert property (@(posedge clk) disable iff (!active) $countones(rd_out) <= RD_BURSTS + 1)
  else $error("AR: more read bursts in flight than the configuration allows");
  a_wr_inflight :
  assert property (@(posedge clk) disable iff (!active) $countones(wr_out) <= WR_BURSTS + 1)
  else $error("AW: more write bursts in flight than the configuration allows");
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!active) r_hs |-> rd_out[rid])
  else $error("R: beat for RID %0d that has no outstanding burst", rid);
  a_r_last :
  assert property (@(posedge clk) disable iff (!active)
    r_hs && rd_out[rid] |-> rlast == (rd_cnt[rid] == rd_len[rid]))
  else $error("R: RLAST not on the last beat of RID %0d", rid);
  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!active) b_hs |-> wr_out[bid])
  else $error("B: response for BID %0d that has no outstanding burst", bid);
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!active)
    b_hs |-> wr_wdone[bid] || (match && match_id == bid))
  else $error("B: response for BID %0d before the burst's last W beat", bid);

  // ---------------------------------------------------------------- cover
  c_rd_interleave :
  cover property (@(posedge clk) disable iff (!active) r_hs && !rlast ##1 r_hs && $changed(rid));
  c_aw_wait :
  cover property (@(posedge clk) disable iff (!active) awvalid && !awready);
  c_w_wait :
  cover property (@(posedge clk) disable iff (!active) wvalid && !wready);
  c_ar_wait :
  cover property (@(posedge clk) disable iff (!active) arvalid && !arready);
  c_err_resp :
  cover property (@(posedge clk) disable iff (!active) r_hs && rresp[1]);
  c_b_err_resp :
  cover property (@(posedge clk) disable iff (!active) b_hs && bresp[1]);
  c_w_zero_strobe :
  cover property (@(posedge clk) disable iff (!active) w_hs && wstrb == '0);
  c_ar_4k_end :
  cover property (@(posedge clk) disable iff (!active)
    ar_hs && 32'(araddr[11:0]) + (32'(arlen) + 1) * BeatBytes == 4096);
  c_rd_pool_full :
  cover property (@(posedge clk) disable iff (!active) $countones(rd_out) >= RD_BURSTS);
  c_wr_pool_full :
  cover property (@(posedge clk) disable iff (!active) $countones(wr_out) >= WR_BURSTS);
  // No cover of a W beat ahead of its AW: the manager presents a burst's
  // first W beat only after its AW handshake. No cover of a 256-beat read:
  // a burst never crosses 4 KiB, so at most 4096 / BeatBytes beats (128 in
  // the macrocell) and MAX_BURST_BEATS (16 in the smallcell).
endmodule
