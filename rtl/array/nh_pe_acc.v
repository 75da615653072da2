// nh_pe_acc: accumulator of one processing element, two banks.
// Function: adds the PE's INT8 product into the bank of its k-step modulo
// 2^32 (stage 3): the first k-step of a tile starts a new sum (the product,
// or zero without a valid product), later k-steps add a valid product.
// Checksum injection XORs the mask into the first k-step's product term
// or into the last k-step's sum. An INT4 k-step also adds the second
// product (prod1) into the bank's odd register through a second 32-bit
// adder (the PE's second output). For BF16 the bank registers hold the even
// partial sums E and two more registers the odd ones O, written by the
// pair's FP32 adder or cleared to +0 (fp_*) and read by it (rd_*). When
// dr_shift is high the drain shifts bank dr_bank of both chains one step
// toward row 0; each bank has its own chain, so the PE needs no bank
// select on its drain output (the array selects at its top rows).
// Latency: the sum of a k-step is registered one cycle after its product.
// Handshakes: none. The drain and the accumulation never address the same
// bank in one cycle (one credit per bank, checked by nh_array_chk), and an
// INT8 sum and a BF16 write never fall in one cycle (the format changes
// only between commands, whose k-steps do not overlap).
`include "nh_defs.vh"

module nh_pe_acc #(
    parameter integer PROD_W  = 18,
    parameter integer PROD1_W = 14,
    parameter integer ACC_W   = 32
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
    input  wire              prod_k_i4,
    // Second INT4 product (a x w1) of the same k-step
    input  wire [PROD1_W-1:0] prod1,
    // Checksum injection: this PE's column is the chosen one
    input  wire              inj_sel,
    input  wire              inj_tgt,
    input  wire [ ACC_W-1:0] inj_mask,
    // BF16 partial sums: one write per cycle (an adder result, or +0 into
    // the partial sums that a tile's first k-step clears), and the read
    input  wire              fp_we,
    input  wire              fp_bank,
    input  wire              fp_wr_e,
    input  wire              fp_wr_o,
    input  wire              fp_zero,
    input  wire [ ACC_W-1:0] fp_data,
    // (zero when rd_en is low, so the pair ORs the two PEs' reads)
    input  wire              rd_en,
    input  wire              rd_bank,
    input  wire              rd_odd,
    output wire [ ACC_W-1:0] rd_data,
    // Drain shift chains, one per bank (bank 0 in the low half): from the
    // same bank of the PE below, to the PE above
    input  wire                dr_shift,
    input  wire                dr_bank,
    input  wire [2*ACC_W-1:0] dr_sum_in,
    output wire [2*ACC_W-1:0] dr_sum_out,
    input  wire [2*ACC_W-1:0] dr_odd_in,
    output wire [2*ACC_W-1:0] dr_odd_out
);

  localparam integer BANKS = 2;

  generate
    if (PROD_W < 2 || PROD1_W < 2 || ACC_W < PROD_W || ACC_W < PROD1_W) begin : g_check_params
      $fatal(1, "nh_pe_acc: ACC_W must be at least PROD_W and PROD1_W");
    end
  endgenerate

  reg  [ACC_W-1:0] sum_term;
  reg  [ACC_W-1:0] sum_base;
  reg  [ACC_W-1:0] sum_new;
  wire [      3:0] rd_sel;
  wire [ACC_W-1:0] wr_data;
  wire [ACC_W-1:0] sum_add;
  // The carry out of the add is dropped: sums wrap modulo 2^32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire             sum_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             inj_prod;
  wire             inj_acc;
  wire             acc_step;
  // Second INT4 sum: the odd register of the k-step's bank plus prod1
  reg  [ACC_W-1:0] sum1_term;
  wire [ACC_W-1:0] sum1_base;
  wire [ACC_W-1:0] sum1_add;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             sum1_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire             i4_step;
  wire [ACC_W-1:0] wr_odd_data;

  // Injection: the product term of the tile's first k-step or the sum of
  // its last k-step, in the chosen PE only (k_inj reaches one row).
  assign inj_prod = prod_k_valid & prod_k_inj & prod_k_first & inj_sel & ~inj_tgt;
  assign inj_acc  = prod_k_valid & prod_k_inj & prod_k_last & inj_sel & inj_tgt;
  assign acc_step = prod_k_valid & (prod_k_first | prod_valid | inj_acc);

  // One bank read serves both formats, an AND-OR select with one-hot
  // terms: in an INT8 step the INT8 adder's bank (nothing on the tile's
  // first k-step, whose base is zero), otherwise the FP32 adder's partial
  // sum (E or O of bank rd_bank, or nothing). No BF16 read falls in an
  // INT8 step (the format changes only between commands); the pair uses
  // rd_data only for an FP32 addition.
  assign rd_sel = prod_k_valid ?
      {2'b00, ~prod_k_first & prod_k_bank, ~prod_k_first & ~prod_k_bank} :
      {rd_en & rd_odd & rd_bank, rd_en & rd_odd & ~rd_bank, rd_en & ~rd_odd & rd_bank,
       rd_en & ~rd_odd & ~rd_bank};
  assign rd_data = (g_bank[0].even_reg & {ACC_W{rd_sel[0]}}) |
      (g_bank[1].even_reg & {ACC_W{rd_sel[1]}}) | (g_bank[0].odd_reg & {ACC_W{rd_sel[2]}}) |
      (g_bank[1].odd_reg & {ACC_W{rd_sel[3]}});

  // One 32-bit add. The first k-step of a tile replaces the bank's sum;
  // later k-steps add their product modulo 2^32.
  always @* begin
    sum_term = prod_valid ? {{(ACC_W - PROD_W) {prod[PROD_W-1]}}, prod} : {ACC_W{1'b0}};
    sum_base = rd_data;
  end

  // Both injection targets XOR the mask into the sum the k-step writes: on
  // the first k-step the base is zero, so 0 + (term ^ mask) is
  // (0 + term) ^ mask, the product term's injection; on the last k-step it
  // is the accumulator's.
  always @* begin
    sum_new = sum_add;
    if (inj_prod || inj_acc) begin
      sum_new = sum_new ^ inj_mask;
    end
  end

  // The add has most of the stage's time (a prefix network of few cells).
  nh_add_bk #(
      .W(ACC_W)
  ) u_add (
      .a (sum_base),
      .b (sum_term),
      .ci(1'b0),
      .s (sum_add),
      .co(sum_carry)
  );

  // Write data of the cycle: the INT8 sum, or the BF16 adder result (+0 for
  // a clear).
  assign wr_data = prod_k_valid ? sum_new : (fp_data & {ACC_W{~fp_zero}});

  // INT4: the second sum, written with the first into the odd register of
  // the same bank. Its base is zero on the tile's first k-step; without a
  // valid product it adds zero. No BF16 write falls in an INT4 step (the
  // format changes only between commands).
  assign i4_step   = acc_step & prod_k_i4;
  assign sum1_base = prod_k_first ? {ACC_W{1'b0}} :
      (prod_k_bank ? g_bank[1].odd_reg : g_bank[0].odd_reg);

  always @* begin
    sum1_term = prod_valid ? {{(ACC_W - PROD1_W) {prod1[PROD1_W-1]}}, prod1} : {ACC_W{1'b0}};
  end

  nh_add_bk #(
      .W(ACC_W)
  ) u_add1 (
      .a (sum1_base),
      .b (sum1_term),
      .ci(1'b0),
      .s (sum1_add),
      .co(sum1_carry)
  );

  assign wr_odd_data = prod_k_valid ? sum1_add : (fp_data & {ACC_W{~fp_zero}});

  // Bank registers: a write of the cycle (INT8 sum or BF16 even partial
  // sum; BF16 odd partial sum) or one drain shift step of the finished
  // bank. The credits keep the drain off a bank being written
  // (nh_array_chk). Each register is on its own gated clock (nh_cg_reg,
  // enabled by its write or shift), so it has no hold multiplexer; a
  // tile's first k-step defines every sum, so none needs a reset.
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire shift_b = dr_shift & (dr_bank == b);
      wire wr_even = (acc_step & (prod_k_bank == b)) | (fp_we & fp_wr_e & (fp_bank == b));
      wire wr_odd = (i4_step & (prod_k_bank == b)) | (fp_we & fp_wr_o & (fp_bank == b));
      wire [ACC_W-1:0] even_reg;
      wire [ACC_W-1:0] odd_reg;

      nh_cg_reg #(
          .W(ACC_W)
      ) u_even_reg (
          .clk(clk),
          .en (wr_even | shift_b),
          .d  (wr_even ? wr_data : dr_sum_in[b*ACC_W+:ACC_W]),
          .q  (even_reg)
      );

      nh_cg_reg #(
          .W(ACC_W)
      ) u_odd_reg (
          .clk(clk),
          .en (wr_odd | shift_b),
          .d  (wr_odd ? wr_odd_data : dr_odd_in[b*ACC_W+:ACC_W]),
          .q  (odd_reg)
      );

      assign dr_sum_out[b*ACC_W+:ACC_W] = even_reg;
      assign dr_odd_out[b*ACC_W+:ACC_W] = odd_reg;
    end
  endgenerate

endmodule
