// nh_opseq_csum: operand side of the checksum unit.
// Function: for each k-step in the emitter's E2 registers (before the skew),
// sums the valid 9-bit A operands of the rows (masked rows count zero) and
// the valid 9-bit B operands of the columns, multiplies the two sums and
// accumulates the products of a tile modulo 2^32. Every PE accumulates
// a(r) x b(c) for the k-steps in which both operands are valid, so the sum
// of the tile's ROWS x COLS accumulators equals this value exactly,
// modulo 2^32, in every mode. The expected sum of each tile waits in a FIFO,
// in tile order, for the drain's sum of the same tile (nh_accum); a
// difference raises a CHECKSUM event with the tile's output address and
// bank. A single wrong accumulator bit changes the drained sum by 2^j,
// j < 32, which is never 0 modulo 2^32. The checksum covers INT8 tiles:
// a BF16 tile's entry (cs_fp on its k-steps) is popped with its drained
// sum without a compare.
// Latency: two adder-tree stages, the product, the accumulation, then the
// FIFO push: the expected sum of a tile is pushed 4 cycles after the cycle
// its last k-step is in E2; an event is registered one cycle after the
// drained sum.
// Handshakes: none; the FIFO cannot overflow (see the unit page) and the
// checker asserts it.
`include "nh_defs.vh"

module nh_opseq_csum #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer BA_W       = 19,
    parameter integer OPD_W      = 9
) (
    // Clock, reset and abort flush
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            flush,
    // Taps: the emitter's E2 registers
    input  wire                            cs_kv,
    input  wire                            cs_first,
    input  wire                            cs_last,
    input  wire                            cs_bank,
    input  wire                            cs_fp,
    input  wire [          ARRAY_ROWS-1:0] cs_av,
    input  wire [    ARRAY_ROWS*OPD_W-1:0] cs_a,
    input  wire [          ARRAY_COLS-1:0] cs_bv,
    input  wire [    ARRAY_COLS*OPD_W-1:0] cs_b,
    input  wire [                BA_W-1:0] cs_c_addr,
    input  wire [                     7:0] cs_job,
    // Drained sum of each tile, in tile order (nh_accum)
    input  wire                            dr_sum_valid,
    input  wire [                    31:0] dr_sum,
    // Mismatch event
    output wire                            err_valid,
    output wire [      `NH_FLT_INFO_W-1:0] err_info,
    output wire [                     7:0] err_job
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer LA = $clog2(ROWS);
  localparam integer LB = $clog2(COLS);
  localparam integer SA_W = OPD_W + LA;
  localparam integer SB_W = OPD_W + LB;
  localparam integer PR_W = SA_W + SB_W;
  // Two tree stages on each side: about half the levels per stage.
  localparam integer LPS_A = (LA + 1) / 2;
  localparam integer LPS_B = (LB + 1) / 2;
  localparam integer ST_A = (LA + LPS_A - 1) / LPS_A;
  localparam integer ST_B = (LB + LPS_B - 1) / LPS_B;
  localparam integer TAG_W = 8 + 3 + BA_W;
  localparam integer EQ_W = 1 + 8 + 1 + BA_W + 32;
  localparam integer EQ_DEPTH = 4;

  generate
    if (ROWS < 4 || COLS < 4 || (ROWS & (ROWS - 1)) != 0 || (COLS & (COLS - 1)) != 0 ||
        ST_A != ST_B || PR_W > 32 || BA_W > 31) begin : g_check_params
      $fatal(1, "nh_opseq_csum: array of powers of two, at least 4 x 4, product within 32 bits");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Operand sums: masked rows and columns contribute zero
  // -------------------------------------------------------------------------
  wire [ROWS*OPD_W-1:0] a_m;
  wire [COLS*OPD_W-1:0] b_m;
  wire                  ta_valid;
  wire [      SA_W-1:0] ta_sum;
  wire [     TAG_W-1:0] ta_tag;
  wire                  tb_valid;
  wire [      SB_W-1:0] tb_sum;
  wire                  tb_tag;

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_am
      assign a_m[g*OPD_W+:OPD_W] = cs_av[g] ? cs_a[g*OPD_W+:OPD_W] : {OPD_W{1'b0}};
    end
    for (g = 0; g < COLS; g = g + 1) begin : g_bm
      assign b_m[g*OPD_W+:OPD_W] = cs_bv[g] ? cs_b[g*OPD_W+:OPD_W] : {OPD_W{1'b0}};
    end
  endgenerate

  nh_csum_tree #(
      .N     (ROWS),
      .W_IN  (OPD_W),
      .W_OUT (SA_W),
      .SIGNED(1),
      .LPS   (LPS_A),
      .TAG_W (TAG_W)
  ) u_tree_a (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (cs_kv),
      .in_data  (a_m),
      .in_tag   ({cs_job, cs_first, cs_last, cs_bank, cs_c_addr}),
      .out_valid(ta_valid),
      .out_sum  (ta_sum),
      .out_tag  (ta_tag)
  );

  nh_csum_tree #(
      .N     (COLS),
      .W_IN  (OPD_W),
      .W_OUT (SB_W),
      .SIGNED(1),
      .LPS   (LPS_B),
      .TAG_W (1)
  ) u_tree_b (
      .clk      (clk),
      .rst      (rst),
      .flush    (flush),
      .in_valid (cs_kv),
      .in_data  (b_m),
      .in_tag   (cs_fp),
      .out_valid(tb_valid),
      .out_sum  (tb_sum),
      .out_tag  (tb_tag)
  );

  // -------------------------------------------------------------------------
  // Product of the sums (one multiplier) and accumulation (one 32-bit add)
  // -------------------------------------------------------------------------
  reg               p_valid_reg;
  reg  [ PR_W-1:0]  prod_reg;
  reg  [TAG_W-1:0]  p_tag_reg;
  reg  [     31:0]  acc_reg;
  reg  [     31:0]  acc_next;
  reg               fin_reg;
  reg               p_fp_reg;
  reg               fin_fp_reg;
  reg  [      7:0]  fin_job_reg;
  reg               fin_bank_reg;
  reg  [ BA_W-1:0]  fin_c_addr_reg;
  wire [ PR_W-1:0]  prod_next;
  wire [      7:0]  p_job;
  wire              p_first;
  wire              p_last;
  wire              p_bank;
  wire [ BA_W-1:0]  p_c_addr;

  assign prod_next = $signed(ta_sum) * $signed(tb_sum);
  assign {p_job, p_first, p_last, p_bank, p_c_addr} = p_tag_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      p_valid_reg <= 1'b0;
      fin_reg     <= 1'b0;
    end else begin
      p_valid_reg <= ta_valid;
      fin_reg     <= p_valid_reg & p_last;
    end
  end

  always @(posedge clk) begin
    if (ta_valid) begin
      prod_reg  <= prod_next;
      p_tag_reg <= ta_tag;
      // The B tree's tag is the k-step's format; both trees have equal depth.
      p_fp_reg  <= tb_tag;
    end
  end

  // The first k-step of a tile starts a new sum, as in every PE.
  always @* begin
    acc_next = (p_first ? 32'd0 : acc_reg) + {{(32 - PR_W) {prod_reg[PR_W-1]}}, prod_reg};
  end

  always @(posedge clk) begin
    if (p_valid_reg) begin
      acc_reg <= acc_next;
    end
  end

  always @(posedge clk) begin
    if (p_valid_reg && p_last) begin
      fin_fp_reg     <= p_fp_reg;
      fin_job_reg    <= p_job;
      fin_bank_reg   <= p_bank;
      fin_c_addr_reg <= p_c_addr;
    end
  end

  // -------------------------------------------------------------------------
  // Expected sums in tile order, compared with the drained sums
  // -------------------------------------------------------------------------
  wire            eq_valid;
  wire            eq_ready;
  wire [EQ_W-1:0] eq_data;
  wire [$clog2(EQ_DEPTH+1)-1:0] eq_count;
  wire            q_fp;
  wire [     7:0] q_job;
  wire            q_bank;
  wire [BA_W-1:0] q_c_addr;
  wire [    31:0] q_sum;
  wire            mismatch;
  reg             err_valid_reg;
  reg  [     7:0] err_job_reg;
  reg             err_bank_reg;
  reg  [BA_W-1:0] err_c_addr_reg;

  nh_fifo_rf #(
      .W    (EQ_W),
      .DEPTH(EQ_DEPTH)
  ) u_exp_fifo (
      .clk    (clk),
      .rst    (rst | flush),
      .s_valid(fin_reg),
      .s_ready(eq_ready),
      .s_data ({fin_fp_reg, fin_job_reg, fin_bank_reg, fin_c_addr_reg, acc_reg}),
      .m_valid(eq_valid),
      .m_ready(dr_sum_valid),
      .m_data (eq_data),
      .count  (eq_count)
  );

  assign {q_fp, q_job, q_bank, q_c_addr, q_sum} = eq_data;
  assign mismatch = dr_sum_valid & eq_valid & ~q_fp & (q_sum != dr_sum) & ~flush;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= mismatch;
    end
  end

  always @(posedge clk) begin
    if (mismatch) begin
      err_job_reg    <= q_job;
      err_bank_reg   <= q_bank;
      err_c_addr_reg <= q_c_addr;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_job   = err_job_reg;
  assign err_info  = {{(`NH_FLT_INFO_W - 33) {1'b0}}, err_bank_reg,
                      {(32 - BA_W) {1'b0}}, err_c_addr_reg};

  // The FIFO never refuses a push (at most three tiles between a tile's last
  // k-step and its drained sum); the checker asserts it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = eq_ready ^ (^eq_count) ^ tb_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
