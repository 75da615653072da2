// nh_rd_tag_dl_chk: concurrent assertions for nh_rd_tag_dl (bound in
// nh_common_binds.sv). One taken read at a time, grants only for a read in
// flight, the in-flight flag held until the grant, a response due exactly
// DL cycles after each grant.
module nh_rd_tag_dl_chk #(
    parameter integer DL = 5
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic take,
    input logic grant,
    input logic infl,
    input logic due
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

  // A read is taken only while none waits, or in the cycle of its grant
  a_take_single :
  assert property (take |-> !infl || grant);
  // A grant only for a read in flight
  a_grant_infl :
  assert property (grant |-> infl);
  // The taken read waits until its grant (or an abort)
  a_infl_hold :
  assert property (infl && !grant && !abort_req |=> infl);
  // Each grant makes the response due DL cycles later, and nothing else does
  // (a reference line of the grants, cleared by reset only)
  logic [DL-1:0] grant_q;

  always @(posedge clk) begin
    if (rst) begin
      grant_q <= '0;
    end else begin
      grant_q <= {grant_q[DL-2:0], grant && infl};
    end
  end

  a_due :
  assert property (due == grant_q[DL-1]);

endmodule
