// nh_opseq_smul: sequential shift-and-add multiplier for the address step
// constants of a command (for example dilation x row stride).
// Function: product = mcand * mplier modulo 2^AW, one multiplier bit per
// cycle: one AW-bit adder, no multiplier cell.
// Latency: MW cycles after start at most (fewer when the multiplier's upper
// bits are zero); done is high from then until the next start.
// Handshakes: start is a pulse; operands are sampled with it.
`include "nh_defs.vh"

module nh_opseq_smul #(
    parameter integer AW = 19,
    parameter integer MW = 16
) (
    // Clock and reset
    input  wire          clk,
    input  wire          rst,
    // Operation
    input  wire          start,
    input  wire [AW-1:0] mcand,
    input  wire [MW-1:0] mplier,
    output wire          done,
    output wire [AW-1:0] product
);

  generate
    if (AW < 2 || MW < 2) begin : g_check_params
      $fatal(1, "nh_opseq_smul: AW and MW must be at least 2");
    end
  endgenerate

  reg          busy_reg;
  reg          busy_next;
  reg [AW-1:0] acc_reg;
  reg [AW-1:0] acc_next;
  reg [AW-1:0] mc_reg;
  reg [AW-1:0] mc_next;
  reg [MW-1:0] mp_reg;
  reg [MW-1:0] mp_next;

  always @* begin
    busy_next = busy_reg;
    if (start) begin
      busy_next = 1'b1;
    end else if (busy_reg && mp_reg[MW-1:1] == {(MW - 1) {1'b0}}) begin
      busy_next = 1'b0;
    end
  end

  always @* begin
    acc_next = acc_reg;
    mc_next  = mc_reg;
    mp_next  = mp_reg;
    if (start) begin
      acc_next = {AW{1'b0}};
      mc_next  = mcand;
      mp_next  = mplier;
    end else if (busy_reg) begin
      if (mp_reg[0]) begin
        acc_next = acc_reg + mc_reg;
      end
      mc_next = {mc_reg[AW-2:0], 1'b0};
      mp_next = {1'b0, mp_reg[MW-1:1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
    end else begin
      busy_reg <= busy_next;
    end
  end

  always @(posedge clk) begin
    if (start || busy_reg) begin
      acc_reg <= acc_next;
      mc_reg  <= mc_next;
      mp_reg  <= mp_next;
    end
  end

  assign done    = ~busy_reg;
  assign product = acc_reg;

endmodule
