// nh_vec_drain_chk: concurrent assertions for the drain path's MATMUL mode
// logic: nh_vec_acc (ACC_C partial reads) and nh_vec_imph (head sums and
// the head stream), bound in nh_vec_drain_binds.sv.
// nh_vec_acc: a read is taken only when offered and one at a time per lane,
// granted only when taken, every due response arrives, the FIFO is popped
// only when its head is complete, a tile's reads start only under the
// ordering condition. nh_vec_imph: the head beat is held until accepted, a
// move of the sums never meets a busy send buffer, vectors are spaced by the
// adder's chain, a beat only for a kept column.
module nh_vec_acc_chk #(
    parameter integer L = 4
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic [L-1:0] ard_valid,
    input logic [L-1:0] ard_take,
    input logic [L-1:0] ard_grant,
    input logic [L-1:0] infl,
    input logic [L-1:0] rsp_due,
    input logic [L-1:0] vec_rsp_valid,
    input logic pop,
    input logic head_valid,
    input logic start,
    input logic order_ok,
    input logic started
);

  logic rst_seen;
  initial rst_seen = 1'b0;
  logic [1:0] rst_seen_hist;

  initial begin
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

  genvar j;
  for (j = 0; j < L; j++) begin : g_lane
    a_take_offered :
    assert property (ard_take[j] |-> ard_valid[j] && (!infl[j] || ard_grant[j]));
    a_grant_taken :
    assert property (ard_grant[j] |-> infl[j]);
    a_rsp_arrives :
    assert property (rsp_due[j] |-> vec_rsp_valid[j]);
  end

  a_pop_head :
  assert property (pop |-> head_valid);
  a_start_order :
  assert property (start |-> order_ok && !started);
  a_abort_no_read :
  assert property (abort_req |-> ard_take == '0);

endmodule

module nh_vec_imph_chk #(
    parameter integer ARRAY_COLS = 16,
    parameter integer HI_W       = 4,
    parameter integer RPV        = 2
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic imp_head_valid,
    input logic imp_head_ready,
    input logic [HI_W-1:0] imp_head_index,
    input logic [31:0] imp_head_data,
    input logic move,
    input logic snd_empty,
    input logic in_valid,
    input logic send,
    input logic [ARRAY_COLS-1:0] snd
);

  logic rst_seen;
  initial rst_seen = 1'b0;
  logic [1:0] rst_seen_hist;

  initial begin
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
  default disable iff (rst || !rst_seen); a_head_stable :
  assert property (imp_head_valid && !imp_head_ready && !abort_req |=> imp_head_valid && $stable(
      imp_head_index
  ) && $stable(
      imp_head_data
  ));
  // A move of the sums finds the send buffer and the output register empty
  a_move_free :
  assert property (move |-> snd_empty);
  // A beat is only formed for a column still to send
  a_send_pending :
  assert property (send |-> snd != '0);
  // Head-sum vectors are 4 * RPV cycles apart
  a_spacing :
  assert property (in_valid |=> !in_valid [* (4 * RPV - 1)]);

endmodule
