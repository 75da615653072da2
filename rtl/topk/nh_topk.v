// nh_topk: top-k selector of the SELECT engine. Streaming quick-select over
// the token or head scores of the importance-table RAM with SEL_CMPS
// comparators: a sampling read picks the first pivot, pass 1 reads the
// table, later passes read the FIFO of the side that holds the k-th value;
// every pass partitions into the above-pivot FIFO (A) and the below-pivot
// FIFO (B) and counts the scores equal to the pivot. A final pass in index
// order keeps the scores above the k-th value and the lowest-index ties up
// to exactly k, clears the not-pruned bits of the dropped candidates, and
// hands the kept lanes to nh_topk_emit, which writes the keep list and the
// slot header. Keep-all mode (warm-up, or k at least the candidates) runs
// the final pass alone. A mass select first runs the maximum and histogram
// passes of nh_topk_hist (state S_MASS, the reader issuing for it), then the
// final pass with its value threshold (n* <= k) or the quick-select with k.
// Pass counts, pass decision and pivot choice: nh_topk_search. Pivot rule
// and pass bound: the selector's unit page.
// Pipeline of a pass: R (read issue), D (data, compare), C (counts,
// partition or keep decision), F (final pass: kept lanes to the emitter).
// Latency: one table or FIFO word per cycle per pass, about 14 cycles
// between passes. Handshakes: start and done pulses; own_req/own level
// pair with the tables; the emitter's scratchpad requests.
`include "nh_defs.vh"

module nh_topk #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    parameter integer SAMPLES    = 16,
    parameter integer WADDR_W    = 16,
    parameter integer HIST_BINS  = `NH_MASS_BINS,
    // Derived: table RAM words and address width
    parameter integer WORDS      = (MAX_TOKENS + MAX_HEADS) / SEL_CMPS,
    parameter integer WA_W       = $clog2(WORDS)
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     abort_req,
    // Select request (fields checked by the engine top)
    input  wire                     start,
    input  wire                     src_heads,
    input  wire [             15:0] k,
    input  wire                     keep_all,
    input  wire                     mass,
    input  wire [             16:0] p,
    input  wire [             15:0] tokens,
    input  wire [              7:0] heads,
    input  wire [             16:0] cand,
    input  wire [      WADDR_W-1:0] slot_word,
    output reg                      done,
    // Table RAM (read port while owned)
    output wire                     own_req,
    input  wire                     own,
    output wire                     rd_en,
    output wire [         WA_W-1:0] rd_addr,
    input  wire [SEL_CMPS*32-1:0]   rd_data,
    // Not-pruned bits and their write-back
    input  wire [   MAX_TOKENS-1:0] tok_np,
    input  wire [    MAX_HEADS-1:0] head_np,
    output reg                      np_wr,
    output wire                     np_head,
    output reg  [         WA_W-1:0] np_word,
    output reg  [     SEL_CMPS-1:0] np_bits,
    output reg                      cnt_wr,
    output wire                     cnt_head,
    output wire [             16:0] cnt,
    // Scratchpad write requests (list and header)
    output wire                     req_valid,
    input  wire                     req_ready,
    output wire [      WADDR_W-1:0] req_addr,
    output wire [             63:0] req_wdata,
    output wire [              7:0] req_wmask,
    // Engine status
    output wire                     idle,
    output wire                     progress
);

  localparam integer DW = SEL_CMPS * 32;
  localparam integer LN_W = $clog2(SEL_CMPS);
  localparam integer CW = $clog2(SEL_CMPS + 1);
  localparam integer TW = MAX_TOKENS / SEL_CMPS;
  localparam integer HW = MAX_HEADS / SEL_CMPS;
  localparam integer SMP_LOG = $clog2(SAMPLES);
  localparam integer SH_MAX = (WA_W > SMP_LOG) ? WA_W - SMP_LOG : 0;
  localparam integer TW_I = TW;
  localparam [WA_W-1:0] HEAD_WORD0 = TW_I[WA_W-1:0];
  localparam integer SEL_I = SEL_CMPS;
  localparam [16:0] SEL_17 = SEL_I[16:0];
  localparam integer SMP_I = SAMPLES;
  localparam [4:0] SMP_C = SMP_I[4:0];
  localparam [1:0] SRC_RAM = 2'd0;
  localparam [1:0] SRC_A = 2'd1;
  localparam [1:0] SRC_B = 2'd2;
  localparam [1:0] MODE_SMP = 2'd0;
  localparam [1:0] MODE_PASS = 2'd1;
  localparam [1:0] MODE_FIN = 2'd2;
  localparam [1:0] BAD_LIMIT = 2'd3;
  // States
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_OWN = 4'd1;
  localparam [3:0] S_SMP = 4'd2;
  localparam [3:0] S_SMPW = 4'd3;
  localparam [3:0] S_PIV = 4'd4;
  localparam [3:0] S_PSTART = 4'd5;
  localparam [3:0] S_PASS = 4'd6;
  localparam [3:0] S_PDRAIN = 4'd7;
  localparam [3:0] S_PFLUSH = 4'd8;
  localparam [3:0] S_DECIDE = 4'd9;
  localparam [3:0] S_FSTART = 4'd10;
  localparam [3:0] S_FIN = 4'd11;
  localparam [3:0] S_FDRAIN = 4'd12;
  localparam [3:0] S_EMIT = 4'd13;
  localparam [3:0] S_PWAIT = 4'd14;
  localparam [3:0] S_MASS = 4'd15;
  localparam [1:0] MODE_MASS = 2'd3;
  localparam integer SL = SEL_CMPS / 2;
  localparam integer FA_W = $clog2(MAX_TOKENS / SEL_CMPS);

  generate
    if (SEL_CMPS < 2 || (SEL_CMPS & (SEL_CMPS - 1)) != 0 || MAX_TOKENS % SEL_CMPS != 0 ||
        MAX_HEADS % SEL_CMPS != 0 || SAMPLES > 16 || SAMPLES < 4 ||
        (SAMPLES & (SAMPLES - 1)) != 0) begin : g_bad_params
      $fatal(1, "nh_topk: SEL_CMPS a power of two dividing the table sizes, SAMPLES 4..16");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command registers
  // -------------------------------------------------------------------------
  reg [3:0] st_reg;
  reg [3:0] st_next;
  reg src_h_reg;
  reg keep_all_reg;
  reg mass_reg;
  reg [16:0] k_reg;
  reg [WA_W:0] words_reg;  // words of the region (tokens or heads)
  reg [3:0] sh_reg;  // sampling read stride 2^sh words
  reg [16:0] erem_reg;  // ties still kept in the final pass
  // Search state (nh_topk_search)
  wire [31:0] piv;
  wire [31:0] lo;
  wire [16:0] set_n;  // set size
  wire [16:0] set_g;  // candidates above the set
  wire side_b;  // side of the next pass: 0 A, 1 B
  wire first;  // next pass is pass 1 (table source)
  wire use_mid;
  wire piv_done;
  wire dec_found;

  wire [15:0] region_n = src_h_reg ? {8'd0, heads} : tokens;

  // Words of a region or of a FIFO set: ceil(n / SEL_CMPS)
  wire [16:0] n_words = ({1'b0, region_n} + SEL_17 - 17'd1) >> LN_W;

  // Sampling stride: the smallest sh with SAMPLES << sh >= words
  reg [3:0] sh_calc;
  integer si;
  always @* begin
    sh_calc = 4'd0;
    for (si = SH_MAX; si >= 0; si = si - 1) begin
      if (({17'd0, n_words} <= ({29'd0, SMP_C} << si)) || (si == SH_MAX)) begin
        sh_calc = si[3:0];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Reader: R stage
  // -------------------------------------------------------------------------
  reg [16:0] rw_reg;  // words issued in this phase
  reg [16:0] nrd_reg;  // words to read in this phase
  reg [16:0] rem_reg;  // FIFO entries not yet read
  reg [1:0] src_reg;
  wire room;
  wire in_smp = (st_reg == S_SMP);
  wire in_pass = (st_reg == S_PASS);
  wire in_fin = (st_reg == S_FIN);
  wire in_mass = (st_reg == S_MASS);
  wire h_rd_req;
  wire h_rd_rst;
  wire h_done;
  // Sampling read i: word i << sh, lane i mod SEL_CMPS
  wire [16:0] smp_word = rw_reg << sh_reg;
  wire [16:0] words_ext = {{16 - WA_W{1'b0}}, words_reg};
  wire smp_issue = in_smp && own && (rw_reg < {12'd0, SMP_C}) && (smp_word < words_ext);
  wire rd_issue = (in_pass || (in_fin && room) || (in_mass && h_rd_req)) && own &&
      (rw_reg < nrd_reg) && !abort_req;
  wire r_go = smp_issue || rd_issue;
  wire [16:0] r_word = in_smp ? smp_word : rw_reg;
  wire [WA_W-1:0] r_ram_addr = r_word[WA_W-1:0] + (src_h_reg ? HEAD_WORD0 : {WA_W{1'b0}});

  // Not-pruned bits of the word being read
  wire [SEL_CMPS-1:0] np_tok_word = tok_np[r_word[WA_W-1:0]*SEL_CMPS+:SEL_CMPS];
  wire [SEL_CMPS-1:0] np_head_word;
  generate
    if (HW > 1) begin : g_hnp
      assign np_head_word = head_np[r_word[$clog2(HW)-1:0]*SEL_CMPS+:SEL_CMPS];
    end else begin : g_hnp1
      assign np_head_word = head_np[SEL_CMPS-1:0];
    end
  endgenerate
  wire [SEL_CMPS-1:0] np_word_bits = src_h_reg ? np_head_word : np_tok_word;
  // Valid lanes of a FIFO word: min(remaining entries, SEL_CMPS)
  reg [SEL_CMPS-1:0] fifo_mask;
  integer fl;
  always @* begin
    for (fl = 0; fl < SEL_CMPS; fl = fl + 1) begin
      fifo_mask[fl] = (rem_reg > fl[16:0]);
    end
  end
  wire [SEL_CMPS-1:0] r_mask = (src_reg == SRC_RAM) ? np_word_bits : fifo_mask;

  assign rd_en = r_go && (src_reg == SRC_RAM || in_smp);
  assign rd_addr = r_ram_addr;
  wire rd_a = rd_issue && (src_reg == SRC_A);
  wire rd_b = rd_issue && (src_reg == SRC_B);

  // -------------------------------------------------------------------------
  // D stage: data and compare
  // -------------------------------------------------------------------------
  reg d_valid_reg;
  reg [1:0] d_mode_reg;
  reg [1:0] d_src_reg;
  reg [SEL_CMPS-1:0] d_mask_reg;
  reg [LN_W-1:0] d_lane_reg;
  reg [16:0] d_word_reg;
  wire [DW-1:0] a_rd_data;
  wire [DW-1:0] b_rd_data;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      d_valid_reg <= 1'b0;
    end else begin
      d_valid_reg <= r_go;
    end
  end

  always @(posedge clk) begin
    if (r_go) begin
      d_mode_reg <= in_smp ? MODE_SMP : (in_fin ? MODE_FIN : (in_mass ? MODE_MASS : MODE_PASS));
      d_src_reg <= in_smp ? SRC_RAM : src_reg;
      d_mask_reg <= r_mask;
      d_lane_reg <= rw_reg[LN_W-1:0];
      d_word_reg <= r_word;
    end
  end

  wire [DW-1:0] d_data = (d_src_reg == SRC_A) ? a_rd_data :
      ((d_src_reg == SRC_B) ? b_rd_data : rd_data);
  wire [31:0] cmp_val = (d_mode_reg == MODE_FIN) ? lo : piv;
  reg [SEL_CMPS-1:0] d_gt;
  reg [SEL_CMPS-1:0] d_eq;
  integer cl;
  always @* begin
    for (cl = 0; cl < SEL_CMPS; cl = cl + 1) begin
      d_gt[cl] = d_mask_reg[cl] && (d_data[cl*32+:32] > cmp_val);
      d_eq[cl] = d_mask_reg[cl] && (d_data[cl*32+:32] == cmp_val);
    end
  end
  wire [SEL_CMPS-1:0] d_lt = d_mask_reg & ~d_gt & ~d_eq;

  // Sampling read: a candidate's score becomes the next sample of side A
  reg [4:0] smp_cnt_reg;
  wire smp_wr = d_valid_reg && (d_mode_reg == MODE_SMP) && d_mask_reg[d_lane_reg];
  wire [31:0] smp_val = d_data[d_lane_reg*32+:32];

  // -------------------------------------------------------------------------
  // C stage: counts, partition, keep decision
  // -------------------------------------------------------------------------
  reg c_valid_reg;
  reg [1:0] c_mode_reg;
  reg [DW-1:0] c_vals_reg;
  reg [SEL_CMPS-1:0] c_mask_reg;
  reg [SEL_CMPS-1:0] c_gt_reg;
  reg [SEL_CMPS-1:0] c_eq_reg;
  reg [SEL_CMPS-1:0] c_lt_reg;
  reg [16:0] c_word_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= d_valid_reg && (d_mode_reg != MODE_SMP) && (d_mode_reg != MODE_MASS);
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg) begin
      c_mode_reg <= d_mode_reg;
      c_vals_reg <= d_data;
      c_mask_reg <= d_mask_reg;
      c_gt_reg <= d_gt;
      c_eq_reg <= d_eq;
      c_lt_reg <= d_lt;
      c_word_reg <= d_word_reg;
    end
  end

  function [CW-1:0] pop(input [SEL_CMPS-1:0] m);
    integer pi;
    begin
      pop = {CW{1'b0}};
      for (pi = 0; pi < SEL_CMPS; pi = pi + 1) begin
        pop = pop + {{CW - 1{1'b0}}, m[pi]};
      end
    end
  endfunction

  wire c_pass = c_valid_reg && (c_mode_reg == MODE_PASS);
  wire c_fin = c_valid_reg && (c_mode_reg == MODE_FIN);

  // Final pass: ties ranked in index order within the word
  wire [SEL_CMPS*CW-1:0] eq_in;
  wire [SEL_CMPS*CW-1:0] eq_incl;
  genvar g;
  generate
    for (g = 0; g < SEL_CMPS; g = g + 1) begin : g_eq
      assign eq_in[g*CW+:CW] = {{CW - 1{1'b0}}, c_eq_reg[g]};
    end
  endgenerate

  nh_prefix_sum #(
      .N(SEL_CMPS),
      .W(CW)
  ) u_tie_rank (
      .in (eq_in),
      .out(eq_incl)
  );

  reg [SEL_CMPS-1:0] keep_eq;
  integer kl;
  always @* begin
    for (kl = 0; kl < SEL_CMPS; kl = kl + 1) begin
      // Inclusive rank r takes a tie when r <= remaining budget
      keep_eq[kl] = c_eq_reg[kl] && ({{17 - CW{1'b0}}, eq_incl[kl*CW+:CW]} <= erem_reg);
    end
  end
  wire [SEL_CMPS-1:0] keep = keep_all_reg ? c_mask_reg : (c_gt_reg | keep_eq);
  wire [CW-1:0] ties_taken = pop(keep_eq);

  // -------------------------------------------------------------------------
  // F stage: kept lanes to the emitter and the not-pruned write-back
  // -------------------------------------------------------------------------
  reg f_valid_reg;
  reg [SEL_CMPS-1:0] f_keep_reg;
  reg [15:0] f_base_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      f_valid_reg <= 1'b0;
      np_wr <= 1'b0;
    end else begin
      f_valid_reg <= c_fin;
      np_wr <= c_fin;
    end
  end

  always @(posedge clk) begin
    if (c_fin) begin
      f_keep_reg <= keep;
      f_base_reg <= {c_word_reg[15-LN_W:0], {LN_W{1'b0}}};
      np_word <= c_word_reg[WA_W-1:0];
      np_bits <= keep;
    end
  end
  assign np_head = src_h_reg;

  // -------------------------------------------------------------------------
  // Partition sides, emitter
  // -------------------------------------------------------------------------
  wire pstart = (st_reg == S_PSTART);
  wire a_clear = pstart && (first || side_b);
  wire b_clear = pstart && (first || !side_b);
  wire a_next = pstart && !first && !side_b;
  wire b_next = pstart && !first && side_b;
  wire flush = (st_reg == S_PFLUSH);
  wire a_busy;
  wire b_busy;
  wire a_wrote;
  wire b_wrote;
  wire [SAMPLES*32-1:0] a_smp;
  wire [SAMPLES-1:0] a_smp_valid;
  wire [3:0] a_smp_st;
  wire [SAMPLES*32-1:0] b_smp;
  wire [SAMPLES-1:0] b_smp_valid;
  wire [3:0] b_smp_st;
  // Histogram copies: lanes 0..SL-1 in FIFO A's slices, the others in B's
  wire [SEL_CMPS-1:0] h_rd_en;
  wire [SEL_CMPS*FA_W-1:0] h_rd_addr;
  wire [SEL_CMPS-1:0] h_wr_en;
  wire [SEL_CMPS*FA_W-1:0] h_wr_addr;
  wire [SEL_CMPS*64-1:0] h_wr_data;

  nh_topk_part #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .SAMPLES   (SAMPLES)
  ) u_side_a (
      .clk      (clk),
      .rst      (rst),
      .gen_clear(a_clear || abort_req),
      .gen_next (a_next),
      .flush    (flush),
      .in_valid (c_pass),
      .in_vals  (c_vals_reg),
      .in_mask  (c_gt_reg),
      .rd_en    (rd_a),
      .rd_data  (a_rd_data),
      .h_rd_en  (h_rd_en[SL-1:0]),
      .h_rd_addr(h_rd_addr[SL*FA_W-1:0]),
      .h_wr_en  (h_wr_en[SL-1:0]),
      .h_wr_addr(h_wr_addr[SL*FA_W-1:0]),
      .h_wr_data(h_wr_data[SL*64-1:0]),
      .smp_wr   (smp_wr),
      .smp_idx  (smp_cnt_reg[SMP_LOG-1:0]),
      .smp_val  (smp_val),
      .smp      (a_smp),
      .smp_valid(a_smp_valid),
      .smp_st   (a_smp_st),
      .busy     (a_busy),
      .wrote    (a_wrote)
  );

  nh_topk_part #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .SAMPLES   (SAMPLES)
  ) u_side_b (
      .clk      (clk),
      .rst      (rst),
      .gen_clear(b_clear || abort_req),
      .gen_next (b_next),
      .flush    (flush),
      .in_valid (c_pass),
      .in_vals  (c_vals_reg),
      .in_mask  (c_lt_reg),
      .rd_en    (rd_b),
      .rd_data  (b_rd_data),
      .h_rd_en  (h_rd_en[SEL_CMPS-1:SL]),
      .h_rd_addr(h_rd_addr[SEL_CMPS*FA_W-1:SL*FA_W]),
      .h_wr_en  (h_wr_en[SEL_CMPS-1:SL]),
      .h_wr_addr(h_wr_addr[SEL_CMPS*FA_W-1:SL*FA_W]),
      .h_wr_data(h_wr_data[SEL_CMPS*64-1:SL*64]),
      .smp_wr   (1'b0),
      .smp_idx  ({SMP_LOG{1'b0}}),
      .smp_val  (32'd0),
      .smp      (b_smp),
      .smp_valid(b_smp_valid),
      .smp_st   (b_smp_st),
      .busy     (b_busy),
      .wrote    (b_wrote)
  );

  wire [MAX_HEADS+15:0] head_mask16 = {16'd0, head_np};
  wire emit_done;
  wire [16:0] emit_kept;
  wire emit_progress;
  wire fin_pulse = (st_reg == S_FDRAIN) && !d_valid_reg && !c_valid_reg && !f_valid_reg;

  nh_topk_emit #(
      .SEL_CMPS(SEL_CMPS),
      .WADDR_W (WADDR_W)
  ) u_emit (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .start    (start),
      .slot_word(slot_word),
      .in_valid (f_valid_reg),
      .in_keep  (f_keep_reg),
      .in_base  (f_base_reg),
      .fin      (fin_pulse),
      .head_mask(head_mask16[15:0]),
      .room     (room),
      .done     (emit_done),
      .kept     (emit_kept),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_addr (req_addr),
      .req_wdata(req_wdata),
      .req_wmask(req_wmask),
      .progress (emit_progress)
  );

  // -------------------------------------------------------------------------
  // Mass select: maximum and histogram passes, scans, n* and the threshold
  // -------------------------------------------------------------------------
  wire [16:0] h_nstar;
  wire [31:0] h_thr;
  wire h_thr_all;
  wire h_busy;
  wire h_progress;
  wire h_go = (st_reg == S_OWN) && own && mass_reg && !keep_all_reg;
  wire h_rd_all = (rw_reg >= nrd_reg);

  nh_topk_hist #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .NB        (HIST_BINS),
      .AW        (FA_W)
  ) u_hist (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .p        (p),
      .go       (h_go),
      .rd_req   (h_rd_req),
      .rd_rst   (h_rd_rst),
      .rd_all   (h_rd_all),
      .in_valid (d_valid_reg && (d_mode_reg == MODE_MASS)),
      .c_data   (c_vals_reg),
      .c_mask   (c_mask_reg),
      .s_rd_en  (h_rd_en),
      .s_rd_addr(h_rd_addr),
      .s_rd_data({b_rd_data, a_rd_data}),
      .s_wr_en  (h_wr_en),
      .s_wr_addr(h_wr_addr),
      .s_wr_data(h_wr_data),
      .done     (h_done),
      .nstar    (h_nstar),
      .thr      (h_thr),
      .thr_all  (h_thr_all),
      .busy     (h_busy),
      .progress (h_progress)
  );

  // n* <= k: the final pass keeps the scores at or above the threshold
  // (compare with thr - 1, no tie budget); otherwise the quick-select runs
  // with k
  wire mass_end = in_mass && h_done && !abort_req;
  wire mass_thr = mass_end && (h_nstar <= k_reg);

  // -------------------------------------------------------------------------
  // Search state: pass counts, pass decision, pivot choice
  // -------------------------------------------------------------------------
  nh_topk_search #(
      .SEL_CMPS (SEL_CMPS),
      .SAMPLES  (SAMPLES),
      .BAD_LIMIT(BAD_LIMIT)
  ) u_search (
      .clk        (clk),
      .rst        (rst),
      .load       (st_reg == S_OWN),
      .piv_pick   (st_reg == S_PIV),
      .piv_wait   (st_reg == S_PWAIT),
      .pass_start (pstart),
      .decide     ((st_reg == S_DECIDE) && !a_busy && !b_busy),
      .k          (k_reg),
      .cand       (cand),
      .sh         (sh_reg),
      .mass_thr   (mass_thr),
      .thr        (h_thr),
      .a_smp      (a_smp),
      .a_smp_valid(a_smp_valid),
      .a_smp_st   (a_smp_st),
      .b_smp      (b_smp),
      .b_smp_valid(b_smp_valid),
      .b_smp_st   (b_smp_st),
      .c_pass     (c_pass),
      .c_gt       (c_gt_reg),
      .c_eq       (c_eq_reg),
      .c_lt       (c_lt_reg),
      .piv        (piv),
      .lo         (lo),
      .n          (set_n),
      .g          (set_g),
      .side_b     (side_b),
      .first      (first),
      .use_mid    (use_mid),
      .piv_done   (piv_done),
      .dec_found  (dec_found)
  );

  // -------------------------------------------------------------------------
  // State machine
  // -------------------------------------------------------------------------
  wire drained = !d_valid_reg && !c_valid_reg && !a_busy && !b_busy;

  always @* begin
    st_next = st_reg;
    case (st_reg)
      S_IDLE: if (start) st_next = S_OWN;
      S_OWN: if (own) st_next = keep_all_reg ? S_FSTART : (mass_reg ? S_MASS : S_SMP);
      S_MASS: if (h_done) st_next = mass_thr ? S_FSTART : S_SMP;
      S_SMP: if (!smp_issue) st_next = S_SMPW;
      S_SMPW: if (!d_valid_reg) st_next = S_PIV;
      S_PIV: st_next = use_mid ? S_PSTART : S_PWAIT;
      S_PWAIT: if (piv_done) st_next = S_PSTART;
      S_PSTART: st_next = S_PASS;
      S_PASS: if (rw_reg >= nrd_reg) st_next = S_PDRAIN;
      S_PDRAIN: if (drained) st_next = S_PFLUSH;
      S_PFLUSH: st_next = S_DECIDE;
      S_DECIDE: if (!a_busy && !b_busy) st_next = dec_found ? S_FSTART : S_PIV;
      S_FSTART: st_next = S_FIN;
      S_FIN: if (rw_reg >= nrd_reg) st_next = S_FDRAIN;
      S_FDRAIN: if (fin_pulse) st_next = S_EMIT;
      S_EMIT: if (emit_done) st_next = S_IDLE;
      default: st_next = S_IDLE;
    endcase
    if (abort_req) begin
      st_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_reg <= S_IDLE;
      done <= 1'b0;
      cnt_wr <= 1'b0;
    end else begin
      st_reg <= st_next;
      done <= (st_reg == S_EMIT) && emit_done && !abort_req;
      cnt_wr <= (st_reg == S_EMIT) && emit_done && !abort_req;
    end
  end

  // Select parameters
  always @(posedge clk) begin
    if (start) begin
      src_h_reg <= src_heads;
      keep_all_reg <= keep_all;
      mass_reg <= mass;
      k_reg <= {1'b0, k};
    end else if (mass_thr) begin
      keep_all_reg <= h_thr_all;
    end
    if (st_reg == S_OWN) begin
      words_reg <= n_words[WA_W:0];
      sh_reg <= sh_calc;
    end
  end

  // Reader counters per phase
  always @(posedge clk) begin
    if (st_reg == S_OWN || st_reg == S_PSTART || st_reg == S_FSTART || h_rd_rst || mass_end) begin
      rw_reg <= 17'd0;
    end else if (r_go) begin
      rw_reg <= rw_reg + 17'd1;
    end
    if (st_reg == S_OWN) begin
      src_reg <= SRC_RAM;
      nrd_reg <= {{16 - WA_W{1'b0}}, n_words[WA_W:0]};
    end else if (st_reg == S_PSTART) begin
      src_reg <= first ? SRC_RAM : (side_b ? SRC_B : SRC_A);
      nrd_reg <= first ? words_ext :
          ((set_n + SEL_17 - 17'd1) >> LN_W);
      rem_reg <= set_n;
    end else if (st_reg == S_FSTART) begin
      src_reg <= SRC_RAM;
      nrd_reg <= words_ext;
    end else if (rd_issue) begin
      rem_reg <= (rem_reg > SEL_17) ? (rem_reg - SEL_17) : 17'd0;
    end
  end

  // Sample count of the sampling read
  always @(posedge clk) begin
    if (st_reg == S_OWN) begin
      smp_cnt_reg <= 5'd0;
    end else if (smp_wr) begin
      smp_cnt_reg <= smp_cnt_reg + 5'd1;
    end
  end

  // The final pass compares with lo, which holds the k-th value once found
  // (keep-all ignores the compare).
  always @(posedge clk) begin
    if (st_reg == S_FSTART) begin
      erem_reg <= k_reg - set_g;
    end else if (c_fin) begin
      erem_reg <= erem_reg - {{17 - CW{1'b0}}, ties_taken};
    end
  end

  assign own_req = (st_reg != S_IDLE);
  assign cnt_head = src_h_reg;
  assign cnt = emit_kept;
  assign idle = (st_reg == S_IDLE) && !req_valid && !h_busy;
  assign progress = r_go || a_wrote || b_wrote || emit_progress || h_progress;

  wire unused_bits = (^k_reg[16]) ^ (^c_word_reg) ^ (^head_mask16) ^ (^tokens) ^ (^heads);

endmodule
