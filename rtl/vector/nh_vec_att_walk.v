// nh_vec_att_walk: walk generation of the attention VEC operations.
// Function: ATT_P1 and ATT_P2 start one A walk per row taking part (and a B
// walk of the row with B_MODE 1); ATT_IMP one A walk per group of GRP
// vectors of positions and row taking part, the rows of a group one after
// the other (column-block-major), and with ATT_KLIST one B walk of the
// keep list per group (DELTA: of the group's delta-buffer words below
// k_lim), ahead as far as the B reader's buffers go. nowalk: no A walk. A walks
// go to readers A0 and A1 in turn; a reader is started only while idle
// and read out (its busy flag falls with its last vector). Each A reader
// keeps its walk's row, column count, first position and whether the row
// is the group's first or last taking part (and the command's last).
// Handshakes: s_start pulses (taken by an idle reader); u_pop/u_last say
// when a reader's last vector is taken.
// Latency: one walk per cycle at most; a masked row costs one cycle.
// Abort: the counters and flags clear in the first cycle.
`include "nh_defs.vh"

module nh_vec_att_walk #(
    parameter integer VEC_LANES = 32,
    parameter integer NR        = 16,
    parameter integer GRP       = 8,
    parameter integer WADDR_W   = 16,
    parameter integer RW        = 4
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Walk phase, poison stop, operation and command fields
    input wire main,
    input wire pois,
    input wire op_p1,
    input wire op_imp,
    input wire withb,
    // B walks per group: keep list (u16), or with k32 the delta buffer's
    // FP32 words, over positions below k_lim
    input wire klist,
    input wire k32,
    input wire [15:0] k_lim,
    // No A walk at all (the copy of no position)
    input wire nowalk,
    input wire [15:0] rows,
    input wire [15:0] cols,
    input wire [WADDR_W-1:0] b_word,
    // Rows taking part, the first and last of them, row bases of A and B
    input wire [NR-1:0] tp,
    input wire [RW-1:0] tp_first,
    input wire [RW-1:0] tp_last,
    input wire [NR*WADDR_W-1:0] abase,
    input wire [NR*WADDR_W-1:0] bbase,
    // Readers: idle, vector taken, last vector of the walk
    input wire [2:0] s_idle,
    input wire [2:0] u_pop,
    input wire [2:0] u_last,
    // Walk starts (A0, A1, B)
    output wire [2:0] s_start,
    output wire [3*WADDR_W-1:0] s_word,
    output wire [3*17-1:0] s_nwr,
    output wire [3*18-1:0] s_cols,
    output reg [1:0] a_busy,
    output reg b_busy,
    output reg g_done_reg,
    // Walk information of each A reader
    output wire [2*RW-1:0] wi_row,
    output reg [1:0] wi_gfirst,
    output reg [1:0] wi_glast,
    output reg [1:0] wi_clast,
    output wire [2*16-1:0] wi_ncols,
    output wire [2*16-1:0] wi_pos0
);

  localparam integer VL = VEC_LANES;

  generate
    if (GRP < 1 || NR < 1 || RW < 1 || WADDR_W < 4) begin : g_param_check
      $fatal(1, "nh_vec_att_walk: illegal parameters");
    end
  endgenerate

  localparam integer GW_I = GRP * VL;
  localparam [15:0] GW16 = GW_I[15:0];
  reg [15:0] g_row_reg;
  reg [15:0] g_pos_reg;
  reg g_bdone_reg;
  reg awk_reg;
  reg [RW-1:0] wi_row_reg[0:1];
  reg [15:0] wi_ncols_reg[0:1];
  reg [15:0] wi_pos0_reg[0:1];
  wire [RW-1:0] g_r = g_row_reg[RW-1:0];
  wire [15:0] g_left = cols - g_pos_reg;
  wire [15:0] g_w = op_imp ? ((g_left > GW16) ? GW16 : g_left) : cols;
  wire g_lastgrp = !op_imp || (g_left <= GW16);
  wire g_tp = tp[g_r];
  wire g_rlast = g_row_reg == rows - 16'd1;
  wire gen_on = main && !g_done_reg && !nowalk && !pois && !abort_req;
  wire need_bw = op_p1 && withb && g_tp;
  wire b_free = !b_busy && s_idle[2];
  wire [1:0] awk2 = {1'b0, awk_reg};
  wire a_free = !a_busy[awk_reg] && s_idle[awk2];
  wire start_pb = gen_on && need_bw && !g_bdone_reg && b_free;
  wire start_a = gen_on && g_tp && a_free && (!need_bw || g_bdone_reg || start_pb);
  wire g_step = gen_on && (!g_tp || start_a);
  // ATT_IMP keep list: one B walk per group, ahead of the A walks as far as
  // the B reader's buffers go
  reg [15:0] k_pos_reg;
  reg k_done_reg;
  wire [15:0] k_left = k_lim - k_pos_reg;
  wire [15:0] k_w = (k_left > GW16) ? GW16 : k_left;
  wire start_kb = main && op_imp && klist && !k_done_reg && (k_left != 16'd0) && b_free &&
      !pois && !abort_req;
  wire start_b = start_pb || start_kb;
  // Word offsets of a group's first position (bits above the address drop)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] gp32 = {16'd0, g_pos_reg};
  wire [31:0] kp32 = {16'd0, k_pos_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      k_pos_reg <= 16'd0;
      k_done_reg <= 1'b0;
    end else if (start_kb) begin
      k_pos_reg <= k_pos_reg + GW16;
      k_done_reg <= k_left <= GW16;
    end
  end
  // Words of the walk: INT32 A and B of ATT_P1, FP32 delta words; u16
  // keep list
  wire [16:0] a_nwr = ({1'b0, g_w} + 17'd1) >> 1;
  wire [16:0] k_nwr = k32 ? (({1'b0, k_w} + 17'd1) >> 1) : (({1'b0, k_w} + 17'd3) >> 2);
  wire [WADDR_W-1:0] a_goff = gp32[WADDR_W:1];
  wire [WADDR_W-1:0] k_goff = k32 ? kp32[WADDR_W:1] : kp32[WADDR_W+1:2];

  wire [WADDR_W-1:0] a_word = abase[g_r*WADDR_W+:WADDR_W] + a_goff;
  assign s_start = {start_b, start_a && awk_reg, start_a && !awk_reg};
  assign s_word = {op_p1 ? bbase[g_r*WADDR_W+:WADDR_W] : b_word + k_goff, a_word, a_word};
  assign s_nwr = {op_p1 ? a_nwr : k_nwr, a_nwr, a_nwr};
  assign s_cols = {2'b00, op_p1 ? g_w : k_w, 2'b00, g_w, 2'b00, g_w};

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      g_row_reg <= 16'd0;
      g_pos_reg <= 16'd0;
      g_bdone_reg <= 1'b0;
      g_done_reg <= 1'b0;
      awk_reg <= 1'b0;
    end else begin
      if (start_a) begin
        awk_reg <= !awk_reg;
      end
      if (start_b) begin
        g_bdone_reg <= 1'b1;
      end
      if (g_step) begin
        g_bdone_reg <= 1'b0;
        if (g_rlast) begin
          g_row_reg <= 16'd0;
          g_pos_reg <= g_pos_reg + GW16;
          g_done_reg <= g_lastgrp;
        end else begin
          g_row_reg <= g_row_reg + 16'd1;
        end
      end
      if (main && nowalk) begin
        g_done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start_a) begin
      wi_row_reg[awk_reg] <= g_r;
      wi_gfirst[awk_reg] <= g_r == tp_first;
      wi_glast[awk_reg] <= g_r == tp_last;
      wi_clast[awk_reg] <= g_lastgrp && (g_r == tp_last);
      wi_ncols_reg[awk_reg] <= g_w;
      wi_pos0_reg[awk_reg] <= g_pos_reg;
    end
  end


  assign wi_row = {wi_row_reg[1], wi_row_reg[0]};
  assign wi_ncols = {wi_ncols_reg[1], wi_ncols_reg[0]};
  assign wi_pos0 = {wi_pos0_reg[1], wi_pos0_reg[0]};

  // Reader busy flags: set at the start of a walk, cleared when its last
  // vector is taken (admitted or dropped)

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      a_busy <= 2'b00;
      b_busy <= 1'b0;
    end else begin
      if (s_start[0]) begin
        a_busy[0] <= 1'b1;
      end else if (u_pop[0] && u_last[0]) begin
        a_busy[0] <= 1'b0;
      end
      if (s_start[1]) begin
        a_busy[1] <= 1'b1;
      end else if (u_pop[1] && u_last[1]) begin
        a_busy[1] <= 1'b0;
      end
      if (s_start[2]) begin
        b_busy <= 1'b1;
      end else if (u_pop[2] && u_last[2]) begin
        b_busy <= 1'b0;
      end
    end
  end

endmodule
