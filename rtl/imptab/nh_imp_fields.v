// nh_imp_fields: table fields of the importance tables in flops. Counts T,
// H, W and the layer count L, the not-pruned bits of tokens and heads, the
// candidate counts and the cleared flag. IMP_CLEAR sets them from the
// command (not-pruned bits: index below the count); the responses of an
// IMP_LOAD set them from the image (header word, head bit word, token bit
// words masked to T with their population counts); the selector writes
// not-pruned bits and candidate counts when no load response is taken.
// Latency: every update is registered in the cycle after its input.
// Handshakes: none (pulses and levels from nh_imptab and the selector).
`include "nh_defs.vh"

module nh_imp_fields #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    // Table RAM word address width and image word index width (nh_imptab)
    parameter integer WA_W       = 9,
    parameter integer IX_W       = 12
) (
    // Clock and reset
    input  wire                  clk,
    input  wire                  rst,
    // Job start (clears the cleared flag) and the end of a layer
    input  wire                  job_begin,
    input  wire                  imp_layer_done,
    // IMP_CLEAR start with its fields
    input  wire                  clr_go,
    input  wire [          15:0] cmd_tokens,
    input  wire [           7:0] cmd_heads,
    input  wire [           7:0] cmd_warmup,
    // IMP_CLEAR or IMP_LOAD completed without a failure
    input  wire                  tab_done_ok,
    // IMP_LOAD response without poison: the header (with its check), the
    // head bit word, or token bit word ld_tbw
    input  wire                  ld_valid,
    input  wire                  ld_hdr,
    input  wire                  ld_hdr_ok,
    input  wire                  ld_head_word,
    input  wire                  ld_bits,
    input  wire [      IX_W-1:0] ld_tbw,
    input  wire [          63:0] ld_data,
    // Selector writes of not-pruned bits and candidate counts
    input  wire                  sel_np_wr,
    input  wire                  sel_np_head,
    input  wire [      WA_W-1:0] sel_np_word,
    input  wire [  SEL_CMPS-1:0] sel_np_bits,
    input  wire                  sel_cnt_wr,
    input  wire                  sel_cnt_head,
    input  wire [          16:0] sel_cnt,
    // Table state
    output wire                  cleared,
    output wire [MAX_TOKENS-1:0] tok_np,
    output wire [ MAX_HEADS-1:0] head_np,
    output wire [          15:0] tab_tokens,
    output wire [           7:0] tab_heads,
    output wire [           7:0] tab_warmup,
    output wire [           7:0] tab_layers,
    output wire [          16:0] tok_cand,
    output wire [           4:0] head_cand
);

  localparam integer TBW = MAX_TOKENS / 64;  // image words of token bits
  localparam integer HW = MAX_HEADS / SEL_CMPS;  // head words of the RAM
  localparam integer TBI_W = $clog2(TBW + 1);
  localparam integer HWI_W = $clog2(HW + 1);

  generate
    if (MAX_TOKENS % 64 != 0 || MAX_HEADS > 16 || IX_W < TBI_W) begin : g_bad_params
      $fatal(1, "nh_imp_fields: MAX_TOKENS a multiple of 64, MAX_HEADS up to 16");
    end
  endgenerate

  reg [MAX_TOKENS-1:0] tok_np_reg;
  reg [ MAX_HEADS-1:0] head_np_reg;
  reg [          15:0] t_reg;
  reg [           7:0] h_reg;
  reg [           7:0] w_reg;
  reg [           7:0] l_reg;
  reg [          16:0] tok_cand_reg;
  reg [           4:0] head_cand_reg;
  reg                  cleared_reg;

  // -------------------------------------------------------------------------
  // IMP_LOAD image words: token bits masked to T, head bits masked to H
  // -------------------------------------------------------------------------
  // Valid-token mask of image bit word j: bit b set when 64j + b < T
  wire [IX_W+16:0] rtb_ext = {17'd0, ld_tbw};
  wire [16:0] tb_first = {rtb_ext[10:0], 6'd0};
  reg [63:0] tb_mask;
  integer b;
  reg [16:0] tb_pos;
  always @* begin
    tb_pos = tb_first;
    for (b = 0; b < 64; b = b + 1) begin
      tb_mask[b] = (tb_pos < {1'b0, t_reg});
      tb_pos = tb_pos + 17'd1;
    end
  end
  wire [63:0] tb_bits = ld_data & tb_mask;
  reg [6:0] tb_pop;
  integer pb;
  always @* begin
    tb_pop = 7'd0;
    for (pb = 0; pb < 64; pb = pb + 1) begin
      tb_pop = tb_pop + {6'd0, tb_bits[pb]};
    end
  end
  reg [MAX_HEADS-1:0] hb_bits;
  reg [4:0] hb_pop;
  integer hb;
  reg [7:0] hb_pos;
  always @* begin
    hb_pop = 5'd0;
    hb_pos = 8'd0;
    for (hb = 0; hb < MAX_HEADS; hb = hb + 1) begin
      hb_bits[hb] = ld_data[hb] && (hb_pos < h_reg);
      hb_pop = hb_pop + {4'd0, hb_bits[hb]};
      hb_pos = hb_pos + 8'd1;
    end
  end

  // -------------------------------------------------------------------------
  // Not-pruned bits after IMP_CLEAR: index below the count
  // -------------------------------------------------------------------------
  wire [MAX_TOKENS-1:0] clr_tok_bits;
  wire [MAX_HEADS-1:0] clr_head_bits;
  genvar gi;
  generate
    for (gi = 0; gi < MAX_TOKENS; gi = gi + 1) begin : g_clr_tok
      localparam integer IDX_I = gi;
      localparam [16:0] IDX = IDX_I[16:0];
      assign clr_tok_bits[gi] = (IDX < {1'b0, cmd_tokens});
    end
    for (gi = 0; gi < MAX_HEADS; gi = gi + 1) begin : g_clr_head
      localparam integer IDX_I = gi;
      localparam [7:0] IDX = IDX_I[7:0];
      assign clr_head_bits[gi] = (IDX < cmd_heads);
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Cleared flag and layer count (control state, reset)
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      cleared_reg <= 1'b0;
      l_reg <= 8'd0;
    end else begin
      if (job_begin) begin
        cleared_reg <= 1'b0;
      end else if (tab_done_ok) begin
        cleared_reg <= 1'b1;
      end
      if (clr_go) begin
        l_reg <= 8'd0;
      end else if (ld_valid && ld_hdr && ld_hdr_ok) begin
        l_reg <= ld_data[39:32];
      end else if (imp_layer_done && (l_reg != 8'hFF)) begin
        l_reg <= l_reg + 8'd1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Fields, not-pruned bits and candidate counts
  // -------------------------------------------------------------------------
  // Fields are table contents: defined by IMP_CLEAR or IMP_LOAD before use
  // (the cleared flag guards every reader). A load response takes priority
  // over the selector's writes (the selector does not run during a load).
  always @(posedge clk) begin
    if (clr_go) begin
      t_reg <= cmd_tokens;
      h_reg <= cmd_heads;
      w_reg <= cmd_warmup;
      tok_cand_reg <= {1'b0, cmd_tokens};
      head_cand_reg <= cmd_heads[4:0];
      tok_np_reg <= clr_tok_bits;
      head_np_reg <= clr_head_bits;
    end else if (ld_valid) begin
      if (ld_hdr) begin
        if (ld_hdr_ok) begin
          t_reg <= ld_data[15:0];
          h_reg <= ld_data[23:16];
          w_reg <= ld_data[31:24];
          tok_cand_reg <= 17'd0;
          head_cand_reg <= 5'd0;
        end
      end else if (ld_head_word) begin
        head_np_reg <= hb_bits;
        head_cand_reg <= hb_pop;
      end else if (ld_bits) begin
        tok_np_reg[ld_tbw[TBI_W-1:0]*64+:64] <= tb_bits;
        tok_cand_reg <= tok_cand_reg + {10'd0, tb_pop};
      end
    end else begin
      if (sel_np_wr) begin
        if (sel_np_head) begin
          head_np_reg[sel_np_word[HWI_W-1:0]*SEL_CMPS+:SEL_CMPS] <= sel_np_bits;
        end else begin
          tok_np_reg[sel_np_word*SEL_CMPS+:SEL_CMPS] <= sel_np_bits;
        end
      end
      if (sel_cnt_wr) begin
        if (sel_cnt_head) begin
          head_cand_reg <= sel_cnt[4:0];
        end else begin
          tok_cand_reg <= sel_cnt;
        end
      end
    end
  end

  // Index bits above the used range
  wire unused_bits = ^rtb_ext;

  assign cleared = cleared_reg;
  assign tok_np = tok_np_reg;
  assign head_np = head_np_reg;
  assign tab_tokens = t_reg;
  assign tab_heads = h_reg;
  assign tab_warmup = w_reg;
  assign tab_layers = l_reg;
  assign tok_cand = tok_cand_reg;
  assign head_cand = head_cand_reg;

endmodule
