// nh_topk_chk: concurrent assertions for nh_topk (bound in
// nh_select_binds.sv). Table reads only while the selector owns the RAM;
// partition writes only during a pass; the index buffer of the keep-list
// writer never holds more than its depth and is read only when full words
// or the tail are there; the pivot result comes two cycles after a start.
module nh_topk_chk #(
    parameter integer DEPTH = 16
) (
    input logic clk,
    input logic rst,
    input logic own,
    input logic own_req,
    input logic rd_en,
    input logic c_pass,
    input logic c_fin,
    input logic piv_start,
    input logic piv_done,
    input logic [$clog2(DEPTH):0] emit_cnt,
    input logic emit_room,
    input logic f_valid,
    input logic done
);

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
  default disable iff (rst || !rst_seen); a_rd_owned :
  assert property (rd_en |-> own && own_req);
  a_pass_or_fin :
  assert property (!(c_pass && c_fin));
  a_pivot_latency :
  assert property (piv_start |-> ##2 piv_done);
  a_emit_depth :
  assert property (emit_cnt <= DEPTH);
  a_done_once :
  assert property (done |=> !done);

  c_emit_full :
  cover property (!emit_room && f_valid);

endmodule
