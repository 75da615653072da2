// nh_attn_many_pair: pair walk and slot table of the MANY scheduler. The
// walk holds the pair of the next QK^T: the block (remaining queries, its
// first position QP_b and its Q and O row addresses, each block step adding
// QB*H*D and QB*O_STRIDE, no multiply) and the kept head (ascending, then
// the first kept head of the next block). The block's QB_b, row groups,
// QP_b + QB_b, keys n_b and their fetch chunks follow in four register
// stages, so the walk is ready (it_ready) four cycles after a block step.
// At the pick of QK(j) the pair's fields go into slot table entry j mod 2,
// which the later sub-commands of the pair read; the entry is rewritten
// only by QK(j+2). The Q and O row addresses are scratchpad byte addresses
// of SA_W bits (zero-extended to 32). Latency: fields registered; ready
// SETTLE cycles after a start or a block step. Abort: the walk ends
// (it_done), nothing pending.
`include "nh_defs.vh"

module nh_attn_many_pair #(
    parameter integer QB  = 32,
    parameter integer VRL = 4,
    parameter integer RCL = 5,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W = 20
) (
    // Clock, reset, abort, command start
    input  wire        clk,
    input  wire        rst,
    input  wire        abort_req,
    input  wire        start,
    // Command fields (stable while running)
    input  wire        causal,
    input  wire [15:0] kept,
    input  wire [15:0] kept_heads,
    input  wire [15:0] nq,
    input  wire [15:0] q_pos0,
    input  wire [31:0] q_addr,
    input  wire [31:0] o_addr,
    input  wire [31:0] o_stride,
    input  wire [15:0] e_bytes,
    // Pick of QK^T (the walk steps, slot entry qk_slot is written)
    input  wire        pick_qk,
    input  wire        qk_slot,
    // The pair of the next QK^T
    output wire        it_done,
    output wire        it_ready,
    output wire [ 3:0] it_h,
    output wire [ 5:0] it_qb,
    output wire [16:0] it_qp,
    output wire [15:0] it_nb,
    output wire [15:0] it_nk,
    output wire [31:0] it_qrow,
    // Slot table entries 0 and 1: head, rows QB_b, row groups, QP_b, n_b,
    // its fetch chunks, Q and O row addresses of the block, where the delta
    // sums start from +0 (INIT_FROM), K of a flagged row's PVR
    output wire [ 3:0] sl_h0,
    output wire [ 3:0] sl_h1,
    output wire [ 5:0] sl_qb0,
    output wire [ 5:0] sl_qb1,
    output wire [ 5:0] sl_ng0,
    output wire [ 5:0] sl_ng1,
    output wire [16:0] sl_qp0,
    output wire [16:0] sl_qp1,
    output wire [15:0] sl_nb0,
    output wire [15:0] sl_nb1,
    output wire [15:0] sl_nk0,
    output wire [15:0] sl_nk1,
    output wire [31:0] sl_qrow0,
    output wire [31:0] sl_qrow1,
    output wire [31:0] sl_orow0,
    output wire [31:0] sl_orow1,
    output wire [15:0] sl_init0,
    output wire [15:0] sl_init1,
    output wire [15:0] sl_kpvr0,
    output wire [15:0] sl_kpvr1
);

  localparam integer QBL = $clog2(QB);
  localparam integer VR = 1 << VRL;
  localparam [5:0] VR6 = VR[5:0];
  localparam integer RC = 1 << RCL;
  localparam [16:0] QB17 = QB[16:0];
  localparam [16:0] RC_M1 = RC[16:0] - 17'd1;
  // Cycles for the pipelined block fields to follow a block step
  localparam [2:0] SETTLE = 3'd4;

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || VR > QB || RCL < 3 || SA_W > 31 ||
        SA_W < 8) begin : g_check_params
      $fatal(1, "nh_attn_many_pair: power-of-two blocks of 4..32 rows, groups of at most QB");
    end
  endgenerate

  // Lowest set bit of a head set (16-bit priority encoder)
  function automatic [3:0] low_head;
    input [15:0] m;
    integer b;
    begin
      low_head = 4'd0;
      for (b = 15; b >= 0; b = b - 1) if (m[b]) low_head = b[3:0];
    end
  endfunction

  reg [3:0] it_h_reg;
  reg [15:0] it_rem_reg;
  reg [16:0] it_qp_reg;
  reg [SA_W-1:0] it_qrow_reg;
  reg [SA_W-1:0] it_orow_reg;
  reg it_done_reg;
  reg [2:0] settle_reg;
  reg [5:0] it_qb_reg;
  reg [5:0] it_ng_reg;
  reg [16:0] it_qend_reg;
  reg [15:0] it_nb_reg;
  reg [15:0] it_nk_reg;
  // n_b of the previous block: where the delta sums of a block's first
  // pair start from +0
  reg [15:0] it_nprev_reg;

  wire [3:0] first_head = low_head(kept_heads);
  wire [15:0] above_h = kept_heads & (16'hFFFE << it_h_reg);
  wire head_wrap = (above_h == 16'd0);
  wire [3:0] next_head = head_wrap ? first_head : low_head(above_h);
  wire last_block = ({1'b0, it_rem_reg} <= QB17);
  wire [31:0] q_blk_step = {16'd0, e_bytes} << QBL;
  wire [31:0] o_blk_step = o_stride << QBL;

  assign it_done = it_done_reg;
  assign it_ready = (settle_reg == 3'd0);
  assign it_h = it_h_reg;
  assign it_qb = it_qb_reg;
  assign it_qp = it_qp_reg;
  assign it_nb = it_nb_reg;
  assign it_nk = it_nk_reg;
  assign it_qrow = {{(32 - SA_W) {1'b0}}, it_qrow_reg};

  // Block fields: rows QB_b, end position QP_b + QB_b, keys n_b and the
  // fetch chunks they need, one register stage each.
  wire [5:0] qb_next = last_block ? it_rem_reg[5:0] : QB17[5:0];
  wire [5:0] ng_round = it_qb_reg + (VR6 - 6'd1);
  wire [16:0] nk_rc = {1'b0, it_nb_reg} + RC_M1;
  wire [16:0] nk_shift = nk_rc >> RCL;
  always @(posedge clk) begin
    it_qb_reg <= qb_next;
    it_ng_reg <= ng_round >> VRL;
    it_qend_reg <= it_qp_reg + {11'd0, it_qb_reg};
    it_nb_reg <= (causal && (it_qend_reg < {1'b0, kept})) ? it_qend_reg[15:0] : kept;
    it_nk_reg <= nk_shift[15:0];
  end

  // Walk: next kept head, or the first kept head of the next block.
  always @(posedge clk) begin
    if (rst || abort_req) begin
      it_done_reg <= 1'b1;
      settle_reg <= 3'd0;
    end else if (start) begin
      it_done_reg <= (kept_heads == 16'd0);
      settle_reg <= SETTLE;
    end else if (pick_qk) begin
      it_done_reg <= head_wrap & last_block;
      settle_reg <= head_wrap ? SETTLE : 3'd0;
    end else if (settle_reg != 3'd0) begin
      settle_reg <= settle_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      it_h_reg <= first_head;
      it_rem_reg <= nq;
      it_qp_reg <= {1'b0, q_pos0};
      it_qrow_reg <= q_addr[SA_W-1:0];
      it_orow_reg <= o_addr[SA_W-1:0];
      it_nprev_reg <= 16'd0;
    end else if (pick_qk) begin
      it_h_reg <= next_head;
      if (head_wrap) begin
        it_rem_reg <= it_rem_reg - QB17[15:0];
        it_qp_reg <= it_qp_reg + QB17;
        it_qrow_reg <= it_qrow_reg + q_blk_step[SA_W-1:0];
        it_orow_reg <= it_orow_reg + o_blk_step[SA_W-1:0];
        it_nprev_reg <= it_nb_reg;
      end
    end
  end

  // Slot table. K of a flagged row's PVR: (h + 1) * n_b, from registers
  // (with NIBBLE, H * T' is bounded to 16 bits).
  reg [3:0] sl_h_reg[0:1];
  reg [5:0] sl_qb_reg[0:1];
  reg [5:0] sl_ng_reg[0:1];
  reg [16:0] sl_qp_reg[0:1];
  reg [15:0] sl_nb_reg[0:1];
  reg [15:0] sl_nk_reg[0:1];
  reg [SA_W-1:0] sl_qrow_reg[0:1];
  reg [SA_W-1:0] sl_orow_reg[0:1];
  reg [15:0] sl_init_reg[0:1];
  reg [15:0] sl_kpvr_reg[0:1];
  wire [20:0] kpvr_w = {16'd0, {1'b0, it_h_reg} + 5'd1} * {5'd0, it_nb_reg};
  wire first_pair = (it_h_reg == first_head);

  always @(posedge clk) begin
    if (pick_qk) begin
      sl_h_reg[qk_slot] <= it_h_reg;
      sl_qb_reg[qk_slot] <= it_qb_reg;
      sl_ng_reg[qk_slot] <= it_ng_reg;
      sl_qp_reg[qk_slot] <= it_qp_reg;
      sl_nb_reg[qk_slot] <= it_nb_reg;
      sl_nk_reg[qk_slot] <= it_nk_reg;
      sl_qrow_reg[qk_slot] <= it_qrow_reg;
      sl_orow_reg[qk_slot] <= it_orow_reg;
      sl_init_reg[qk_slot] <= first_pair ? it_nprev_reg : it_nb_reg;
      sl_kpvr_reg[qk_slot] <= kpvr_w[15:0];
    end
  end

  assign sl_h0 = sl_h_reg[0];
  assign sl_h1 = sl_h_reg[1];
  assign sl_qb0 = sl_qb_reg[0];
  assign sl_qb1 = sl_qb_reg[1];
  assign sl_ng0 = sl_ng_reg[0];
  assign sl_ng1 = sl_ng_reg[1];
  assign sl_qp0 = sl_qp_reg[0];
  assign sl_qp1 = sl_qp_reg[1];
  assign sl_nb0 = sl_nb_reg[0];
  assign sl_nb1 = sl_nb_reg[1];
  assign sl_nk0 = sl_nk_reg[0];
  assign sl_nk1 = sl_nk_reg[1];
  assign sl_qrow0 = {{(32 - SA_W) {1'b0}}, sl_qrow_reg[0]};
  assign sl_qrow1 = {{(32 - SA_W) {1'b0}}, sl_qrow_reg[1]};
  assign sl_orow0 = {{(32 - SA_W) {1'b0}}, sl_orow_reg[0]};
  assign sl_orow1 = {{(32 - SA_W) {1'b0}}, sl_orow_reg[1]};
  assign sl_init0 = sl_init_reg[0];
  assign sl_init1 = sl_init_reg[1];
  assign sl_kpvr0 = sl_kpvr_reg[0];
  assign sl_kpvr1 = sl_kpvr_reg[1];

  wire unused_fields = ^{nk_rc[RCL-1:0], nk_shift[16], it_qend_reg[16], ng_round[VRL-1:0],
                         kpvr_w[20:16], q_addr[31:SA_W], o_addr[31:SA_W],
                         q_blk_step[31:SA_W], o_blk_step[31:SA_W]};

endmodule
