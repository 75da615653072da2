// nh_cp_ls_dly: delay line of the command processor's lockstep comparator.
// Delays d by DEPTH clk cycles. A control line (PAYLOAD 0) is reset to 0 and
// shifts every cycle; vld is not used. A payload line (PAYLOAD 1) is
// datapath without reset: stage k loads only when the valid that travels
// beside it (vld, through a reset chain of DEPTH - 1 flops) enters it, so q
// holds the payload that came with the last valid to reach the end of the
// line and is read only while the delayed valid is high.
// Latency: DEPTH cycles. Handshakes: none.
module nh_cp_ls_dly #(
    parameter integer W       = 1,
    parameter integer DEPTH   = 2,
    parameter integer PAYLOAD = 0
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Valid that qualifies d (payload lines only)
    input  wire         vld,
    // Line input and output
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  generate
    if (W < 1 || DEPTH < 2 || DEPTH > 8 || (PAYLOAD != 0 && PAYLOAD != 1)) begin : g_bad_params
      $fatal(1, "nh_cp_ls_dly: W >= 1, DEPTH 2..8 and PAYLOAD 0 or 1");
    end
  endgenerate

  // Stage k at [k*W +: W]; the last stage drives q.
  reg [W*DEPTH-1:0] line_reg;

  generate
    if (PAYLOAD != 0) begin : g_payload
      // vld_reg[k] is the valid that entered stage k in the previous cycle:
      // the load enable of stage k+1.
      reg  [DEPTH-2:0] vld_reg;
      wire [DEPTH-1:0] load;

      assign load = {vld_reg, vld};

      always @(posedge clk) begin
        if (rst) begin
          vld_reg <= {(DEPTH - 1) {1'b0}};
        end else begin
          vld_reg <= load[DEPTH-2:0];
        end
      end

      genvar gk;
      always @(posedge clk) begin
        if (load[0]) begin
          line_reg[0+:W] <= d;
        end
      end

      for (gk = 1; gk < DEPTH; gk = gk + 1) begin : g_stage
        always @(posedge clk) begin
          if (load[gk]) begin
            line_reg[gk*W+:W] <= line_reg[(gk-1)*W+:W];
          end
        end
      end
    end else begin : g_control
      wire unused_vld;

      assign unused_vld = vld;

      always @(posedge clk) begin
        if (rst) begin
          line_reg <= {(W * DEPTH) {1'b0}};
        end else begin
          line_reg <= {line_reg[W*(DEPTH-1)-1:0], d};
        end
      end
    end
  endgenerate

  assign q = line_reg[W*(DEPTH-1)+:W];

endmodule
