// nh_topk_hist: the passes of a probability-mass select before its keep
// decision. Maximum pass: the largest key K_max of the finite non-negative
// candidates (a comparison tree over the lanes and the running maximum) and
// the count of the special candidates, while the NB histogram entries of
// every FIFO slice are cleared. Histogram pass: every lane adds its score's
// count and mass into its own copy of the histogram (nh_topk_hlane, one
// FIFO slice per lane). Scan 1 sums the copies bin by bin through a
// pipelined adder tree (one level per stage) into S; P * S by shift and add
// (one bit of P per cycle); T = ceil(P * S / 65536); scan 2 accumulates the
// bins from bin 0 until the cumulative mass reaches T: b*, n* and the value
// threshold (K_max - b*) << 21. One adder serves the accumulations, the
// product and T. The table reads are the selector's (rd_req asks for them,
// rd_rst restarts the reader, rd_all says every word was issued); a word
// read comes with in_valid (the selector's D stage) and its scores and lane
// valids one cycle later from the selector's C-stage registers.
// Latency (about): maximum pass max(words, NB) + 3 cycles, histogram pass words + 3,
// scan 1 NB + log2(SEL_CMPS) + 2, product 18, scan 2 b* + log2(SEL_CMPS) + 4.
// Handshakes: go and done pulses; the table words arrive with in_valid.
`include "nh_defs.vh"

module nh_topk_hist #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer NB         = 64,
    parameter integer AW         = 9
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     abort_req,
    // P (held by the engine for the command) and the start of the passes
    input  wire [             16:0] p,
    input  wire                     go,
    // Table reads of the selector: a word in the D stage (in_valid), its
    // scores and lane valids in the next cycle (C-stage registers)
    output wire                     rd_req,
    output wire                     rd_rst,
    input  wire                     rd_all,
    input  wire                     in_valid,
    input  wire [SEL_CMPS*32-1:0]   c_data,
    input  wire [   SEL_CMPS-1:0]   c_mask,
    // FIFO slices, one per lane
    output wire [   SEL_CMPS-1:0]   s_rd_en,
    output wire [SEL_CMPS*AW-1:0]   s_rd_addr,
    input  wire [SEL_CMPS*64-1:0]   s_rd_data,
    output wire [   SEL_CMPS-1:0]   s_wr_en,
    output wire [SEL_CMPS*AW-1:0]   s_wr_addr,
    output wire [SEL_CMPS*64-1:0]   s_wr_data,
    // Result: n*, the value threshold (keep scores >= thr), keep-all
    output reg                      done,
    output wire [             16:0] nstar,
    output wire [             31:0] thr,
    output wire                     thr_all,
    // Status
    output wire                     busy,
    output wire                     progress
);

  localparam integer N = SEL_CMPS;
  localparam integer LV = $clog2(SEL_CMPS);
  localparam integer LG = $clog2(MAX_TOKENS);
  localparam integer CNW = LG + 1;
  localparam integer MW = `NH_MASS_SIG_W + LG;
  localparam integer EW = CNW + MW;
  localparam integer BW = $clog2(NB);
  localparam integer ACW = MW + 2;
  localparam integer NB_I = NB;
  localparam [BW:0] NB_C = NB_I[BW:0];
  localparam [BW-1:0] LAST_BIN = NB_I[BW-1:0] - 1'b1;
  localparam [4:0] P_STEPS = 5'd17;
  // Phases
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_MAX = 4'd1;
  localparam [3:0] P_MDRAIN = 4'd2;
  localparam [3:0] P_HSTART = 4'd3;
  localparam [3:0] P_HIST = 4'd4;
  localparam [3:0] P_HDRAIN = 4'd5;
  localparam [3:0] P_SCAN1 = 4'd6;
  localparam [3:0] P_MUL = 4'd7;
  localparam [3:0] P_TGT = 4'd8;
  localparam [3:0] P_SCAN2 = 4'd9;
  localparam [3:0] P_DONE = 4'd10;

  generate
    if (SEL_CMPS < 2 || (SEL_CMPS & (SEL_CMPS - 1)) != 0 || NB < 32 || (NB & (NB - 1)) != 0 ||
        NB > (MAX_TOKENS / SEL_CMPS) || BW > AW || EW > 63) begin : g_bad_params
      $fatal(1, "nh_topk_hist: SEL_CMPS a power of two, NB a power of two of 32..depth");
    end
  endgenerate

  reg [3:0] ph_reg;
  reg [3:0] ph_next;

  // -------------------------------------------------------------------------
  // I stage: the table word (the selector's C-stage registers), lane classes
  // -------------------------------------------------------------------------
  reg i_valid_reg;
  wire [N*32-1:0] i_data = c_data;
  wire [N-1:0] i_mask = c_mask;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      i_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= in_valid;
    end
  end

  // Special: sign bit set or exponent 255; the others are finite and
  // non-negative and have a key and a mass.
  reg [N-1:0] lane_sp;
  reg [N-1:0] lane_fn;
  integer li;
  always @* begin
    for (li = 0; li < N; li = li + 1) begin
      lane_sp[li] = i_mask[li] &&
          (i_data[li*32+31] || (i_data[li*32+23+:8] == 8'hFF));
      lane_fn[li] = i_mask[li] && !lane_sp[li];
    end
  end

  wire i_max = i_valid_reg && ((ph_reg == P_MAX) || (ph_reg == P_MDRAIN));
  wire i_hist = i_valid_reg && ((ph_reg == P_HIST) || (ph_reg == P_HDRAIN));

  // -------------------------------------------------------------------------
  // Maximum pass: key tree, running maximum, special count
  // -------------------------------------------------------------------------
  wire [N*10-1:0] kt[0:LV];
  genvar g;
  genvar gl;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_key
      // A lane without a finite non-negative score takes key 0 (K_max >= 0)
      assign kt[0][g*10+:10] = lane_fn[g] ? i_data[g*32+21+:10] : 10'd0;
    end
    for (gl = 1; gl <= LV; gl = gl + 1) begin : g_klvl
      for (g = 0; g < N; g = g + 1) begin : g_kent
        if (g < (N >> gl)) begin : g_max
          wire [9:0] ka = kt[gl-1][2*g*10+:10];
          wire [9:0] kb = kt[gl-1][(2*g+1)*10+:10];
          assign kt[gl][g*10+:10] = (ka > kb) ? ka : kb;
        end else begin : g_zero
          assign kt[gl][g*10+:10] = 10'd0;
        end
      end
    end
  endgenerate

  function [16:0] pop17(input [N-1:0] m);
    integer pi;
    begin
      pop17 = 17'd0;
      for (pi = 0; pi < N; pi = pi + 1) begin
        pop17 = pop17 + {16'd0, m[pi]};
      end
    end
  endfunction

  reg [9:0] kmax_reg;
  reg [16:0] nsp_reg;
  wire [9:0] kword = kt[LV][9:0];

  always @(posedge clk) begin
    if (go) begin
      kmax_reg <= 10'd0;
      nsp_reg <= 17'd0;
    end else if (i_max) begin
      if (kword > kmax_reg) begin
        kmax_reg <= kword;
      end
      nsp_reg <= nsp_reg + pop17(lane_sp);
    end
  end

  // Clearing of the NB entries of every slice during the maximum pass
  reg [BW:0] clr_cnt_reg;
  wire clr_done = (clr_cnt_reg == NB_C);
  wire clr_en = ((ph_reg == P_MAX) || (ph_reg == P_MDRAIN)) && !clr_done;

  always @(posedge clk) begin
    if (rst || go) begin
      clr_cnt_reg <= {BW + 1{1'b0}};
    end else if (clr_en) begin
      clr_cnt_reg <= clr_cnt_reg + 1'b1;
    end
  end

  // -------------------------------------------------------------------------
  // Histogram lanes
  // -------------------------------------------------------------------------
  reg [BW:0] sc_cnt_reg;  // scan reads issued
  reg found_reg;
  wire scan_go = (((ph_reg == P_SCAN1) || (ph_reg == P_SCAN2)) && !found_reg) &&
      (sc_cnt_reg != NB_C) && !abort_req;
  wire [AW-1:0] clr_addr = {{AW - BW{1'b0}}, clr_cnt_reg[BW-1:0]};
  wire [AW-1:0] sc_addr = {{AW - BW{1'b0}}, sc_cnt_reg[BW-1:0]};
  wire [N-1:0] lane_busy;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_lane
      nh_topk_hlane #(
          .MAX_TOKENS(MAX_TOKENS),
          .NB        (NB),
          .AW        (AW)
      ) u_lane (
          .clk      (clk),
          .rst      (rst),
          .flush    (abort_req),
          .in_valid (i_hist && lane_fn[g]),
          .in_score (i_data[g*32+:32]),
          .kmax     (kmax_reg),
          .clr_en   (clr_en),
          .clr_addr (clr_addr),
          .scan_en  (scan_go),
          .scan_addr(sc_addr),
          .rd_en    (s_rd_en[g]),
          .rd_addr  (s_rd_addr[g*AW+:AW]),
          .rd_data  (s_rd_data[g*64+:64]),
          .wr_en    (s_wr_en[g]),
          .wr_addr  (s_wr_addr[g*AW+:AW]),
          .wr_data  (s_wr_data[g*64+:64]),
          .busy     (lane_busy[g])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Scans: adder tree over the lanes' entries of one bin
  // -------------------------------------------------------------------------
  wire [N*CNW-1:0] tc[0:LV];
  wire [N*MW-1:0] tm[0:LV];
  reg [LV:0] sv_reg;  // tree level k holds a bin
  reg [BW-1:0] sb_reg[0:LV];  // its bin index

  generate
    for (g = 0; g < N; g = g + 1) begin : g_ent
      assign tc[0][g*CNW+:CNW] = s_rd_data[g*64+:CNW];
      assign tm[0][g*MW+:MW] = s_rd_data[g*64+CNW+:MW];
    end
    for (gl = 1; gl <= LV; gl = gl + 1) begin : g_tlvl
      reg [N*CNW-1:0] c_reg;
      reg [N*MW-1:0] m_reg;
      integer ti;
      always @(posedge clk) begin
        if (sv_reg[gl-1]) begin
          for (ti = 0; ti < N; ti = ti + 1) begin
            if (ti < (N >> gl)) begin
              c_reg[ti*CNW+:CNW] <= tc[gl-1][2*ti*CNW+:CNW] + tc[gl-1][(2*ti+1)*CNW+:CNW];
              m_reg[ti*MW+:MW] <= tm[gl-1][2*ti*MW+:MW] + tm[gl-1][(2*ti+1)*MW+:MW];
            end else begin
              c_reg[ti*CNW+:CNW] <= {CNW{1'b0}};
              m_reg[ti*MW+:MW] <= {MW{1'b0}};
            end
          end
        end
      end
      assign tc[gl] = c_reg;
      assign tm[gl] = m_reg;
    end
  endgenerate

  integer vi;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      sv_reg <= {LV + 1{1'b0}};
    end else begin
      sv_reg <= {sv_reg[LV-1:0], scan_go};
    end
  end

  always @(posedge clk) begin
    sb_reg[0] <= sc_cnt_reg[BW-1:0];
    for (vi = 1; vi <= LV; vi = vi + 1) begin
      sb_reg[vi] <= sb_reg[vi-1];
    end
  end

  wire sum_valid = sv_reg[LV];
  wire [CNW-1:0] sum_c = tc[LV][CNW-1:0];
  wire [MW-1:0] sum_m = tm[LV][MW-1:0];
  wire [BW-1:0] sum_bin = sb_reg[LV];
  wire tree_empty = (sv_reg == {LV + 1{1'b0}});

  // -------------------------------------------------------------------------
  // Accumulator: S (scan 1), P * S (product), T, T - cumulative (scan 2)
  // -------------------------------------------------------------------------
  reg [ACW-1:0] acc_reg;
  reg [16:0] lo_reg;  // low product bits
  reg [MW-1:0] s_reg;
  reg [4:0] mul_i_reg;
  reg [16:0] cnt_reg;
  reg [BW-1:0] bstar_reg;

  reg [ACW-1:0] add_a;
  reg [ACW-1:0] add_b;
  reg add_ci;
  always @* begin
    add_a = acc_reg;
    add_b = {{ACW - MW{1'b0}}, sum_m};
    add_ci = 1'b0;
    case (ph_reg)
      P_MUL: begin
        add_a = {{ACW - MW{1'b0}}, acc_reg[MW-1:0]};
        add_b = p[mul_i_reg] ? {{ACW - MW{1'b0}}, s_reg} : {ACW{1'b0}};
      end
      P_TGT: begin
        add_a = {{ACW - MW - 1{1'b0}}, acc_reg[MW-1:0], lo_reg[16]};
        add_b = {ACW{1'b0}};
        add_ci = (lo_reg[15:0] != 16'd0);
      end
      P_SCAN2: begin
        add_b = ~{{ACW - MW{1'b0}}, sum_m};
        add_ci = 1'b1;
      end
      default: begin
      end
    endcase
  end
  wire [ACW-1:0] add_s = add_a + add_b + {{ACW - 1{1'b0}}, add_ci};
  // Scan 2: T minus the cumulative mass at or below zero: b* found
  wire reach = add_s[ACW-1] || (add_s == {ACW{1'b0}});
  wire [16:0] cnt_sum = cnt_reg + {{17 - CNW{1'b0}}, sum_c};
  wire scan1_end = (ph_reg == P_SCAN1) && (sc_cnt_reg == NB_C) && tree_empty;
  wire scan2_end = (ph_reg == P_SCAN2) && (found_reg || (sc_cnt_reg == NB_C)) && tree_empty;

  always @(posedge clk) begin
    if (rst) begin
      sc_cnt_reg <= {BW + 1{1'b0}};
      found_reg <= 1'b0;
      mul_i_reg <= 5'd0;
    end else begin
      case (ph_reg)
        P_HDRAIN: begin
          acc_reg <= {ACW{1'b0}};
          cnt_reg <= nsp_reg;
          sc_cnt_reg <= {BW + 1{1'b0}};
          found_reg <= 1'b0;
        end
        P_SCAN1: begin
          if (sum_valid) begin
            acc_reg <= add_s;
            cnt_reg <= cnt_sum;
          end
          if (scan_go) begin
            sc_cnt_reg <= sc_cnt_reg + 1'b1;
          end
          if (scan1_end) begin
            s_reg <= acc_reg[MW-1:0];
            acc_reg <= {ACW{1'b0}};
            lo_reg <= 17'd0;
            mul_i_reg <= 5'd0;
          end
        end
        P_MUL: begin
          // LSB first: add S for bit i of P, shift the product right by one
          acc_reg <= {{ACW - MW{1'b0}}, add_s[MW:1]};
          lo_reg <= {add_s[0], lo_reg[16:1]};
          mul_i_reg <= mul_i_reg + 5'd1;
        end
        P_TGT: begin
          acc_reg <= add_s;
          cnt_reg <= nsp_reg;
          sc_cnt_reg <= {BW + 1{1'b0}};
        end
        P_SCAN2: begin
          if (sum_valid && !found_reg) begin
            acc_reg <= add_s;
            cnt_reg <= cnt_sum;
            if (reach) begin
              found_reg <= 1'b1;
              bstar_reg <= sum_bin;
            end
          end
          if (scan_go) begin
            sc_cnt_reg <= sc_cnt_reg + 1'b1;
          end
          // Not reachable (the bins hold S >= T): the last bin, every count
          if (scan2_end && !found_reg) begin
            bstar_reg <= LAST_BIN;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Phases
  // -------------------------------------------------------------------------
  wire lanes_idle = (lane_busy == {N{1'b0}});

  always @* begin
    ph_next = ph_reg;
    case (ph_reg)
      P_IDLE: if (go) ph_next = P_MAX;
      P_MAX: if (rd_all) ph_next = P_MDRAIN;
      P_MDRAIN: if (!in_valid && !i_valid_reg && clr_done) ph_next = P_HSTART;
      P_HSTART: ph_next = P_HIST;
      P_HIST: if (rd_all) ph_next = P_HDRAIN;
      P_HDRAIN: if (!in_valid && !i_valid_reg && lanes_idle) ph_next = P_SCAN1;
      P_SCAN1: if (scan1_end) ph_next = P_MUL;
      P_MUL: if (mul_i_reg == P_STEPS - 5'd1) ph_next = P_TGT;
      P_TGT: ph_next = P_SCAN2;
      P_SCAN2: if (scan2_end) ph_next = P_DONE;
      P_DONE: ph_next = P_IDLE;
      default: ph_next = P_IDLE;
    endcase
    if (abort_req) begin
      ph_next = P_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ph_reg <= P_IDLE;
      done <= 1'b0;
    end else begin
      ph_reg <= ph_next;
      done <= (ph_reg == P_DONE) && !abort_req;
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  wire kmax_small = ({{10 - BW{1'b0}}, bstar_reg} >= kmax_reg);
  wire [9:0] thr_key = kmax_reg - {{10 - BW{1'b0}}, bstar_reg};
  assign thr = {1'b0, thr_key, 21'd0};
  // The count stops at b*: n*
  assign nstar = cnt_reg;
  assign thr_all = (bstar_reg == LAST_BIN) || kmax_small;
  assign rd_req = (ph_reg == P_MAX) || (ph_reg == P_HIST);
  assign rd_rst = (ph_reg == P_HSTART);
  assign busy = (ph_reg != P_IDLE) || i_valid_reg || !lanes_idle;
  assign progress = (|s_wr_en) || scan_go;

endmodule
