// DLLx1_ASAP7_75t_R: behavioral model of the ASAP7 latch that is
// transparent while CLK is low (the enable latch of a clock gate), for
// gate-level runs that start from random state as the RTL runs do. With
// +gls_random_init each instance starts at a pseudo-random 0 or 1; without
// it, X. While CLK is low Q follows D; a rising CLK holds Q.
// Latency: none while transparent. Handshakes: none.
`timescale 1ps / 1ps

module DLLx1_ASAP7_75t_R (
    output reg  Q,
    input  wire D,
    input  wire CLK
);

  initial begin
    if ($test$plusargs("gls_random_init")) begin
      Q = $urandom & 32'd1;
    end
  end

  always @* begin
    if (!CLK) begin
      Q = D;
    end
  end

endmodule
