// nh_delay_line: delay line of DEPTH registers with a valid bit per stage.
// Function: in_valid and in_data leave on out_valid and out_data DEPTH
// cycles later (DEPTH 0: the inputs themselves, no register). The valid
// bits are control state, cleared by rst; a data stage loads only when the
// stage before it holds a valid entry (the first stage: when in_valid is
// high), so the data of a bubble is not moved and a stage's data is
// defined whenever its valid bit is set.
// Latency: DEPTH cycles.
// Handshakes: none (valid per stage, never stalls).
`include "nh_defs.vh"

module nh_delay_line #(
    parameter integer W     = 8,
    parameter integer DEPTH = 1
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Input entry
    input  wire         in_valid,
    input  wire [W-1:0] in_data,
    // Entry DEPTH cycles later
    output wire         out_valid,
    output wire [W-1:0] out_data
);

  generate
    if (W < 1 || DEPTH < 0) begin : g_check_params
      $fatal(1, "nh_delay_line: W at least 1, DEPTH at least 0");
    end
  endgenerate

  generate
    if (DEPTH == 0) begin : g_direct
      assign out_valid = in_valid;
      assign out_data  = in_data;
      // Nothing is registered without stages.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_clk = clk ^ rst;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_line
      reg  [    W-1:0] data_reg  [0:DEPTH-1];
      reg  [DEPTH-1:0] valid_reg;
      wire [DEPTH-1:0] valid_next;
      integer i;
      if (DEPTH == 1) begin : g_one
        assign valid_next = in_valid;
      end else begin : g_more
        assign valid_next = {valid_reg[DEPTH-2:0], in_valid};
      end
      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= {DEPTH{1'b0}};
        end else begin
          valid_reg <= valid_next;
        end
      end
      always @(posedge clk) begin
        if (in_valid) begin
          data_reg[0] <= in_data;
        end
        for (i = 1; i < DEPTH; i = i + 1) begin
          if (valid_reg[i-1]) begin
            data_reg[i] <= data_reg[i-1];
          end
        end
      end
      assign out_valid = valid_reg[DEPTH-1];
      assign out_data  = data_reg[DEPTH-1];
    end
  endgenerate

endmodule
