// nh_vec_red_chk: concurrent assertions for nh_vec_red (bound in
// nh_vec_red_binds.sv). The output held under back-pressure; rows open
// with in_first and a set's in_ready low only between its rows; a row
// starts only in a free set, partials are written
// only into an accumulating set and the held sums only into a combining
// set; the pair adders take at most one operation per cycle and a
// one-vector row never meets a combination; one result per cycle, in room
// of the output buffer; no more results than rows admitted (at most four
// held, or with in_free every result taken as it comes); idle and abort.
module nh_vec_red_chk #(
    parameter integer LANES = 32,
    parameter integer TAG_W = 8,
    parameter integer ST_L1 = 12
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic idle,
    input logic in_valid,
    input logic [1:0] in_ready,
    input logic in_set,
    input logic in_one,
    input logic in_free,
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
    input logic [1:0] row_open,
    input logic [3:0] set_st,
    input logic wr_part,
    input logic wr_set,
    input logic hold_a,
    input logic hold_a_set,
    input logic hold_b,
    input logic hold_b_set,
    input logic [ST_L1:0] tok,
    input logic [ST_L1:0] tok_sum,
    input logic sel_one,
    input logic l1_one,
    input logic push,
    input logic pop,
    input logic sp_valid,
    input logic [5:0] resv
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

  // Rows admitted (first vector taken) and not yet taken from the output
  logic [5:0] rows_held;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      rows_held <= 6'd0;
    end else begin
      rows_held <= rows_held + {5'd0, take && in_first} - {5'd0, pop};
    end
  end

  function automatic logic [1:0] st_of(input logic [3:0] st, input logic s);
    return s ? st[3:2] : st[1:0];
  endfunction

  // Operations of the pair adders in this cycle
  wire [7:0] pa_ops = {tok_sum[3:0], tok_sum[6], tok_sum[7], tok_sum[ST_L1], sel_one};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Handshakes (an input vector not taken may be withdrawn: the owner's
  // pipeline results take the input before a waiting operand vector)
  a_out_hold :
  assert property (out_valid && !out_ready && !abort_req |=> out_valid && $stable(
      {out_value, out_tag}
  ));

  // Rows: in_first exactly when no row is open in the set; a row is never
  // held up; with in_one every row is one vector
  a_first_row :
  assert property (take |-> in_first == !row_open[in_set]);
  a_one_row :
  assert property (take && in_one |-> in_first && in_last);
  a_ready_in_row0 :
  assert property (row_open[0] |-> in_ready[0]);
  a_ready_in_row1 :
  assert property (row_open[1] |-> in_ready[1]);

  // Sets
  a_first_free :
  assert property (take && in_first && !in_one |-> st_of(set_st, in_set) == SET_FREE);
  a_wr_acc :
  assert property (wr_part |-> st_of(set_st, wr_set) == SET_ACC);
  a_hold_a_comb :
  assert property (hold_a |-> st_of(set_st, hold_a_set) == SET_COMB);
  a_hold_b_comb :
  assert property (hold_b |-> st_of(set_st, hold_b_set) == SET_COMB);

  // Pair adders and the one-vector path
  a_pa_one :
  assert property ($onehot0(pa_ops));
  a_one_alone :
  assert property (l1_one |-> !(|tok));

  // Results
  a_push_room :
  assert property (push |-> !(out_valid && sp_valid && !pop));
  a_sp_head :
  assert property (sp_valid |-> out_valid);
  a_resv :
  assert property (!in_free |-> resv <= 6'd2);
  a_pop_row :
  assert property (pop |-> rows_held != 6'd0);
  a_rows_bound :
  assert property (!in_free |-> rows_held <= 6'd4);
  // in_free: one-vector rows only, and every result taken as it comes
  a_free_one :
  assert property (in_free |-> in_one);
  a_free_taken :
  assert property (in_free && out_valid |-> out_ready);

  // Idle and abort
  a_idle :
  assert property (idle |-> !out_valid && (set_st == {SET_FREE, SET_FREE}) && !(|tok));
  a_abort_clear :
  assert property (abort_req |=> idle && (in_ready == 2'b00) && !out_valid);

endmodule
