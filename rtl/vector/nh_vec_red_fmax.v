// nh_vec_red_fmax: the larger of two FP32 values for the row maximum.
// Function: y = b when b is above a under the FP32 order with -0 < +0, else
// a. The operands are results of the FP32 adder (zero
// exponent fields are signed zeros, every NaN is the canonical 0x7FC00000),
// so the order is that of the unsigned key (sign set: all bits inverted;
// sign clear: sign bit set), in which the canonical NaN lies above +inf: a
// NaN operand always wins, as the row maximum asks (NaN if any is NaN).
// Latency: combinational. Handshakes: none.
`include "nh_defs.vh"

module nh_vec_red_fmax (
    // Operands
    input wire [31:0] a,
    input wire [31:0] b,
    // Larger operand
    output wire [31:0] y
);

  wire [31:0] a_key = a[31] ? ~a : {1'b1, a[30:0]};
  wire [31:0] b_key = b[31] ? ~b : {1'b1, b[30:0]};

  assign y = (b_key > a_key) ? b : a;

endmodule
