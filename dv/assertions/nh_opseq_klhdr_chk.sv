// nh_opseq_klhdr_chk: concurrent assertions of the operand sequencer's
// keep-list header read, bound to nh_opseq_intake: the read holds OPA lane
// 0 with a stable address until granted (outside abort) and only while the
// A side requests nothing on that lane; its response is a lane-0 response and never
// reaches the A side; no tile starts before the header check is done.
// Cover points: a header read, a command without output rows.
`include "nh_defs.vh"

module nh_opseq_klhdr_chk #(
    parameter integer OPA_LANES = 4,
    parameter integer WA_W      = 16
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 abort_req,
    input logic                 kl_rd_valid,
    input logic                 kl_rd_ready,
    input logic [     WA_W-1:0] kl_rd_addr,
    input logic                 a_side_req0,
    input logic                 kl_rsp_mine,
    input logic                 rsp_valid0,
    input logic                 a_side_rsp0,
    input logic                 tile_go,
    input logic                 kl_done,
    input logic                 kl_zero
);

  logic reset_seen;
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen = 1'b0;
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
  default disable iff (rst || !reset_seen); a_rd_held :
  assert property ((kl_rd_valid && !kl_rd_ready && !abort_req) |=> ((kl_rd_valid && $stable(
      kl_rd_addr
  )) || abort_req));
  a_lane0_free :
  assert property (kl_rd_valid |-> !a_side_req0);
  a_rsp_lane0 :
  assert property (kl_rsp_mine |-> (rsp_valid0 && !a_side_rsp0));
  a_tile_after_header :
  assert property (tile_go |-> kl_done);

  c_header_read :
  cover property (kl_rd_valid && kl_rd_ready);
  c_zero_rows :
  cover property (tile_go && kl_zero);

endmodule
