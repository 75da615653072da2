// nh_vec_red_lane: one lane of the row-reduction unit: accumulation adder and
// two sets of NH_VEC_RED_DEPTH = 4 FP32 partial registers.
// Function: a row uses one set. SUM: vector v of the row adds its element to
// partial k = v mod 4 of the set, fl(P_k + x), with +0 in place of P_k for the
// first use of each partial (v < 4) and -0 (adds nothing) for a disabled
// element. MAX: the element passes the adder as fl(-0 + x), which flushes a
// subnormal to zero and makes a NaN canonical, and partial 0 keeps the
// larger of it and its value (the first vector of the row loads it; a
// disabled element leaves it, or loads -inf in the first vector). The
// combination writes partial 0 of a set (held sums) and reads either set
// through two read ports; a one-vector row bypasses the partials (q_acc).
// Latency: the adder has four registers; partial k is written in cycle t + 4
// for a vector taken in cycle t, and the next vector of that partial, taken
// in t + 4 at the earliest, reads the adder output (bypass) in that cycle.
// Handshakes: none; the row-reduction control sequences every port.
`include "nh_defs.vh"

module nh_vec_red_lane (
    input wire clk,
    // Accumulation input (cycle t): vector taken, sign of a zero first
    // operand (1 for MAX), set and partial of a SUM vector past the first
    // use, zero first operand (MAX, or first use), bypass of the adder
    // output, element. acc_set, acc_k, acc_zero and acc_byp are registers
    // of the control, so no port of the unit reaches the operand selects.
    input wire take,
    input wire acc_max,
    input wire acc_set,
    input wire [1:0] acc_k,
    input wire acc_zero,
    input wire acc_byp,
    input wire in_en,
    input wire [31:0] in_data,
    // Adder stage valids (registers 1 to 3 hold a vector)
    input wire [2:0] st_v,
    // Partial write (cycle t + 4): valid, operation, set, partial, first
    // vector of a MAX row
    input wire wr_v,
    input wire wr_max,
    input wire wr_set,
    input wire [1:0] wr_k,
    input wire wr_first,
    // Combination write of partial 0 of a set
    input wire cw_en,
    input wire cw_set,
    input wire [31:0] cw_data,
    // Read ports: the four partials of set rs_sum, partial 0 of set rs_max
    input wire rs_sum,
    output wire [4*32-1:0] q_sum,
    input wire rs_max,
    output wire [31:0] q_max,
    // Accumulation adder output of cycle t + 4 (a one-vector row's P_0),
    // and its MAX value (-inf for a disabled element)
    output wire [31:0] q_acc,
    output wire [31:0] q_accm
);

  localparam integer DEPTH = 4;
  localparam integer PARTS = 2 * DEPTH;
  localparam [31:0] FP32_NZERO = 32'h8000_0000;
  localparam [31:0] FP32_NINF = 32'hFF80_0000;

  generate
    if (`NH_VEC_RED_DEPTH != DEPTH) begin : g_param_check
      $fatal(1, "nh_vec_red_lane: the lane combination is built for NH_VEC_RED_DEPTH = 4");
    end
  endgenerate

  // Partial registers, index {set, k}
  reg  [31:0] part_reg    [0:PARTS-1];
  wire [31:0] sum;

  // -------------------------------------------------------------------------
  // Accumulation adder operands
  // -------------------------------------------------------------------------
  // SUM: fl(P_k + x), P_k as +0 (first use), the adder output (bypass) or
  // the register. MAX: fl(-0 + x), which equals fl(x + (-0)) (the adder is
  // commutative, signs of zero included). A disabled element is -0 in both;
  // for MAX its enable, carried beside the adder, keeps it out of the
  // maximum. Only the sign of the zero operand depends on the row's
  // operation, so the operation of a first vector (a port) reaches the
  // adder's sign logic only, not its magnitude compare.
  wire [31:0] part_acc = part_reg[{acc_set, acc_k}];
  wire [31:0] part_op = acc_byp ? sum : part_acc;
  wire [31:0] add_a = acc_zero ? {acc_max, 31'd0} : part_op;
  wire [31:0] add_b = in_en ? in_data : FP32_NZERO;
  wire [3:0] add_en = {st_v, take};

  nh_vec_fpadd u_add (
      .clk(clk),
      .en (add_en),
      .a  (add_a),
      .b  (add_b),
      .cvt(1'b0),
      .s  (sum)
  );

  // Element enable beside the adder registers (register 4 at the write)
  reg [3:0] en_d_reg;
  integer e;

  always @(posedge clk) begin
    if (add_en[0]) begin
      en_d_reg[0] <= in_en;
    end
    for (e = 1; e < 4; e = e + 1) begin
      if (add_en[e]) begin
        en_d_reg[e] <= en_d_reg[e-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Partial writes
  // -------------------------------------------------------------------------
  // MAX: partial 0 takes the larger of its value (-inf for the first vector
  // of the row, so that the element itself is loaded) and the element; a
  // disabled element leaves that value (as a -inf element would).
  wire [31:0] part_max = wr_first ? FP32_NINF : part_reg[{wr_set, 2'd0}];
  wire [31:0] max_c;
  wire [31:0] max_y = en_d_reg[3] ? max_c : part_max;

  nh_vec_red_fmax u_max (
      .a(part_max),
      .b(sum),
      .y(max_c)
  );

  // The accumulating row and the combined row are in different sets, so a
  // partial write and a combination write never meet on one register.
  wire max_load = wr_v && wr_max;

  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      localparam integer P_SET = p / DEPTH;
      localparam integer P_K = p % DEPTH;
      wire set_hit_wr = wr_set == P_SET[0];
      wire set_hit_cw = cw_set == P_SET[0];
      wire sum_load = wr_v && !wr_max && set_hit_wr && (wr_k == P_K[1:0]);
      wire max_hit = (P_K == 0) && max_load && set_hit_wr;
      wire cw_hit = (P_K == 0) && cw_en && set_hit_cw;
      wire load = sum_load || max_hit || cw_hit;
      wire [31:0] data = cw_hit ? cw_data : (max_hit ? max_y : sum);
      always @(posedge clk) begin
        if (load) begin
          part_reg[p] <= data;
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read ports
  // -------------------------------------------------------------------------
  assign q_sum[0+:32]  = part_reg[{rs_sum, 2'd0}];
  assign q_sum[32+:32] = part_reg[{rs_sum, 2'd1}];
  assign q_sum[64+:32] = part_reg[{rs_sum, 2'd2}];
  assign q_sum[96+:32] = part_reg[{rs_sum, 2'd3}];
  assign q_max = part_reg[{rs_max, 2'd0}];
  assign q_acc = sum;
  assign q_accm = en_d_reg[3] ? sum : FP32_NINF;

endmodule
