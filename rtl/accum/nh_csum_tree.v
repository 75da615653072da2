// nh_csum_tree: pipelined adder tree of the checksum unit.
// Function: sums N values of W_IN bits (sign-extended when SIGNED, else
// zero-extended) modulo 2^W_OUT in a balanced binary tree of log2(N) levels.
// A register follows every LPS levels of adders and the last level, so
// each stage holds at most LPS adders in series: one for 32-bit sums at
// 400 MHz, up to three for the narrow operand sums. TAG_W bits of side
// information travel with each input.
// Latency: STAGES = ceil(log2(N)/LPS) cycles from in_valid to out_valid.
// Handshakes: none (no back-pressure); valids are reset and cleared by
// flush, the sums and tags are datapath registers loaded with their valid.
`include "nh_defs.vh"

module nh_csum_tree #(
    parameter integer N      = 32,
    parameter integer W_IN   = 32,
    parameter integer W_OUT  = 32,
    parameter integer SIGNED = 0,
    parameter integer LPS    = 1,
    parameter integer TAG_W  = 1
) (
    // Clock, reset and flush
    input  wire                clk,
    input  wire                rst,
    input  wire                flush,
    // Input values
    input  wire                in_valid,
    input  wire [N*W_IN-1:0]   in_data,
    input  wire [ TAG_W-1:0]   in_tag,
    // Sum
    output wire                out_valid,
    output wire [ W_OUT-1:0]   out_sum,
    output wire [ TAG_W-1:0]   out_tag
);

  localparam integer LEVELS = $clog2(N);
  localparam integer STAGES = (LEVELS + LPS - 1) / LPS;

  generate
    if (N < 2 || (N & (N - 1)) != 0 || W_IN < 1 || W_OUT < W_IN || LPS < 1 ||
        TAG_W < 1) begin : g_check_params
      $fatal(1, "nh_csum_tree: N a power of two >= 2, W_OUT >= W_IN, LPS >= 1");
    end
  endgenerate

  // Heap order: node 1 is the root, node i has children 2i and 2i+1, and
  // the leaves are nodes N..2N-1. A node at height h (leaves 0) is a
  // register when h is a multiple of LPS or the root.
  wire [2*N*W_OUT-1:0] node;
  reg  [ STAGES-1:0] vld_reg;
  reg  [  TAG_W-1:0] tag_reg [0:STAGES-1];
  wire [   STAGES:0] vld;

  assign vld[0] = in_valid;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_leaf
      if (W_OUT == W_IN) begin : g_same
        assign node[(N+i)*W_OUT+:W_OUT] = in_data[i*W_IN+:W_IN];
      end else if (SIGNED != 0) begin : g_sext
        assign node[(N+i)*W_OUT+:W_OUT] = {
          {(W_OUT - W_IN) {in_data[i*W_IN+W_IN-1]}}, in_data[i*W_IN+:W_IN]
        };
      end else begin : g_zext
        assign node[(N+i)*W_OUT+:W_OUT] = {{(W_OUT - W_IN) {1'b0}}, in_data[i*W_IN+:W_IN]};
      end
    end

    for (i = 1; i < N; i = i + 1) begin : g_node
      // Height of node i: log2(N) - floor(log2(i)).
      localparam integer H = LEVELS - $clog2(i + 1) + 1;
      localparam integer S = (H + LPS - 1) / LPS;
      wire [W_OUT-1:0] sum;
      assign sum = node[2*i*W_OUT+:W_OUT] + node[(2*i+1)*W_OUT+:W_OUT];
      if ((H % LPS) == 0 || i == 1) begin : g_reg
        reg [W_OUT-1:0] sum_reg;
        always @(posedge clk) begin
          if (vld[S-1]) begin
            sum_reg <= sum;
          end
        end
        assign node[i*W_OUT+:W_OUT] = sum_reg;
      end else begin : g_comb
        assign node[i*W_OUT+:W_OUT] = sum;
      end
    end

    for (i = 0; i < STAGES; i = i + 1) begin : g_stage
      always @(posedge clk) begin
        if (rst || flush) begin
          vld_reg[i] <= 1'b0;
        end else begin
          vld_reg[i] <= vld[i];
        end
      end
      if (i == 0) begin : g_tag_in
        always @(posedge clk) begin
          if (in_valid) begin
            tag_reg[0] <= in_tag;
          end
        end
      end else begin : g_tag_shift
        always @(posedge clk) begin
          if (vld[i]) begin
            tag_reg[i] <= tag_reg[i-1];
          end
        end
      end
      assign vld[i+1] = vld_reg[i];
    end
  endgenerate

  assign out_valid = vld[STAGES];
  assign out_sum   = node[W_OUT+:W_OUT];
  assign out_tag   = tag_reg[STAGES-1];

  // Node 0 of the heap does not exist.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = ^node[W_OUT-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  assign node[W_OUT-1:0] = {W_OUT{1'b0}};

endmodule
