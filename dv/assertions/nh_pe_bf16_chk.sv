// nh_pe_bf16_chk: concurrent assertions for the BF16 datapath of a PE pair
// (bound in nh_compute_binds.sv). The two PEs' high beats never fall in one
// cycle (the shared product former takes one per cycle), the adder's
// pipeline carries one operation per product-register entry, and the odd
// partial sum is cleared for one PE at a time.
module nh_pe_bf16_chk (
    input logic       clk,
    input logic       rst,
    input logic [1:0] bf_valid,
    input logic       sum_valid,
    input logic       f_valid,
    input logic [1:0] fp_oclr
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
  assert property (sum_valid == $past(f_valid, 3));
  a_oclr_one_pe :
  assert property ($onehot0(fp_oclr));

endmodule
