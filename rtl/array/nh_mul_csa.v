// nh_mul_csa: W x WB signed multiplier, product modulo 2^(W+WB).
// Function: p = a * b for two's-complement a (W bits) and b (WB bits). The
// partial products are those of the modified Baugh-Wooley form (the bits
// of the last row and the last column inverted, except a[W-1] b[WB-1],
// and the constants 2^(W-1), 2^(WB-1) and 2^(W+WB-1) added), so every row
// is an unsigned bit vector; a carry-save tree of 3:2 compressors reduces
// the WB + 1 rows to two, and one nh_add_bk adds those.
// Latency: combinational. Handshakes: none.
`include "nh_defs.vh"

module nh_mul_csa #(
    parameter integer W  = 9,
    parameter integer WB = W
) (
    // Operands
    input  wire [   W-1:0] a,
    input  wire [  WB-1:0] b,
    // Product
    output wire [W+WB-1:0] p
);

  localparam integer PW = W + WB;
  // Rows: WB partial-product rows and one constant row. Each 3:2 level
  // turns every full group of three rows into two (rows_at gives the rows
  // before a level; 8 levels bring up to 65 rows down to two).
  localparam integer ROWS = WB + 1;
  localparam integer LEVELS = 8;

  generate
    if (W < 2 || W > 64 || WB < 2 || WB > W) begin : g_check_params
      $fatal(1, "nh_mul_csa: W must be 2..64 and WB 2..W");
    end
  endgenerate

  function integer rows_after;
    input integer n;
    begin
      rows_after = (n <= 2) ? n : (2 * (n / 3) + (n % 3));
    end
  endfunction

  function integer rows_at;
    input integer lvl;
    integer i;
    integer n;
    begin
      n = ROWS;
      for (i = 0; i < lvl; i = i + 1) begin
        n = rows_after(n);
      end
      rows_at = n;
    end
  endfunction

  // Partial-product rows (level 0); each carry-save level has its own row
  // vectors, g_lvl[l].row, the rows after level l.
  wire [PW-1:0] pp[0:ROWS-1];

  genvar i;
  genvar j;
  genvar l;
  genvar g;
  generate
    // Partial products: row i is a[*] b[i] shifted by i.
    for (i = 0; i < WB; i = i + 1) begin : g_pp_row
      for (j = 0; j < PW; j = j + 1) begin : g_pp_bit
        if (j >= i && j < i + W) begin : g_pp
          if ((i == WB - 1) != (j - i == W - 1)) begin : g_inv
            assign pp[i][j] = ~(a[j-i] & b[i]);
          end else begin : g_pos
            assign pp[i][j] = a[j-i] & b[i];
          end
        end else begin : g_zero
          assign pp[i][j] = 1'b0;
        end
      end
    end
    // Constant row: 2^(W-1) + 2^(WB-1) + 2^(W+WB-1), that is 2^W +
    // 2^(2W-1) when WB equals W.
    for (j = 0; j < PW; j = j + 1) begin : g_const
      if (WB == W) begin : g_square
        assign pp[WB][j] = (j == W) || (j == PW - 1);
      end else begin : g_rect
        assign pp[WB][j] = (j == W - 1) || (j == WB - 1) || (j == PW - 1);
      end
    end

    // Carry-save levels.
    for (l = 0; l < LEVELS; l = l + 1) begin : g_lvl
      localparam integer N = rows_at(l);
      localparam integer GROUPS = (N > 2) ? (N / 3) : 0;
      wire [PW-1:0] in_row[0:ROWS-1];
      wire [PW-1:0] row[0:ROWS-1];
      for (g = 0; g < ROWS; g = g + 1) begin : g_in
        if (l == 0) begin : g_first
          assign in_row[g] = pp[g];
        end else begin : g_next
          assign in_row[g] = g_lvl[l-1].row[g];
        end
      end
      for (g = 0; g < GROUPS; g = g + 1) begin : g_csa
        wire [PW-1:0] x = in_row[3*g];
        wire [PW-1:0] y = in_row[3*g+1];
        wire [PW-1:0] z = in_row[3*g+2];
        // The carry out of the top bit is dropped (modulo 2^(2W)).
        wire [PW-2:0] m = (x[PW-2:0] & y[PW-2:0]) | (x[PW-2:0] & z[PW-2:0]) |
            (y[PW-2:0] & z[PW-2:0]);
        assign row[2*g]   = x ^ y ^ z;
        assign row[2*g+1] = {m, 1'b0};
      end
      // Rows left over from the groups of three pass to the next level.
      for (g = 3 * GROUPS; g < ROWS; g = g + 1) begin : g_pass
        if (g < N) begin : g_row
          assign row[2*GROUPS+g-3*GROUPS] = in_row[g];
        end
      end
      // Unused row slots of the next level.
      for (g = rows_after(N); g < ROWS; g = g + 1) begin : g_unused
        assign row[g] = {PW{1'b0}};
      end
    end
  endgenerate

  // The last two rows (the second is zero when only one is left).
  wire [PW-1:0] sum_row = g_lvl[LEVELS-1].row[0];
  wire [PW-1:0] carry_row = (rows_at(LEVELS) > 1) ? g_lvl[LEVELS-1].row[1] : {PW{1'b0}};
  /* verilator lint_off UNUSEDSIGNAL */
  wire          carry_out;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_add_bk #(
      .W(PW)
  ) u_add (
      .a (sum_row),
      .b (carry_row),
      .ci(1'b0),
      .s (p),
      .co(carry_out)
  );

endmodule
