// nh_pe_bf16: BF16 multiply-accumulate datapath shared by the two PEs of a
// pair. Function: in the cycle a PE's high beat is in stage 1 (never both
// PEs in one cycle: the right PE sees every beat one cycle after the left,
// and a high beat always follows a low beat), forms the exact FP32 product
// of its two BF16 operands (DAZ inputs, overflow to infinity, flush to zero,
// canonical NaN) into the pair's product register, with the PE, bank and
// partial-sum parity. The FP32 adder (nh_fp32_add) then forms
// fl(partial + product), reading E or O of that PE and bank in its stage 1
// (+0 on the tile's first k-step) and writing the result back from its
// stage 4. The first k-step clears O of its bank, and E too when it has no
// valid operands (then no addition is issued, so a later k-step of the
// same parity two beats on, as in DWCONV, reads the cleared E). Parity per
// output: the first k-step uses E, each later k-step with valid operands
// uses and toggles it; a k-step without valid operands changes nothing.
// Latency: product register 1 cycle after the high beat's stage 1; the
// partial sum is written at the end of the fourth cycle after that, and
// read again at the earliest four cycles after it was read.
// Handshakes: none.
`include "nh_defs.vh"

module nh_pe_bf16 #(
    parameter integer ACC_W = 32
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    // High-beat operands of the two PEs (index 0 left, 1 right)
    input  wire [      1:0] bf_valid,
    input  wire [      1:0] bf_ops,
    input  wire [      1:0] bf_first,
    input  wire [      1:0] bf_bank,
    input  wire [     15:0] bf_a_hi,
    input  wire [     15:0] bf_b_hi,
    input  wire [      1:0] bf_a_e0,
    input  wire [      1:0] bf_b_e0,
    input  wire [      1:0] bf_a_mnz,
    input  wire [      1:0] bf_b_mnz,
    input  wire [     31:0] bf_prod,
    // Partial-sum read (both PEs get the same select) and write
    output wire             rd_bank,
    output wire             rd_odd,
    input  wire [2*ACC_W-1:0] rd_data,
    output wire [      1:0] fp_we,
    output wire             fp_bank,
    output wire             fp_odd,
    output wire [ACC_W-1:0] fp_data,
    output wire [      1:0] fp_oclr,
    output wire [      1:0] fp_eclr,
    output wire             fp_oclr_bank
);

  localparam [31:0] QNAN = 32'h7FC0_0000;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam [9:0] EXP_BIAS = 10'd127;
  localparam integer TAG_W = 3;

  generate
    if (ACC_W != 32) begin : g_check_params
      $fatal(1, "nh_pe_bf16: ACC_W must be 32 (FP32 partial sums)");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Product former on the PE whose high beat is in stage 1
  // -------------------------------------------------------------------------
  wire        sel = bf_valid[1];
  wire        hv = |bf_valid;
  wire [ 7:0] a_hi = sel ? bf_a_hi[15:8] : bf_a_hi[7:0];
  wire [ 7:0] b_hi = sel ? bf_b_hi[15:8] : bf_b_hi[7:0];
  wire [ 7:0] ea = {a_hi[6:0], bf_a_e0[sel]};
  wire [ 7:0] eb = {b_hi[6:0], bf_b_e0[sel]};
  wire [15:0] mprod = sel ? bf_prod[31:16] : bf_prod[15:0];
  wire        p_sign = a_hi[7] ^ b_hi[7];
  wire        a_zero = (ea == 8'd0);
  wire        b_zero = (eb == 8'd0);
  wire        a_inf = (ea == EXP_MAX) & ~bf_a_mnz[sel];
  wire        b_inf = (eb == EXP_MAX) & ~bf_b_mnz[sel];
  wire        a_nan = (ea == EXP_MAX) & bf_a_mnz[sel];
  wire        b_nan = (eb == EXP_MAX) & bf_b_mnz[sel];
  // Biased exponent of the exact product: ea + eb - 127, plus one when the
  // significand product is in [2, 4). Range -125..382 (10-bit signed).
  wire [ 9:0] p_exp = {2'b00, ea} + {2'b00, eb} + {9'd0, mprod[15]} - EXP_BIAS;
  wire [22:0] p_frac = mprod[15] ? {mprod[14:0], 8'd0} : {mprod[13:0], 9'd0};
  wire        p_over = ~p_exp[9] & (p_exp[8:0] >= {1'b0, EXP_MAX});
  wire        p_under = p_exp[9] | (p_exp == 10'd0);
  reg  [31:0] prod_fp;

  always @* begin
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      prod_fp = QNAN;
    end else if (a_inf || b_inf || p_over) begin
      prod_fp = {p_sign, EXP_MAX, 23'd0};
    end else if (a_zero || b_zero || p_under) begin
      prod_fp = {p_sign, 31'd0};
    end else begin
      prod_fp = {p_sign, p_exp[7:0], p_frac};
    end
  end

  // Parity per output and the issue decision
  reg  [1:0] par_reg;
  reg  [1:0] par_next;
  wire       first = bf_first[sel];
  wire       ops = bf_ops[sel];
  wire       issue = hv & ops;
  wire       odd = ~first & par_reg[sel];

  always @* begin
    par_next = par_reg;
    if (hv) begin
      if (first) begin
        par_next[sel] = ops;
      end else if (ops) begin
        par_next[sel] = ~par_reg[sel];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      par_reg <= 2'b00;
    end else begin
      par_reg <= par_next;
    end
  end

  // Product register (k-steps with valid operands), and the clear of the
  // tile's first k-step: O always, E when no addition writes it.
  reg        f_valid_reg;
  reg        init_valid_reg;
  reg        init_pe_reg;
  reg        init_bank_reg;
  reg        init_e_reg;
  reg        f_pe_reg;
  reg        f_bank_reg;
  reg        f_odd_reg;
  reg        f_first_reg;
  reg [31:0] f_prod_reg;

  always @(posedge clk) begin
    if (rst) begin
      f_valid_reg    <= 1'b0;
      init_valid_reg <= 1'b0;
    end else begin
      f_valid_reg    <= issue;
      init_valid_reg <= hv & first;
    end
  end

  always @(posedge clk) begin
    if (hv && first) begin
      init_pe_reg   <= sel;
      init_bank_reg <= bf_bank[sel];
      init_e_reg    <= ~ops;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      f_pe_reg    <= sel;
      f_bank_reg  <= bf_bank[sel];
      f_odd_reg   <= odd;
      f_first_reg <= first;
      f_prod_reg  <= prod_fp;
    end
  end

  // -------------------------------------------------------------------------
  // Accumulate: fl(partial + product), partial = +0 on the first k-step
  // -------------------------------------------------------------------------
  wire [      31:0] part = f_pe_reg ? rd_data[ACC_W+:ACC_W] : rd_data[0+:ACC_W];
  wire [      31:0] base = f_first_reg ? 32'd0 : part;
  wire              sum_valid;
  wire [      31:0] sum;
  wire [TAG_W-1:0]  sum_tag;

  nh_fp32_add #(
      .TAG_W(TAG_W)
  ) u_add (
      .clk      (clk),
      .rst      (rst),
      .in_valid (f_valid_reg),
      .in_a     (base),
      .in_b     (f_prod_reg),
      .in_tag   ({f_pe_reg, f_bank_reg, f_odd_reg}),
      .out_valid(sum_valid),
      .out_sum  (sum),
      .out_tag  (sum_tag)
  );

  assign rd_bank      = f_bank_reg;
  assign rd_odd       = f_odd_reg;
  assign fp_we        = {sum_valid & sum_tag[2], sum_valid & ~sum_tag[2]};
  assign fp_bank      = sum_tag[1];
  assign fp_odd       = sum_tag[0];
  assign fp_data      = sum;
  assign fp_oclr      = {init_valid_reg & init_pe_reg, init_valid_reg & ~init_pe_reg};
  assign fp_eclr      = fp_oclr & {2{init_e_reg}};
  assign fp_oclr_bank = init_bank_reg;

endmodule
