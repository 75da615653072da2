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
// The class, aux, c0 and result registers are on clocks gated by their
// enables (nh_cg_reg); the multiplier's and adder's have enables. Beside
// the multiplier the PASS argument takes the place of c0.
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
  // Stage widths: beside the multiplier {class, flip and k} (and 32 bits of
  // c0 or the PASS argument), beside the adder {class, aux}
  localparam integer AUX_W = K_W + 1;
  localparam integer MLO_W = `NH_FNU_CLS_W + AUX_W;
  localparam integer META_W = `NH_FNU_CLS_W + 32;
  localparam integer ADD_W = (META_REGS - MUL_REGS) * META_W;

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

  // The table value is used only by the class NORM, and aux bits 31:11 only
  // by PASS (the result is aux): in the multiplier's stages the PASS
  // argument travels in the place of c0, beside the class and aux bits
  // 10:0 (flip and k), and aux is formed again in full for the adder's
  // stages. Stage j is on a clock gated by en[j].
  wire pass_in = cls == `NH_FNU_CLS_PASS;
  // Multiplier's stages: {c0 or the PASS argument, class, aux bits 10:0}
  wire [MUL_REGS*32-1:0] c0_q;
  wire [MUL_REGS*32-1:0] c0_in = {c0_q[(MUL_REGS-1)*32-1:0], pass_in ? aux : c0};
  wire [MUL_REGS*MLO_W-1:0] mlo_q;
  wire [MUL_REGS*MLO_W-1:0] mlo_in = {mlo_q[(MUL_REGS-1)*MLO_W-1:0], cls, aux[AUX_W-1:0]};
  // Adder's stages: {class, aux}
  wire [`NH_FNU_CLS_W-1:0] cls_m = mlo_q[(MUL_REGS-1)*MLO_W+AUX_W+:`NH_FNU_CLS_W];
  wire [AUX_W-1:0] aux_m = mlo_q[(MUL_REGS-1)*MLO_W+:AUX_W];
  wire [31:0] c0_m = c0_q[(MUL_REGS-1)*32+:32];
  wire [31:0] aux_full = (cls_m == `NH_FNU_CLS_PASS) ? c0_m : {{(32 - AUX_W) {1'b0}}, aux_m};
  wire [ADD_W-1:0] meta_q;
  wire [ADD_W-1:0] meta_in = {meta_q[ADD_W-META_W-1:0], cls_m, aux_full};

  genvar j;
  generate
    for (j = 0; j < MUL_REGS; j = j + 1) begin : g_mul_stage
      nh_cg_reg #(
          .W(32 + MLO_W)
      ) u_reg (
          .clk(clk),
          .en (en[j]),
          .d  ({c0_in[j*32+:32], mlo_in[j*MLO_W+:MLO_W]}),
          .q  ({c0_q[j*32+:32], mlo_q[j*MLO_W+:MLO_W]})
      );
    end
    for (j = 0; j < META_REGS - MUL_REGS; j = j + 1) begin : g_add_stage
      nh_cg_reg #(
          .W(META_W)
      ) u_reg (
          .clk(clk),
          .en (en[MUL_REGS+j]),
          .d  (meta_in[j*META_W+:META_W]),
          .q  (meta_q[j*META_W+:META_W])
      );
    end
  endgenerate

  nh_vec_fpadd u_add (
      .clk(clk),
      .en (en[META_REGS-1:MUL_REGS]),
      .a  (c0_m),
      .b  (prod),
      .cvt(1'b0),
      .s  (sum)
  );

  // -------------------------------------------------------------------------
  // Register 8: scale2 and the class result
  // -------------------------------------------------------------------------
  wire [`NH_FNU_CLS_W-1:0] cls_q = meta_q[ADD_W-1-:`NH_FNU_CLS_W];
  wire [31:0] aux_q = meta_q[ADD_W-META_W+:32];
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

  nh_cg_reg #(
      .W(32)
  ) u_y_reg (
      .clk(clk),
      .en (en[META_REGS]),
      .d  (y_next),
      .q  (y)
  );

endmodule
