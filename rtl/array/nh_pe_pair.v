// nh_pe_pair: two adjacent processing elements, PE (r, 2j) and PE (r, 2j+1).
// Function: the unit of the array's column direction. The A operand and the
// k-step flags pass from the left PE's links to the right PE's; each PE has
// its own B link, multiplier (nh_pe_mul) and two-bank accumulator
// (nh_pe_acc), and each column its own drain chain. In INT8 mode the product
// of each multiplier goes straight to the accumulator of the same PE. This
// boundary is where the BF16 mode sits: the pair's two multipliers and its
// four accumulator registers are the inputs and the state of one shared
// FP32 aligner and adder (specification, MAC array, "BF16 and the PE
// pair"), so BF16 changes this module only; the links, the flags, the
// banks and the drain chain seen by nh_mac_array stay as they are.
// Latency: the A operand and flags leave the pair two cycles after they
// enter (one link per PE); B leaves one cycle after it enters; a sum is
// registered three cycles after its operands enter a PE.
// Handshakes: none; the array never stalls.
`include "nh_defs.vh"

module nh_pe_pair #(
    parameter integer OPD_W = 9,
    parameter integer ACC_W = 32
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // A operand and k-step flags from the left neighbour or the row edge
    input  wire [  OPD_W-1:0] a_in,
    input  wire               a_valid_in,
    input  wire               k_valid_in,
    input  wire               k_first_in,
    input  wire               k_last_in,
    input  wire               k_bank_in,
    // A operand and k-step flags to the right neighbour
    output wire [  OPD_W-1:0] a_out,
    output wire               a_valid_out,
    output wire               k_valid_out,
    output wire               k_first_out,
    output wire               k_last_out,
    output wire               k_bank_out,
    // B operands of the two columns (column 2j in the low half)
    input  wire [2*OPD_W-1:0] b_in,
    input  wire [        1:0] b_valid_in,
    output wire [2*OPD_W-1:0] b_out,
    output wire [        1:0] b_valid_out,
    // Drain shift chains of the two columns (one shift copy per column)
    input  wire [        1:0] dr_shift,
    input  wire               dr_bank,
    input  wire [2*ACC_W-1:0] dr_sum_in,
    output wire [2*ACC_W-1:0] dr_sum_out
);

  localparam integer PROD_W = 2 * OPD_W;
  localparam integer PES = 2;

  generate
    if (OPD_W < 2 || ACC_W < PROD_W) begin : g_check_params
      $fatal(1, "nh_pe_pair: OPD_W must be at least 2 and ACC_W at least 2*OPD_W");
    end
  endgenerate

  // Horizontal links: index 0 is the pair's left edge, PES its right edge.
  wire [ OPD_W-1:0] a_link      [0:PES];
  wire              av_link     [0:PES];
  wire              kv_link     [0:PES];
  wire              kf_link     [0:PES];
  wire              kl_link     [0:PES];
  wire              kb_link     [0:PES];
  // Product path of each PE, multiplier to accumulator
  wire [PROD_W-1:0] prod        [0:PES-1];
  wire              prod_valid  [0:PES-1];
  wire              prod_kvalid [0:PES-1];
  wire              prod_kfirst [0:PES-1];
  wire              prod_kbank  [0:PES-1];

  assign a_link[0]  = a_in;
  assign av_link[0] = a_valid_in;
  assign kv_link[0] = k_valid_in;
  assign kf_link[0] = k_first_in;
  assign kl_link[0] = k_last_in;
  assign kb_link[0] = k_bank_in;

  genvar p;
  generate
    for (p = 0; p < PES; p = p + 1) begin : g_pe
      nh_pe_mul #(
          .OPD_W(OPD_W)
      ) u_mul (
          .clk         (clk),
          .rst         (rst),
          .a_in        (a_link[p]),
          .a_valid_in  (av_link[p]),
          .k_valid_in  (kv_link[p]),
          .k_first_in  (kf_link[p]),
          .k_last_in   (kl_link[p]),
          .k_bank_in   (kb_link[p]),
          .a_out       (a_link[p+1]),
          .a_valid_out (av_link[p+1]),
          .k_valid_out (kv_link[p+1]),
          .k_first_out (kf_link[p+1]),
          .k_last_out  (kl_link[p+1]),
          .k_bank_out  (kb_link[p+1]),
          .b_in        (b_in[p*OPD_W+:OPD_W]),
          .b_valid_in  (b_valid_in[p]),
          .b_out       (b_out[p*OPD_W+:OPD_W]),
          .b_valid_out (b_valid_out[p]),
          .prod        (prod[p]),
          .prod_valid  (prod_valid[p]),
          .prod_k_valid(prod_kvalid[p]),
          .prod_k_first(prod_kfirst[p]),
          .prod_k_bank (prod_kbank[p])
      );

      // INT8: each PE accumulates its own product.
      nh_pe_acc #(
          .PROD_W(PROD_W),
          .ACC_W (ACC_W)
      ) u_acc (
          .clk         (clk),
          .prod        (prod[p]),
          .prod_valid  (prod_valid[p]),
          .prod_k_valid(prod_kvalid[p]),
          .prod_k_first(prod_kfirst[p]),
          .prod_k_bank (prod_kbank[p]),
          .dr_shift    (dr_shift[p]),
          .dr_bank     (dr_bank),
          .dr_sum_in   (dr_sum_in[p*ACC_W+:ACC_W]),
          .dr_sum_out  (dr_sum_out[p*ACC_W+:ACC_W])
      );
    end
  endgenerate

  assign a_out       = a_link[PES];
  assign a_valid_out = av_link[PES];
  assign k_valid_out = kv_link[PES];
  assign k_first_out = kf_link[PES];
  assign k_last_out  = kl_link[PES];
  assign k_bank_out  = kb_link[PES];

endmodule
