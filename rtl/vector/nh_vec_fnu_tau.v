// nh_vec_fnu_tau: interpolation weight of a table lookup.
// Function: tau = (F mod 2^17) / 2^17 as an FP32 value, exact: +0 for a zero
// field, else the leading one of the 17-bit field becomes the hidden bit
// (exponent 126 - leading zeros) and the bits below it the fraction.
// Latency: combinational (a 17-bit leading-zero count and left shift).
// Handshakes: none.
`include "nh_defs.vh"

module nh_vec_fnu_tau (
    // Low fraction bits of the argument
    input wire [`NH_FTAB_TAU_BITS-1:0] low,
    // tau in FP32
    output wire [31:0] tau
);

  localparam integer TB = `NH_FTAB_TAU_BITS;
  localparam integer CNT_W = $clog2(TB + 1);
  // Biased exponent of a field whose leading one is bit TB-1 (tau in [0.5, 1))
  localparam [7:0] EXP_TOP = 8'd126;

  wire [CNT_W-1:0] lz;
  wire low_zero;

  nh_lzc #(
      .W(TB)
  ) u_lzc (
      .in      (low),
      .count   (lz),
      .all_zero(low_zero)
  );

  // The leading one moves to bit TB-1; the TB-1 bits below it are the
  // fraction's top bits.
  // Bit TB-1 of the shifted field is the hidden bit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TB-1:0] norm = low << lz;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] tau_exp = EXP_TOP - {{(8 - CNT_W) {1'b0}}, lz};

  assign tau = low_zero ? 32'd0 : {1'b0, tau_exp, norm[TB-2:0], {(24 - TB) {1'b0}}};

endmodule
