// nh_vec_src_chk: concurrent assertions for nh_vec_src (bound in
// nh_vec_src_binds.sv). Read take and grant rules per lane, response timing,
// response FIFO bounds against the read credits, output register stability
// under back-pressure, start only when idle.
module nh_vec_src_chk #(
    parameter integer L = 4,
    parameter integer CNT_W = 4,
    parameter integer DEPTH = 8,
    parameter integer DW = 64
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic start,
    input logic idle,
    input logic [L-1:0] srd_valid,
    input logic [L-1:0] srd_take,
    input logic [L-1:0] srd_grant,
    input logic [L-1:0] infl,
    input logic [L-1:0] vec_rsp_valid,
    input logic [L-1:0] due,
    input logic [L-1:0] push,
    input logic [L*CNT_W-1:0] fcnt,
    input logic [L*CNT_W-1:0] cnt,
    input logic out_valid,
    input logic out_ready,
    input logic [DW-1:0] out_data,
    input logic [L-1:0] out_lanes,
    input logic out_last
);

  // State is meaningful only once a reset has been applied: the design starts
  // from an unknown state and its synchronized reset may be low in the first
  // cycles. A reset counts once held for three cycles.
  logic rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // A lane takes a read only when offered, and holds one at a time
  a_take_valid :
  assert property ((srd_take & ~srd_valid) == '0);
  a_take_single :
  assert property ((srd_take & infl & ~srd_grant) == '0);
  a_grant_infl :
  assert property ((srd_grant & ~infl) == '0);

  // The scratchpad answers every granted read in the cycle its tag is due
  a_rsp_due :
  assert property ((due & ~vec_rsp_valid) == '0);

  // A response always finds FIFO space: entries never exceed the reads taken
  // and not popped, which never exceed DEPTH
  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_lane
      a_fifo_credit :
      assert property (fcnt[j*CNT_W+:CNT_W] <= cnt[j*CNT_W+:CNT_W]);
      a_credit_max :
      assert property (cnt[j*CNT_W+:CNT_W] <= DEPTH[CNT_W-1:0]);
      a_push_space :
      assert property (push[j] |-> fcnt[j*CNT_W+:CNT_W] < DEPTH[CNT_W-1:0]);
    end
  endgenerate

  // The output register holds its beat until taken; lane 0 is in every beat
  a_out_hold :
  assert property (out_valid && !out_ready && !abort_req |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_lanes
  ) && $stable(
      out_last
  ));
  a_out_lane0 :
  assert property (out_valid |-> out_lanes[0]);

  // The owner starts a walk only when the reader is idle
  a_start_idle :
  assert property (start |-> idle);

endmodule
