// nh_vec_rowp_chk: concurrent assertions for the row passes of SOFTMAX and
// LAYERNORM in nh_vec_eng (bound in nh_vec_rowp_binds.sv). The pipeline's
// row-pass results are always taken by the reduction unit and never meet
// an A vector there; they come only for a row operation; a row result of
// a row operation is the one its pass waits for (the pass 1 result while
// pass 2 waits, the pass 2 result while pass 3 waits); row requests come
// only for a row operation.
module nh_vec_rowp_chk (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic k_row,
    input logic run,
    input logic pois,
    input logic [1:0] rp_pass,
    input logic pr_valid,
    input logic red_in_ready,
    input logic red_take,
    input logic red_out_valid,
    input logic red_out_tag,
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
      pr_valid |-> red_in_ready);

  a_pr_alone :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      !(pr_valid && red_take));

  a_pr_row :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      pr_valid |-> k_row && run);

  a_rr_tag :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req)
      k_row && run && !pois && red_out_valid |->
      red_out_tag == (rp_pass == 2'd2) && rp_pass != 2'd0);

  a_row_req :
  assert property (@(posedge clk) disable iff (!rst_seen || rst || abort_req) $rose(
      row_valid
  ) |-> k_row);

endmodule
