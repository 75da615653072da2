// nh_mac_array: ARRAY_ROWS x ARRAY_COLS output-stationary systolic array.
// Function: a grid of ARRAY_ROWS x ARRAY_COLS/2 PE pairs (nh_pe_pair: PE
// (r, 2j) and PE (r, 2j+1)). Row r takes the skewed A operand and k-step
// flags at its left edge, column c the skewed B operand at its top edge;
// PE (r,c) accumulates output (m0+r, n0+c) of the tile. The finished bank
// shifts toward row 0 by DR_ROWS rows per drain step; rows 0..DR_ROWS-1 of
// the drained bank are the dr_data vector (lane l is row l / ARRAY_COLS,
// column l % ARRAY_COLS).
// BF16 k-steps (two beats each) use the pairs' FP32 datapath; the odd
// partial sums leave on dr_data_odd beside dr_data (the even ones). INT4
// k-steps (k_i4) give each PE two outputs, channels n0+2c (dr_data) and
// n0+2c+1 (dr_data_odd); tile_done_i4 and tile_done_wide mark the tile.
// Latency: a k-step entering row r at cycle t reaches column c at t+c; the
// sums of a tile are final, and tile_done pulses, 3 cycles (BF16: 6 cycles,
// with tile_done_fp) after its last k-step reaches PE (ROWS-1, COLS-1).
// Handshakes: none; the array never stalls. dr_shift and dr_bank are one
// register copy per column from the drain control.
`include "nh_defs.vh"

module nh_mac_array #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer DR_ROWS    = 2,
    parameter integer OPD_W      = 9,
    // B link: INT8 and BF16 bytes in bits OPD_W-1:0, or two INT4 weights
    parameter integer W4         = 5,
    parameter integer BOPD_W     = 2 * W4,
    parameter integer ACC_W      = 32
) (
    // Clock and reset
    input  wire                                  clk,
    input  wire                                  rst,
    // Row edge: A operand and k-step flags per row (already skewed)
    input  wire [        ARRAY_ROWS*OPD_W-1:0]   a_edge,
    input  wire [              ARRAY_ROWS-1:0]   a_valid_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_valid_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_first_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_last_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_bank_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_fp_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_hi_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_inj_edge,
    input  wire [              ARRAY_ROWS-1:0]   k_i4_edge,
    // Checksum injection: column, target and mask of the injected tile
    input  wire [                         4:0]   inj_col,
    input  wire                                  inj_tgt,
    input  wire [                   ACC_W-1:0]   inj_mask,
    // Column edge: B operand per column (already skewed)
    input  wire [       ARRAY_COLS*BOPD_W-1:0]   b_edge,
    input  wire [              ARRAY_COLS-1:0]   b_valid_edge,
    // Tile completion: pulse with the bank whose sums are final
    output wire                                  tile_done,
    output wire                                  tile_done_bank,
    output wire                                  tile_done_fp,
    output wire                                  tile_done_i4,
    output wire                                  tile_done_wide,
    // Drain shift chain
    input  wire [              ARRAY_COLS-1:0]   dr_shift,
    input  wire [              ARRAY_COLS-1:0]   dr_bank,
    output wire [DR_ROWS*ARRAY_COLS*ACC_W-1:0]   dr_data,
    output wire [DR_ROWS*ARRAY_COLS*ACC_W-1:0]   dr_data_odd
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer PAIRS = ARRAY_COLS / 2;

  generate
    if (ROWS < 1 || COLS < 2 || COLS > 32 || (COLS % 2) != 0 || DR_ROWS < 1 ||
        (ROWS % DR_ROWS) != 0 || BOPD_W != 2 * W4 || OPD_W < 9) begin : g_check_params
      $fatal(1, "nh_mac_array: even ARRAY_COLS up to 32, DR_ROWS dividing ARRAY_ROWS, B link");
    end
  endgenerate

  // Links between PE pairs: horizontal (A and flags) indexed [r][j] = input
  // of pair (r,j), index PAIRS is the right edge; vertical (B) indexed [r][c]
  // = input of PE (r,c), row ROWS is the bottom edge; dr_sum[r][c] is the
  // drained bank of PE (r,c).
  // Injection column select of each column
  wire [ COLS-1:0] inj_hit;
  wire [PAIRS-1:0] inj_pc_hit;
  wire [PAIRS-1:0] inj_tgt_pc;
  wire [ACC_W-1:0] inj_mask_pc [0:PAIRS-1];
  wire [OPD_W-1:0] a_link      [0:ROWS-1][0:PAIRS];
  wire             av_link     [0:ROWS-1][0:PAIRS];
  wire             kv_link     [0:ROWS-1][0:PAIRS];
  wire             kf_link     [0:ROWS-1][0:PAIRS];
  wire             kl_link     [0:ROWS-1][0:PAIRS];
  wire             kb_link     [0:ROWS-1][0:PAIRS];
  wire             kfp_link    [0:ROWS-1][0:PAIRS];
  wire             khi_link    [0:ROWS-1][0:PAIRS];
  wire             kinj_link   [0:ROWS-1][0:PAIRS];
  wire             ki4_link    [0:ROWS-1][0:PAIRS];
  wire [BOPD_W-1:0] b_link     [0:ROWS][0:COLS-1];
  wire             bv_link     [0:ROWS][0:COLS-1];
  // Drain chains, one per bank: dr_sum[r][c] holds both banks of PE (r,c)
  // (bank 0 in the low half).
  wire [2*ACC_W-1:0] dr_sum    [0:ROWS-1][0:COLS-1];
  wire [2*ACC_W-1:0] dr_odd    [0:ROWS-1][0:COLS-1];
  reg              done_d1_reg;
  reg              done_d2_reg;
  reg              done_bank_d1_reg;
  reg              done_bank_d2_reg;
  reg              done_i4_d1_reg;
  reg              done_i4_d2_reg;
  reg              done_wide_d1_reg;
  reg              done_wide_d2_reg;
  reg  [      4:0] fdone_reg;
  reg  [      4:0] fdone_bank_reg;

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row_edge
      assign a_link[r][0]  = a_edge[r*OPD_W+:OPD_W];
      assign av_link[r][0] = a_valid_edge[r];
      assign kv_link[r][0] = k_valid_edge[r];
      assign kf_link[r][0] = k_first_edge[r];
      assign kl_link[r][0] = k_last_edge[r];
      assign kb_link[r][0] = k_bank_edge[r];
      assign kfp_link[r][0] = k_fp_edge[r];
      assign khi_link[r][0] = k_hi_edge[r];
      assign kinj_link[r][0] = k_inj_edge[r];
      assign ki4_link[r][0] = k_i4_edge[r];
    end
    for (c = 0; c < COLS; c = c + 1) begin : g_col_edge
      assign b_link[0][c]  = b_edge[c*BOPD_W+:BOPD_W];
      assign bv_link[0][c] = b_valid_edge[c];
    end
    // Injection column decode, once per column for the PEs of that column
    // (the pairs carry no column parameter, so every pair is one module).
    for (c = 0; c < COLS; c = c + 1) begin : g_inj_col
      assign inj_hit[c] = (inj_col == c[4:0]);
    end
    // Injection target and mask gated per pair column: each gated copy
    // drives the PEs of one pair column, so no single net reaches every PE of
    // the array. A PE of another column ignores them (its select is low).
    for (c = 0; c < PAIRS; c = c + 1) begin : g_inj_pair_col
      assign inj_pc_hit[c]  = inj_hit[2*c] | inj_hit[2*c+1];
      assign inj_tgt_pc[c]  = inj_tgt & inj_pc_hit[c];
      assign inj_mask_pc[c] = inj_mask & {ACC_W{inj_pc_hit[c]}};
    end
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      for (c = 0; c < PAIRS; c = c + 1) begin : g_pair
        wire [4*ACC_W-1:0] shift_in;
        wire [4*ACC_W-1:0] sum_out;
        wire [4*ACC_W-1:0] odd_in;
        wire [4*ACC_W-1:0] odd_out;
        wire [2*BOPD_W-1:0] b_out;
        wire [        1:0] bv_out;
        if (r + DR_ROWS < ROWS) begin : g_chain
          assign shift_in = {dr_sum[r+DR_ROWS][2*c+1], dr_sum[r+DR_ROWS][2*c]};
          assign odd_in   = {dr_odd[r+DR_ROWS][2*c+1], dr_odd[r+DR_ROWS][2*c]};
        end else begin : g_chain_end
          assign shift_in = {4 * ACC_W{1'b0}};
          assign odd_in   = {4 * ACC_W{1'b0}};
        end
        nh_pe_pair #(
            .OPD_W (OPD_W),
            .W4    (W4),
            .BOPD_W(BOPD_W),
            .ACC_W (ACC_W)
        ) u_pair (
            .clk        (clk),
            .rst        (rst),
            .a_in       (a_link[r][c]),
            .a_valid_in (av_link[r][c]),
            .k_valid_in (kv_link[r][c]),
            .k_first_in (kf_link[r][c]),
            .k_last_in  (kl_link[r][c]),
            .k_bank_in  (kb_link[r][c]),
            .k_fp_in    (kfp_link[r][c]),
            .k_hi_in    (khi_link[r][c]),
            .k_inj_in   (kinj_link[r][c]),
            .k_i4_in    (ki4_link[r][c]),
            .a_out      (a_link[r][c+1]),
            .a_valid_out(av_link[r][c+1]),
            .k_valid_out(kv_link[r][c+1]),
            .k_first_out(kf_link[r][c+1]),
            .k_last_out (kl_link[r][c+1]),
            .k_bank_out (kb_link[r][c+1]),
            .k_fp_out   (kfp_link[r][c+1]),
            .k_hi_out   (khi_link[r][c+1]),
            .k_inj_out  (kinj_link[r][c+1]),
            .k_i4_out   (ki4_link[r][c+1]),
            .inj_hit    (inj_hit[2*c+:2]),
            .inj_tgt    (inj_tgt_pc[c]),
            .inj_mask   (inj_mask_pc[c]),
            .b_in       ({b_link[r][2*c+1], b_link[r][2*c]}),
            .b_valid_in ({bv_link[r][2*c+1], bv_link[r][2*c]}),
            .b_out      (b_out),
            .b_valid_out(bv_out),
            .dr_shift   (dr_shift[2*c+:2]),
            .dr_bank    (dr_bank[2*c+:2]),
            .dr_sum_in  (shift_in),
            .dr_sum_out (sum_out),
            .dr_odd_in  (odd_in),
            .dr_odd_out (odd_out)
        );
        assign b_link[r+1][2*c]    = b_out[0+:BOPD_W];
        assign b_link[r+1][2*c+1]  = b_out[BOPD_W+:BOPD_W];
        assign bv_link[r+1][2*c]   = bv_out[0];
        assign bv_link[r+1][2*c+1] = bv_out[1];
        assign dr_sum[r][2*c]      = sum_out[0+:2*ACC_W];
        assign dr_sum[r][2*c+1]    = sum_out[2*ACC_W+:2*ACC_W];
        assign dr_odd[r][2*c]      = odd_out[0+:2*ACC_W];
        assign dr_odd[r][2*c+1]    = odd_out[2*ACC_W+:2*ACC_W];
      end
    end
    // The drained bank of the top rows: the only bank selects of the
    // drain chains (column c's copy of dr_bank).
    for (r = 0; r < DR_ROWS; r = r + 1) begin : g_dr_row
      for (c = 0; c < COLS; c = c + 1) begin : g_dr_col
        assign dr_data[(r*COLS+c)*ACC_W+:ACC_W] =
            dr_bank[c] ? dr_sum[r][c][ACC_W+:ACC_W] : dr_sum[r][c][0+:ACC_W];
        assign dr_data_odd[(r*COLS+c)*ACC_W+:ACC_W] =
            dr_bank[c] ? dr_odd[r][c][ACC_W+:ACC_W] : dr_odd[r][c][0+:ACC_W];
      end
    end
  endgenerate

  // Tile completion: the last k-step leaves PE (ROWS-1, COLS-1) stage 1 at
  // the right edge; its INT8 sum is written two cycles later, so the pulse
  // is delayed by two registers and all sums of the bank are final with it.
  // A BF16 partial sum is written three cycles after the high beat's stage 1
  // (product register, adder stage register, write); a BF16 completion is
  // delayed by five registers, so its sums are final two cycles before it.
  // The format changes only between commands, whose k-steps do not
  // overlap, so the two pulses never coincide.
  wire edge_done = kv_link[ROWS-1][PAIRS] & kl_link[ROWS-1][PAIRS];
  wire edge_fp = kfp_link[ROWS-1][PAIRS];

  always @(posedge clk) begin
    if (rst) begin
      done_d1_reg <= 1'b0;
      done_d2_reg <= 1'b0;
      fdone_reg   <= 5'd0;
    end else begin
      done_d1_reg <= edge_done & ~edge_fp;
      done_d2_reg <= done_d1_reg;
      fdone_reg   <= {fdone_reg[3:0], edge_done & edge_fp};
    end
  end

  // The bank, the INT4 flag and (INT4) the upper-half flag of an integer
  // completion travel with its pulse.
  always @(posedge clk) begin
    if (kv_link[ROWS-1][PAIRS]) begin
      done_bank_d1_reg <= kb_link[ROWS-1][PAIRS];
      done_i4_d1_reg   <= ki4_link[ROWS-1][PAIRS];
      done_wide_d1_reg <= ki4_link[ROWS-1][PAIRS] & khi_link[ROWS-1][PAIRS];
    end
  end

  always @(posedge clk) begin
    if (done_d1_reg) begin
      done_bank_d2_reg <= done_bank_d1_reg;
      done_i4_d2_reg   <= done_i4_d1_reg;
      done_wide_d2_reg <= done_wide_d1_reg;
    end
  end

  // The bank of a BF16 completion travels with it (data registers loaded
  // only while the pulse moves).
  integer fb;
  always @(posedge clk) begin
    if (edge_done && edge_fp) begin
      fdone_bank_reg[0] <= kb_link[ROWS-1][PAIRS];
    end
    for (fb = 1; fb < 5; fb = fb + 1) begin
      if (fdone_reg[fb-1]) begin
        fdone_bank_reg[fb] <= fdone_bank_reg[fb-1];
      end
    end
  end

  assign tile_done      = done_d2_reg | fdone_reg[4];
  assign tile_done_bank = fdone_reg[4] ? fdone_bank_reg[4] : done_bank_d2_reg;
  assign tile_done_fp   = fdone_reg[4];
  assign tile_done_i4   = done_d2_reg & done_i4_d2_reg;
  assign tile_done_wide = done_d2_reg & done_wide_d2_reg;

  // Right-edge operands and flags, bottom-edge operands and the other rows'
  // right-edge flags leave the array unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_edges;
  /* verilator lint_on UNUSEDSIGNAL */
  generate
    genvar u;
    wire [ROWS-1:0] unused_row;
    wire [COLS-1:0] unused_col;
    for (u = 0; u < ROWS; u = u + 1) begin : g_unused_row
      assign unused_row[u] = ^a_link[u][PAIRS] ^ av_link[u][PAIRS] ^ kf_link[u][PAIRS] ^
          kinj_link[u][PAIRS] ^
          ((u == ROWS - 1) ? 1'b0 :
           (kv_link[u][PAIRS] ^ kl_link[u][PAIRS] ^ kb_link[u][PAIRS] ^ kfp_link[u][PAIRS] ^
            khi_link[u][PAIRS] ^ ki4_link[u][PAIRS]));
    end
    for (u = 0; u < COLS; u = u + 1) begin : g_unused_col
      assign unused_col[u] = ^b_link[ROWS][u] ^ bv_link[ROWS][u];
    end
    assign unused_edges = ^unused_row ^ ^unused_col;
  endgenerate

endmodule
