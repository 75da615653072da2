// nh_prefix_sum: inclusive prefix sum of N elements of W bits, combinational.
// out[i] = in[0] + ... + in[i], modulo 2^W; element i is bits [i*W +: W].
// Structure: Kogge-Stone, clog2(N) adder levels; level k adds the element
// 2^k positions lower. The caller registers the output (one level is one
// W-bit adder).
// Latency: combinational. Handshakes: none.
`include "nh_defs.vh"

module nh_prefix_sum #(
    parameter integer N = 8,
    parameter integer W = 8
) (
    // Elements in, inclusive sums out
    input  wire [N*W-1:0] in,
    output wire [N*W-1:0] out
);

  localparam integer LEVELS = (N > 1) ? $clog2(N) : 0;

  generate
    if (N < 1 || W < 1) begin : g_check_params
      $fatal(1, "nh_prefix_sum: N and W must be at least 1");
    end
  endgenerate

  // sum_lvl[k]: partial sums after k levels, element i covering the
  // 2^k elements ending at i (or fewer near element 0).
  wire [N*W-1:0] sum_lvl[0:LEVELS];

  assign sum_lvl[0] = in;

  genvar k;
  genvar e;
  generate
    for (k = 0; k < LEVELS; k = k + 1) begin : g_level
      for (e = 0; e < N; e = e + 1) begin : g_elem
        if (e >= (1 << k)) begin : g_add
          assign sum_lvl[k+1][e*W+:W] = sum_lvl[k][e*W+:W] + sum_lvl[k][(e-(1<<k))*W+:W];
        end else begin : g_pass
          assign sum_lvl[k+1][e*W+:W] = sum_lvl[k][e*W+:W];
        end
      end
    end
  endgenerate

  assign out = sum_lvl[LEVELS];

endmodule
