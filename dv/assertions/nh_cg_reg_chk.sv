// nh_cg_reg_chk: concurrent assertions for nh_cg_reg, attached with bind.
// Checks the load and hold behavior that both views of the cell must show
// (the formal proof dv/formal/nh_cg_reg.sby shows the two views equal):
// at a rising edge of clk with en high q takes d, at every other edge q
// holds. The cell has no reset; a word q held before its first load is
// unknown but still held, so the checks run from the first clock edge.
module nh_cg_reg_chk #(
    parameter int W = 1
) (
    input logic         clk,
    input logic         en,
    input logic [W-1:0] d,
    input logic [W-1:0] q
);

  // The first edge has no earlier sample for $past.
  logic started_reg;

  initial begin
    started_reg = 1'b0;
  end

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  // An edge with en high loads d.
  a_load :
  assert property (@(posedge clk) disable iff (!started_reg) en |=> q == $past(d));
  // An edge with en low keeps q.
  a_hold :
  assert property (@(posedge clk) disable iff (!started_reg) !en |=> q == $past(q));

endmodule
