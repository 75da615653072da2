// nh_add_bk: W-bit adder with carry in and carry out, built as a
// Brent-Kung parallel-prefix carry network.
// Function: {co, s} = a + b + ci. The carries come from an up-sweep of
// log2(W) levels (group generate and propagate of aligned blocks of 2, 4,
// 8 ... bits) and a down-sweep that fills in the remaining positions: about
// 2W prefix cells against about W log2(W) for a Kogge-Stone network, for
// 2 log2(W) - 1 cell levels instead of log2(W). The PE datapath uses it
// where a stage has the slack for the deeper network (the INT8
// accumulator add, the FP32 significand add and its rounding increment).
// Latency: combinational. Handshakes: none.
`include "nh_defs.vh"

module nh_add_bk #(
    parameter integer W = 32
) (
    // Operands and carry in
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    input  wire         ci,
    // Sum and carry out
    output wire [W-1:0] s,
    output wire         co
);

  localparam integer LEVELS = (W > 1) ? $clog2(W) : 1;
  localparam integer STAGES = 2 * LEVELS;

  generate
    if (W < 2) begin : g_check_params
      $fatal(1, "nh_add_bk: W must be at least 2");
    end
  endgenerate

  // Group generate and propagate after each prefix stage: stage 0 is the
  // bit level (with the carry in folded into bit 0), stages 1..LEVELS the
  // up-sweep, stages LEVELS+1..2*LEVELS the down-sweep. After the last
  // stage, g_st[STAGES][j] is the carry out of bit j.
  wire [W-1:0] half_sum = a ^ b;
  wire [W-1:0] g_st     [0:STAGES];
  wire [W-1:0] p_st     [0:STAGES];

  assign g_st[0] = {a[W-1:1] & b[W-1:1], (a[0] & b[0]) | (half_sum[0] & ci)};
  assign p_st[0] = half_sum;

  genvar lv;
  genvar j;
  generate
    for (lv = 1; lv <= STAGES; lv = lv + 1) begin : g_stage
      // Up-sweep level i combines bit j with j - 2^(i-1) where j + 1 is a
      // multiple of 2^i; down-sweep level i (i = LEVELS..1) where j + 1 -
      // 3 * 2^(i-1) is a non-negative multiple of 2^i.
      localparam integer LVL = (lv <= LEVELS) ? lv : (STAGES + 1 - lv);
      localparam integer DIST = 1 << (LVL - 1);
      for (j = 0; j < W; j = j + 1) begin : g_bit
        localparam integer UP = ((lv <= LEVELS) && (((j + 1) % (1 << LVL)) == 0)) ? 1 : 0;
        localparam integer DN = ((lv > LEVELS) && (j + 1 >= 3 * DIST) &&
            (((j + 1 - 3 * DIST) % (1 << LVL)) == 0)) ? 1 : 0;
        if (UP + DN > 0) begin : g_node
          assign g_st[lv][j] = g_st[lv-1][j] | (p_st[lv-1][j] & g_st[lv-1][j-DIST]);
          assign p_st[lv][j] = p_st[lv-1][j] & p_st[lv-1][j-DIST];
        end else begin : g_pass
          assign g_st[lv][j] = g_st[lv-1][j];
          assign p_st[lv][j] = p_st[lv-1][j];
        end
      end
    end
  endgenerate

  assign s  = half_sum ^ {g_st[STAGES][W-2:0], ci};
  assign co = g_st[STAGES][W-1];

endmodule
