// nh_cg_reg: register on a gated clock, technology wrapper. A clock gate
// (nh_clock_gate) passes clk while en is high, so the register has no
// hold multiplexer: q takes d at a rising edge of clk where en was high
// and holds otherwise. ENABLE_MODEL selects the view: 0 (synthesis,
// lint, gate-level simulation) is the clock gate and a register on its
// gated clock; 1 is the cycle-equivalent enable register for cycle-based
// simulators, which evaluate every gated clock as a trigger of its own
// and its latch whenever clk changes. The two views
// agree at every rising edge of clk as long as en and d come from logic
// clocked by clk (the latch of the gate holds en from the low phase, the
// enable register samples it at the edge).
// Latency: one cycle from d to q when en is high.
// Handshakes: none. No reset: the user defines q before it is read.
`include "nh_defs.vh"

module nh_cg_reg #(
    parameter integer W            = 1,
    parameter integer ENABLE_MODEL = `NH_CG_REG_ENABLE_MODEL
) (
    // Free-running clock
    input  wire         clk,
    // Load enable and data
    input  wire         en,
    input  wire [W-1:0] d,
    // Register output
    output wire [W-1:0] q
);

  reg [W-1:0] q_reg;

  generate
    if (ENABLE_MODEL != 0) begin : g_enable
      always @(posedge clk) begin
        if (en) begin
          q_reg <= d;
        end
      end
    end else begin : g_gated
      wire gclk;

      nh_clock_gate u_cg (
          .clk    (clk),
          .en     (en),
          .test_en(1'b0),
          .gclk   (gclk)
      );

      always @(posedge gclk) begin
        q_reg <= d;
      end
    end
  endgenerate

  assign q = q_reg;

  generate
    if (W < 1 || (ENABLE_MODEL != 0 && ENABLE_MODEL != 1)) begin : g_check_params
      $fatal(1, "nh_cg_reg: W must be at least 1 and ENABLE_MODEL 0 or 1");
    end
  endgenerate

endmodule
