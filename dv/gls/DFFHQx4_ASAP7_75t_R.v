// DFFHQx4_ASAP7_75t_R: behavioral model of the ASAP7 rising-edge flop, the
// flop of the synthesized netlists (the clock gates' latches are
// DLLx1_ASAP7_75t_R), for gate-level runs that start from random state as
// the RTL runs do. The platform's model
// (a UDP, used by the reset check) starts X and cannot be given a state.
// With +gls_random_init each instance starts at a pseudo-random 0 or 1
// (Icarus's $urandom, the same sequence in every run); without it, X, as
// the platform's model. At a rising CLK the flop takes D (X stays X).
// Latency: one CLK edge. Handshakes: none.
`timescale 1ps / 1ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);

  initial begin
    if ($test$plusargs("gls_random_init")) begin
      Q = $urandom & 32'd1;
    end
  end

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
