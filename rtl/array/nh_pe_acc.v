// nh_pe_acc: accumulator of one processing element, two banks.
// Function: adds the PE's product into the bank of its k-step modulo 2^32
// (stage 3): the first k-step of a tile starts a new sum (the product, or
// zero without a valid product), later k-steps add a valid product. In the
// cycles the operand sequencer's credits keep the bank idle, the drain
// shifts the bank named by dr_bank one step toward row 0 when dr_shift is
// high: the bank takes dr_sum_in, the sum of the PE DR_ROWS rows below.
// Latency: the sum of a k-step is registered one cycle after its product.
// Handshakes: none. The drain and the accumulation never address the same
// bank in one cycle (one credit per bank, checked by nh_array_chk).
`include "nh_defs.vh"

module nh_pe_acc #(
    parameter integer PROD_W = 18,
    parameter integer ACC_W  = 32
) (
    // Clock
    input  wire              clk,
    // Product of this PE's multiplier (stage 2 registers)
    input  wire [PROD_W-1:0] prod,
    input  wire              prod_valid,
    input  wire              prod_k_valid,
    input  wire              prod_k_first,
    input  wire              prod_k_bank,
    // Drain shift chain: sum of bank dr_bank from below, to the PE above
    input  wire              dr_shift,
    input  wire              dr_bank,
    input  wire [ ACC_W-1:0] dr_sum_in,
    output wire [ ACC_W-1:0] dr_sum_out
);

  generate
    if (PROD_W < 2 || ACC_W < PROD_W) begin : g_check_params
      $fatal(1, "nh_pe_acc: ACC_W must be at least PROD_W");
    end
  endgenerate

  reg [ACC_W-1:0] acc0_reg;
  reg [ACC_W-1:0] acc0_next;
  reg             acc0_en;
  reg [ACC_W-1:0] acc1_reg;
  reg [ACC_W-1:0] acc1_next;
  reg             acc1_en;
  reg [ACC_W-1:0] sum_term;
  reg [ACC_W-1:0] sum_base;
  reg [ACC_W-1:0] sum_new;

  // One 32-bit add. The first k-step of a tile replaces the bank's sum;
  // later k-steps add their product modulo 2^32.
  always @* begin
    sum_term = prod_valid ? {{(ACC_W - PROD_W) {prod[PROD_W-1]}}, prod} : {ACC_W{1'b0}};
    sum_base = prod_k_bank ? acc1_reg : acc0_reg;
    if (prod_k_first) begin
      sum_base = {ACC_W{1'b0}};
    end
    sum_new = sum_base + sum_term;
  end

  // Bank writes: accumulation of the active bank, or one drain shift step
  // of the finished bank. The banks are datapath registers with enables;
  // a tile's first k-step defines every sum, so none needs a reset.
  always @* begin
    acc0_en   = 1'b0;
    acc0_next = sum_new;
    if (prod_k_valid && !prod_k_bank) begin
      acc0_en = prod_k_first | prod_valid;
    end else if (dr_shift && !dr_bank) begin
      acc0_en   = 1'b1;
      acc0_next = dr_sum_in;
    end
  end

  always @* begin
    acc1_en   = 1'b0;
    acc1_next = sum_new;
    if (prod_k_valid && prod_k_bank) begin
      acc1_en = prod_k_first | prod_valid;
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

  assign dr_sum_out = dr_bank ? acc1_reg : acc0_reg;

endmodule
