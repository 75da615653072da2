// nh_vec_att_tok: token importance beats of ATT_IMP.
// Function: walks the positions of each sum vector in order (its first cnt
// elements) and sends (token, sum) as beats of aligned token pairs: two
// consecutive positions whose tokens are 2p and 2p + 1 form one beat with
// mask 2'b11, any other token a beat of its own (mask 01 for an even token,
// 10 for an odd one). The token of a position is pos0 + lane or, with the
// keep list, the list's u16 entry. A vector's last position with an even
// token is held as pending until the next vector's first position decides
// (the command's last vector holds none).
// Handshakes: in_valid/in_ready (in_ready pops the vector, combinational);
// imp_tok_valid/imp_tok_ready (output register held until taken).
// Latency: one beat per cycle; a vector leaves with its last beat.
// Abort: the pending position and the output register clear.
`include "nh_defs.vh"

module nh_vec_att_tok #(
    parameter integer LANES = 32,
    parameter integer TI_W  = 11
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Tokens from the keep list (else positions)
    input wire k_klist,
    // Sum vectors: values, count of positions, tokens, first position,
    // command's last vector
    input wire in_valid,
    output wire in_ready,
    input wire [LANES*32-1:0] in_v,
    input wire [$clog2(LANES+1)-1:0] in_cnt,
    input wire [LANES*32-1:0] in_ktok,
    input wire [15:0] in_pos0,
    input wire in_last,
    // No more vectors follow (poison): a pending position leaves alone
    input wire in_flush,
    // Token stream to the importance tables
    output reg imp_tok_valid,
    input wire imp_tok_ready,
    output reg [TI_W-1:0] imp_tok_pair,
    output reg [1:0] imp_tok_mask,
    output reg [63:0] imp_tok_data,
    // No pending position and no beat held
    output wire idle
);

  localparam integer IW = $clog2(LANES);
  localparam integer CW = $clog2(LANES + 1);
  localparam [CW-1:0] C_ONE = 1;
  localparam [CW-1:0] C_TWO = 2;

  generate
    if (LANES < 2 || TI_W < 1 || TI_W > 15) begin : g_param_check
      $fatal(1, "nh_vec_att_tok: LANES at least 2, TI_W 1 to 15");
    end
  endgenerate

  reg [CW-1:0] idx_reg;
  reg pend_reg;
  reg [15:0] ptok_reg;
  reg [31:0] pval_reg;
  // Token and value of position idx and idx + 1
  reg [15:0] tok_i;
  reg [15:0] tok_n;
  reg [31:0] val_i;
  reg [31:0] val_n;
  wire [IW-1:0] ii = idx_reg[IW-1:0];
  wire [IW-1:0] in_n = ii + {{(IW - 1) {1'b0}}, 1'b1};
  wire [15:0] lane_i = {{(16 - IW) {1'b0}}, ii};
  wire [15:0] lane_n = {{(16 - IW) {1'b0}}, in_n};

  always @* begin
    tok_i = k_klist ? in_ktok[ii*32+:16] : in_pos0 + lane_i;
    tok_n = k_klist ? in_ktok[in_n*32+:16] : in_pos0 + lane_n;
    val_i = in_v[ii*32+:32];
    val_n = in_v[in_n*32+:32];
  end

  // One step per cycle with a free output register
  wire step = (in_valid || (pend_reg && in_flush)) && (!imp_tok_valid || imp_tok_ready) &&
      !abort_req;
  wire has_n = (idx_reg + C_ONE) < in_cnt;
  wire p_join = pend_reg && in_valid && (tok_i == ptok_reg + 16'd1);
  wire i_pair = !pend_reg && !tok_i[0] && has_n && (tok_n == tok_i + 16'd1);
  wire i_hold = !pend_reg && !tok_i[0] && !has_n && !in_last;
  // A pending position that does not pair is sent alone; idx stays
  wire p_alone = pend_reg && !p_join;
  wire [CW-1:0] adv = p_alone ? {CW{1'b0}} : ((p_join || !i_pair) ? C_ONE : C_TWO);
  wire [CW-1:0] idx_adv = idx_reg + adv;
  wire done_v = step && in_valid && (idx_adv >= in_cnt);
  wire beat = step && !i_hold;
  assign in_ready = done_v;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      idx_reg <= {CW{1'b0}};
      pend_reg <= 1'b0;
    end else if (step) begin
      idx_reg <= done_v ? {CW{1'b0}} : idx_adv;
      pend_reg <= i_hold;
    end
  end

  always @(posedge clk) begin
    if (step && i_hold) begin
      ptok_reg <= tok_i;
      pval_reg <= val_i;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      imp_tok_valid <= 1'b0;
    end else if (beat) begin
      imp_tok_valid <= 1'b1;
    end else if (imp_tok_ready) begin
      imp_tok_valid <= 1'b0;
    end
  end

  // Beat contents: the pair index and the addends in their halves
  // The pair index is the token without bit 0
  /* verilator lint_off UNUSEDSIGNAL */
  reg [15:0] b_tok;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1:0] b_mask;
  reg [63:0] b_data;

  always @* begin
    b_tok = tok_i;
    if (p_join) begin
      b_tok = ptok_reg;
      b_mask = 2'b11;
      b_data = {val_i, pval_reg};
    end else if (p_alone) begin
      b_tok = ptok_reg;
      b_mask = 2'b01;
      b_data = {32'd0, pval_reg};
    end else if (i_pair) begin
      b_mask = 2'b11;
      b_data = {val_n, val_i};
    end else begin
      b_mask = tok_i[0] ? 2'b10 : 2'b01;
      b_data = tok_i[0] ? {val_i, 32'd0} : {32'd0, val_i};
    end
  end

  always @(posedge clk) begin
    if (beat) begin
      imp_tok_pair <= b_tok[TI_W:1];
      imp_tok_mask <= b_mask;
      imp_tok_data <= b_data;
    end
  end

  assign idle = !pend_reg && !imp_tok_valid;

endmodule
