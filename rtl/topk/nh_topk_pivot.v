// nh_topk_pivot: pivot choice of the top-k selector. Among the valid
// samples, ordered by descending score (scores compare as unsigned 32-bit
// integers) and ties by sample position, returns the sample at index
// min(q, valid count - 1).
// Stage 1: the S*(S-1)/2 pairwise comparisons, registered. Stage 2: each
// sample's rank (the valid samples prec it in the order), the one-hot
// match with the clamped index, and the multiplexer, registered.
// Latency: start in cycle t (samples and q stable from t to t + 1), result
// in cycle t + 2 with done high for one cycle. Handshakes: start and done
// pulses; nothing is held between requests.
`include "nh_defs.vh"

module nh_topk_pivot #(
    parameter integer S = 16
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Request: samples, their valid bits and the wanted index
    input  wire                     start,
    input  wire [           S*32-1:0] smp,
    input  wire [              S-1:0] smp_valid,
    input  wire [               15:0] q,
    // Result
    output reg                      done,
    output reg  [               31:0] pivot
);

  localparam integer RW = $clog2(S + 1);

  generate
    if (S < 2) begin : g_bad_s
      $fatal(1, "nh_topk_pivot: S must be at least 2");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stage 1: prec[i][j] = sample j precedes sample i in the order
  // -------------------------------------------------------------------------
  reg [S*S-1:0] prec_reg;
  reg [S-1:0] vld_reg;
  reg [15:0] q_reg;
  reg s1_valid_reg;
  reg [S*S-1:0] prec;
  integer i;
  integer j;
  always @* begin
    prec = {S * S{1'b0}};
    for (i = 0; i < S; i = i + 1) begin
      for (j = 0; j < S; j = j + 1) begin
        if (j < i) begin
          prec[i*S+j] = smp_valid[j] && (smp[j*32+:32] >= smp[i*32+:32]);
        end else if (j > i) begin
          prec[i*S+j] = smp_valid[j] && (smp[j*32+:32] > smp[i*32+:32]);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      prec_reg <= prec;
      vld_reg <= smp_valid;
      q_reg <= q;
    end
  end

  // Sample values are held by the caller through stage 2.
  // -------------------------------------------------------------------------
  // Stage 2: ranks, clamp, selection
  // -------------------------------------------------------------------------
  reg [RW-1:0] vcount;
  reg [RW-1:0] rank;
  reg [15:0] q_cl;
  reg [31:0] pick;
  integer p;
  integer r;
  always @* begin
    vcount = {RW{1'b0}};
    for (p = 0; p < S; p = p + 1) begin
      vcount = vcount + {{RW - 1{1'b0}}, vld_reg[p]};
    end
    q_cl = q_reg;
    if (q_reg >= {{16 - RW{1'b0}}, vcount}) begin
      q_cl = {{16 - RW{1'b0}}, vcount} - 16'd1;
    end
    pick = 32'd0;
    for (p = 0; p < S; p = p + 1) begin
      rank = {RW{1'b0}};
      for (r = 0; r < S; r = r + 1) begin
        rank = rank + {{RW - 1{1'b0}}, prec_reg[p*S+r]};
      end
      if (vld_reg[p] && ({{16 - RW{1'b0}}, rank} == q_cl)) begin
        pick = pick | smp[p*32+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      done <= 1'b0;
    end else begin
      done <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      pivot <= pick;
    end
  end

endmodule
