// nh_pe_acc: accumulator of one processing element, two banks.
// Function: adds the PE's INT8 product into the bank of its k-step modulo
// 2^32 (stage 3): the first k-step of a tile starts a new sum (the product,
// or zero without a valid product), later k-steps add a valid product.
// Checksum injection XORs the mask into the first k-step's product term
// or into the last k-step's sum. For BF16 the bank registers hold the even
// partial sums E and two more registers the odd ones O, written by the
// pair's FP32 adder (fp_*) and read by it (rd_*). When dr_shift is high the
// drain shifts bank dr_bank of both chains one step toward row 0.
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
    input  wire              prod_k_last,
    input  wire              prod_k_inj,
    // Checksum injection: this PE's column is the chosen one
    input  wire              inj_sel,
    input  wire              inj_tgt,
    input  wire [ ACC_W-1:0] inj_mask,
    // BF16 partial sums: write from the FP32 adder, clear of O, read
    input  wire              fp_we,
    input  wire              fp_bank,
    input  wire              fp_odd,
    input  wire [ ACC_W-1:0] fp_data,
    input  wire              fp_oclr,
    input  wire              fp_eclr,
    input  wire              fp_oclr_bank,
    input  wire              rd_bank,
    input  wire              rd_odd,
    output reg  [ ACC_W-1:0] rd_data,
    // Drain shift chains: bank dr_bank from below, to the PE above
    input  wire              dr_shift,
    input  wire              dr_bank,
    input  wire [ ACC_W-1:0] dr_sum_in,
    output wire [ ACC_W-1:0] dr_sum_out,
    input  wire [ ACC_W-1:0] dr_odd_in,
    output wire [ ACC_W-1:0] dr_odd_out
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
  reg [ACC_W-1:0] odd0_reg;
  reg [ACC_W-1:0] odd0_next;
  reg             odd0_en;
  reg [ACC_W-1:0] odd1_reg;
  reg [ACC_W-1:0] odd1_next;
  reg             odd1_en;
  wire            inj_prod;
  wire            inj_acc;
  wire            acc_step;
  wire            fp_e_we;
  wire            fp_o_we;

  // Injection: the product term of the tile's first k-step or the sum of
  // its last k-step, in the chosen PE only (k_inj reaches one row).
  assign inj_prod = prod_k_valid & prod_k_inj & prod_k_first & inj_sel & ~inj_tgt;
  assign inj_acc  = prod_k_valid & prod_k_inj & prod_k_last & inj_sel & inj_tgt;
  assign acc_step = prod_k_first | prod_valid | inj_acc;
  assign fp_e_we  = fp_we & ~fp_odd;
  assign fp_o_we  = fp_we & fp_odd;

  // One 32-bit add. The first k-step of a tile replaces the bank's sum;
  // later k-steps add their product modulo 2^32.
  always @* begin
    sum_term = prod_valid ? {{(ACC_W - PROD_W) {prod[PROD_W-1]}}, prod} : {ACC_W{1'b0}};
    if (inj_prod) begin
      sum_term = sum_term ^ inj_mask;
    end
    sum_base = prod_k_bank ? acc1_reg : acc0_reg;
    if (prod_k_first) begin
      sum_base = {ACC_W{1'b0}};
    end
    sum_new = sum_base + sum_term;
    if (inj_acc) begin
      sum_new = sum_new ^ inj_mask;
    end
  end

  // Bank writes: INT8 accumulation of the active bank, a BF16 partial sum
  // E, or one drain shift step of the finished bank. The format changes
  // only between commands and the credits keep the drain off an active
  // bank, so at most one source writes a bank in a cycle (nh_array_chk).
  // The banks are datapath registers with enables; a tile's first k-step
  // defines every sum, so none needs a reset.
  always @* begin
    acc0_en   = 1'b0;
    acc0_next = sum_new;
    if (prod_k_valid && !prod_k_bank) begin
      acc0_en = acc_step;
    end else if (fp_e_we && !fp_bank) begin
      acc0_en   = 1'b1;
      acc0_next = fp_data;
    end else if (fp_eclr && !fp_oclr_bank) begin
      acc0_en   = 1'b1;
      acc0_next = {ACC_W{1'b0}};
    end else if (dr_shift && !dr_bank) begin
      acc0_en   = 1'b1;
      acc0_next = dr_sum_in;
    end
  end

  always @* begin
    acc1_en   = 1'b0;
    acc1_next = sum_new;
    if (prod_k_valid && prod_k_bank) begin
      acc1_en = acc_step;
    end else if (fp_e_we && fp_bank) begin
      acc1_en   = 1'b1;
      acc1_next = fp_data;
    end else if (fp_eclr && fp_oclr_bank) begin
      acc1_en   = 1'b1;
      acc1_next = {ACC_W{1'b0}};
    end else if (dr_shift && dr_bank) begin
      acc1_en   = 1'b1;
      acc1_next = dr_sum_in;
    end
  end

  // Odd partial sums: the tile's first k-step clears O of its bank (+0, and
  // E when that k-step has no valid operands: fp_eclr above),
  // later odd k-steps write it, the drain shifts it with the even chain.
  always @* begin
    odd0_en   = 1'b0;
    odd0_next = fp_data;
    if (fp_o_we && !fp_bank) begin
      odd0_en = 1'b1;
    end else if (fp_oclr && !fp_oclr_bank) begin
      odd0_en   = 1'b1;
      odd0_next = {ACC_W{1'b0}};
    end else if (dr_shift && !dr_bank) begin
      odd0_en   = 1'b1;
      odd0_next = dr_odd_in;
    end
  end

  always @* begin
    odd1_en   = 1'b0;
    odd1_next = fp_data;
    if (fp_o_we && fp_bank) begin
      odd1_en = 1'b1;
    end else if (fp_oclr && fp_oclr_bank) begin
      odd1_en   = 1'b1;
      odd1_next = {ACC_W{1'b0}};
    end else if (dr_shift && dr_bank) begin
      odd1_en   = 1'b1;
      odd1_next = dr_odd_in;
    end
  end

  always @(posedge clk) begin
    if (odd0_en) begin
      odd0_reg <= odd0_next;
    end
  end

  always @(posedge clk) begin
    if (odd1_en) begin
      odd1_reg <= odd1_next;
    end
  end

  // Partial-sum read of the pair's FP32 adder (its stage 1).
  always @* begin
    case ({
      rd_odd, rd_bank
    })
      2'b00:   rd_data = acc0_reg;
      2'b01:   rd_data = acc1_reg;
      2'b10:   rd_data = odd0_reg;
      default: rd_data = odd1_reg;
    endcase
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
  assign dr_odd_out = dr_bank ? odd1_reg : odd0_reg;

endmodule
