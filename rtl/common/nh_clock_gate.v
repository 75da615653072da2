// nh_clock_gate: clock gate technology wrapper. This file is the behavioral
// model: a latch transparent while clk is low holds the enable, and gclk is
// clk AND the latched enable, so an enable change during the high phase
// cannot cut a pulse short. A library integrated clock-gating cell replaces
// the model in implementation.
// Latency: en (or test_en) sampled before a rising edge of clk passes or
// blocks that clock pulse.
// Handshakes: none. test_en forces the clock on for scan.
`include "nh_defs.vh"

module nh_clock_gate (
    // Free-running clock in
    input  wire clk,
    // Functional and scan enables
    input  wire en,
    input  wire test_en,
    // Gated clock out
    output wire gclk
);

  reg en_latch;

  // Intended latch: transparent in the low phase of clk. The lint waiver
  // covers this model only; the library cell has no latch in the netlist
  // of this module.
  /* verilator lint_off LATCH */
  always @* begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk = clk & en_latch;

endmodule
