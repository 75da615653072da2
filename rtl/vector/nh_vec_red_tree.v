// nh_vec_red_tree: pipelined levels of the row-reduction unit's tree.
// Function: a row's level 1 (the pair adders' fl(S_a + S_b) of each lane
// pair, or the lane pair maxima) enters in cycle c (l1_valid); SUM levels 2
// to log2(LANES) are LANES / 2 - 1 adders (nh_vec_fpadd), LANES >> l at
// level l, each issuing 4 cycles after the level below (one register stage
// group per level), adder i of level l adding the outputs of adders 2i and
// 2i + 1 of level l - 1 (position 2i left of 2i + 1). MAX: a comparator
// per node, one register per level, then a delay to the SUM latency, so
// that every row leaves exactly PUSH = 4 * log2(LANES) cycles after its
// level 1 and rows leave in the order they entered.
// Latency: l1_valid in cycle c to push in cycle c + PUSH. Rate: one row per
// cycle. Handshakes: none (the owner reserves the output at admission).
// Abort: the token pipeline clears in the first cycle; data registers hold.
`include "nh_defs.vh"

module nh_vec_red_tree #(
    parameter integer LANES = 32,
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Level 1: valid, operation (1 MAX), row tag; SUM: the pair adders'
    // outputs four cycles later (the adders issue in cycle c); MAX: the
    // lane values of cycle c
    input wire l1_valid,
    input wire l1_max,
    input wire [TAG_W-1:0] l1_tag,
    input wire [(LANES/2)*32-1:0] l1_sum,
    input wire [LANES*32-1:0] l1_lane,
    // Row result
    output wire push,
    output wire [31:0] push_value,
    output wire [TAG_W-1:0] push_tag
);

  localparam integer LOG2N = $clog2(LANES);
  localparam integer PAIRS = LANES / 2;
  localparam integer PUSH = 4 * LOG2N;
  // Node count of the SUM tree above level 1, MAX delay registers
  localparam integer NODES = PAIRS - 1;
  localparam integer MDLY = PUSH - LOG2N;

  generate
    if ((LANES < 4) || ((1 << LOG2N) != LANES) || (TAG_W < 1)) begin : g_param_check
      $fatal(1, "nh_vec_red_tree: LANES must be a power of two of at least 4");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Token pipeline: valid (control, reset), operation and tag (data)
  // -------------------------------------------------------------------------
  reg [PUSH:1] tv_reg;
  reg [PUSH:1] tm_reg;
  reg [TAG_W-1:0] tt_reg[1:PUSH];
  wire [PUSH:0] tv = {tv_reg, l1_valid};
  wire [PUSH:0] tm = {tm_reg, l1_max};
  wire [PUSH:0] ts = tv & ~tm;
  wire [PUSH:0] tx = tv & tm;
  integer k;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      tv_reg <= {PUSH{1'b0}};
    end else begin
      tv_reg <= tv[PUSH-1:0];
    end
  end

  always @(posedge clk) begin
    if (l1_valid) begin
      tm_reg[1] <= l1_max;
      tt_reg[1] <= l1_tag;
    end
    for (k = 2; k <= PUSH; k = k + 1) begin
      if (tv[k-1]) begin
        tm_reg[k] <= tm_reg[k-1];
        tt_reg[k] <= tt_reg[k-1];
      end
    end
  end

  // -------------------------------------------------------------------------
  // SUM levels 2 .. LOG2N: node n of the flat array; level l holds LANES >>
  // l nodes starting at node PAIRS - (LANES >> (l - 1)); level 1's values
  // are the pair adders' outputs.
  // -------------------------------------------------------------------------
  wire [31:0] sv[0:PAIRS+NODES-1];
  genvar n;
  genvar lv;
  generate
    for (n = 0; n < PAIRS; n = n + 1) begin : g_l1
      assign sv[n] = l1_sum[n*32+:32];
    end
    for (lv = 2; lv <= LOG2N; lv = lv + 1) begin : g_lvl
      localparam integer CNT = LANES >> lv;
      // First value of the level below and of this level in sv
      localparam integer BELOW = LANES - (LANES >> (lv - 2));
      localparam integer HERE = LANES - (LANES >> (lv - 1));
      localparam integer ISSUE = 4 * (lv - 1);
      for (n = 0; n < CNT; n = n + 1) begin : g_node
        nh_vec_fpadd u_add (
            .clk(clk),
            .en ({ts[ISSUE+3], ts[ISSUE+2], ts[ISSUE+1], ts[ISSUE]}),
            .a  (sv[BELOW+2*n]),
            .b  (sv[BELOW+2*n+1]),
            .cvt(1'b0),
            .s  (sv[HERE+n])
        );
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // MAX: comparator levels 1 .. LOG2N (one register each), then the delay
  // -------------------------------------------------------------------------
  wire [31:0] mv[0:2*LANES-2];
  generate
    for (n = 0; n < LANES; n = n + 1) begin : g_mlane
      assign mv[n] = l1_lane[n*32+:32];
    end
    for (lv = 1; lv <= LOG2N; lv = lv + 1) begin : g_mlvl
      localparam integer CNT = LANES >> lv;
      localparam integer BELOW = 2 * LANES - ((2 * LANES) >> (lv - 1));
      localparam integer HERE = 2 * LANES - ((2 * LANES) >> lv);
      for (n = 0; n < CNT; n = n + 1) begin : g_node
        wire [31:0] y;
        reg [31:0] m_reg;
        nh_vec_red_fmax u_fmax (
            .a(mv[BELOW+2*n]),
            .b(mv[BELOW+2*n+1]),
            .y(y)
        );
        always @(posedge clk) begin
          if (tx[lv-1]) begin
            m_reg <= y;
          end
        end
        assign mv[HERE+n] = m_reg;
      end
    end
  endgenerate

  reg [31:0] md_reg[LOG2N+1:PUSH];
  always @(posedge clk) begin
    if (tx[LOG2N]) begin
      md_reg[LOG2N+1] <= mv[2*LANES-2];
    end
    for (k = LOG2N + 2; k <= PUSH; k = k + 1) begin
      if (tx[k-1]) begin
        md_reg[k] <= md_reg[k-1];
      end
    end
  end

  generate
    if (MDLY < 1) begin : g_mdly_check
      $fatal(1, "nh_vec_red_tree: no MAX delay");
    end
  endgenerate

  assign push = tv[PUSH];
  assign push_value = tm_reg[PUSH] ? md_reg[PUSH] : sv[PAIRS+NODES-1];
  assign push_tag = tt_reg[PUSH];

endmodule
