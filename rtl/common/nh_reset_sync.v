// nh_reset_sync: reset synchronizer. Samples the asynchronous active-low
// reset input with a two-flop synchronizer and drives the synchronous
// active-high reset of its clock domain.
// Latency: rst rises two clk edges after rst_n_async falls and falls two
// clk edges after rst_n_async rises. Asynchronous assertion is not used: the
// clock must run while the reset is asserted, for at least two edges.
// Handshakes: none.
`include "nh_defs.vh"

module nh_reset_sync (
    // Clock of the domain being reset
    input  wire clk,
    // Asynchronous reset request, active low
    input  wire rst_n_async,
    // Synchronous reset, active high
    output wire rst
);

  wire rst_async;

  // The inversion ahead of the synchronizer is a single gate on a single
  // signal, so it cannot glitch into the first flop.
  assign rst_async = ~rst_n_async;

  // The synchronizer's own reset is tied off: it is the reset source.
  nh_sync2 #(
      .W(1)
  ) u_sync (
      .clk(clk),
      .rst(1'b0),
      .d  (rst_async),
      .q  (rst)
  );

endmodule
