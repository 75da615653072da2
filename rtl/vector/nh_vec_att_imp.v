// nh_vec_att_imp: ATT_IMP's per-position sums to token beats.
// Function: the sum vectors of each group's last row taking part (or, with
// STREAM, the A vectors themselves, c_push) enter a result FIFO of DEPTH
// vectors, whose room the owner reserves at the admission of those vectors
// (r_room); nh_vec_att_tok turns each into token beats in position order,
// with the keep list's tokens (the B reader's vectors, one per sum vector)
// under ATT_KLIST. While z_go, a generator pushes one vector of +0 per
// VEC_LANES positions from z_from to COLS (no row takes part; STREAM past
// VALID), so every position, or every kept token, still gets its update.
// Handshakes: sum vectors are pushed without ready (room reserved); the
// keep-list vector is taken with its sum vector (kb_take); imp_tok_*.
// Latency: a sum vector pushed in cycle t is offered from t + 1.
// Abort: the FIFO, the generator and the token unit clear in the first
// cycle; after poison the held vectors are dropped.
`include "nh_defs.vh"

module nh_vec_att_imp #(
    parameter integer LANES = 32,
    parameter integer TI_W  = 11,
    parameter integer DEPTH = 8
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // ATT_IMP is running its walks; keep list; poison stop; no row takes part
    input wire k_imp,
    input wire k_klist,
    input wire pois,
    // +0 vectors of the positions from z_from on (while z_go)
    input wire z_go,
    input wire [15:0] z_from,
    input wire [15:0] cols,
    // Room reservation: a group's last row's vector admitted
    input wire adm_glast,
    output wire r_room,
    // Sum vectors of the datapath (a group's last row)
    input wire s_valid,
    input wire [LANES*32-1:0] s_v,
    input wire [$clog2(LANES+1)-1:0] s_cnt,
    input wire [15:0] s_pos0,
    input wire s_last,
    // STREAM: a value vector (room reserved by r_room)
    input wire c_push,
    input wire [LANES*32-1:0] c_v,
    input wire [$clog2(LANES+1)-1:0] c_cnt,
    input wire [15:0] c_pos0,
    input wire c_last,
    // Keep-list vector (B reader): present, poisoned, tokens; taken
    input wire kb_valid,
    input wire kb_poison,
    input wire [LANES*32-1:0] kb_data,
    output wire kb_take,
    // A poisoned keep-list vector stops the command
    output wire kl_pois,
    // Sums held or being generated, tokens still to send
    output wire busy,
    // Token stream to the importance tables
    output wire imp_tok_valid,
    input wire imp_tok_ready,
    output wire [TI_W-1:0] imp_tok_pair,
    output wire [1:0] imp_tok_mask,
    output wire [63:0] imp_tok_data
);

  localparam integer CW = $clog2(LANES + 1);
  localparam integer RFW = LANES * 32 + CW + 16 + 1;
  localparam integer RO_W = $clog2(DEPTH + 1) + 1;
  localparam [RO_W-1:0] DEPTH_C = DEPTH[RO_W-1:0];
  localparam [15:0] VL16 = LANES[15:0];
  localparam [CW-1:0] VL_CW = LANES[CW-1:0];

  generate
    if (LANES < 2 || DEPTH < 2 || TI_W < 1 || TI_W > 15) begin : g_param_check
      $fatal(1, "nh_vec_att_imp: illegal lane, depth or token width parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // +0 sums from z_from on: one vector per LANES positions
  // -------------------------------------------------------------------------
  reg [15:0] z_pos_reg;
  reg z_done_reg;
  reg [RO_W-1:0] rocc_reg;
  wire [15:0] z_p = z_from + z_pos_reg;
  wire [15:0] z_left = cols - z_p;
  wire z_none = z_p >= cols;
  wire z_room = rocc_reg < DEPTH_C;
  wire z_push = z_go && !z_done_reg && !z_none && !pois && z_room && !abort_req;
  wire [CW-1:0] z_cnt = (z_left >= VL16) ? VL_CW : z_left[CW-1:0];
  wire z_last = z_left <= VL16;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      z_pos_reg <= 16'd0;
      z_done_reg <= 1'b0;
    end else if (z_go && z_none) begin
      z_done_reg <= 1'b1;
    end else if (z_push) begin
      z_pos_reg <= z_pos_reg + VL16;
      z_done_reg <= z_last;
    end
  end

  // -------------------------------------------------------------------------
  // Result FIFO and its reservation count
  // -------------------------------------------------------------------------
  wire rf_valid;
  wire rf_pop;
  wire [RFW-1:0] rf_out;
  wire tok_in_ready;
  wire tok_idle;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rf_s_ready;
  wire [$clog2(DEPTH+1)-1:0] rf_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RFW-1:0] rf_in = z_push ? {{(LANES * 32) {1'b0}}, z_cnt, z_p, z_last} :
      (c_push ? {c_v, c_cnt, c_pos0, c_last} : {s_v, s_cnt, s_pos0, s_last});

  nh_fifo_flop #(
      .W    (RFW),
      .DEPTH(DEPTH)
  ) u_res (
      .clk    (clk),
      .rst    (rst || abort_req || eng_start),
      .s_valid((s_valid && !pois) || z_push || c_push),
      .s_ready(rf_s_ready),
      .s_data (rf_in),
      .m_valid(rf_valid),
      .m_ready(rf_pop),
      .m_data (rf_out),
      .count  (rf_cnt)
  );

  assign r_room = rocc_reg < DEPTH_C;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      rocc_reg <= {RO_W{1'b0}};
    end else begin
      rocc_reg <= rocc_reg + {{(RO_W - 1) {1'b0}}, adm_glast || z_push || c_push} -
          {{(RO_W - 1) {1'b0}}, rf_pop};
    end
  end

  // -------------------------------------------------------------------------
  // Token beats
  // -------------------------------------------------------------------------
  wire k_ok = !k_klist || (kb_valid && !kb_poison);
  // After poison the sums still held are dropped
  assign rf_pop = tok_in_ready || (pois && rf_valid);
  assign kb_take = k_imp && k_klist && tok_in_ready;
  assign kl_pois = k_imp && k_klist && kb_valid && kb_poison && !pois;

  nh_vec_att_tok #(
      .LANES(LANES),
      .TI_W (TI_W)
  ) u_tok (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .in_flush     (pois),
      .k_klist      (k_klist),
      .in_valid     (rf_valid && k_ok && k_imp && !pois),
      .in_ready     (tok_in_ready),
      .in_v         (rf_out[RFW-1-:LANES*32]),
      .in_cnt       (rf_out[17+:CW]),
      .in_ktok      (kb_data),
      .in_pos0      (rf_out[16:1]),
      .in_last      (rf_out[0]),
      .imp_tok_valid(imp_tok_valid),
      .imp_tok_ready(imp_tok_ready),
      .imp_tok_pair (imp_tok_pair),
      .imp_tok_mask (imp_tok_mask),
      .imp_tok_data (imp_tok_data),
      .idle         (tok_idle)
  );

  assign busy = rf_valid || !tok_idle || (z_go && !z_done_reg);

endmodule
