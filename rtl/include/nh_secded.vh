// nh_secded.vh: check-bit columns of the Hsiao (72,64) SECDED code of the
// scratchpad, shared by nh_secded_enc and nh_secded_dec.
// Column of data bit i: NH_SECDED_COLS[8*i +: 8]; bit r set means data bit i
// enters check bit r. Check bit r itself has the weight-1 column (1 << r).
// How the table was chosen: data bits 0..55 take all 56 weight-3 columns in
// ascending numeric order; data bits 56..63 take the eight rotations of
// 8'h1F (weight 5), rotation s for bit 56+s. Every column has odd weight and
// all 72 columns are distinct, so a single-bit error has an odd syndrome
// equal to its column and a double-bit error has an even, non-zero syndrome.
// Each check-bit row covers 21 weight-3 and 5 weight-5 columns: 26 data bits
// per row, equal for all eight rows (balanced XOR trees).
`ifndef NH_SECDED_VH
`define NH_SECDED_VH

`define NH_SECDED_COLS { \
  8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h1F, \
  8'hE0, 8'hD0, 8'hC8, 8'hC4, 8'hC2, 8'hC1, 8'hB0, 8'hA8, \
  8'hA4, 8'hA2, 8'hA1, 8'h98, 8'h94, 8'h92, 8'h91, 8'h8C, \
  8'h8A, 8'h89, 8'h86, 8'h85, 8'h83, 8'h70, 8'h68, 8'h64, \
  8'h62, 8'h61, 8'h58, 8'h54, 8'h52, 8'h51, 8'h4C, 8'h4A, \
  8'h49, 8'h46, 8'h45, 8'h43, 8'h38, 8'h34, 8'h32, 8'h31, \
  8'h2C, 8'h2A, 8'h29, 8'h26, 8'h25, 8'h23, 8'h1C, 8'h1A, \
  8'h19, 8'h16, 8'h15, 8'h13, 8'h0E, 8'h0D, 8'h0B, 8'h07 }

`endif
