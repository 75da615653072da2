// nh_pe_pair: two adjacent processing elements, PE (r, 2j) and PE (r, 2j+1).
// Function: the unit of the array's column direction. The A operand and the
// k-step flags pass from the left PE's links to the right PE's; each PE has
// its own B link, multiplier (nh_pe_mul), two-bank accumulator (nh_pe_acc)
// and drain chains. INT8: each multiplier's product goes to the accumulator
// of the same PE; INT4: its two products go to the PE's bank and odd bank
// registers (two outputs per PE). BF16: the pair's one product former and FP32 adder
// (nh_pe_bf16) take the high beat of each PE in turn and keep E in the
// PE's bank register and O in its odd bank register. Checksum injection:
// the PE whose inj_hit bit is set (its column is the chosen one) takes the
// row's k_inj.
// Latency: the A operand and flags leave the pair two cycles after they
// enter (one link per PE); B leaves one cycle after it enters; an INT8 sum
// is registered three cycles after its operands enter a PE, a BF16 partial
// sum three cycles after the high beat entered the PE.
// Handshakes: none; the array never stalls.
`include "nh_defs.vh"

module nh_pe_pair #(
    parameter integer OPD_W  = 9,
    parameter integer W4     = 5,
    parameter integer BOPD_W = 2 * W4,
    parameter integer ACC_W  = 32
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
    input  wire               k_fp_in,
    input  wire               k_hi_in,
    input  wire               k_inj_in,
    input  wire               k_i4_in,
    // A operand and k-step flags to the right neighbour
    output wire [  OPD_W-1:0] a_out,
    output wire               a_valid_out,
    output wire               k_valid_out,
    output wire               k_first_out,
    output wire               k_last_out,
    output wire               k_bank_out,
    output wire               k_fp_out,
    output wire               k_hi_out,
    output wire               k_inj_out,
    output wire               k_i4_out,
    // Checksum injection (held from the injected tile's start)
    input  wire [        1:0] inj_hit,
    input  wire               inj_tgt,
    input  wire [  ACC_W-1:0] inj_mask,
    // B operands of the two columns (column 2j in the low half)
    input  wire [2*BOPD_W-1:0] b_in,
    input  wire [        1:0] b_valid_in,
    output wire [2*BOPD_W-1:0] b_out,
    output wire [        1:0] b_valid_out,
    // Drain shift chains of the two columns (one shift copy per column),
    // one chain per bank: PE p bank b at word 2p+b
    input  wire [        1:0] dr_shift,
    input  wire [        1:0] dr_bank,
    input  wire [4*ACC_W-1:0] dr_sum_in,
    output wire [4*ACC_W-1:0] dr_sum_out,
    input  wire [4*ACC_W-1:0] dr_odd_in,
    output wire [4*ACC_W-1:0] dr_odd_out
);

  localparam integer PROD_W = 2 * OPD_W;
  localparam integer PROD1_W = OPD_W + W4;
  localparam integer PES = 2;

  generate
    if (OPD_W < 9 || ACC_W != 32 || BOPD_W != 2 * W4) begin : g_check_params
      $fatal(1, "nh_pe_pair: OPD_W at least 9, ACC_W 32, BOPD_W two INT4 weights");
    end
  endgenerate

  // Horizontal links: index 0 is the pair's left edge, PES its right edge.
  wire [ OPD_W-1:0] a_link      [0:PES];
  wire              av_link     [0:PES];
  wire              kv_link     [0:PES];
  wire              kf_link     [0:PES];
  wire              kl_link     [0:PES];
  wire              kb_link     [0:PES];
  wire              kfp_link    [0:PES];
  wire              khi_link    [0:PES];
  wire              kinj_link   [0:PES];
  wire              ki4_link    [0:PES];
  // Product path of each PE, multiplier to accumulator
  wire [PROD_W-1:0] prod        [0:PES-1];
  wire              prod_valid  [0:PES-1];
  wire              prod_kvalid [0:PES-1];
  wire              prod_kfirst [0:PES-1];
  wire              prod_kbank  [0:PES-1];
  wire              prod_klast  [0:PES-1];
  wire              prod_kinj   [0:PES-1];
  wire              prod_ki4    [0:PES-1];
  wire [PROD1_W-1:0] prod1      [0:PES-1];
  // BF16 high-beat operands of both PEs and the partial-sum ports
  wire [       1:0] bf_valid;
  wire [       1:0] bf_ops;
  wire [       1:0] bf_first;
  wire [       1:0] bf_bank;
  wire [      15:0] bf_a_hi;
  wire [      15:0] bf_b_hi;
  wire [       1:0] bf_a_e0;
  wire [       1:0] bf_b_e0;
  wire [       1:0] bf_a_mnz;
  wire [       1:0] bf_b_mnz;
  wire [      31:0] bf_prod;
  wire [       1:0] rd_en;
  wire              rd_bank;
  wire              rd_odd;
  wire [2*ACC_W-1:0] rd_data;
  wire [       1:0] fp_we;
  wire [       1:0] fp_bank;
  wire [       1:0] fp_wr_e;
  wire [       1:0] fp_wr_o;
  wire [       1:0] fp_zero;
  wire [ ACC_W-1:0] fp_data;

  assign a_link[0]  = a_in;
  assign av_link[0] = a_valid_in;
  assign kv_link[0] = k_valid_in;
  assign kf_link[0] = k_first_in;
  assign kl_link[0] = k_last_in;
  assign kb_link[0] = k_bank_in;
  assign kfp_link[0] = k_fp_in;
  assign khi_link[0] = k_hi_in;
  assign kinj_link[0] = k_inj_in;
  assign ki4_link[0] = k_i4_in;

  genvar p;
  generate
    for (p = 0; p < PES; p = p + 1) begin : g_pe
      nh_pe_mul #(
          .OPD_W (OPD_W),
          .W4    (W4),
          .BOPD_W(BOPD_W)
      ) u_mul (
          .clk         (clk),
          .rst         (rst),
          .a_in        (a_link[p]),
          .a_valid_in  (av_link[p]),
          .k_valid_in  (kv_link[p]),
          .k_first_in  (kf_link[p]),
          .k_last_in   (kl_link[p]),
          .k_bank_in   (kb_link[p]),
          .k_fp_in     (kfp_link[p]),
          .k_hi_in     (khi_link[p]),
          .k_inj_in    (kinj_link[p]),
          .k_i4_in     (ki4_link[p]),
          .a_out       (a_link[p+1]),
          .a_valid_out (av_link[p+1]),
          .k_valid_out (kv_link[p+1]),
          .k_first_out (kf_link[p+1]),
          .k_last_out  (kl_link[p+1]),
          .k_bank_out  (kb_link[p+1]),
          .k_fp_out    (kfp_link[p+1]),
          .k_hi_out    (khi_link[p+1]),
          .k_inj_out   (kinj_link[p+1]),
          .k_i4_out    (ki4_link[p+1]),
          .b_in        (b_in[p*BOPD_W+:BOPD_W]),
          .b_valid_in  (b_valid_in[p]),
          .b_out       (b_out[p*BOPD_W+:BOPD_W]),
          .b_valid_out (b_valid_out[p]),
          .prod        (prod[p]),
          .prod_valid  (prod_valid[p]),
          .prod_k_valid(prod_kvalid[p]),
          .prod_k_first(prod_kfirst[p]),
          .prod_k_bank (prod_kbank[p]),
          .prod_k_last (prod_klast[p]),
          .prod_k_inj  (prod_kinj[p]),
          .prod_k_i4   (prod_ki4[p]),
          .prod1       (prod1[p]),
          .bf_valid    (bf_valid[p]),
          .bf_ops      (bf_ops[p]),
          .bf_first    (bf_first[p]),
          .bf_bank     (bf_bank[p]),
          .bf_a_hi     (bf_a_hi[p*8+:8]),
          .bf_b_hi     (bf_b_hi[p*8+:8]),
          .bf_a_e0     (bf_a_e0[p]),
          .bf_b_e0     (bf_b_e0[p]),
          .bf_a_mnz    (bf_a_mnz[p]),
          .bf_b_mnz    (bf_b_mnz[p]),
          .bf_prod     (bf_prod[p*16+:16])
      );

      // INT8: each PE accumulates its own product. BF16: the shared adder
      // writes and reads this PE's partial sums.
      nh_pe_acc #(
          .PROD_W (PROD_W),
          .PROD1_W(PROD1_W),
          .ACC_W  (ACC_W)
      ) u_acc (
          .clk         (clk),
          .prod        (prod[p]),
          .prod_valid  (prod_valid[p]),
          .prod_k_valid(prod_kvalid[p]),
          .prod_k_first(prod_kfirst[p]),
          .prod_k_bank (prod_kbank[p]),
          .prod_k_last (prod_klast[p]),
          .prod_k_inj  (prod_kinj[p]),
          .prod_k_i4   (prod_ki4[p]),
          .prod1       (prod1[p]),
          .inj_sel     (inj_hit[p]),
          .inj_tgt     (inj_tgt),
          .inj_mask    (inj_mask),
          .fp_we       (fp_we[p]),
          .fp_bank     (fp_bank[p]),
          .fp_wr_e     (fp_wr_e[p]),
          .fp_wr_o     (fp_wr_o[p]),
          .fp_zero     (fp_zero[p]),
          .fp_data     (fp_data),
          .rd_en       (rd_en[p]),
          .rd_bank     (rd_bank),
          .rd_odd      (rd_odd),
          .rd_data     (rd_data[p*ACC_W+:ACC_W]),
          .dr_shift    (dr_shift[p]),
          .dr_bank     (dr_bank[p]),
          .dr_sum_in   (dr_sum_in[p*2*ACC_W+:2*ACC_W]),
          .dr_sum_out  (dr_sum_out[p*2*ACC_W+:2*ACC_W]),
          .dr_odd_in   (dr_odd_in[p*2*ACC_W+:2*ACC_W]),
          .dr_odd_out  (dr_odd_out[p*2*ACC_W+:2*ACC_W])
      );
    end
  endgenerate

  nh_pe_bf16 #(
      .ACC_W(ACC_W)
  ) u_bf16 (
      .clk         (clk),
      .rst         (rst),
      .bf_valid    (bf_valid),
      .bf_ops      (bf_ops),
      .bf_first    (bf_first),
      .bf_bank     (bf_bank),
      .bf_a_hi     (bf_a_hi),
      .bf_b_hi     (bf_b_hi),
      .bf_a_e0     (bf_a_e0),
      .bf_b_e0     (bf_b_e0),
      .bf_a_mnz    (bf_a_mnz),
      .bf_b_mnz    (bf_b_mnz),
      .bf_prod     (bf_prod),
      .rd_en       (rd_en),
      .rd_bank     (rd_bank),
      .rd_odd      (rd_odd),
      .rd_data     (rd_data),
      .fp_we       (fp_we),
      .fp_bank     (fp_bank),
      .fp_wr_e     (fp_wr_e),
      .fp_wr_o     (fp_wr_o),
      .fp_zero     (fp_zero),
      .fp_data     (fp_data)
  );

  assign a_out       = a_link[PES];
  assign a_valid_out = av_link[PES];
  assign k_valid_out = kv_link[PES];
  assign k_first_out = kf_link[PES];
  assign k_last_out  = kl_link[PES];
  assign k_bank_out  = kb_link[PES];
  assign k_fp_out    = kfp_link[PES];
  assign k_hi_out    = khi_link[PES];
  assign k_inj_out   = kinj_link[PES];
  assign k_i4_out    = ki4_link[PES];

endmodule
