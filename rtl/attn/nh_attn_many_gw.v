// nh_attn_many_gw: row-group walk of one pass of the MANY scheduler
// (ATT_P1, ATT_FLAG or ATT_P2). The passes of a pair run per row group of
// VR rows (the last group of a block may be partial): the walk holds the
// pair j of its next group, the group's first row r0 and its offsets in the
// score and P slots (r0*4*TP and r0*TP, one step per group, no multiply),
// and counts the groups taken (ops). rows and last follow from the block's
// rows QB_b in the pair's slot. Latency: registered; one group per take.
// Handshake: take is the scheduler's pick of this pass. Abort and command
// start: clear returns the walk to group 0 of pair 0.
`include "nh_defs.vh"

module nh_attn_many_gw #(
    parameter integer VR = 16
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
    if (VR > 16 || VR < 1) begin : g_check_params
      $fatal(1, "nh_attn_many_gw: row groups of 1..16 rows");
    end
  endgenerate

  reg [15:0] j_reg;
  reg [15:0] ops_reg;
  reg [5:0] r0_reg;
  reg [31:0] soff_reg;
  reg [31:0] poff_reg;

  wire [5:0] left = (j_reg[0] ? qb1 : qb0) - r0_reg;
  assign last = (left <= VR6);
  assign rows = last ? left : VR6;
  assign j = j_reg;
  assign ops = ops_reg;
  assign slot = j_reg[0];
  assign r0 = r0_reg;
  assign soff = soff_reg;
  assign poff = poff_reg;

  // The next group of the pair, or group 0 of the next pair.
  always @(posedge clk) begin
    if (rst || clear) begin
      j_reg <= 16'd0;
      ops_reg <= 16'd0;
      r0_reg <= 6'd0;
      soff_reg <= 32'd0;
      poff_reg <= 32'd0;
    end else if (take) begin
      j_reg <= j_reg + {15'd0, last};
      ops_reg <= ops_reg + 16'd1;
      r0_reg <= last ? 6'd0 : r0_reg + VR6;
      soff_reg <= last ? 32'd0 : soff_reg + soff_step;
      poff_reg <= last ? 32'd0 : poff_reg + poff_step;
    end
  end

endmodule
