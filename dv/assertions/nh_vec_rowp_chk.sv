// nh_vec_rowp_chk: concurrent assertions for the row passes of SOFTMAX and
// LAYERNORM in nh_vec_eng (bound in nh_vec_rowp_binds.sv). The pipeline's
// row-pass results are always taken by the reduction unit (in their set)
// and never meet an operand vector there; they come only for a row
// operation or ATT_P1 (nh_vec_att's chunks); stream 1 admits a vector
// only while its row's scalar set is free and stream 2 only with its row's
// scalars ready, and never both in one cycle; row requests come only for a
// row operation.
module nh_vec_rowp_chk (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic k_row,
    input logic k_att_p1,
    input logic run,
    input logic pr_valid,
    input logic red_set,
    input logic [1:0] red_in_ready,
    input logic red_take,
    input logic take1,
    input logic take2,
    input logic cr_ln_take,
    input logic rp_go,
    input logic rp_go1,
    input logic row_valid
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

  a_pr_taken :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      pr_valid |-> red_in_ready[red_set]);

  a_pr_alone :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      !(pr_valid && red_take));

  a_pr_row :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      pr_valid |-> (k_row && run) || k_att_p1);

  a_s1_go :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      k_row && (take1 || cr_ln_take) |-> rp_go1);

  a_s2_go :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      k_row && take2 |-> rp_go);

  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req) !(take1 && take2));

  a_row_req :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req) $rose(
      row_valid
  ) |-> k_row);

endmodule
