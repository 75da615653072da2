// nh_pe_mul: operand links and multiplier of one processing element.
// Function: registers the A operand and the k-step flags (valid, first,
// last, bank) from the left and passes them to the right, registers the B
// operand from the top and passes it down (stage 1, the systolic links),
// and forms one 9-bit x 9-bit signed product per cycle (stage 2). The
// product, its valid and the k-step's first and bank flags go to the
// accumulator of the same PE (nh_pe_acc) through the PE pair (nh_pe_pair).
// Latency: one cycle per link; the product of a k-step is registered two
// cycles after its operands enter.
// Handshakes: none; the PE never stalls. A k-step without both operand
// valids is a bubble for this PE (no valid product).
`include "nh_defs.vh"

module nh_pe_mul #(
    parameter integer OPD_W = 9
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // A operand and k-step flags from the left neighbour or the row edge
    input  wire [  OPD_W-1:0] a_in,
    input  wire               a_valid_in,
    input  wire               k_valid_in,
    input  wire               k_first_in,
    input  wire               k_last_in,
    input  wire               k_bank_in,
    // A operand and k-step flags to the right neighbour
    output wire [  OPD_W-1:0] a_out,
    output wire               a_valid_out,
    output wire               k_valid_out,
    output wire               k_first_out,
    output wire               k_last_out,
    output wire               k_bank_out,
    // B operand from the upper neighbour or the column edge
    input  wire [  OPD_W-1:0] b_in,
    input  wire               b_valid_in,
    // B operand to the lower neighbour
    output wire [  OPD_W-1:0] b_out,
    output wire               b_valid_out,
    // Product toward the accumulator (stage 2 registers)
    output wire [2*OPD_W-1:0] prod,
    output wire               prod_valid,
    output wire               prod_k_valid,
    output wire               prod_k_first,
    output wire               prod_k_bank
);

  localparam integer PROD_W = 2 * OPD_W;

  generate
    if (OPD_W < 2) begin : g_check_params
      $fatal(1, "nh_pe_mul: OPD_W must be at least 2");
    end
  endgenerate

  // Stage 1: operand and flag registers (the systolic links)
  reg  [ OPD_W-1:0] a_reg;
  reg               a_valid_reg;
  reg               k_valid_reg;
  reg               k_first_reg;
  reg               k_last_reg;
  reg               k_bank_reg;
  reg  [ OPD_W-1:0] b_reg;
  reg               b_valid_reg;
  // Stage 2: product and its flags
  reg  [PROD_W-1:0] prod_reg;
  reg  [PROD_W-1:0] prod_next;
  reg               prod_valid_reg;
  reg               s2_valid_reg;
  reg               s2_first_reg;
  reg               s2_bank_reg;
  wire              mac_en;

  // Stage 1: valids are control state; operands and flags load only with a
  // valid k-step so idle cycles do not toggle the datapath.
  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      k_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= a_valid_in;
      k_valid_reg <= k_valid_in;
      b_valid_reg <= b_valid_in;
    end
  end

  always @(posedge clk) begin
    if (k_valid_in) begin
      k_first_reg <= k_first_in;
      k_last_reg  <= k_last_in;
      k_bank_reg  <= k_bank_in;
    end
  end

  always @(posedge clk) begin
    if (a_valid_in) begin
      a_reg <= a_in;
    end
  end

  always @(posedge clk) begin
    if (b_valid_in) begin
      b_reg <= b_in;
    end
  end

  // Stage 2: one 9x9 signed multiply. A k-step without both operands
  // contributes nothing (bubble).
  assign mac_en = k_valid_reg & a_valid_reg & b_valid_reg;

  always @* begin
    prod_next = $signed(a_reg) * $signed(b_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
      s2_valid_reg   <= 1'b0;
    end else begin
      prod_valid_reg <= mac_en;
      s2_valid_reg   <= k_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (mac_en) begin
      prod_reg <= prod_next;
    end
  end

  always @(posedge clk) begin
    if (k_valid_reg) begin
      s2_first_reg <= k_first_reg;
      s2_bank_reg  <= k_bank_reg;
    end
  end

  assign a_out        = a_reg;
  assign a_valid_out  = a_valid_reg;
  assign k_valid_out  = k_valid_reg;
  assign k_first_out  = k_first_reg;
  assign k_last_out   = k_last_reg;
  assign k_bank_out   = k_bank_reg;
  assign b_out        = b_reg;
  assign b_valid_out  = b_valid_reg;
  assign prod         = prod_reg;
  assign prod_valid   = prod_valid_reg;
  assign prod_k_valid = s2_valid_reg;
  assign prod_k_first = s2_first_reg;
  assign prod_k_bank  = s2_bank_reg;

endmodule
