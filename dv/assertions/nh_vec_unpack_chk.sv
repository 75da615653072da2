// nh_vec_unpack_chk: concurrent assertions for nh_vec_unpack (bound in
// nh_vec_src_binds.sv). Output register held under back-pressure, element
// enables a non-empty prefix, a beat taken only into a free buffer or one
// that gives its last vector in that cycle, configuration only while empty.
module nh_vec_unpack_chk #(
    parameter integer VEC_LANES = 32,
    parameter integer DW = 1024
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic cfg_load,
    input logic in_valid,
    input logic in_ready,
    input logic hold,
    input logic cut,
    input logic cut_end,
    input logic out_valid,
    input logic out_ready,
    input logic [DW-1:0] out_data,
    input logic [VEC_LANES-1:0] out_en,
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
      out_en
  ) && $stable(
      out_last
  ));
  a_en_prefix :
  assert property (out_valid |-> out_en[0] && ((out_en & (out_en + 1'b1)) == '0));
  a_take_free :
  assert property (in_valid && in_ready |-> !hold || (cut && cut_end));
  a_cfg_empty :
  assert property (cfg_load |-> !hold);

endmodule
