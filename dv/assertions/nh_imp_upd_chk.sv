// nh_imp_upd_chk: concurrent assertions for nh_imp_upd (bound in
// nh_select_binds.sv). Stream inputs hold valid and payload until accepted;
// no beat is picked while the engine holds the RAM; a beat leaves P0 only
// when no beat of P1, A1 or A2 updates one of its entries; the RAM write
// follows the stages without a gap; the pipeline is empty when idle.
module nh_imp_upd_chk #(
    parameter integer TI_W = 7,
    parameter integer HI_W = 2
) (
    input logic clk,
    input logic rst,
    input logic tok_valid,
    input logic tok_ready,
    input logic [TI_W-1:0] tok_pair,
    input logic [1:0] tok_mask,
    input logic [63:0] tok_data,
    input logic head_valid,
    input logic head_ready,
    input logic [HI_W-1:0] head_index,
    input logic [31:0] head_data,
    input logic hold,
    input logic pick,
    input logic p0_go,
    input logic hz_p1,
    input logic hz_a1,
    input logic hz_a2,
    input logic p1_valid,
    input logic [2:0] a_valid,
    input logic w_valid,
    input logic idle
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
  default disable iff (rst || !rst_seen);

  // Stream protocol (valid/ready of the unit interfaces)
  a_tok_stable :
  assert property (tok_valid && !tok_ready |=> tok_valid && $stable(
      {tok_pair, tok_mask, tok_data}
  ));
  a_tok_mask :
  assert property (tok_valid |-> tok_mask != 2'b00);
  a_head_stable :
  assert property (head_valid && !head_ready |=> head_valid && $stable({head_index, head_data}));

  // Ownership, hazard hold, stage sequence
  a_hold_no_pick :
  assert property (hold |-> !pick);
  a_go_no_hazard :
  assert property (p0_go |-> !(hz_p1 || hz_a1 || hz_a2));
  a_stages :
  assert property (p1_valid |=> a_valid[0] ##1 a_valid[1] ##1 a_valid[2] ##1 w_valid);
  a_idle_empty :
  assert property (idle |-> !p1_valid && (a_valid == 3'b000) && !w_valid);

  c_hazard_hold :
  cover property (hz_a1 || hz_a2);

endmodule
