// nh_pe_bf16: BF16 multiply-accumulate datapath shared by the two PEs of a
// pair. Function: in the cycle a PE's high beat is in stage 1 (never both
// PEs in one cycle: the right PE sees every beat one cycle after the left,
// and a high beat always follows a low beat), forms the exact FP32 product
// of its two BF16 operands (DAZ inputs, overflow to infinity, flush to zero,
// canonical NaN) into the pair's product register, with the PE, bank and
// partial-sum parity. The FP32 adder (nh_fp32_add, one register after its
// alignment and add) forms fl(partial + product) in two clock stages: it
// reads E or O of that PE and bank in the first (+0 on the tile's first
// k-step) and writes the result back at the end of the second. The first
// k-step clears O of its bank, and E too when it has no valid operands (no
// addition is issued then, so a later k-step of the same parity, as in
// DWCONV, reads the cleared E). Parity per output: the first k-step uses
// E, each later k-step with valid operands uses and toggles it; a k-step
// without valid operands changes nothing.
// Latency: product register 1 cycle after the high beat's stage 1; the
// partial sum is written at the end of the second cycle after that, and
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
    // Partial-sum read: the PE read (none on the first k-step, whose base
    // is +0), and the bank and parity (both PEs get the same select)
    output wire [      1:0] rd_en,
    output wire             rd_bank,
    output wire             rd_odd,
    input  wire [2*ACC_W-1:0] rd_data,
    // Partial-sum write per PE: an adder result, or a clear (+0); the
    // data is shared, the clear forces it to zero in the PE
    output wire [      1:0] fp_we,
    output wire [      1:0] fp_bank,
    output wire [      1:0] fp_wr_e,
    output wire [      1:0] fp_wr_o,
    output wire [      1:0] fp_zero,
    output wire [ACC_W-1:0] fp_data
);

  localparam [31:0] QNAN = 32'h7FC0_0000;
  localparam [7:0] EXP_MAX = 8'hFF;
  // Product exponent sum limits (e_sum = ea + eb + carry, bias 127 once
  // too many) and the rebias constant: see the product former.
  localparam [8:0] E_SUM_OVER = 9'd382;
  localparam [8:0] E_SUM_UNDER = 9'd127;
  localparam [7:0] EXP_REBIAS = 8'd129;
  localparam integer TAG_W = 3;
  // Adder stage registers: only the one after the alignment and add.
  localparam [2:0] ADD_REGS = 3'b010;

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
  // Biased exponent of the exact product: e_sum - 127, where e_sum = ea +
  // eb plus one when the significand product is in [2, 4) (0..511). It
  // overflows at 255 and above (e_sum >= 382) and underflows at 0 and below
  // (e_sum <= 127); in range its 8 bits are (e_sum - 127) mod 256, that is
  // e_sum + 129 mod 256.
  wire [ 8:0] e_sum;
  wire [ 7:0] p_exp = e_sum[7:0] + EXP_REBIAS;
  wire [22:0] p_frac = mprod[15] ? {mprod[14:0], 8'd0} : {mprod[13:0], 9'd0};
  wire        p_over = (e_sum >= E_SUM_OVER);
  wire        p_under = (e_sum <= E_SUM_UNDER);

  nh_add_bk #(
      .W(8)
  ) u_exp_add (
      .a (ea),
      .b (eb),
      .ci(mprod[15]),
      .s (e_sum[7:0]),
      .co(e_sum[8])
  );
  reg [31:0] prod_fp;

  always @* begin
    if (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf)) begin
      prod_fp = QNAN;
    end else if (a_inf || b_inf || p_over) begin
      prod_fp = {p_sign, EXP_MAX, 23'd0};
    end else if (a_zero || b_zero || p_under) begin
      prod_fp = {p_sign, 31'd0};
    end else begin
      prod_fp = {p_sign, p_exp, p_frac};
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
  wire        f_pe_reg;
  wire        f_bank_reg;
  wire        f_odd_reg;
  wire        f_first_reg;
  wire [31:0] f_prod_reg;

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

  // The product register is on a gated clock (nh_cg_reg: no hold
  // multiplexer).
  nh_cg_reg #(
      .W(36)
  ) u_f_reg (
      .clk(clk),
      .en (issue),
      .d  ({sel, bf_bank[sel], odd, first, prod_fp}),
      .q  ({f_pe_reg, f_bank_reg, f_odd_reg, f_first_reg, f_prod_reg})
  );

  // -------------------------------------------------------------------------
  // Accumulate: fl(partial + product), partial = +0 on the first k-step
  // -------------------------------------------------------------------------
  // The PE not read, and both on the first k-step, return zero.
  wire [      31:0] base = rd_data[ACC_W+:ACC_W] | rd_data[0+:ACC_W];
  wire              sum_valid;
  wire [      31:0] sum;
  wire [TAG_W-1:0]  sum_tag;

  nh_fp32_add #(
      .TAG_W     (TAG_W),
      .STAGE_REGS(ADD_REGS)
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

  // Writes per PE. A PE's clear (the cycle after its first k-step's high
  // beat) and an adder result for the same PE (two cycles after one of its
  // high beats) never fall in one cycle: its high beats are at least two
  // cycles apart (nh_pe_bf16_chk).
  wire [1:0] add_we = {sum_valid & sum_tag[2], sum_valid & ~sum_tag[2]};
  wire [1:0] clr_we = {init_valid_reg & init_pe_reg, init_valid_reg & ~init_pe_reg};

  assign rd_en   = {~f_first_reg & f_pe_reg, ~f_first_reg & ~f_pe_reg};
  assign rd_bank = f_bank_reg;
  assign rd_odd  = f_odd_reg;
  assign fp_we   = add_we | clr_we;
  assign fp_zero = clr_we;
  assign fp_data = sum;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_wr
      assign fp_bank[p] = clr_we[p] ? init_bank_reg : sum_tag[1];
      assign fp_wr_e[p] = clr_we[p] ? init_e_reg : ~sum_tag[0];
      assign fp_wr_o[p] = clr_we[p] | sum_tag[0];
    end
  endgenerate

endmodule
