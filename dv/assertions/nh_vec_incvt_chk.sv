// nh_vec_incvt_chk: concurrent assertions for nh_vec_incvt (bound in
// nh_vec_src_binds.sv). Output register held under back-pressure; a vector
// is taken only when the first register is free or moves on in that cycle.
module nh_vec_incvt_chk #(
    parameter integer DW = 1024
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic in_valid,
    input logic in_ready,
    input logic v1,
    input logic out_valid,
    input logic out_ready,
    input logic [DW-1:0] out_data,
    input logic out_last
);

  // State is meaningful only once a reset has been applied (held for three
  // cycles, as the other checkers of the vector unit require).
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
  default disable iff (rst || !rst_seen); a_out_hold :
  assert property (out_valid && !out_ready && !abort_req |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ));
  a_take_free :
  assert property (in_valid && in_ready |-> !v1 || !out_valid || out_ready);

endmodule
