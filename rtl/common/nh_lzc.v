// nh_lzc: leading-zero count of a W-bit word, combinational.
// count is the number of zeros above the highest one (bit W-1 is the
// leading bit); count = W and all_zero = 1 when the word is zero.
// Structure: a log-depth tree over the word padded to a power of two with
// ones below bit 0; each node merges the counts of its upper and lower half.
// Latency: combinational. Handshakes: none.
`include "nh_defs.vh"

module nh_lzc #(
    parameter integer W = 32
) (
    // Word in, count out
    input  wire [        W-1:0] in,
    output wire [$clog2(W+1)-1:0] count,
    output wire                 all_zero
);

  localparam integer LEVELS = (W > 1) ? $clog2(W) : 0;
  localparam integer PAD_W = 1 << LEVELS;
  localparam integer CNT_W = $clog2(W + 1);
  // Node count width at the root: 0..PAD_W needs LEVELS+1 bits.
  localparam integer ROOT_W = LEVELS + 1;

  generate
    if (W < 1) begin : g_check_w
      $fatal(1, "nh_lzc: W must be at least 1");
    end
  endgenerate

  wire [PAD_W-1:0] in_pad;

  // Padding ones sit below the word, so they never add to the count of a
  // nonzero word and cap the count of a zero word at W.
  generate
    if (PAD_W > W) begin : g_pad
      assign in_pad = {in, {(PAD_W - W) {1'b1}}};
    end else begin : g_no_pad
      assign in_pad = in;
    end
  endgenerate

  // Level k holds PAD_W >> k nodes, each covering 2^k bits, with a zero flag
  // and a count of k+1 bits stored in a field of ROOT_W bits.
  wire [ (PAD_W*ROOT_W)-1:0] node_cnt [0:LEVELS];
  wire [        PAD_W-1:0] node_zero[0:LEVELS];

  genvar k;
  genvar n;
  generate
    for (n = 0; n < PAD_W; n = n + 1) begin : g_leaf
      assign node_zero[0][n] = ~in_pad[n];
      assign node_cnt[0][n*ROOT_W+:ROOT_W] = {{(ROOT_W - 1) {1'b0}}, ~in_pad[n]};
    end
    for (k = 0; k < LEVELS; k = k + 1) begin : g_level
      for (n = 0; n < (PAD_W >> (k + 1)); n = n + 1) begin : g_node
        // Upper half is node 2n+1 of level k, lower half node 2n.
        localparam [ROOT_W-1:0] HALF = 1 << k;
        wire             hi_zero;
        wire [ROOT_W-1:0] hi_cnt;
        wire [ROOT_W-1:0] lo_cnt;
        assign hi_zero = node_zero[k][2*n+1];
        assign hi_cnt  = node_cnt[k][(2*n+1)*ROOT_W+:ROOT_W];
        assign lo_cnt  = node_cnt[k][(2*n)*ROOT_W+:ROOT_W];
        assign node_zero[k+1][n] = hi_zero & node_zero[k][2*n];
        assign node_cnt[k+1][n*ROOT_W+:ROOT_W] = hi_zero ? (HALF + lo_cnt) : hi_cnt;
      end
      // Unused upper nodes of this level are tied off.
      if ((PAD_W >> (k + 1)) < PAD_W) begin : g_tie
        assign node_zero[k+1][PAD_W-1:(PAD_W>>(k+1))] = {(PAD_W - (PAD_W >> (k + 1))) {1'b0}};
        assign node_cnt[k+1][PAD_W*ROOT_W-1:(PAD_W>>(k+1))*ROOT_W] =
            {((PAD_W - (PAD_W >> (k + 1))) * ROOT_W) {1'b0}};
      end
    end
  endgenerate

  wire [ROOT_W-1:0] root_cnt;

  assign root_cnt = node_cnt[LEVELS][ROOT_W-1:0];
  assign count    = root_cnt[CNT_W-1:0];
  // The padding ones keep the root zero flag low, so all_zero comes from in.
  assign all_zero = ~|in;

  // Root bits that cannot be set (count never exceeds W) and the root zero
  // flag are not needed.
  generate
    if (CNT_W < ROOT_W) begin : g_unused_cnt
      wire unused_root_cnt;
      assign unused_root_cnt = |root_cnt[ROOT_W-1:CNT_W];
    end
  endgenerate
  wire unused_root_zero;
  assign unused_root_zero = node_zero[LEVELS][0];

endmodule
