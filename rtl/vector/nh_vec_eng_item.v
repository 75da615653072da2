// nh_vec_eng_item: lane operands and store information of VEC items.
// Function: per lane x and m, a of t = fl(fl(x * m) + a) (a function's first
// pass: its argument; SOFTMAX and LAYERNORM passes from the row scalars) or
// the REQUANT record (bias, multiplier, shift); the item's row addresses,
// column counts and, for a transposed store, the element offsets.
// Handshakes: none; the outputs follow the joined vector and are taken with
// it (take_n).
// Latency: combinational from the joined vector and the row counters, which
// advance with each item taken.
// Abort: the row counters restart at the next eng_start.
`include "nh_defs.vh"

module nh_vec_eng_item #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer RPV = VEC_LANES / ARRAY_COLS,
    parameter integer TC_W = $clog2(VEC_LANES + 1),
    parameter integer VL = VEC_LANES,
    parameter integer NPV = 4
) (
    // Clock, reset and abort
    input wire clk,
    // Command: descriptor sampled at eng_load (acceptance), walks started at eng_start (the next
    // cycle)
    input wire eng_start,
    // Command fields and row passes (nh_vec_eng)
    input wire [31:0] bias_reg,
    input wire [WADDR_W-1:0] c_stride_reg,
    input wire [WADDR_W-1:0] c_word_reg,
    input wire [15:0] cols_reg,
    input wire it_end,
    input wire it_wr,
    input wire k_red,
    input wire k_row,
    input wire k_rq,
    input wire op_add,
    input wire op_aff,
    input wire op_exp,
    input wire op_mul,
    input wire pcol_reg,
    input wire [31:0] red_out_value,
    input wire [31:0] rp_neg_c,
    // Row scalar of stream 2's row (LAYERNORM's rs: the m of its AM pass 3)
    input wire [31:0] rp_s,
    // The item is a SOFTMAX pass 1 item of stream 1 (B's vector)
    input wire it_s1,
    input wire [31:0] scale_reg,
    input wire take_n,
    // Multi-pass function items: SILU (three passes), GELU (six passes)
    input wire k_gelu,
    input wire k_silu,
    // Row operations: SOFTMAX, LAYERNORM; an item's pass code (nh_vec_mpass), whether it writes no
    // slot (passes 1 and 2), and the operands of its re-entries: the row scalar (rl or rs) and
    // LAYERNORM's gamma and beta
    input wire k_smax,
    output reg [VEC_LANES*32-1:0] it_g,
    output reg [VEC_LANES*32-1:0] it_b,
    // Command constants (held from eng_load to the completion): path, output format and the output
    // stage's constants, FP32 clip
    input wire k_trans,
    // Operand walks (nh_vec_eng_walk)
    input wire [2*VL*32-1:0] c_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [1:0] c_row_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [1:0] o_sz,
    input wire [NPV*VL*32-1:0] pflat,
    // A's first vector of the command enters its conversion's second register in the next cycle
    // (the elementwise first item may then be valid; nh_vector reserves that cycle)
    output reg [VEC_LANES*32-1:0] it_x,
    output reg [VEC_LANES*32-1:0] it_m,
    output reg [VEC_LANES*32-1:0] it_a,
    output reg [VEC_LANES*6-1:0] it_shift,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    // Transposed store: element k at it_row_word[0] + t_koff[k], byte offset it_boff, elements
    // below it_tcnt
    output wire [2:0] it_boff,
    output wire [TC_W-1:0] it_tcnt,
    output reg [VEC_LANES*WADDR_W-1:0] t_koff,
    // Transposed store of whole words: row groups of 2^k_glg rows, ROWS;
    // the item's group fields (corner-turn buffer)
    input wire k_tct,
    input wire [1:0] k_glg,
    input wire [15:0] rows_reg,
    output wire it_ct,
    output wire [2:0] it_ctk,
    output wire it_ctf,
    output wire it_cte,
    output wire [3:0] it_ctv
);

  localparam integer AC = ARRAY_COLS;
  localparam integer CB_W = 19;
  localparam integer CC_W = 17;
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;
  localparam [31:0] FP_LOG2E = 32'h3FB8_AA3B;
  localparam [31:0] FP_NLOG2E = 32'hBFB8_AA3B;
  localparam [1:0] SZ1 = 2'd0;
  localparam [1:0] SZ2 = 2'd1;
  localparam [CC_W-1:0] VL_CC = VL[CC_W-1:0];
  // -------------------------------------------------------------------------
  // Lane operands: x, and m and a of t = fl(fl(x * m) + a), or the REQUANT
  // record (bias, multiplier, shift)
  // -------------------------------------------------------------------------
  // SOFTMAX: s = fl(x * SCALE), then fl(s - m); LAYERNORM in AM order:
  // fl(x - mu) squared (pass 2, the multiplier's second operand the sum) or
  // times rs (pass 3, the item that writes)
  wire [31:0] row_m = k_smax ? scale_reg : (it_wr ? rp_s : FP_ONE);
  wire [31:0] row_a = it_s1 ? FP_NZERO : rp_neg_c;
  integer e;

  always @* begin
    for (e = 0; e < VL; e = e + 1) begin
      it_x[e*32+:32] = (k_red && (e == 0)) ? red_out_value :
          (it_s1 ? c_data[VL*32+e*32+:32] : c_data[e*32+:32]);
      it_shift[e*6+:6] = (|pflat[(4*e+2)*32+6+:2]) ? 6'd63 : pflat[(4*e+2)*32+:6];
      it_g[e*32+:32] = pflat[(2*e)*32+:32];
      it_b[e*32+:32] = pflat[(2*e+1)*32+:32];
      if (k_rq) begin
        it_m[e*32+:32] = pflat[(4*e+1)*32+:32];
        it_a[e*32+:32] = pflat[(4*e)*32+:32];
      end else if (k_row) begin
        it_m[e*32+:32] = row_m;
        it_a[e*32+:32] = row_a;
      end else if (op_aff) begin
        it_m[e*32+:32] = pcol_reg ? pflat[(2*e)*32+:32] : scale_reg;
        it_a[e*32+:32] = pcol_reg ? pflat[(2*e+1)*32+:32] : bias_reg;
      end else if (op_exp) begin
        // First pass of EXP: t = fl(x * LOG2E)
        it_m[e*32+:32] = FP_LOG2E;
        it_a[e*32+:32] = FP_NZERO;
      end else if (k_silu) begin
        // First pass of SILU: the exp argument fl(fl(-x) * LOG2E), which is
        // fl(x * -LOG2E) exactly (the negation is exact, rounding symmetric)
        it_m[e*32+:32] = FP_NLOG2E;
        it_a[e*32+:32] = FP_NZERO;
      end else if (k_gelu) begin
        // First pass of GELU: q = fl(x * x)
        it_m[e*32+:32] = c_data[e*32+:32];
        it_a[e*32+:32] = FP_NZERO;
      end else if (op_mul) begin
        it_m[e*32+:32] = c_data[VL*32+e*32+:32];
        it_a[e*32+:32] = FP_NZERO;
      end else if (op_add) begin
        it_m[e*32+:32] = FP_ONE;
        it_a[e*32+:32] = c_data[VL*32+e*32+:32];
      end else begin
        it_m[e*32+:32] = FP_ONE;
        it_a[e*32+:32] = FP_NZERO;
      end
    end
  end
  // -------------------------------------------------------------------------
  // Store information: row of C, first column of the vector; the vector's
  // elements are RPV rows of ARRAY_COLS lanes for the store
  // -------------------------------------------------------------------------
  reg [WADDR_W-1:0] crow_reg;
  reg [CC_W-1:0] ccol_reg;
  reg [CB_W-1:0] cbyte_reg;
  localparam [CB_W-1:0] VL_B1 = VL[CB_W-1:0];
  wire [CB_W-1:0] vl_bytes = (o_sz == SZ1) ? VL_B1 : ((o_sz == SZ2) ? VL_B1 << 1 : VL_B1 << 2);

  always @(posedge clk) begin
    if (eng_start) begin
      crow_reg <= c_word_reg;
      ccol_reg <= {CC_W{1'b0}};
      cbyte_reg <= {CB_W{1'b0}};
    end else if (take_n && !it_s1) begin
      // Every pass-row walks the columns; only written rows step C's row.
      if (c_row_end[0] || k_red) begin
        if (it_wr) begin
          crow_reg <= crow_reg + c_stride_reg;
        end
        ccol_reg <= {CC_W{1'b0}};
        cbyte_reg <= {CB_W{1'b0}};
      end else begin
        ccol_reg <= ccol_reg + VL_CC;
        cbyte_reg <= cbyte_reg + vl_bytes;
      end
    end
  end

  // A row result is one element (column 0)
  wire [15:0] cols_eff = k_red ? 16'd1 : cols_reg;
  wire [CC_W-1:0] rem = {1'b0, cols_eff} - ccol_reg;

  // Transposed: C row of column c0 (tcol), byte r * size within it (trow);
  // the offsets k * C_STRIDE of the vector's elements are formed once at
  // start (constant multiples of the stride).
  localparam integer VL_LOG = $clog2(VL);
  localparam [TC_W-1:0] VL_TC = VL[TC_W-1:0];
  reg [WADDR_W-1:0] tcol_reg;
  reg [CB_W-1:0] trow_reg;
  wire [CB_W-1:0] o_bytes = (o_sz == SZ1) ? 19'd1 : ((o_sz == SZ2) ? 19'd2 : 19'd4);
  integer kk;

  always @(posedge clk) begin
    if (eng_start) begin
      for (kk = 0; kk < VL; kk = kk + 1) begin
        t_koff[kk*WADDR_W+:WADDR_W] <= c_stride_reg * kk[WADDR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      tcol_reg <= c_word_reg;
      trow_reg <= {CB_W{1'b0}};
    end else if (take_n && !it_s1) begin
      if (c_row_end[0] || k_red) begin
        tcol_reg <= c_word_reg;
        if (it_wr) begin
          trow_reg <= trow_reg + o_bytes;
        end
      end else begin
        tcol_reg <= tcol_reg + (c_stride_reg << VL_LOG);
      end
    end
  end

  wire [WADDR_W-1:0] t_base = tcol_reg + trow_reg[3+:WADDR_W];

  // Transposed store of whole words: items come as vector k of rows g0 + k
  // of the group, then the group's next vector (its first column by
  // VEC_LANES), then the next group. The group's column words start at
  // C + c0 * C_STRIDE + g0 * size (c0 the vector's first column).
  reg [2:0] tk_reg;
  reg [15:0] tg0_reg;
  reg [CB_W-1:0] tg0b_reg;
  reg [WADDR_W-1:0] tblk_reg;
  reg [CC_W-1:0] tc0_reg;
  wire [3:0] t_grp = 4'd1 << k_glg;
  wire [15:0] t_left = rows_reg - tg0_reg;
  wire [3:0] t_rows = (t_left >= {12'd0, t_grp}) ? t_grp : t_left[3:0];
  wire tk_last = {1'b0, tk_reg} == t_rows - 4'd1;
  wire tblk_last = tc0_reg + VL_CC >= {1'b0, cols_reg};
  wire [CB_W-1:0] t_gbytes = {{(CB_W - 4) {1'b0}}, t_grp} << o_sz;

  always @(posedge clk) begin
    if (eng_start) begin
      tk_reg <= 3'd0;
      tg0_reg <= 16'd0;
      tg0b_reg <= {CB_W{1'b0}};
      tblk_reg <= {WADDR_W{1'b0}};
      tc0_reg <= {CC_W{1'b0}};
    end else if (take_n && k_tct) begin
      if (!tk_last) begin
        tk_reg <= tk_reg + 3'd1;
      end else begin
        tk_reg <= 3'd0;
        if (!tblk_last) begin
          tc0_reg <= tc0_reg + VL_CC;
          tblk_reg <= tblk_reg + (c_stride_reg << VL_LOG);
        end else begin
          tc0_reg <= {CC_W{1'b0}};
          tblk_reg <= {WADDR_W{1'b0}};
          tg0_reg <= tg0_reg + {12'd0, t_grp};
          tg0b_reg <= tg0b_reg + t_gbytes;
        end
      end
    end
  end

  wire [WADDR_W-1:0] ct_base = c_word_reg + tblk_reg + tg0b_reg[3+:WADDR_W];
  assign it_ct = k_tct && !it_end;
  assign it_ctk = tk_reg;
  assign it_ctf = tk_reg == 3'd0;
  assign it_cte = tk_last;
  assign it_ctv = t_rows;
  assign it_c_half = k_tct ? tg0b_reg[2] : (cbyte_reg[2] && !k_trans);
  assign it_boff = trow_reg[2:0];
  // Stream 1's columns (SOFTMAX pass 1 items: their element count only)
  reg [CC_W-1:0] ccol1_reg;

  always @(posedge clk) begin
    if (eng_start) begin
      ccol1_reg <= {CC_W{1'b0}};
    end else if (take_n && it_s1) begin
      ccol1_reg <= c_row_end[1] ? {CC_W{1'b0}} : ccol1_reg + VL_CC;
    end
  end

  wire [CC_W-1:0] rem1 = {1'b0, cols_reg} - ccol1_reg;
  wire [CC_W-1:0] rem_t = it_s1 ? rem1 : rem;
  assign it_tcnt = (rem_t >= {{(CC_W - TC_W) {1'b0}}, VL_TC}) ? VL_TC : rem_t[TC_W-1:0];

  genvar r;
  generate
    for (r = 0; r < RPV; r = r + 1) begin : g_row
      localparam integer R_LO_I = r * AC;
      localparam integer R_HI_I = (r + 1) * AC;
      localparam [CC_W-1:0] R_LO = R_LO_I[CC_W-1:0];
      localparam [CC_W-1:0] R_HI = R_HI_I[CC_W-1:0];
      localparam [CB_W-1:0] R_B1 = R_LO_I[CB_W-1:0];
      localparam [COLS_W-1:0] AC_C = AC[COLS_W-1:0];
      wire [CB_W-1:0] r_off = (o_sz == SZ1) ? R_B1 : ((o_sz == SZ2) ? R_B1 << 1 : R_B1 << 2);
      // Word part of the byte offset; the count of a row is at most ARRAY_COLS
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CB_W-1:0] r_byte = cbyte_reg + r_off;
      wire [CC_W-1:0] r_rem = rem - R_LO;
      /* verilator lint_on UNUSEDSIGNAL */
      if (r == 0) begin : g_r0
        assign it_row_word[0+:WADDR_W] = k_tct ? ct_base : (k_trans ? t_base :
            crow_reg + r_byte[3+:WADDR_W]);
      end else begin : g_rk
        assign it_row_word[r*WADDR_W+:WADDR_W] = crow_reg + r_byte[3+:WADDR_W];
      end
      assign it_row_en[r] = !it_end && it_wr && (rem > R_LO);
      assign it_cols[r*COLS_W+:COLS_W] = (rem >= R_HI) ? AC_C : r_rem[COLS_W-1:0];
    end
  endgenerate


endmodule
