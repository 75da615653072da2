// nh_topk_compact: compaction of the selected elements of a group of N,
// combinational. Element i (bits [i*W +: W]) with mask[i] set moves to
// position p = number of set mask bits below i; out positions at or above
// count are zero. Structure: the shift of each element (the number of clear
// mask bits below it) from nh_prefix_sum, then a log-depth shifter of
// clog2(N) levels, level b moving an element down by 2^b when bit b of its
// shift is set; shifts never collide because they are non-decreasing with
// the element position and grow by at most one per position.
// Latency: combinational (the caller registers the outputs).
// Handshakes: none.
`include "nh_defs.vh"

module nh_topk_compact #(
    parameter integer N = 8,
    parameter integer W = 32
) (
    // Group in
    input  wire [        N*W-1:0] in,
    input  wire [          N-1:0] mask,
    // Compacted group out
    output wire [        N*W-1:0] out,
    output wire [$clog2(N+1)-1:0] count
);

  localparam integer LEVELS = $clog2(N);
  localparam integer SW = $clog2(N + 1);

  generate
    if (N < 2 || (N & (N - 1)) != 0 || W < 1) begin : g_bad_params
      $fatal(1, "nh_topk_compact: N must be a power of two of at least 2");
    end
  endgenerate

  // Inclusive prefix sums of the clear bits
  wire [N*SW-1:0] zero_in;
  wire [N*SW-1:0] zero_incl;
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_in
      assign zero_in[i*SW+:SW] = {{SW - 1{1'b0}}, ~mask[i]};
    end
  endgenerate

  nh_prefix_sum #(
      .N(N),
      .W(SW)
  ) u_zero_sum (
      .in (zero_in),
      .out(zero_incl)
  );

  localparam integer N_I = N;
  localparam [SW-1:0] N_C = N_I[SW-1:0];
  assign count = N_C - zero_incl[(N-1)*SW+:SW];

  // Level vectors: element value, valid and remaining shift per position
  wire [N*W-1:0] lv_val[0:LEVELS];
  wire [N-1:0] lv_vld[0:LEVELS];
  wire [N*SW-1:0] lv_sh[0:LEVELS];

  generate
    for (i = 0; i < N; i = i + 1) begin : g_l0
      // A selected element's clear bits below it: its inclusive count, as
      // its own bit is set.
      assign lv_val[0][i*W+:W] = in[i*W+:W];
      assign lv_vld[0][i] = mask[i];
      assign lv_sh[0][i*SW+:SW] = zero_incl[i*SW+:SW];
    end
  endgenerate

  genvar b;
  generate
    for (b = 0; b < LEVELS; b = b + 1) begin : g_level
      for (i = 0; i < N; i = i + 1) begin : g_pos
        // Position i takes the element from i + 2^b if that one moves by
        // 2^b at this level, else keeps its own if that one stays.
        wire own_stays = lv_vld[b][i] && !lv_sh[b][i*SW+b];
        if (i + (1 << b) < N) begin : g_from
          wire up_moves = lv_vld[b][i+(1<<b)] && lv_sh[b][(i+(1<<b))*SW+b];
          assign lv_vld[b+1][i] = up_moves || own_stays;
          assign lv_val[b+1][i*W+:W] = up_moves ? lv_val[b][(i+(1<<b))*W+:W] :
              (own_stays ? lv_val[b][i*W+:W] : {W{1'b0}});
          assign lv_sh[b+1][i*SW+:SW] = up_moves ? lv_sh[b][(i+(1<<b))*SW+:SW] :
              lv_sh[b][i*SW+:SW];
        end else begin : g_top
          assign lv_vld[b+1][i] = own_stays;
          assign lv_val[b+1][i*W+:W] = own_stays ? lv_val[b][i*W+:W] : {W{1'b0}};
          assign lv_sh[b+1][i*SW+:SW] = lv_sh[b][i*SW+:SW];
        end
      end
    end
  endgenerate

  assign out = lv_val[LEVELS];

  wire unused_tail = (^lv_sh[LEVELS]) ^ (^lv_vld[LEVELS]);

endmodule
