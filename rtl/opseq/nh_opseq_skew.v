// nh_opseq_skew: edge skew of the k-step emitter.
// Function: delays the E2 operands of array row r by r registers and those
// of column c by c registers (one nh_delay_line per row and per column), so
// that a k-step meets every PE on the wavefront; the k-step flags follow
// the rows through one shared chain (row 0 takes the E2 flags directly).
// The injection row's k_inj follows
// inj_row, which the emitter holds from the injected tile's start until its
// last k-step has left the array. Only reset clears the valid chains: an
// abort clears E1 and E2 in the emitter, and k-steps already in the skew
// drain into the array, which the drain control waits out before it
// reports quiesced.
// Latency: row r (column c) edge r (c) cycles after E2.
// Handshakes: none (valid bits per row and column, flags qualified by
// k_valid_edge).
`include "nh_defs.vh"

module nh_opseq_skew #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer OPD_W      = 9,
    // B edge: INT8 and BF16 operands, or INT4 {w1, w0}
    parameter integer BOPD_W     = 10
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // E2 registers of the emitter: k-step flags
    input  wire                          e2_kv,
    input  wire                          e2_first,
    input  wire                          e2_last,
    input  wire                          e2_bank,
    input  wire                          e2_fp,
    input  wire                          e2_hi,
    input  wire                          e2_inj,
    input  wire                          e2_i4,
    // E2 registers of the emitter: operands and their valid bits
    input  wire [        ARRAY_ROWS-1:0] e2_av,
    input  wire [  ARRAY_ROWS*OPD_W-1:0] e2_a,
    input  wire [        ARRAY_COLS-1:0] e2_bv,
    input  wire [ARRAY_COLS*BOPD_W-1:0] e2_b,
    // Row of the checksum injection
    input  wire [                   4:0] inj_row,
    // Array edge (registered, row 0 and column 0 the E2 registers)
    output wire [  ARRAY_ROWS*OPD_W-1:0] a_edge,
    output wire [        ARRAY_ROWS-1:0] a_valid_edge,
    output wire [        ARRAY_ROWS-1:0] k_valid_edge,
    output wire [        ARRAY_ROWS-1:0] k_first_edge,
    output wire [        ARRAY_ROWS-1:0] k_last_edge,
    output wire [        ARRAY_ROWS-1:0] k_bank_edge,
    output wire [        ARRAY_ROWS-1:0] k_fp_edge,
    output wire [        ARRAY_ROWS-1:0] k_hi_edge,
    output wire [        ARRAY_ROWS-1:0] k_inj_edge,
    output wire [        ARRAY_ROWS-1:0] k_i4_edge,
    output wire [ARRAY_COLS*BOPD_W-1:0] b_edge,
    output wire [        ARRAY_COLS-1:0] b_valid_edge
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;

  generate
    if (ROWS < 1 || COLS < 1 || ROWS > 32 || OPD_W < 1 || BOPD_W < 1) begin : g_check_params
      $fatal(1, "nh_opseq_skew: 1 to 32 rows (5-bit injection row), non-empty operands");
    end
  endgenerate

  reg [ROWS-1:0] fl_kv_reg;
  reg [ROWS-1:0] fl_first_reg;
  reg [ROWS-1:0] fl_last_reg;
  reg [ROWS-1:0] fl_bank_reg;
  reg [ROWS-1:0] fl_fp_reg;
  reg [ROWS-1:0] fl_hi_reg;
  reg [ROWS-1:0] fl_inj_reg;
  reg [ROWS-1:0] fl_i4_reg;

  always @* begin
    fl_kv_reg[0]    = e2_kv;
    fl_first_reg[0] = e2_first;
    fl_last_reg[0]  = e2_last;
    fl_bank_reg[0]  = e2_bank;
    fl_fp_reg[0]    = e2_fp;
    fl_hi_reg[0]    = e2_hi;
    fl_inj_reg[0]   = e2_inj;
    fl_i4_reg[0]    = e2_i4;
  end

  genvar g;
  generate
    for (g = 1; g < ROWS; g = g + 1) begin : g_flag_chain
      always @(posedge clk) begin
        if (rst) begin
          fl_kv_reg[g] <= 1'b0;
        end else begin
          fl_kv_reg[g] <= fl_kv_reg[g-1];
        end
      end

      always @(posedge clk) begin
        if (fl_kv_reg[g-1]) begin
          fl_first_reg[g] <= fl_first_reg[g-1];
          fl_last_reg[g]  <= fl_last_reg[g-1];
          fl_bank_reg[g]  <= fl_bank_reg[g-1];
          fl_fp_reg[g]    <= fl_fp_reg[g-1];
          fl_hi_reg[g]    <= fl_hi_reg[g-1];
          fl_inj_reg[g]   <= fl_inj_reg[g-1];
          fl_i4_reg[g]    <= fl_i4_reg[g-1];
        end
      end
    end

    // Row r's A operand: a delay line of r stages (row 0 direct).
    for (g = 0; g < ROWS; g = g + 1) begin : g_row_skew
      localparam integer RIDX_I = g;
      localparam [4:0] RIDX = RIDX_I[4:0];
      nh_delay_line #(
          .W    (OPD_W),
          .DEPTH(g)
      ) u_dl (
          .clk      (clk),
          .rst      (rst),
          .in_valid (e2_av[g]),
          .in_data  (e2_a[g*OPD_W+:OPD_W]),
          .out_valid(a_valid_edge[g]),
          .out_data (a_edge[g*OPD_W+:OPD_W])
      );
      assign k_valid_edge[g] = fl_kv_reg[g];
      assign k_first_edge[g] = fl_first_reg[g];
      assign k_last_edge[g]  = fl_last_reg[g];
      assign k_bank_edge[g]  = fl_bank_reg[g];
      assign k_fp_edge[g]    = fl_fp_reg[g];
      assign k_hi_edge[g]    = fl_hi_reg[g];
      assign k_i4_edge[g]    = fl_i4_reg[g];
      // The injection row is held from the injected tile's start until its
      // last k-step has left the array (INJ_HOLD).
      assign k_inj_edge[g]   = fl_inj_reg[g] & (inj_row == RIDX);
    end

    // Column c's B operand: a delay line of c stages (column 0 direct).
    for (g = 0; g < COLS; g = g + 1) begin : g_col_skew
      nh_delay_line #(
          .W    (BOPD_W),
          .DEPTH(g)
      ) u_dl (
          .clk      (clk),
          .rst      (rst),
          .in_valid (e2_bv[g]),
          .in_data  (e2_b[g*BOPD_W+:BOPD_W]),
          .out_valid(b_valid_edge[g]),
          .out_data (b_edge[g*BOPD_W+:BOPD_W])
      );
    end
  endgenerate

endmodule
