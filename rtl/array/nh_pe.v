// nh_pe: one processing element of the output-stationary MAC array.
// Function: one 9-bit x 9-bit signed multiply per cycle, accumulated modulo
// 2^32 into one of two accumulator banks. The A operand and the k-step flags
// (valid, first, last, bank) enter from the left and leave to the right one
// cycle later; the B operand and its valid enter from the top and leave to
// the bottom one cycle later. The drain shifts the bank named by dr_bank one
// step toward row 0 when dr_shift is high.
// Latency: operands are registered on entry (stage 1), the product is
// registered (stage 2), the sum is registered (stage 3); a sum is final the
// cycle after stage 3 of the tile's last k-step.
// Handshakes: none; the PE never stalls. A k-step without both operand valids
// is a bubble for this PE (its product is zero). The first k-step of a tile
// starts a new sum in its bank, valid product or not. The drain and the
// accumulation never address the same bank in one cycle (bank credits).
`include "nh_defs.vh"

module nh_pe #(
    parameter integer OPD_W = 9,
    parameter integer ACC_W = 32
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // A operand and k-step flags from the left neighbour or the row edge
    input  wire [OPD_W-1:0] a_in,
    input  wire             a_valid_in,
    input  wire             k_valid_in,
    input  wire             k_first_in,
    input  wire             k_last_in,
    input  wire             k_bank_in,
    // A operand and k-step flags to the right neighbour
    output wire [OPD_W-1:0] a_out,
    output wire             a_valid_out,
    output wire             k_valid_out,
    output wire             k_first_out,
    output wire             k_last_out,
    output wire             k_bank_out,
    // B operand from the upper neighbour or the column edge
    input  wire [OPD_W-1:0] b_in,
    input  wire             b_valid_in,
    // B operand to the lower neighbour
    output wire [OPD_W-1:0] b_out,
    output wire             b_valid_out,
    // Drain shift chain: sum of bank dr_bank from the PE below, to the PE above
    input  wire             dr_shift,
    input  wire             dr_bank,
    input  wire [ACC_W-1:0] dr_sum_in,
    output wire [ACC_W-1:0] dr_sum_out
);

  localparam integer PROD_W = 2 * OPD_W;

  generate
    if (OPD_W < 2 || ACC_W < PROD_W) begin : g_check_params
      $fatal(1, "nh_pe: OPD_W must be at least 2 and ACC_W at least 2*OPD_W");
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
  reg               prod_valid_next;
  reg               s2_valid_reg;
  reg               s2_first_reg;
  reg               s2_bank_reg;
  // Stage 3: the two accumulator banks
  reg  [ ACC_W-1:0] acc0_reg;
  reg  [ ACC_W-1:0] acc0_next;
  reg               acc0_en;
  reg  [ ACC_W-1:0] acc1_reg;
  reg  [ ACC_W-1:0] acc1_next;
  reg               acc1_en;
  reg  [ ACC_W-1:0] sum_term;
  reg  [ ACC_W-1:0] sum_base;
  reg  [ ACC_W-1:0] sum_new;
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
    prod_valid_next = mac_en;
    prod_next       = $signed(a_reg) * $signed(b_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      prod_valid_reg <= 1'b0;
      s2_valid_reg   <= 1'b0;
    end else begin
      prod_valid_reg <= prod_valid_next;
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

  // Stage 3: one 32-bit add. The first k-step of a tile replaces the bank's
  // sum; later k-steps add their product modulo 2^32.
  always @* begin
    sum_term = prod_valid_reg ? {{(ACC_W - PROD_W) {prod_reg[PROD_W-1]}}, prod_reg} :
        {ACC_W{1'b0}};
    sum_base = s2_bank_reg ? acc1_reg : acc0_reg;
    if (s2_first_reg) begin
      sum_base = {ACC_W{1'b0}};
    end
    sum_new = sum_base + sum_term;
  end

  // Bank writes: accumulation of the active bank, or one drain shift step
  // of the finished bank.
  always @* begin
    acc0_en   = 1'b0;
    acc0_next = sum_new;
    if (s2_valid_reg && !s2_bank_reg) begin
      acc0_en = s2_first_reg | prod_valid_reg;
    end else if (dr_shift && !dr_bank) begin
      acc0_en   = 1'b1;
      acc0_next = dr_sum_in;
    end
  end

  always @* begin
    acc1_en   = 1'b0;
    acc1_next = sum_new;
    if (s2_valid_reg && s2_bank_reg) begin
      acc1_en = s2_first_reg | prod_valid_reg;
    end else if (dr_shift && dr_bank) begin
      acc1_en   = 1'b1;
      acc1_next = dr_sum_in;
    end
  end

  always @(posedge clk) begin
    if (acc0_en) begin
      acc0_reg <= acc0_next;
    end
  end

  always @(posedge clk) begin
    if (acc1_en) begin
      acc1_reg <= acc1_next;
    end
  end

  assign a_out       = a_reg;
  assign a_valid_out = a_valid_reg;
  assign k_valid_out = k_valid_reg;
  assign k_first_out = k_first_reg;
  assign k_last_out  = k_last_reg;
  assign k_bank_out  = k_bank_reg;
  assign b_out       = b_reg;
  assign b_valid_out = b_valid_reg;
  assign dr_sum_out  = dr_bank ? acc1_reg : acc0_reg;

endmodule
