// nh_topk_part: one side (above or below the pivot) of a partition pass of
// the top-k selector. Compacts the side's scores of each group of SEL_CMPS
// (nh_topk_compact), appends them behind a staging register and writes
// every full word of SEL_CMPS scores into the side's FIFO RAM (MAX_TOKENS /
// SEL_CMPS words, circular; SEL_CMPS/2 slices of 64 bits, one nh_ram_1r1w
// each). The h_* ports give each slice its own read and write for the
// histogram of a mass select (no FIFO pass then). Keeps the sample buffer:
// the score at each side position that is a multiple of 2^st (the first of
// the cycle's group), every other sample dropped and st incremented when
// the buffer fills.
// Generations: gen_clear empties the FIFO; gen_next makes the generation
// written last readable from its first word (rd_en reads it in order) and
// starts a new one behind it. flush writes a partial staging word.
// Latency: group in cycle t, FIFO write in cycle t + 2. Reads: rd_en in
// cycle t, rd_data in t + 1. Handshakes: none (the selector sequences).
`include "nh_defs.vh"

module nh_topk_part #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer SAMPLES    = 16
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Generation control
    input  wire                     gen_clear,
    input  wire                     gen_next,
    input  wire                     flush,
    // Group of the pass: scores and the side's mask
    input  wire                     in_valid,
    input  wire [SEL_CMPS*32-1:0]   in_vals,
    input  wire [   SEL_CMPS-1:0]   in_mask,
    // FIFO read of the readable generation
    input  wire                     rd_en,
    output wire [SEL_CMPS*32-1:0]   rd_data,
    // Histogram access, per slice
    input  wire [SEL_CMPS/2-1:0]    h_rd_en,
    input  wire [SEL_CMPS/2*$clog2(MAX_TOKENS/SEL_CMPS)-1:0] h_rd_addr,
    input  wire [SEL_CMPS/2-1:0]    h_wr_en,
    input  wire [SEL_CMPS/2*$clog2(MAX_TOKENS/SEL_CMPS)-1:0] h_wr_addr,
    input  wire [SEL_CMPS*32-1:0]   h_wr_data,
    // Samples (a direct write port fills them for the sampling read)
    input  wire                     smp_wr,
    input  wire [$clog2(SAMPLES)-1:0] smp_idx,
    input  wire [             31:0] smp_val,
    output wire [  SAMPLES*32-1:0]  smp,
    output wire [     SAMPLES-1:0]  smp_valid,
    output wire [              3:0] smp_st,
    // Pipeline holds a group or a write; a word was written
    output wire                     busy,
    output wire                     wrote
);

  localparam integer DEPTH = MAX_TOKENS / SEL_CMPS;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CW = $clog2(SEL_CMPS + 1);
  localparam integer DW = SEL_CMPS * 32;
  localparam integer SL = SEL_CMPS / 2;
  localparam integer SC_W = $clog2(SAMPLES + 1);
  localparam integer SEL_I = SEL_CMPS;
  localparam [CW:0] SEL_C = SEL_I[CW:0];
  localparam integer SAMPLES_I = SAMPLES;
  localparam [SC_W-1:0] SMP_FULL = SAMPLES_I[SC_W-1:0];
  localparam integer SMP_HALF_I = SAMPLES / 2;
  localparam [SC_W-1:0] SMP_HALF = SMP_HALF_I[SC_W-1:0];

  generate
    if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < 2 || SAMPLES < 4 ||
        (SAMPLES & (SAMPLES - 1)) != 0) begin : g_bad_params
      $fatal(1, "nh_topk_part: MAX_TOKENS/SEL_CMPS and SAMPLES must be powers of two");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // K stage: compaction
  // -------------------------------------------------------------------------
  wire [DW-1:0] cmp_vals;
  wire [CW-1:0] cmp_cnt;

  nh_topk_compact #(
      .N(SEL_CMPS),
      .W(32)
  ) u_compact (
      .in   (in_vals),
      .mask (in_mask),
      .out  (cmp_vals),
      .count(cmp_cnt)
  );

  reg k_valid_reg;
  reg [DW-1:0] k_vals_reg;
  reg [CW-1:0] k_cnt_reg;

  always @(posedge clk) begin
    if (rst || gen_clear) begin
      k_valid_reg <= 1'b0;
    end else begin
      k_valid_reg <= in_valid && (cmp_cnt != {CW{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      k_vals_reg <= cmp_vals;
      k_cnt_reg <= cmp_cnt;
    end
  end

  // -------------------------------------------------------------------------
  // A stage: append behind the staging entries
  // -------------------------------------------------------------------------
  reg [DW-1:0] stg_reg;
  reg [CW-1:0] fill_reg;  // staging entries, 0..SEL_CMPS-1
  // Staging lanes at or above fill hold stale data: masked off
  reg [DW-1:0] stg_mask;
  integer ml;
  always @* begin
    for (ml = 0; ml < SEL_CMPS; ml = ml + 1) begin
      stg_mask[ml*32+:32] = {32{(fill_reg > ml[CW-1:0])}};
    end
  end
  wire [2*DW-1:0] joined = {{DW{1'b0}}, stg_reg & stg_mask} |
      ({{DW{1'b0}}, k_vals_reg} << (fill_reg * 32));
  wire [CW:0] total = {1'b0, fill_reg} + {1'b0, k_cnt_reg};
  wire full_word = k_valid_reg && (total >= SEL_C);
  wire [CW:0] total_left = full_word ? (total - SEL_C) : total;

  reg w_valid_reg;
  reg [DW-1:0] w_data_reg;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] gen_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  wire flush_go = flush && (fill_reg != {CW{1'b0}});

  always @(posedge clk) begin
    if (rst || gen_clear || gen_next) begin
      fill_reg <= {CW{1'b0}};
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= full_word || flush_go;
      if (k_valid_reg) begin
        fill_reg <= total_left[CW-1:0];
      end else if (flush_go) begin
        fill_reg <= {CW{1'b0}};
      end
    end
  end

  // Staging keeps the lanes above the written word; a flushed partial word
  // leaves garbage in its unused lanes (reads count valid entries).
  always @(posedge clk) begin
    if (k_valid_reg) begin
      stg_reg <= full_word ? joined[2*DW-1:DW] : joined[DW-1:0];
    end
  end

  always @(posedge clk) begin
    if (full_word) begin
      w_data_reg <= joined[DW-1:0];
    end else if (flush_go) begin
      w_data_reg <= stg_reg;
    end
  end

  // FIFO pointers: a generation starts at a fresh word
  always @(posedge clk) begin
    if (rst || gen_clear) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      gen_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      if (w_valid_reg) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (gen_next) begin
        rd_ptr_reg <= gen_ptr_reg;
        gen_ptr_reg <= wr_ptr_reg;
      end else if (rd_en) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Slices: a FIFO pass drives one address into all of them
  genvar gs;
  generate
    for (gs = 0; gs < SL; gs = gs + 1) begin : g_slice
      wire h_rd = h_rd_en[gs];
      wire h_wr = h_wr_en[gs];
      wire [PTR_W-1:0] s_rd_addr = h_rd ? h_rd_addr[gs*PTR_W+:PTR_W] : rd_ptr_reg;
      wire [PTR_W-1:0] s_wr_addr = h_wr ? h_wr_addr[gs*PTR_W+:PTR_W] : wr_ptr_reg;
      wire [63:0] s_wr_data = h_wr ? h_wr_data[gs*64+:64] : w_data_reg[gs*64+:64];

      nh_ram_1r1w #(
          .WORDS(DEPTH),
          .W    (64)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (w_valid_reg || h_wr),
          .wr_addr(s_wr_addr),
          .wr_data(s_wr_data),
          .rd_en  (rd_en || h_rd),
          .rd_addr(s_rd_addr),
          .rd_data(rd_data[gs*64+:64])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Samples
  // -------------------------------------------------------------------------
  reg [SAMPLES*32-1:0] smp_reg;
  reg [SC_W-1:0] scnt_reg;
  reg [3:0] st_reg;
  reg [16:0] pos_reg;  // side entries so far in this generation
  wire [16:0] stride_mask = (17'd1 << st_reg) - 17'd1;
  wire [16:0] pos_off = pos_reg & stride_mask;
  wire [16:0] grp_end = pos_off + {{17 - CW{1'b0}}, k_cnt_reg};
  wire smp_hit = k_valid_reg && ((pos_off == 17'd0) || (grp_end > (stride_mask + 17'd1)));
  wire [SC_W-1:0] scnt_add = scnt_reg + {{SC_W - 1{1'b0}}, 1'b1};
  wire smp_full = smp_hit && (scnt_add == SMP_FULL);

  // Buffer after the append; decimated to its even entries when full
  reg [SAMPLES*32-1:0] smp_app;
  reg [SAMPLES*32-1:0] smp_dec;
  integer si;
  always @* begin
    smp_app = smp_reg;
    for (si = 0; si < SAMPLES; si = si + 1) begin
      if (scnt_reg == si[SC_W-1:0]) begin
        smp_app[si*32+:32] = k_vals_reg[31:0];
      end
    end
    smp_dec = {SAMPLES * 32{1'b0}};
    for (si = 0; si < SAMPLES / 2; si = si + 1) begin
      smp_dec[si*32+:32] = smp_app[2*si*32+:32];
    end
  end

  always @(posedge clk) begin
    if (rst || gen_clear || gen_next) begin
      scnt_reg <= {SC_W{1'b0}};
      st_reg <= 4'd0;
      pos_reg <= 17'd0;
    end else if (smp_wr) begin
      scnt_reg <= {1'b0, smp_idx} + {{SC_W - 1{1'b0}}, 1'b1};
    end else if (k_valid_reg) begin
      pos_reg <= pos_reg + {{17 - CW{1'b0}}, k_cnt_reg};
      if (smp_full) begin
        scnt_reg <= SMP_HALF;
        st_reg <= st_reg + 4'd1;
      end else if (smp_hit) begin
        scnt_reg <= scnt_add;
      end
    end
  end

  always @(posedge clk) begin
    if (smp_wr) begin
      smp_reg[smp_idx*32+:32] <= smp_val;
    end else if (smp_hit) begin
      smp_reg <= smp_full ? smp_dec : smp_app;
    end
  end

  genvar g;
  generate
    for (g = 0; g < SAMPLES; g = g + 1) begin : g_sv
      localparam integer GI = g;
      localparam [SC_W-1:0] GV = GI[SC_W-1:0];
      assign smp_valid[g] = (scnt_reg > GV);
    end
  endgenerate

  assign smp = smp_reg;
  assign smp_st = st_reg;
  assign busy = k_valid_reg || w_valid_reg;
  assign wrote = w_valid_reg;

  wire unused_joined = ^total_left[CW];

endmodule
