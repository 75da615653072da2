// nh_vec_red_cadd: one adder of the row-reduction combination, shared by the
// lane pair 2i (lane a) and 2i + 1 (lane b).
// Function: the adder takes one of eight operand pairs, chosen by a one-hot
// step select of the combination schedule (nh_vec_red): X = P_0 + P_1 and
// Y = P_2 + P_3 of lane a, then of lane b (partials not used by the row read
// as +0), S = X + Y of lane a and of lane b (X read back from partial 0 of
// the lane, where it was held; Y the adder output of that cycle), the pair
// sum S_a + S_b (S_a held in partial 0 of lane a), and the tree step
// (the outputs of the adders of pairs 2i and 2i + 1).
// Latency: four registers (nh_vec_fpadd); a valid pipeline enables only the
// registers that take an operation, so the output holds the last result.
// Handshakes: none.
`include "nh_defs.vh"

module nh_vec_red_cadd (
    input wire clk,
    input wire rst,
    // Abort clears the valid pipeline
    input wire abort_req,
    // Step select (one-hot or none)
    input wire sel_xa,
    input wire sel_xb,
    input wire sel_ya,
    input wire sel_yb,
    input wire sel_sa,
    input wire sel_sb,
    input wire sel_pair,
    input wire sel_one,
    // Partials of lanes a and b (set of the combined row) and the partials
    // 1 to 3 used by that row (bit k: partial k received a vector)
    input wire [4*32-1:0] q_a,
    input wire [4*32-1:0] q_b,
    input wire [3:1] used,
    // One-vector row: accumulation adder outputs of lanes a and b
    input wire [31:0] one_a,
    input wire [31:0] one_b,
    // Result (adder register 4)
    output wire [31:0] s
);

  localparam [31:0] FP32_PZERO = 32'h0000_0000;

  // A partial that no vector of the row reached is +0, whatever the
  // register holds (partial 0 is always used: a row has a vector).
  wire [31:0] qa0 = q_a[0+:32];
  wire [31:0] qa1 = used[1] ? q_a[32+:32] : FP32_PZERO;
  wire [31:0] qa2 = used[2] ? q_a[64+:32] : FP32_PZERO;
  wire [31:0] qa3 = used[3] ? q_a[96+:32] : FP32_PZERO;
  wire [31:0] qb0 = q_b[0+:32];
  wire [31:0] qb1 = used[1] ? q_b[32+:32] : FP32_PZERO;
  wire [31:0] qb2 = used[2] ? q_b[64+:32] : FP32_PZERO;
  wire [31:0] qb3 = used[3] ? q_b[96+:32] : FP32_PZERO;

  wire issue = sel_xa || sel_xb || sel_ya || sel_yb || sel_sa || sel_sb || sel_pair || sel_one;

  // One-hot AND-OR operand multiplexers
  wire [31:0] op_a = ({32{sel_xa || sel_sa || sel_pair}} & qa0) |
      ({32{sel_xb || sel_sb}} & qb0) | ({32{sel_ya}} & qa2) | ({32{sel_yb}} & qb2) |
      ({32{sel_one}} & one_a);
  wire [31:0] op_b = ({32{sel_xa}} & qa1) | ({32{sel_xb}} & qb1) | ({32{sel_ya}} & qa3) |
      ({32{sel_yb}} & qb3) | ({32{sel_sa || sel_sb}} & s) | ({32{sel_pair}} & qb0) |
      ({32{sel_one}} & one_b);

  // Valid pipeline of the adder registers 1 to 3 (control state)
  reg [2:0] v_reg;
  reg [2:0] v_next;

  always @* begin
    v_next = {v_reg[1:0], issue};
    if (abort_req) begin
      v_next = 3'b000;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v_reg <= 3'b000;
    end else begin
      v_reg <= v_next;
    end
  end

  nh_vec_fpadd u_add (
      .clk(clk),
      .en ({v_reg, issue}),
      .a  (op_a),
      .b  (op_b),
      .cvt(1'b0),
      .s  (s)
  );

endmodule
