// nh_attn_many_gw: row-group walk of one pass of the MANY scheduler
// (ATT_P1, ATT_FLAG or ATT_P2). The passes of a pair run per row group of
// VR rows (the last group of a block may be partial): the walk holds the
// pair j of its next group, the group's first row r0 and its offsets in the
// score and P slots (r0*4*TP and r0*TP, one step per group, no multiply),
// and counts the groups taken (ops). rows and last follow from the block's
// rows QB_b in the pair's slot. Latency: registered; one group per take.
// Handshake: take is the scheduler's pick of this pass. The offsets are
// SA_W bits (inside the work area; zero-extended to 32). Abort and command
// start: clear returns the walk to group 0 of pair 0.
`include "nh_defs.vh"

module nh_attn_many_gw #(
    parameter integer VR   = 16,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W = 20
) (
    // Clock, reset, clear at a command start or an abort
    input  wire        clk,
    input  wire        rst,
    input  wire        clear,
    // Rows QB_b of the blocks in the two slots; offset steps per group
    input  wire [ 5:0] qb0,
    input  wire [ 5:0] qb1,
    input  wire [31:0] soff_step,
    input  wire [31:0] poff_step,
    // Group taken
    input  wire        take,
    // Next group: pair, its slot, rows, first row, offsets, last of the pair
    output wire [15:0] j,
    output wire [15:0] ops,
    output wire        slot,
    output wire [ 5:0] rows,
    output wire [ 5:0] r0,
    output wire [31:0] soff,
    output wire [31:0] poff,
    output wire        last
);

  localparam [5:0] VR6 = VR[5:0];

  generate
    if (VR > 16 || VR < 1 || SA_W > 31 || SA_W < 8) begin : g_check_params
      $fatal(1, "nh_attn_many_gw: row groups of 1..16 rows, SA_W 8..31");
    end
  endgenerate

  reg [15:0] j_reg;
  reg [15:0] ops_reg;
  reg [5:0] r0_reg;
  reg [SA_W-1:0] soff_reg;
  reg [SA_W-1:0] poff_reg;

  wire [5:0] left = (j_reg[0] ? qb1 : qb0) - r0_reg;
  assign last = (left <= VR6);
  assign rows = last ? left : VR6;
  assign j = j_reg;
  assign ops = ops_reg;
  assign slot = j_reg[0];
  assign r0 = r0_reg;
  assign soff = {{(32 - SA_W) {1'b0}}, soff_reg};
  assign poff = {{(32 - SA_W) {1'b0}}, poff_reg};

  // The next group of the pair, or group 0 of the next pair.
  always @(posedge clk) begin
    if (rst || clear) begin
      j_reg <= 16'd0;
      ops_reg <= 16'd0;
      r0_reg <= 6'd0;
      soff_reg <= {SA_W{1'b0}};
      poff_reg <= {SA_W{1'b0}};
    end else if (take) begin
      j_reg <= j_reg + {15'd0, last};
      ops_reg <= ops_reg + 16'd1;
      r0_reg <= last ? 6'd0 : r0_reg + VR6;
      soff_reg <= last ? {SA_W{1'b0}} : soff_reg + soff_step[SA_W-1:0];
      poff_reg <= last ? {SA_W{1'b0}} : poff_reg + poff_step[SA_W-1:0];
    end
  end

  // Steps above the scratchpad's address range
  wire unused_hi = ^{soff_step[31:SA_W], poff_step[31:SA_W]};

endmodule
