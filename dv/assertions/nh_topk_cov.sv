// nh_topk_cov: cover points of the top-k selector, attached with bind to
// nh_topk. Counts the partition passes of each select (a pass ends when the
// control enters its decision state) and covers: selects with no pass, one
// pass, two or more and four or more; passes reading FIFO A and FIFO B; a
// decision after the bad-pass limit (the midpoint pivot follows); a
// keep-all select (warm-up or k at least the candidates); ties at the k-th
// value kept and dropped in one final-pass word and in one select (the
// lower index winning a tie); a select that ends with its tie budget used
// up. The state and source codes come from the bound module's own
// constants.
module nh_topk_cov #(
    parameter int          SEL_CMPS  = 2,
    parameter logic [3:0]  S_DECIDE  = 4'd9,
    parameter logic [3:0]  S_PASS    = 4'd6,
    parameter logic [1:0]  SRC_A     = 2'd1,
    parameter logic [1:0]  SRC_B     = 2'd2,
    parameter logic [1:0]  BAD_LIMIT = 2'd3
) (
    input logic                clk,
    input logic                rst,
    input logic                start,
    input logic                done,
    input logic                keep_all,
    input logic [         3:0] st,
    input logic [         1:0] src,
    input logic [         1:0] bad,
    input logic                c_fin,
    input logic [SEL_CMPS-1:0] c_eq,
    input logic [SEL_CMPS-1:0] keep_eq,
    input logic [        16:0] erem
);

  logic [7:0] passes;
  logic       in_decide_q;
  logic       tie_kept_seen;
  logic       tie_drop_seen;
  logic       decide_entry;
  logic       tie_kept;
  logic       tie_drop;

  assign decide_entry = (st == S_DECIDE) && !in_decide_q;
  assign tie_kept     = c_fin && |keep_eq;
  assign tie_drop     = c_fin && |(c_eq & ~keep_eq);

  always_ff @(posedge clk) begin
    if (rst) begin
      passes        <= '0;
      in_decide_q   <= 1'b0;
      tie_kept_seen <= 1'b0;
      tie_drop_seen <= 1'b0;
    end else begin
      in_decide_q <= (st == S_DECIDE);
      if (start) begin
        passes        <= '0;
        tie_kept_seen <= 1'b0;
        tie_drop_seen <= 1'b0;
      end else begin
        if (decide_entry && passes != 8'hFF) passes <= passes + 8'd1;
        if (tie_kept) tie_kept_seen <= 1'b1;
        if (tie_drop) tie_drop_seen <= 1'b1;
      end
    end
  end

  c_no_pass :
  cover property (@(posedge clk) disable iff (rst) done && passes == 8'd0);
  c_one_pass :
  cover property (@(posedge clk) disable iff (rst) done && passes == 8'd1);
  c_two_passes :
  cover property (@(posedge clk) disable iff (rst) done && passes >= 8'd2);
  c_four_passes :
  cover property (@(posedge clk) disable iff (rst) done && passes >= 8'd4);
  c_pass_fifo_a :
  cover property (@(posedge clk) disable iff (rst) st == S_PASS && src == SRC_A);
  c_pass_fifo_b :
  cover property (@(posedge clk) disable iff (rst) st == S_PASS && src == SRC_B);
  c_midpoint :
  cover property (@(posedge clk) disable iff (rst) decide_entry && bad == BAD_LIMIT);
  c_keep_all :
  cover property (@(posedge clk) disable iff (rst) start && keep_all);
  c_tie_word_split :
  cover property (@(posedge clk) disable iff (rst) tie_kept && tie_drop);
  c_tie_select_split :
  cover property (@(posedge clk) disable iff (rst) done && tie_kept_seen && tie_drop_seen);
  c_tie_budget_used :
  cover property (@(posedge clk) disable iff (rst) done && tie_drop_seen && erem == 17'd0);

endmodule
