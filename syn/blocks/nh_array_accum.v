// nh_array_accum: synthesis block of the MAC array with its drain control.
// Function: nh_mac_array and nh_accum connected as the top level connects
// them (drain shift and bank copies, drained rows, tile completions), so
// that the paths from the drain control through the array's drain select
// back into the drain control are timed in one netlist. Used by the block
// target array_macro only; the configurations instantiate the two units
// in nh_npu_top.
// Latency and handshakes: those of nh_mac_array and nh_accum.
`include "nh_defs.vh"

module nh_array_accum #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Abort (engine issue port)
    input  wire                          abort_req,
    output wire                          quiesced,
    // Row edge of the array (skewed A operands and k-step flags)
    input  wire [      ARRAY_ROWS*9-1:0] a_edge,
    input  wire [        ARRAY_ROWS-1:0] a_valid_edge,
    input  wire [        ARRAY_ROWS-1:0] k_valid_edge,
    input  wire [        ARRAY_ROWS-1:0] k_first_edge,
    input  wire [        ARRAY_ROWS-1:0] k_last_edge,
    input  wire [        ARRAY_ROWS-1:0] k_bank_edge,
    input  wire [        ARRAY_ROWS-1:0] k_fp_edge,
    input  wire [        ARRAY_ROWS-1:0] k_hi_edge,
    input  wire [        ARRAY_ROWS-1:0] k_inj_edge,
    input  wire [        ARRAY_ROWS-1:0] k_i4_edge,
    // Checksum injection
    input  wire [                   4:0] inj_col,
    input  wire                          inj_tgt,
    input  wire [                  31:0] inj_mask,
    // Column edge of the array (skewed B operands)
    input  wire [     ARRAY_COLS*10-1:0] b_edge,
    input  wire [        ARRAY_COLS-1:0] b_valid_edge,
    // Bank credit to the operand sequencer
    output wire                          credit_ret,
    // Drain to the vector unit
    output wire                          dr_valid,
    input  wire                          dr_ready,
    output wire [      VEC_LANES*32-1:0] dr_data,
    output wire [$clog2(ARRAY_ROWS)-1:0] dr_row0,
    output wire                          dr_last,
    output wire                          dr_fp,
    // Drained sum of each tile to the checksum compare
    output wire                          dr_sum_valid,
    output wire [                  31:0] dr_sum
);

  localparam integer DR_ROWS = VEC_LANES / ARRAY_COLS;

  wire                    tile_done;
  wire                    tile_done_bank;
  wire                    tile_done_fp;
  wire                    tile_done_i4;
  wire                    tile_done_wide;
  wire [ ARRAY_COLS-1:0]  arr_dr_shift;
  wire [ ARRAY_COLS-1:0]  arr_dr_bank;
  wire [VEC_LANES*32-1:0] arr_dr_data;
  wire [VEC_LANES*32-1:0] arr_dr_data_odd;

  nh_mac_array #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .DR_ROWS   (DR_ROWS)
  ) u_array (
      .clk           (clk),
      .rst           (rst),
      .a_edge        (a_edge),
      .a_valid_edge  (a_valid_edge),
      .k_valid_edge  (k_valid_edge),
      .k_first_edge  (k_first_edge),
      .k_last_edge   (k_last_edge),
      .k_bank_edge   (k_bank_edge),
      .k_fp_edge     (k_fp_edge),
      .k_hi_edge     (k_hi_edge),
      .k_inj_edge    (k_inj_edge),
      .k_i4_edge     (k_i4_edge),
      .inj_col       (inj_col),
      .inj_tgt       (inj_tgt),
      .inj_mask      (inj_mask),
      .b_edge        (b_edge),
      .b_valid_edge  (b_valid_edge),
      .tile_done     (tile_done),
      .tile_done_bank(tile_done_bank),
      .tile_done_fp  (tile_done_fp),
      .tile_done_i4  (tile_done_i4),
      .tile_done_wide(tile_done_wide),
      .dr_shift      (arr_dr_shift),
      .dr_bank       (arr_dr_bank),
      .dr_data       (arr_dr_data),
      .dr_data_odd   (arr_dr_data_odd)
  );

  nh_accum #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES)
  ) u_accum (
      .clk            (clk),
      .rst            (rst),
      .abort_req      (abort_req),
      .quiesced       (quiesced),
      .tile_done      (tile_done),
      .tile_done_bank (tile_done_bank),
      .tile_done_fp   (tile_done_fp),
      .tile_done_i4   (tile_done_i4),
      .tile_done_wide (tile_done_wide),
      .arr_dr_shift   (arr_dr_shift),
      .arr_dr_bank    (arr_dr_bank),
      .arr_dr_data    (arr_dr_data),
      .arr_dr_data_odd(arr_dr_data_odd),
      .credit_ret     (credit_ret),
      .dr_valid       (dr_valid),
      .dr_ready       (dr_ready),
      .dr_data        (dr_data),
      .dr_row0        (dr_row0),
      .dr_last        (dr_last),
      .dr_fp          (dr_fp),
      .dr_sum_valid   (dr_sum_valid),
      .dr_sum         (dr_sum)
  );

endmodule
