// nh_sync2: two-flop synchronizer for signals from a foreign clock domain.
// Each bit of d is sampled independently, so a multi-bit d must be a Gray
// code, a toggle or a value held stable while it crosses.
// Latency: q follows d after two clk edges (plus up to one edge of
// metastability resolution uncertainty).
// Handshakes: none. Both flops are reset synchronously to zero.
// Technology wrapper: a library synchronizer cell replaces the two flops.
`include "nh_defs.vh"

module nh_sync2 #(
    parameter integer W = 1
) (
    // Clock and reset of the destination domain
    input  wire         clk,
    input  wire         rst,
    // Foreign-domain input and synchronized output
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  generate
    if (W < 1) begin : g_check_w
      $fatal(1, "nh_sync2: W must be at least 1");
    end
  endgenerate

  // First stage: may go metastable; only the second stage is used.
  reg [W-1:0] meta_reg;
  reg [W-1:0] sync_reg;

  always @(posedge clk) begin
    if (rst) begin
      meta_reg <= {W{1'b0}};
      sync_reg <= {W{1'b0}};
    end else begin
      meta_reg <= d;
      sync_reg <= meta_reg;
    end
  end

  assign q = sync_reg;

endmodule
