// nh_vec_fnu_eval: table interpolation and scaling of one evaluation.
// Function: T = fl(c0 + fl(c1 * tau)) (the multiply first, both rounded to
// nearest even under the block's conventions), then the result of the
// argument's class: scale2(T, k) = fl(T * 2^k) with the sign flip (RECIP)
// for a normal class (an exponent add: overflow to infinity, flush to zero
// below 2^-126, NaN canonical, infinities and zeros keep their sign), the
// canonical NaN, infinity or zero of the carried sign, or aux unchanged
// (PASS).
// Latency: eight registers: nh_vec_fpmul (registers 1 to 3, c0 and the class
// beside it), nh_vec_fpadd (registers 4 to 7), the scale and class result
// (register 8).
// Handshakes: none. Register k loads when en[k-1] is high; nothing stalls.
// Inputs: aux is {flip, k} in bits 10:0 (k signed) or the PASS argument.
`include "nh_defs.vh"

module nh_vec_fnu_eval (
    input wire clk,
    // Register enables (bit k-1 loads register k)
    input wire [7:0] en,
    // Segment coefficients, weight and class, sampled by register 1
    input wire [31:0] c0,
    input wire [31:0] c1,
    input wire [31:0] tau,
    input wire [`NH_FNU_CLS_W-1:0] cls,
    input wire [31:0] aux,
    // Result, held in register 8
    output wire [31:0] y
);

  localparam integer MUL_REGS = 3;
  localparam integer ADD_REGS = 4;
  localparam integer META_REGS = MUL_REGS + ADD_REGS;
  localparam integer K_W = 10;
  localparam [7:0] EXP_MAX = 8'hFF;

  // -------------------------------------------------------------------------
  // Registers 1 to 7: product, c0 beside it, then the sum; class and aux
  // travel beside both
  // -------------------------------------------------------------------------
  wire [31:0] prod;
  wire [31:0] sum;

  nh_vec_fpmul u_mul (
      .clk(clk),
      .en (en[MUL_REGS-1:0]),
      .a  (c1),
      .b  (tau),
      .p  (prod)
  );

  reg [31:0] c0_reg[0:MUL_REGS-1];
  reg [`NH_FNU_CLS_W-1:0] cls_reg[0:META_REGS-1];
  reg [31:0] aux_reg[0:META_REGS-1];
  integer i;
  integer j;

  always @(posedge clk) begin
    if (en[0]) begin
      c0_reg[0] <= c0;
    end
    for (i = 1; i < MUL_REGS; i = i + 1) begin
      if (en[i]) begin
        c0_reg[i] <= c0_reg[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (en[0]) begin
      cls_reg[0] <= cls;
      aux_reg[0] <= aux;
    end
    for (j = 1; j < META_REGS; j = j + 1) begin
      if (en[j]) begin
        cls_reg[j] <= cls_reg[j-1];
        aux_reg[j] <= aux_reg[j-1];
      end
    end
  end

  nh_vec_fpadd u_add (
      .clk(clk),
      .en (en[META_REGS-1:MUL_REGS]),
      .a  (c0_reg[MUL_REGS-1]),
      .b  (prod),
      .cvt(1'b0),
      .s  (sum)
  );

  // -------------------------------------------------------------------------
  // Register 8: scale2 and the class result
  // -------------------------------------------------------------------------
  wire [`NH_FNU_CLS_W-1:0] cls_q = cls_reg[META_REGS-1];
  wire [31:0] aux_q = aux_reg[META_REGS-1];
  wire [K_W-1:0] k = aux_q[K_W-1:0];
  wire flip = aux_q[K_W];
  wire out_sign = sum[31] ^ flip;
  wire sum_max = sum[30:23] == EXP_MAX;
  wire sum_nan = sum_max && (sum[22:0] != 23'd0);
  // The adder's result is never subnormal: a zero exponent field is a zero.
  wire sum_zero = sum[30:23] == 8'd0;
  // Biased exponent of T * 2^k, in [-126, 381]
  wire [K_W-1:0] exp_sc = {2'b00, sum[30:23]} + k;
  wire exp_over = !exp_sc[K_W-1] && (exp_sc[K_W-2:0] >= 9'd255);
  wire exp_under = exp_sc[K_W-1] || (exp_sc == {K_W{1'b0}});
  reg [31:0] y_next;
  reg [31:0] y_reg;

  always @* begin
    case (cls_q)
      `NH_FNU_CLS_NAN: y_next = `NH_FP32_QNAN;
      `NH_FNU_CLS_INF: y_next = {flip, EXP_MAX, 23'd0};
      `NH_FNU_CLS_ZERO: y_next = {flip, 31'd0};
      `NH_FNU_CLS_PASS: y_next = aux_q;
      default: begin
        if (sum_nan) begin
          y_next = `NH_FP32_QNAN;
        end else if (sum_max || (!sum_zero && exp_over)) begin
          y_next = {out_sign, EXP_MAX, 23'd0};
        end else if (sum_zero || exp_under) begin
          y_next = {out_sign, 31'd0};
        end else begin
          y_next = {out_sign, exp_sc[7:0], sum[22:0]};
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (en[META_REGS]) begin
      y_reg <= y_next;
    end
  end

  assign y = y_reg;

endmodule
