// nh_imp_upd: update pipeline of the importance tables. Applies s = fl(s + v)
// for the beats of the token stream (one aligned pair of token entries),
// the head stream and the IMP_ADD feed (one entry each), in acceptance
// order per entry, through a read-modify-write of the table RAM word.
// Stages: P0 (picked beat, RAM read), P1 (RAM data, word forwarding from the
// two newest writes, operands), A1..A3 (two nh_imp_fadd adders; lane merge
// at A3 with the three newest writes), W (RAM write). A beat in P0 whose
// entry is being added in P1, A1 or A2 waits there, so every operand is the
// result of the previous update of its entry.
// Latency: stream beat accepted in cycle t, RAM written in cycle t + 7.
// Rate: one beat per cycle over the three sources (round robin); a
// repeated entry waits up to three cycles. Handshakes: tok and head streams
// valid/ready through two-entry FIFOs (ready from a flop), add feed
// valid/ready (ready combinational from pipeline registers).
`include "nh_defs.vh"

module nh_imp_upd #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    // Derived: table RAM words and address width, stream index widths
    parameter integer WORDS      = (MAX_TOKENS + MAX_HEADS) / SEL_CMPS,
    parameter integer WA_W       = $clog2(WORDS),
    parameter integer TI_W       = $clog2(MAX_TOKENS / 2),
    parameter integer HI_W       = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    parameter integer EI_W       = $clog2(MAX_TOKENS + MAX_HEADS)
) (
    // Clock and reset
    input  wire                    clk,
    input  wire                    rst,
    // Token stream (attention sequencer)
    input  wire                    tok_valid,
    output wire                    tok_ready,
    input  wire [        TI_W-1:0] tok_pair,
    input  wire [             1:0] tok_mask,
    input  wire [            63:0] tok_data,
    // Head stream (attention sequencer)
    input  wire                    head_valid,
    output wire                    head_ready,
    input  wire [        HI_W-1:0] head_index,
    input  wire [            31:0] head_data,
    // IMP_ADD feed: table entry (tokens from 0, heads from MAX_TOKENS)
    input  wire                    add_valid,
    output wire                    add_ready,
    input  wire [        EI_W-1:0] add_entry,
    input  wire [            31:0] add_data,
    // The engine holds the RAM: no new beat is picked
    input  wire                    hold,
    // Pipeline and input FIFOs empty; a beat was written (progress)
    output wire                    idle,
    output wire                    wrote,
    // Table RAM ports
    output wire                    ram_rd_en,
    output wire [        WA_W-1:0] ram_rd_addr,
    input  wire [SEL_CMPS*32-1:0]  ram_rd_data,
    output wire                    ram_wr_en,
    output wire [        WA_W-1:0] ram_wr_addr,
    output wire [SEL_CMPS*32-1:0]  ram_wr_data
);

  localparam integer LN_W = $clog2(SEL_CMPS);
  localparam integer PAIRS = SEL_CMPS / 2;
  localparam integer PP_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam integer DW = SEL_CMPS * 32;
  // Beat: word, pair position in the word, lane mask of the pair, addends
  localparam integer BEAT_W = WA_W + PP_W + 2 + 64;
  localparam integer SRC_TOK = 0;
  localparam integer SRC_HEAD = 1;
  localparam integer SRC_ADD = 2;
  localparam integer NSRC = 3;

  generate
    if (SEL_CMPS < 2 || (SEL_CMPS & (SEL_CMPS - 1)) != 0 || MAX_TOKENS % SEL_CMPS != 0 ||
        MAX_HEADS % SEL_CMPS != 0 || MAX_TOKENS < 2 * SEL_CMPS) begin : g_bad_params
      $fatal(1, "nh_imp_upd: SEL_CMPS a power of two >= 2 dividing MAX_TOKENS and MAX_HEADS");
    end
    if (WORDS != (MAX_TOKENS + MAX_HEADS) / SEL_CMPS || WA_W != $clog2(
            WORDS
        ) || TI_W != $clog2(
            MAX_TOKENS / 2
        ) || EI_W != $clog2(
            MAX_TOKENS + MAX_HEADS
        )) begin : g_bad_derived
      $fatal(1, "nh_imp_upd: derived widths do not match their formulas");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stream input buffers: two-entry FIFOs, ready from their count register
  // -------------------------------------------------------------------------
  wire tq_valid;
  wire tq_ready;
  wire [TI_W+2+64-1:0] tq_data;
  wire hq_valid;
  wire hq_ready;
  wire [HI_W+32-1:0] hq_data;
  wire [1:0] tok_count;
  wire [1:0] head_count;

  nh_fifo_flop #(
      .W    (TI_W + 2 + 64),
      .DEPTH(2)
  ) u_tok_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(tok_valid),
      .s_ready(tok_ready),
      .s_data ({tok_pair, tok_mask, tok_data}),
      .m_valid(tq_valid),
      .m_ready(tq_ready),
      .m_data (tq_data),
      .count  (tok_count)
  );

  nh_fifo_flop #(
      .W    (HI_W + 32),
      .DEPTH(2)
  ) u_head_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(head_valid),
      .s_ready(head_ready),
      .s_data ({head_index, head_data}),
      .m_valid(hq_valid),
      .m_ready(hq_ready),
      .m_data (hq_data),
      .count  (head_count)
  );

  // -------------------------------------------------------------------------
  // Beats of the three sources
  // -------------------------------------------------------------------------
  // Token pair p: entries 2p and 2p+1, word 2p / SEL_CMPS.
  wire [TI_W-1:0] t_pair = tq_data[TI_W+66-1:66];
  wire [TI_W+WA_W-1:0] t_wide = {{WA_W{1'b0}}, t_pair} >> (LN_W - 1);
  wire [WA_W-1:0] t_word = t_wide[WA_W-1:0];
  wire unused_t_wide = ^t_wide[TI_W+WA_W-1:WA_W];
  wire [PP_W-1:0] t_pp;
  wire [BEAT_W-1:0] beat_tok;

  // One entry e: word e / SEL_CMPS, lane e mod SEL_CMPS, placed in the pair
  // half of its lane.
  localparam integer HEAD_E0_I = MAX_TOKENS;
  localparam [EI_W-1:0] HEAD_E0 = HEAD_E0_I[EI_W-1:0];
  wire [EI_W-1:0] h_entry = HEAD_E0 + {{EI_W - HI_W{1'b0}}, hq_data[HI_W+32-1:32]};
  wire [BEAT_W-1:0] beat_head;
  wire [BEAT_W-1:0] beat_add;

  function [BEAT_W-1:0] one_entry(input [EI_W-1:0] e, input [31:0] v);
    reg [WA_W-1:0] w;
    reg [PP_W:0] ln;
    reg [PP_W-1:0] pp;
    begin
      w = e[EI_W-1:LN_W];
      // Lane bits above bit 0 give the pair (none with one pair per word)
      ln = e[PP_W:0];
      pp = (PAIRS > 1) ? ln[PP_W:1] : {PP_W{1'b0}};
      if (ln[0]) begin
        one_entry = {w, pp, 2'b10, v, 32'd0};
      end else begin
        one_entry = {w, pp, 2'b01, 32'd0, v};
      end
    end
  endfunction

  generate
    if (PAIRS > 1) begin : g_pp
      assign t_pp = t_pair[PP_W-1:0];
    end else begin : g_pp1
      wire unused_pp = ^t_pair[0];
      assign t_pp = 1'b0;
    end
  endgenerate

  assign beat_tok = {t_word, t_pp, tq_data[65:64], tq_data[63:0]};
  assign beat_head = one_entry(h_entry, hq_data[31:0]);
  assign beat_add = one_entry(add_entry, add_data);

  // -------------------------------------------------------------------------
  // Pipeline registers (stage valids are control state)
  // -------------------------------------------------------------------------
  reg p0_valid_reg;
  reg [BEAT_W-1:0] p0_beat_reg;
  reg p1_valid_reg;
  reg [BEAT_W-1:0] p1_beat_reg;
  reg [2:0] a_valid_reg;  // A1, A2, A3
  reg [WA_W-1:0] a_word_reg[1:3];
  reg [SEL_CMPS-1:0] a_lmask_reg[1:3];
  reg [PP_W-1:0] a_pp_reg[1:3];
  reg [DW-1:0] a_base_reg[1:3];
  reg w_valid_reg;
  reg [WA_W-1:0] w_word_reg;
  reg [DW-1:0] w_data_reg;
  reg [1:0] h_valid_reg;  // words written one and two cycles ago
  reg [WA_W-1:0] h_word_reg[1:2];
  reg [DW-1:0] h_data_reg[1:2];

  function [SEL_CMPS-1:0] lane_mask(input [PP_W-1:0] pp, input [1:0] m);
    begin
      lane_mask = {{SEL_CMPS - 2{1'b0}}, m} << (2 * pp);
    end
  endfunction

  wire [WA_W-1:0] p0_word = p0_beat_reg[BEAT_W-1-:WA_W];
  wire [SEL_CMPS-1:0] p0_lmask = lane_mask(p0_beat_reg[64+2+:PP_W], p0_beat_reg[64+:2]);
  wire [WA_W-1:0] p1_word = p1_beat_reg[BEAT_W-1-:WA_W];
  wire [SEL_CMPS-1:0] p1_lmask = lane_mask(p1_beat_reg[64+2+:PP_W], p1_beat_reg[64+:2]);
  wire [PP_W-1:0] p1_pp = p1_beat_reg[64+2+:PP_W];

  // Hazard: P0 shares an entry with a beat whose sum is not yet in the W
  // register when P0 would reach P1 (beats in P1, A1, A2).
  wire hz_p1 = p1_valid_reg && (p1_word == p0_word) && |(p1_lmask & p0_lmask);
  wire hz_a1 = a_valid_reg[0] && (a_word_reg[1] == p0_word) && |(a_lmask_reg[1] & p0_lmask);
  wire hz_a2 = a_valid_reg[1] && (a_word_reg[2] == p0_word) && |(a_lmask_reg[2] & p0_lmask);
  wire p0_go = p0_valid_reg && !(hz_p1 || hz_a1 || hz_a2);
  wire p0_load_ok = !p0_valid_reg || p0_go;

  // -------------------------------------------------------------------------
  // Source arbitration into P0
  // -------------------------------------------------------------------------
  wire [NSRC-1:0] arb_req;
  wire [NSRC-1:0] arb_grant;
  wire pick = !hold && p0_load_ok && (|arb_req);

  assign arb_req[SRC_TOK] = tq_valid;
  assign arb_req[SRC_HEAD] = hq_valid;
  assign arb_req[SRC_ADD] = add_valid;

  nh_arb_rr #(
      .N(NSRC)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (arb_req),
      .grant  (arb_grant),
      .advance(pick)
  );

  assign tq_ready = pick && arb_grant[SRC_TOK];
  assign hq_ready = pick && arb_grant[SRC_HEAD];
  assign add_ready = pick && arb_grant[SRC_ADD];

  reg [BEAT_W-1:0] pick_beat;
  always @* begin
    pick_beat = beat_add;
    if (arb_grant[SRC_TOK]) begin
      pick_beat = beat_tok;
    end else if (arb_grant[SRC_HEAD]) begin
      pick_beat = beat_head;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      p0_valid_reg <= 1'b0;
    end else if (p0_load_ok) begin
      p0_valid_reg <= pick;
    end
  end

  always @(posedge clk) begin
    if (pick) begin
      p0_beat_reg <= pick_beat;
    end
  end

  assign ram_rd_en = p0_go;
  assign ram_rd_addr = p0_word;

  // -------------------------------------------------------------------------
  // P1: word forwarding and operands
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= p0_go;
    end
  end

  always @(posedge clk) begin
    if (p0_go) begin
      p1_beat_reg <= p0_beat_reg;
    end
  end

  // The RAM read in P0 missed the write of that cycle (read before write)
  // and the write of the P1 cycle: take the newest of them for the word.
  reg [DW-1:0] p1_base;
  always @* begin
    p1_base = ram_rd_data;
    if (w_valid_reg && (w_word_reg == p1_word)) begin
      p1_base = w_data_reg;
    end else if (h_valid_reg[0] && (h_word_reg[1] == p1_word)) begin
      p1_base = h_data_reg[1];
    end
  end

  wire [63:0] p1_pair_old = p1_base[p1_pp*64+:64];
  wire add0_valid;
  wire add1_valid;
  wire [31:0] add0_sum;
  wire [31:0] add1_sum;

  nh_imp_fadd u_add0 (
      .clk      (clk),
      .rst      (rst),
      .in_valid (p1_valid_reg),
      .a        (p1_pair_old[31:0]),
      .b        (p1_beat_reg[31:0]),
      .out_valid(add0_valid),
      .sum      (add0_sum)
  );

  nh_imp_fadd u_add1 (
      .clk      (clk),
      .rst      (rst),
      .in_valid (p1_valid_reg),
      .a        (p1_pair_old[63:32]),
      .b        (p1_beat_reg[63:32]),
      .out_valid(add1_valid),
      .sum      (add1_sum)
  );

  // -------------------------------------------------------------------------
  // A1..A3: the beat's word travels beside the adders
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 3'b000;
    end else begin
      a_valid_reg <= {a_valid_reg[1:0], p1_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      a_word_reg[1] <= p1_word;
      a_lmask_reg[1] <= p1_lmask;
      a_pp_reg[1] <= p1_pp;
      a_base_reg[1] <= p1_base;
    end
    if (a_valid_reg[0]) begin
      a_word_reg[2] <= a_word_reg[1];
      a_lmask_reg[2] <= a_lmask_reg[1];
      a_pp_reg[2] <= a_pp_reg[1];
      a_base_reg[2] <= a_base_reg[1];
    end
    if (a_valid_reg[1]) begin
      a_word_reg[3] <= a_word_reg[2];
      a_lmask_reg[3] <= a_lmask_reg[2];
      a_pp_reg[3] <= a_pp_reg[2];
      a_base_reg[3] <= a_base_reg[2];
    end
  end

  // A3 merge: lanes of this beat take the sums; the other lanes take the
  // newest write of the same word after P1 (W register, then the two
  // history registers), else the word forwarded at P1.
  reg [DW-1:0] a3_other;
  always @* begin
    a3_other = a_base_reg[3];
    if (w_valid_reg && (w_word_reg == a_word_reg[3])) begin
      a3_other = w_data_reg;
    end else if (h_valid_reg[0] && (h_word_reg[1] == a_word_reg[3])) begin
      a3_other = h_data_reg[1];
    end else if (h_valid_reg[1] && (h_word_reg[2] == a_word_reg[3])) begin
      a3_other = h_data_reg[2];
    end
  end

  reg [DW-1:0] a3_merged;
  integer ln;
  always @* begin
    a3_merged = a3_other;
    for (ln = 0; ln < SEL_CMPS; ln = ln + 1) begin
      if (a_lmask_reg[3][ln]) begin
        a3_merged[ln*32+:32] = ((ln % 2) == 1) ? add1_sum : add0_sum;
      end
    end
  end

  wire unused_add = add0_valid ^ add1_valid ^ (^a_pp_reg[3]);

  // -------------------------------------------------------------------------
  // W: RAM write and write history
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      h_valid_reg <= 2'b00;
    end else begin
      w_valid_reg <= a_valid_reg[2];
      h_valid_reg <= {h_valid_reg[0], w_valid_reg};
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg[2]) begin
      w_word_reg <= a_word_reg[3];
      w_data_reg <= a3_merged;
    end
    if (w_valid_reg) begin
      h_word_reg[1] <= w_word_reg;
      h_data_reg[1] <= w_data_reg;
    end
    if (h_valid_reg[0]) begin
      h_word_reg[2] <= h_word_reg[1];
      h_data_reg[2] <= h_data_reg[1];
    end
  end

  assign ram_wr_en = w_valid_reg;
  assign ram_wr_addr = w_word_reg;
  assign ram_wr_data = w_data_reg;
  assign wrote = w_valid_reg;
  assign idle = (tok_count == 2'd0) && (head_count == 2'd0) && !p0_valid_reg && !p1_valid_reg &&
      (a_valid_reg == 3'b000) && !w_valid_reg && (h_valid_reg == 2'b00);

endmodule
