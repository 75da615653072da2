// nh_dup_reg: fan-out copies of a register.
// Function: COPIES registers of W bits; copy i takes slice i of d at a
// rising edge of clk where en is high. RESET 1: a synchronous rst clears
// every copy; RESET 0: no reset (the user defines q before it reads it).
// Each copy drives one share of the loads of a wide fan-out. Synthesis
// merges registers with equal inputs into one flop, which would put every
// load back on one net; the keep attribute on each copy's register keeps
// it a flop of its own.
// Latency: one cycle from d to q.
// Handshakes: none.
`include "nh_defs.vh"

module nh_dup_reg #(
    parameter integer COPIES = 2,
    parameter integer W      = 1,
    parameter integer RESET  = 1
) (
    // Clock and reset (RESET 1 only)
    input  wire                clk,
    input  wire                rst,
    // Load enable and the data of each copy (copy i in slice i)
    input  wire                en,
    input  wire [COPIES*W-1:0] d,
    // The copies
    output wire [COPIES*W-1:0] q
);

  generate
    if (COPIES < 1 || W < 1 || (RESET != 0 && RESET != 1)) begin : g_check_params
      $fatal(1, "nh_dup_reg: COPIES and W at least 1, RESET 0 or 1");
    end
  endgenerate

  genvar i;
  generate
    for (i = 0; i < COPIES; i = i + 1) begin : g_copy
      reg [W-1:0] q_reg;
      if (RESET != 0) begin : g_reset
        (* keep *)
        always @(posedge clk) begin
          if (rst) begin
            q_reg <= {W{1'b0}};
          end else if (en) begin
            q_reg <= d[i*W+:W];
          end
        end
      end else begin : g_no_reset
        (* keep *)
        always @(posedge clk) begin
          if (en) begin
            q_reg <= d[i*W+:W];
          end
        end
      end
      assign q[i*W+:W] = q_reg;
    end
  endgenerate

  // rst is read only with RESET 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rst = rst;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
