// nh_pe_bf16_chk: concurrent assertions for the BF16 datapath of a PE pair
// (bound in nh_compute_binds.sv). The two PEs' high beats never fall in one
// cycle (the shared product former takes one per cycle), the adder's
// pipeline carries one operation per product-register entry (its result
// ADD_LAT cycles later: one stage register), the partial sums are cleared
// for one PE at a time, and a PE's clear never meets an adder result for
// the same PE (each PE has one write per cycle).
module nh_pe_bf16_chk #(
    parameter integer ADD_LAT = 1
) (
    input logic       clk,
    input logic       rst,
    input logic [1:0] bf_valid,
    input logic       sum_valid,
    input logic       f_valid,
    input logic [1:0] clr_we,
    input logic [1:0] add_we
);

  logic [3:0] settle_reg = 4'd0;
  always_ff @(posedge clk) begin
    if (rst) begin
      settle_reg <= 4'd1;
    end else if (settle_reg != 4'd0 && settle_reg != 4'd15) begin
      settle_reg <= settle_reg + 4'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || (settle_reg != 4'd15)); a_hi_beats_apart :
  assert property ($onehot0(bf_valid));
  a_adder_follows_product :
  assert property (sum_valid == $past(f_valid, ADD_LAT));
  a_clr_one_pe :
  assert property ($onehot0(clr_we));
  a_clr_apart_from_result :
  assert property ((clr_we & add_we) == 2'b00);

endmodule
