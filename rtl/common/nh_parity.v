// nh_parity: even parity of a W-bit word (XOR of all bits), combinational.
// parity is 1 when data holds an odd number of ones, so data and parity
// together always hold an even number of ones.
// Latency: combinational, a log-depth XOR tree after synthesis.
// Handshakes: none.
`include "nh_defs.vh"

module nh_parity #(
    parameter integer W = 32
) (
    // Word in, parity bit out
    input  wire [W-1:0] data,
    output wire         parity
);

  generate
    if (W < 1) begin : g_check_w
      $fatal(1, "nh_parity: W must be at least 1");
    end
  endgenerate

  assign parity = ^data;

endmodule
