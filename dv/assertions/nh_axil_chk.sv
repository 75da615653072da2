// nh_axil_chk: protocol checker for the AXI4-Lite subordinate port s_axil_* of
// nh_npu_top, sampled on clk_reg. From the first reset on and while rst_reg_n is
// high it checks VALID held and payload stable until READY on all five channels
// (the manager side checks the testbench, the B and R side the design), one access
// at a time (AW and W in either order then one B, or AR then one R; nothing new is
// accepted while an access is open, and never a read and a write started in one
// cycle), B only after both AW and W, R only after AR, and responses OKAY or
// SLVERR. While rst_reg_n is low: BVALID and RVALID low from the third clk_reg
// edge of the reset on (two reset synchronizer stages, then the port registers'
// reset). SERIAL = 0 leaves out the one-access-at-a-time and response-order
// rules, for a port behind register slices that buffer a second access; they
// are then checked at nh_axil_slave.
`include "nh_defs.vh"
module nh_axil_chk #(
    parameter integer ADDR_W = 12,
    parameter integer SERIAL = 1
) (
    input logic              clk,
    input logic              rst_n,
    // Write address
    input logic [ADDR_W-1:0] awaddr,
    input logic [       2:0] awprot,
    input logic              awvalid,
    input logic              awready,
    // Write data
    input logic [      31:0] wdata,
    input logic [       3:0] wstrb,
    input logic              wvalid,
    input logic              wready,
    // Write response
    input logic [       1:0] bresp,
    input logic              bvalid,
    input logic              bready,
    // Read address
    input logic [ADDR_W-1:0] araddr,
    input logic [       2:0] arprot,
    input logic              arvalid,
    input logic              arready,
    // Read data
    input logic [      31:0] rdata,
    input logic [       1:0] rresp,
    input logic              rvalid,
    input logic              rready
);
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
  // The one-access and response-order rules apply only to a serial port.
  localparam logic serial = (SERIAL != 0);

  // clk_reg edges seen with rst_n low, saturating, from zero at the start of
  // simulation (see nh_axi4_chk).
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

  // Open access: address or data of a write accepted and its B not yet
  // accepted; a read accepted and its R not yet accepted.
  logic aw_open, w_open, rd_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
      w_open  <= 1'b0;
      rd_open <= 1'b0;
    end else begin
      if (aw_hs) aw_open <= 1'b1;
      if (w_hs) w_open <= 1'b1;
      if (b_hs) begin
        aw_open <= 1'b0;
        w_open  <= 1'b0;
      end
      if (ar_hs) rd_open <= 1'b1;
      if (r_hs) rd_open <= 1'b0;
    end
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!active) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awprot}
  ))
  else $error("AXI4-Lite AW: AWVALID dropped or payload changed before AWREADY");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!active) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ))
  else $error("AXI4-Lite W: WVALID dropped or payload changed before WREADY");
  a_b_stable :
  assert property (@(posedge clk) disable iff (!active) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("AXI4-Lite B: BVALID dropped or BRESP changed before BREADY");
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!active) arvalid && !arready |=> arvalid && $stable(
      {araddr, arprot}
  ))
  else $error("AXI4-Lite AR: ARVALID dropped or payload changed before ARREADY");
  a_r_stable :
  assert property (@(posedge clk) disable iff (!active) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ))
  else $error("AXI4-Lite R: RVALID dropped or payload changed before RREADY");
  a_known :
  assert property (@(posedge clk) disable iff (!active) !$isunknown(
      {awready, wready, bvalid, arready, rvalid}
  ))
  else $error("AXI4-Lite: a READY or VALID output is unknown");

  a_one_aw :
  assert property (@(posedge clk) disable iff (!active || !serial) aw_hs |-> !aw_open && !rd_open)
  else $error("AXI4-Lite: AW accepted while another access is open");
  a_one_w :
  assert property (@(posedge clk) disable iff (!active || !serial) w_hs |-> !w_open && !rd_open)
  else $error("AXI4-Lite: W accepted while another access is open");
  a_one_ar :
  assert property (@(posedge clk) disable iff (!active || !serial)
    ar_hs |-> !rd_open && !aw_open && !w_open)
  else $error("AXI4-Lite: AR accepted while another access is open");
  a_one_kind :
  assert property (@(posedge clk) disable iff (!active || !serial) !(ar_hs && (aw_hs || w_hs)))
  else $error("AXI4-Lite: a read and a write accepted in the same cycle");
  a_reset_valid_low :
  assert property (@(posedge clk) reset_seen && !rst_n && rst_edges == RstSettle |->
    !bvalid && !rvalid)
  else $error("AXI4-Lite: BVALID or RVALID is high during reset");
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!active || !serial) bvalid |-> aw_open && w_open)
  else $error("AXI4-Lite: BVALID before both AW and W were accepted");
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!active || !serial) rvalid |-> rd_open)
  else $error("AXI4-Lite: RVALID without an accepted AR");
  a_bresp_code :
  assert property (@(posedge clk) disable iff (!active)
    bvalid |-> bresp == `NH_RESP_OKAY || bresp == `NH_RESP_SLVERR)
  else $error("AXI4-Lite: BRESP other than OKAY or SLVERR");
  a_rresp_code :
  assert property (@(posedge clk) disable iff (!active)
    rvalid |-> rresp == `NH_RESP_OKAY || rresp == `NH_RESP_SLVERR)
  else $error("AXI4-Lite: RRESP other than OKAY or SLVERR");

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!active) w_hs && !aw_open && !aw_hs);
  c_slverr :
  cover property (@(posedge clk) disable iff (!active) r_hs && rresp == `NH_RESP_SLVERR);
  c_r_wait :
  cover property (@(posedge clk) disable iff (!active) rvalid && !rready);
  c_b_wait :
  cover property (@(posedge clk) disable iff (!active) bvalid && !bready);
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!active) aw_hs && !w_open && !w_hs);
  c_aw_w_together :
  cover property (@(posedge clk) disable iff (!active) aw_hs && w_hs);
  c_rd_wr_contend :
  cover property (@(posedge clk) disable iff (!active)
    arvalid && awvalid && !rd_open && !aw_open && !w_open);
  c_b_slverr :
  cover property (@(posedge clk) disable iff (!active) b_hs && bresp == `NH_RESP_SLVERR);
endmodule
