// nh_topk_search: search state of the top-k selector's quick-select. Holds
// the wanted rank r, the set size n, the candidates above the set g, the
// value bounds lo and hi, the pivot and the count of passes that did not
// halve the set; counts the scores above, equal to and below the pivot in
// each partition pass; from the counts decides the next side (A above the
// pivot, B below) or that the k-th value is found; picks the next pivot:
// the sample of rank q of the side's samples (nh_topk_pivot), or the
// midpoint of lo and hi after BAD_LIMIT passes that did not halve the set
// or with no sample. A mass select whose n* is at most k sets g to k and lo
// to the threshold less one. Pivot rule and pass bound: the selector's unit
// page.
// Latency: the counts hold a C-stage word one cycle after it; the decision
// is combinational on the counts; a sample pivot is ready two cycles after
// piv_pick (piv_done), the midpoint one cycle after it. Handshakes: the
// strobes are the selector's states, one at a time; piv_done pulses.
`include "nh_defs.vh"

module nh_topk_search #(
    parameter integer SEL_CMPS  = 8,
    parameter integer SAMPLES   = 16,
    // Passes in a row that do not halve the set before the midpoint pivot
    parameter [1:0]   BAD_LIMIT = 2'd3
) (
    // Clock and reset
    input  wire                    clk,
    input  wire                    rst,
    // Selector states: search start (table owned), pivot choice, wait for
    // the sample pivot, pass start, decision with both sides idle
    input  wire                    load,
    input  wire                    piv_pick,
    input  wire                    piv_wait,
    input  wire                    pass_start,
    input  wire                    decide,
    // Select constants: k, candidates, sampling stride 2^sh words
    input  wire [            16:0] k,
    input  wire [            16:0] cand,
    input  wire [             3:0] sh,
    // Mass select with n* <= k, and its value threshold
    input  wire                    mass_thr,
    input  wire [            31:0] thr,
    // Sample buffers of both partition sides
    input  wire [ SAMPLES*32-1:0]  a_smp,
    input  wire [    SAMPLES-1:0]  a_smp_valid,
    input  wire [             3:0] a_smp_st,
    input  wire [ SAMPLES*32-1:0]  b_smp,
    input  wire [    SAMPLES-1:0]  b_smp_valid,
    input  wire [             3:0] b_smp_st,
    // C stage of a partition pass: lanes above, equal to, below the pivot
    input  wire                    c_pass,
    input  wire [   SEL_CMPS-1:0]  c_gt,
    input  wire [   SEL_CMPS-1:0]  c_eq,
    input  wire [   SEL_CMPS-1:0]  c_lt,
    // Search state toward the selector
    output wire [            31:0] piv,
    output wire [            31:0] lo,
    output wire [            16:0] n,
    output wire [            16:0] g,
    output wire                    side_b,
    output wire                    first,
    output wire                    use_mid,
    output wire                    piv_done,
    output wire                    dec_found
);

  localparam integer LN_W = $clog2(SEL_CMPS);
  localparam integer CW = $clog2(SEL_CMPS + 1);
  localparam integer LN_I = LN_W;
  localparam [4:0] LN_C = LN_I[4:0];

  generate
    if (SEL_CMPS < 2 || (SEL_CMPS & (SEL_CMPS - 1)) != 0 || SAMPLES < 2 ||
        BAD_LIMIT == 2'd0) begin : g_bad_params
      $fatal(1, "nh_topk_search: SEL_CMPS a power of two, SAMPLES >= 2, BAD_LIMIT >= 1");
    end
  endgenerate

  reg  [16:0] r_reg;  // rank of the wanted value within the set
  reg  [16:0] n_reg;  // set size
  reg  [16:0] g_reg;  // candidates above the set
  reg  [31:0] lo_reg;
  reg  [31:0] hi_reg;
  reg  [31:0] piv_reg;
  reg  [ 1:0] bad_reg;
  reg         side_b_reg;  // side of the next pass: 0 A, 1 B
  reg         first_reg;  // next pass is pass 1 (table source)
  reg  [16:0] ngt_reg;
  reg  [16:0] neq_reg;
  reg  [16:0] nlt_reg;

  function [CW-1:0] pop(input [SEL_CMPS-1:0] m);
    integer pi;
    begin
      pop = {CW{1'b0}};
      for (pi = 0; pi < SEL_CMPS; pi = pi + 1) begin
        pop = pop + {{CW - 1{1'b0}}, m[pi]};
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // Pivot choice
  // -------------------------------------------------------------------------
  // Pivot index: q = ((r - 1) >> st) + 1 when 2r <= n, else (r - 1) >> st;
  // st of the sampling read is sh + log2(SEL_CMPS) (entries per sample).
  wire [SAMPLES*32-1:0] x_smp = side_b_reg ? b_smp : a_smp;
  wire [SAMPLES-1:0] x_smp_valid = side_b_reg ? b_smp_valid : a_smp_valid;
  wire [4:0] x_st = first_reg ? ({1'b0, sh} + LN_C) : {1'b0, (side_b_reg ? b_smp_st : a_smp_st)};
  wire [16:0] r_m1 = r_reg - 17'd1;
  wire [16:0] q_base = r_m1 >> x_st;
  wire [16:0] q_full = q_base + (({r_reg, 1'b0} <= {1'b0, n_reg}) ? 17'd1 : 17'd0);
  wire [15:0] q_sel = (q_full > 17'd65535) ? 16'hFFFF : q_full[15:0];
  wire piv_start = piv_pick && !use_mid;
  wire [31:0] piv_out;
  wire [32:0] mid_sum = {1'b0, lo_reg} + {1'b0, hi_reg};

  assign use_mid = (bad_reg >= BAD_LIMIT) || (x_smp_valid == {SAMPLES{1'b0}});

  nh_topk_pivot #(
      .S(SAMPLES)
  ) u_pivot (
      .clk      (clk),
      .rst      (rst),
      .start    (piv_start),
      .smp      (x_smp),
      .smp_valid(x_smp_valid),
      .q        (q_sel),
      .done     (piv_done),
      .pivot    (piv_out)
  );

  // -------------------------------------------------------------------------
  // Pass decision (from the counts of the finished pass)
  // -------------------------------------------------------------------------
  wire [16:0] n_ge = ngt_reg + neq_reg;
  wire dec_a = (r_reg <= ngt_reg);
  wire [16:0] dec_n = dec_a ? ngt_reg : nlt_reg;
  wire dec_halved = ({dec_n, 1'b0} <= {1'b0, n_reg});

  assign dec_found = !dec_a && (r_reg <= n_ge);

  // -------------------------------------------------------------------------
  // Search state
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (load) begin
      r_reg <= k;
      n_reg <= cand;
      g_reg <= 17'd0;
      lo_reg <= 32'd0;
      hi_reg <= 32'hFFFF_FFFF;
      bad_reg <= 2'd0;
      side_b_reg <= 1'b0;
      first_reg <= 1'b1;
    end else if (piv_pick && use_mid) begin
      piv_reg <= mid_sum[32:1];
    end else if (piv_wait && piv_done) begin
      piv_reg <= piv_out;
    end else if (mass_thr) begin
      g_reg <= k;
      lo_reg <= thr - 32'd1;
    end else if (pass_start) begin
      first_reg <= 1'b0;
    end else if (decide) begin
      if (dec_a) begin
        n_reg <= ngt_reg;
        lo_reg <= piv_reg + 32'd1;
        side_b_reg <= 1'b0;
      end else if (dec_found) begin
        g_reg <= g_reg + ngt_reg;
        lo_reg <= piv_reg;
      end else begin
        r_reg <= r_reg - n_ge;
        g_reg <= g_reg + n_ge;
        n_reg <= nlt_reg;
        hi_reg <= piv_reg - 32'd1;
        side_b_reg <= 1'b1;
      end
      if (!dec_found) begin
        bad_reg <= dec_halved ? 2'd0 : ((bad_reg == BAD_LIMIT) ? BAD_LIMIT : bad_reg + 2'd1);
      end
    end
  end

  // Counts of a partition pass
  always @(posedge clk) begin
    if (pass_start) begin
      ngt_reg <= 17'd0;
      neq_reg <= 17'd0;
      nlt_reg <= 17'd0;
    end else if (c_pass) begin
      ngt_reg <= ngt_reg + {{17 - CW{1'b0}}, pop(c_gt)};
      neq_reg <= neq_reg + {{17 - CW{1'b0}}, pop(c_eq)};
      nlt_reg <= nlt_reg + {{17 - CW{1'b0}}, pop(c_lt)};
    end
  end

  assign piv = piv_reg;
  assign lo = lo_reg;
  assign n = n_reg;
  assign g = g_reg;
  assign side_b = side_b_reg;
  assign first = first_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = mid_sum[0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
