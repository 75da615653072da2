// nh_pe_mul: operand links and multiplier of one processing element.
// Function: registers the A operand and the k-step flags (valid, first,
// last, bank, BF16 beat, high beat, injection) from the left and passes
// them right, registers B from the top and passes it down (stage 1), and
// forms one 9x9 signed product per cycle (stage 2) for the PE's INT8
// accumulator (nh_pe_acc); an INT4 k-step (k_i4) carries two 5-bit weights
// {w1, w0} in the 10-bit B link, and the 9x9 multiplier forms a x w0 and a
// 9x5 multiplier a x w1 (prod1). On the low beat of a BF16 k-step it multiplies
// the two 8-bit significands (hidden bits set) instead and keeps the low
// beat's exponent bit, mantissa-nonzero bits and first flag; in the high
// beat's stage-1 cycle these, the high bytes and the product are the
// BF16 operand outputs (bf_*) to the pair's product former (nh_pe_bf16).
// Latency: one cycle per link; an INT8 product is registered two cycles
// after its operands enter; bf_* are valid in the high beat's stage 1.
// Handshakes: none; the PE never stalls. A k-step without both operand
// valids is a bubble for this PE (no valid product).
`include "nh_defs.vh"

module nh_pe_mul #(
    parameter integer OPD_W = 9,
    // B link: an INT8 or BF16 byte in bits OPD_W-1:0, or two INT4 weights
    // of W4 bits (5-bit differences after the zero points)
    parameter integer W4     = 5,
    parameter integer BOPD_W = 2 * W4
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // A operand and k-step flags from the left neighbour or the row edge
    input  wire [  OPD_W-1:0] a_in,
    input  wire               a_valid_in,
    input  wire               k_valid_in,
    input  wire               k_first_in,
    input  wire               k_last_in,
    input  wire               k_bank_in,
    input  wire               k_fp_in,
    input  wire               k_hi_in,
    input  wire               k_inj_in,
    input  wire               k_i4_in,
    // A operand and k-step flags to the right neighbour
    output wire [  OPD_W-1:0] a_out,
    output wire               a_valid_out,
    output wire               k_valid_out,
    output wire               k_first_out,
    output wire               k_last_out,
    output wire               k_bank_out,
    output wire               k_fp_out,
    output wire               k_hi_out,
    output wire               k_inj_out,
    output wire               k_i4_out,
    // B operand from the upper neighbour or the column edge
    input  wire [ BOPD_W-1:0] b_in,
    input  wire               b_valid_in,
    // B operand to the lower neighbour
    output wire [ BOPD_W-1:0] b_out,
    output wire               b_valid_out,
    // Product toward the accumulator (stage 2 registers)
    output wire [2*OPD_W-1:0] prod,
    output wire               prod_valid,
    output wire               prod_k_valid,
    output wire               prod_k_first,
    output wire               prod_k_bank,
    output wire               prod_k_last,
    output wire               prod_k_inj,
    output wire               prod_k_i4,
    // Second INT4 product a x w1 (stage 2 register)
    output wire [OPD_W+W4-1:0] prod1,
    // BF16 operands of the high beat (stage 1) toward nh_pe_bf16
    output wire               bf_valid,
    output wire               bf_ops,
    output wire               bf_first,
    output wire               bf_bank,
    output wire [        7:0] bf_a_hi,
    output wire [        7:0] bf_b_hi,
    output wire               bf_a_e0,
    output wire               bf_b_e0,
    output wire               bf_a_mnz,
    output wire               bf_b_mnz,
    output wire [       15:0] bf_prod
);

  localparam integer PROD_W = 2 * OPD_W;
  localparam integer P1_W = OPD_W + W4;

  generate
    if (OPD_W < 9 || BOPD_W != 2 * W4) begin : g_check_params
      $fatal(1, "nh_pe_mul: OPD_W at least 9, BOPD_W two INT4 weights of W4 bits");
    end
  endgenerate

  // Stage 1: operand and flag registers (the systolic links)
  wire [ OPD_W-1:0] a_reg;
  reg               a_valid_reg;
  reg               k_valid_reg;
  wire              k_first_reg;
  wire              k_last_reg;
  wire              k_bank_reg;
  wire              k_fp_reg;
  wire              k_hi_reg;
  wire              k_inj_reg;
  wire              k_i4_reg;
  wire [BOPD_W-1:0] b_reg;
  reg               b_valid_reg;
  // Stage 2: product and its flags
  wire [PROD_W-1:0] prod_reg;
  wire [PROD_W-1:0] prod_next;
  reg               prod_valid_reg;
  reg               s2_valid_reg;
  wire              s2_first_reg;
  wire              s2_bank_reg;
  wire              s2_last_reg;
  wire              s2_inj_reg;
  wire              s2_i4_reg;
  wire [  P1_W-1:0] prod1_reg;
  wire [  P1_W-1:0] prod1_next;
  // BF16 low-beat bits, kept until the high beat
  wire              lo_a_e0_reg;
  wire              lo_b_e0_reg;
  wire              lo_a_mnz_reg;
  wire              lo_b_mnz_reg;
  wire              lo_first_reg;
  reg  [ OPD_W-1:0] mul_a;
  reg  [ OPD_W-1:0] mul_b;
  wire              mac_en;
  wire              int_step;
  wire              bf_lo;
  wire              bf_hi;

  // Stage 1: valids are control state; operands and flags load only with a
  // valid k-step so idle cycles do not toggle the datapath.
  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      k_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= a_valid_in;
      k_valid_reg <= k_valid_in;
      b_valid_reg <= b_valid_in;
    end
  end

  // The flag, operand and product registers are on gated clocks
  // (nh_cg_reg, enabled by the valid that loads them), so they have no
  // hold multiplexers.
  nh_cg_reg #(
      .W(7)
  ) u_k_reg (
      .clk(clk),
      .en (k_valid_in),
      .d  ({k_first_in, k_last_in, k_bank_in, k_fp_in, k_hi_in, k_inj_in, k_i4_in}),
      .q  ({k_first_reg, k_last_reg, k_bank_reg, k_fp_reg, k_hi_reg, k_inj_reg, k_i4_reg})
  );

  nh_cg_reg #(
      .W(OPD_W)
  ) u_a_reg (
      .clk(clk),
      .en (a_valid_in),
      .d  (a_in),
      .q  (a_reg)
  );

  nh_cg_reg #(
      .W(BOPD_W)
  ) u_b_reg (
      .clk(clk),
      .en (b_valid_in),
      .d  (b_in),
      .q  (b_reg)
  );

  // Stage 2: one 9x9 signed multiply. A k-step without both operands
  // contributes nothing (bubble). On a BF16 low beat the operands are the
  // significands {1, m[6:0]} (positive, so the signed multiplier forms the
  // exact 16-bit product); the high beat does not load the product
  // register, which the pair reads in that cycle. BF16 beats never reach
  // the INT8 accumulator.
  assign mac_en   = k_valid_reg & a_valid_reg & b_valid_reg;
  assign int_step = k_valid_reg & ~k_fp_reg;
  assign bf_lo    = k_valid_reg & k_fp_reg & ~k_hi_reg;
  assign bf_hi    = k_valid_reg & k_fp_reg & k_hi_reg;

  // INT4: the 9x9 multiplier takes w0 sign-extended, the 9x5 one w1.
  always @* begin
    mul_a = a_reg;
    mul_b = b_reg[OPD_W-1:0];
    if (k_fp_reg) begin
      mul_a = {{(OPD_W - 8) {1'b0}}, 1'b1, a_reg[6:0]};
      mul_b = {{(OPD_W - 8) {1'b0}}, 1'b1, b_reg[6:0]};
    end else if (k_i4_reg) begin
      mul_b = {{(OPD_W - W4) {b_reg[W4-1]}}, b_reg[W4-1:0]};
    end
  end

  // Signed multiplier: Baugh-Wooley partial products, carry-save tree and
  // one prefix adder (fewer cells than the generic multiplier map).
  nh_mul_csa #(
      .W(OPD_W)
  ) u_mul (
      .a(mul_a),
      .b(mul_b),
      .p(prod_next)
  );

  // Second INT4 product: a x w1 (9x5 signed).
  nh_mul_csa #(
      .W (OPD_W),
      .WB(W4)
  ) u_mul1 (
      .a(a_reg),
      .b(b_reg[BOPD_W-1:W4]),
      .p(prod1_next)
  );

  nh_cg_reg #(
      .W(P1_W)
  ) u_prod1_reg (
      .clk(clk),
      .en (mac_en & k_i4_reg),
      .d  (prod1_next),
      .q  (prod1_reg)
  );

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
      s2_valid_reg   <= 1'b0;
    end else begin
      prod_valid_reg <= mac_en & ~k_fp_reg;
      s2_valid_reg   <= int_step;
    end
  end

  nh_cg_reg #(
      .W(PROD_W)
  ) u_prod_reg (
      .clk(clk),
      .en (mac_en & ~bf_hi),
      .d  (prod_next),
      .q  (prod_reg)
  );

  nh_cg_reg #(
      .W(5)
  ) u_s2_reg (
      .clk(clk),
      .en (int_step),
      .d  ({k_first_reg, k_bank_reg, k_last_reg, k_inj_reg, k_i4_reg}),
      .q  ({s2_first_reg, s2_bank_reg, s2_last_reg, s2_inj_reg, s2_i4_reg})
  );

  nh_cg_reg #(
      .W(5)
  ) u_lo_reg (
      .clk(clk),
      .en (bf_lo),
      .d  ({a_reg[7], b_reg[7], |a_reg[6:0], |b_reg[6:0], k_first_reg}),
      .q  ({lo_a_e0_reg, lo_b_e0_reg, lo_a_mnz_reg, lo_b_mnz_reg, lo_first_reg})
  );

  assign a_out        = a_reg;
  assign a_valid_out  = a_valid_reg;
  assign k_valid_out  = k_valid_reg;
  assign k_first_out  = k_first_reg;
  assign k_last_out   = k_last_reg;
  assign k_bank_out   = k_bank_reg;
  assign k_fp_out     = k_fp_reg;
  assign k_hi_out     = k_hi_reg;
  assign k_inj_out    = k_inj_reg;
  assign k_i4_out     = k_i4_reg;
  assign b_out        = b_reg;
  assign b_valid_out  = b_valid_reg;
  assign prod         = prod_reg;
  assign prod_valid   = prod_valid_reg;
  assign prod_k_valid = s2_valid_reg;
  assign prod_k_first = s2_first_reg;
  assign prod_k_bank  = s2_bank_reg;
  assign prod_k_last  = s2_last_reg;
  assign prod_k_inj   = s2_inj_reg;
  assign prod_k_i4    = s2_i4_reg;
  assign prod1        = prod1_reg;
  assign bf_valid     = bf_hi;
  assign bf_ops       = a_valid_reg & b_valid_reg;
  assign bf_first     = lo_first_reg;
  assign bf_bank      = k_bank_reg;
  assign bf_a_hi      = a_reg[7:0];
  assign bf_b_hi      = b_reg[7:0];
  assign bf_a_e0      = lo_a_e0_reg;
  assign bf_b_e0      = lo_b_e0_reg;
  assign bf_a_mnz     = lo_a_mnz_reg;
  assign bf_b_mnz     = lo_b_mnz_reg;
  assign bf_prod      = prod_reg[15:0];

endmodule
