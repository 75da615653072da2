// nh_vec_red_chk: concurrent assertions for nh_vec_red (bound in
// nh_vec_red_binds.sv). Input and output handshakes held under
// back-pressure; rows open with in_first and in_ready low only between
// rows; a row starts only in a free set, partials are written only into an
// accumulating set and the combination writes only its own set, never from
// two sources at once; one SUM and one MAX combination in their steps at a
// time, one result per cycle, in room of the output buffer; no more results
// than rows and at most two rows in combination; idle and abort.
module nh_vec_red_chk #(
    parameter integer LANES = 32,
    parameter integer TAG_W = 8,
    parameter integer PUSH_SUM = 31,
    parameter integer PUSH_MAX = 5,
    parameter integer SUM_LAST_ISSUE = 27
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic idle,
    input logic in_valid,
    input logic in_ready,
    input logic in_op,
    input logic in_first,
    input logic in_last,
    input logic [LANES-1:0] in_en,
    input logic [LANES*32-1:0] in_data,
    input logic [TAG_W-1:0] in_tag,
    input logic out_valid,
    input logic out_ready,
    input logic [31:0] out_value,
    input logic [TAG_W-1:0] out_tag,
    input logic take,
    input logic row_open,
    input logic acc_set,
    input logic [3:0] set_st,
    input logic wr_v,
    input logic wr_set,
    input logic hold_a,
    input logic hold_a_set,
    input logic hold_b,
    input logic hold_b_set,
    input logic max_wr,
    input logic rs_max,
    input logic start,
    input logic [PUSH_SUM:0] sum_tok,
    input logic [PUSH_MAX:0] max_tok,
    input logic push_sum,
    input logic push_max,
    input logic pop,
    input logic sp_valid,
    input logic [1:0] resv
);

  localparam logic [1:0] SET_FREE = 2'd0;
  localparam logic [1:0] SET_ACC = 2'd1;
  localparam logic [1:0] SET_COMB = 2'd3;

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

  // Rows whose last vector was taken and whose result was not yet taken from
  // the output; rows started in the combination and not yet pushed.
  logic [3:0] rows_held;
  logic [2:0] comb_held;
  wire push = push_sum || push_max;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      rows_held <= 4'd0;
      comb_held <= 3'd0;
    end else begin
      rows_held <= rows_held + {3'd0, take && in_last} - {3'd0, pop};
      comb_held <= comb_held + {2'd0, start} - {2'd0, push};
    end
  end

  function automatic logic [1:0] st_of(input logic [3:0] st, input logic s);
    return s ? st[3:2] : st[1:0];
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Handshakes
  a_in_hold :
  assert property (in_valid && !in_ready && !abort_req |=> abort_req || (in_valid && $stable(
      {in_op, in_first, in_last, in_en, in_data, in_tag}
  )));
  a_out_hold :
  assert property (out_valid && !out_ready && !abort_req |=> out_valid && $stable(
      {out_value, out_tag}
  ));

  // Rows: in_first exactly when no row is open; a row is never held up
  a_first_row :
  assert property (take |-> in_first == !row_open);
  a_ready_in_row :
  assert property (row_open |-> in_ready);

  // Sets
  a_first_free :
  assert property (take && in_first |-> st_of(set_st, acc_set) == SET_FREE);
  a_wr_acc :
  assert property (wr_v |-> st_of(set_st, wr_set) == SET_ACC);
  a_hold_a_comb :
  assert property (hold_a |-> st_of(set_st, hold_a_set) == SET_COMB);
  a_hold_b_comb :
  assert property (hold_b |-> st_of(set_st, hold_b_set) == SET_COMB);
  a_max_comb :
  assert property (max_wr |-> st_of(set_st, rs_max) == SET_COMB);
  a_cw_one_source :
  assert property (!((hold_a || hold_b) && max_wr));

  // Combination schedule and results
  a_sum_one :
  assert property ($onehot0(sum_tok[SUM_LAST_ISSUE:0]));
  a_max_one :
  assert property ($onehot0(max_tok));
  a_push_one :
  assert property (!(push_sum && push_max));
  a_push_room :
  assert property (push |-> !(out_valid && sp_valid && !pop));
  a_sp_head :
  assert property (sp_valid |-> out_valid);
  a_resv :
  assert property (resv <= 2'd2);
  a_pop_row :
  assert property (pop |-> rows_held != 4'd0);
  a_rows_bound :
  assert property (rows_held <= 4'd4);
  a_comb_bound :
  assert property (comb_held <= 3'd2);
  a_push_comb :
  assert property (push |-> comb_held != 3'd0);

  // Idle and abort
  a_idle :
  assert property (idle |-> !out_valid && (set_st == {SET_FREE, SET_FREE}) && !(|sum_tok) &&
                   !(|max_tok));
  a_abort_clear :
  assert property (abort_req |=> idle && !in_ready && !out_valid);

endmodule
