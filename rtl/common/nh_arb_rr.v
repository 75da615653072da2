// nh_arb_rr: round-robin arbiter over N requesters.
// Latency: grant is combinational from req and the pointer register; the
// pointer moves past the granted requester at the clock edge of a cycle with
// advance high, so the next search starts after it.
// Handshakes: grant is one-hot, or zero when no request; advance is ignored
// in a cycle with no grant. A requester held high is granted within N
// advancing grants (checked by the bound assertions).
`include "nh_defs.vh"

module nh_arb_rr #(
    parameter integer N = 4
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Requests, one-hot grant, and pointer update
    input  wire [N-1:0] req,
    output wire [N-1:0] grant,
    input  wire         advance
);

  generate
    if (N < 1) begin : g_check_n
      $fatal(1, "nh_arb_rr: N must be at least 1");
    end
  endgenerate

  // Mask of the requesters after the last grant (higher indices).
  reg  [N-1:0] mask_reg;
  reg  [N-1:0] mask_next;
  wire [N-1:0] req_masked;
  wire [N-1:0] grant_masked;
  wire [N-1:0] grant_unmasked;

  assign req_masked     = req & mask_reg;
  // Lowest set bit: x AND its two's complement.
  assign grant_masked   = req_masked & (~req_masked + 1'b1);
  assign grant_unmasked = req & (~req + 1'b1);
  assign grant          = (req_masked != {N{1'b0}}) ? grant_masked : grant_unmasked;

  // Bits strictly above the granted one: NOT (grant OR the bits below it).
  always @* begin
    mask_next = mask_reg;
    if (advance && grant != {N{1'b0}}) begin
      mask_next = ~(grant | (grant - 1'b1));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {N{1'b0}};
    end else begin
      mask_reg <= mask_next;
    end
  end

endmodule
