// nh_vec_rowp: row-pass controller of SOFTMAX and LAYERNORM (VEC stream engine).
// Function: the engine walks each row of A once for pass 1 (stream 1) and
// twice for passes 2 and 3 (stream 2). Two sets of row scalars (set r mod 2
// for row r) let stream 1 run row r + 1's pass 1 while stream 2 runs row r's
// passes 2 and 3: stream 1 waits only when it is a row ahead and has ended
// that row; stream 2 waits for its row's scalars. The scalars come from the
// row results of nh_vec_red: SOFTMAX -m (pass 1 maximum) and rl = recip(l)
// (pass 2 sum, through the function evaluation unit's row path); LAYERNORM
// -mu, mu = fl(sum * INV_N) (pass 1) and rs = rsqrt(fl(fl(sum * INV_N) +
// EPS)) (pass 2), with one FP32 multiplier and one adder of its own, which
// serve ATT_P1's row scalars (nh_vec_att_scl) while x_sel is high.
// Handshakes: adv1 (a stream 1 vector that ends its row was consumed), adv2
// (a stream 2 vector that ends its pass-row); rr_valid (a row result, always
// taken; pass 1 and pass 2 results each in row order); row_valid/row_ready
// to nh_vec_fnu's row path, held until accepted (also through an abort).
// Latency: SOFTMAX -m one cycle after its row result, LAYERNORM -mu four;
// row request one (SOFTMAX) or eight (LAYERNORM) cycles after the result,
// the scalar with row_out_valid (12 cycles after an immediate accept).
// Abort: rows, scalars and the FP32 pipeline clear in the first cycle; a row
// request still held is kept until accepted and its result is dropped.
`include "nh_defs.vh"

module nh_vec_rowp (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command: start (row 0 in both streams), the OP, INV_N and EPS (LAYERNORM)
    input wire start,
    input wire k_smax,
    input wire k_lnorm,
    input wire [31:0] k_inv_n,
    input wire [31:0] k_eps,
    // Consumed vectors that end a row (stream 1) or a pass-row (stream 2);
    // poison: results are no longer taken
    input wire adv1,
    input wire adv2,
    input wire stop,
    // Stream 1 may go on (its row's scalar set is free); stream 2's pass
    // (NH_RP_P2 or P3) and whether its row's scalars are ready; stream 1
    // is on the row of stream 2 (not ahead)
    output wire go1,
    output wire [1:0] pass,
    output wire go,
    output wire same_row,
    // Row scalars of stream 2's row: -m or -mu (passes 2 and 3), rl or rs
    // (pass 3)
    output wire [31:0] neg_c,
    output wire [31:0] s_row,
    // Row results of nh_vec_red: tag 0 a pass 1 result, tag 1 a pass 2
    input wire rr_valid,
    input wire rr_tag,
    input wire [31:0] rr_value,
    // Row path of nh_vec_fnu
    output reg row_valid,
    input wire row_ready,
    output reg [`NH_FNU_FN_W-1:0] row_fn,
    output reg [31:0] row_x,
    input wire row_out_valid,
    input wire [31:0] row_out_y,
    // Scalar work or a row request in flight (quiesce, the POISON item)
    output wire busy,
    // The multiplier and the adder serve the owner of x_* (held for a
    // command): register enables and first operands, results
    input wire x_sel,
    input wire [2:0] xm_en,
    input wire [31:0] xm_a,
    input wire [31:0] xm_b,
    input wire [3:0] xa_en,
    input wire [31:0] xa_a,
    input wire [31:0] xa_b,
    output wire [31:0] x_p,
    output wire [31:0] x_s
);

  localparam [1:0] P2 = 2'd1;
  localparam [1:0] P3 = 2'd2;
  localparam [1:0] AHEAD_MAX = 2'd2;
  localparam [31:0] SIGN = 32'h8000_0000;

  // -------------------------------------------------------------------------
  // Rows of the two streams: stream 2's pass and row parity, stream 1's
  // rows ahead of stream 2 (0: on its row, 1: on the next, 2: the next
  // row's pass 1 ended)
  // -------------------------------------------------------------------------
  reg [1:0] pass_reg;
  reg par2_reg;
  reg [1:0] ahead_reg;
  reg [1:0] ahead_next;
  wire row_done = adv2 && (pass_reg == P3);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      pass_reg <= P2;
      par2_reg <= 1'b0;
    end else if (adv2) begin
      pass_reg <= (pass_reg == P3) ? P2 : P3;
      par2_reg <= par2_reg ^ row_done;
    end
  end

  always @* begin
    ahead_next = ahead_reg + {1'b0, adv1} - {1'b0, row_done};
    if (abort_req || start) begin
      ahead_next = 2'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ahead_reg <= 2'd0;
    end else begin
      ahead_reg <= ahead_next;
    end
  end

  // -------------------------------------------------------------------------
  // Scalar sets: readiness (control) and values; a row's set is cleared
  // when its pass 3 ends; the row two later fills it only after that
  // -------------------------------------------------------------------------
  reg [1:0] c_ok_reg;
  reg [1:0] s_ok_reg;
  reg [31:0] neg_c_reg[0:1];
  reg [31:0] s_row_reg[0:1];
  wire c_set;
  wire c_set_par;
  wire s_set;
  reg rq_par_reg;
  integer i;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      c_ok_reg <= 2'b00;
      s_ok_reg <= 2'b00;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (row_done && (par2_reg == i[0])) begin
          c_ok_reg[i] <= 1'b0;
          s_ok_reg[i] <= 1'b0;
        end
        if (c_set && (c_set_par == i[0])) begin
          c_ok_reg[i] <= 1'b1;
        end
        if (s_set && (rq_par_reg == i[0])) begin
          s_ok_reg[i] <= 1'b1;
        end
      end
    end
  end

  assign go1 = ahead_reg != AHEAD_MAX;
  assign same_row = ahead_reg == 2'd0;
  assign pass = pass_reg;
  assign go = (pass_reg == P2) ? c_ok_reg[par2_reg] : s_ok_reg[par2_reg];
  assign neg_c = neg_c_reg[par2_reg];
  assign s_row = s_row_reg[par2_reg];

  // -------------------------------------------------------------------------
  // Row of each result: pass 1 and pass 2 results each come in row order
  // -------------------------------------------------------------------------
  wire take = rr_valid && !stop && !abort_req;
  reg rpar1_reg;
  reg rpar2_reg;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      rpar1_reg <= 1'b0;
      rpar2_reg <= 1'b0;
    end else if (take) begin
      rpar1_reg <= rpar1_reg ^ !rr_tag;
      rpar2_reg <= rpar2_reg ^ rr_tag;
    end
  end

  wire rr_par = rr_tag ? rpar2_reg : rpar1_reg;

  // -------------------------------------------------------------------------
  // LAYERNORM scalar pipeline: fl(sum * INV_N) (three registers), then for
  // the pass 2 result fl(var + EPS) (four registers); the result's tag and
  // row parity travel beside it
  // -------------------------------------------------------------------------
  wire m_in = take && k_lnorm;
  reg [3:1] mv_reg;
  reg [3:1] mk_reg;
  reg [3:1] mp_reg;
  reg [4:1] av_reg;
  wire [31:0] mul_p;
  wire [31:0] add_s;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      mv_reg <= 3'd0;
      av_reg <= 4'd0;
    end else begin
      mv_reg <= {mv_reg[2:1], m_in};
      av_reg <= {av_reg[3:1], mv_reg[3] && mk_reg[3]};
    end
  end

  always @(posedge clk) begin
    if (m_in) begin
      mk_reg[1] <= rr_tag;
      mp_reg[1] <= rr_par;
    end
    if (mv_reg[1]) begin
      mk_reg[2] <= mk_reg[1];
      mp_reg[2] <= mp_reg[1];
    end
    if (mv_reg[2]) begin
      mk_reg[3] <= mk_reg[2];
      mp_reg[3] <= mp_reg[2];
    end
  end

  nh_vec_fpmul u_mul (
      .clk(clk),
      .en (x_sel ? xm_en : {mv_reg[2:1], m_in}),
      .a  (x_sel ? xm_a : rr_value),
      .b  (x_sel ? xm_b : k_inv_n),
      .p  (mul_p)
  );

  nh_vec_fpadd u_add (
      .clk(clk),
      .en (x_sel ? xa_en : {av_reg[3:1], mv_reg[3] && mk_reg[3]}),
      .a  (x_sel ? xa_a : mul_p),
      .b  (x_sel ? xa_b : k_eps),
      .cvt(1'b0),
      .s  (add_s)
  );

  assign x_p = mul_p;
  assign x_s = add_s;

  // -m (SOFTMAX) or -mu (LAYERNORM); the results are flushed and canonical,
  // so the sign flip is the exact negation.
  wire c_sm = take && k_smax && !rr_tag;
  wire c_ln = mv_reg[3] && !mk_reg[3];
  assign c_set = c_sm || c_ln;
  assign c_set_par = c_sm ? rpar1_reg : mp_reg[3];

  always @(posedge clk) begin
    if (c_sm) begin
      neg_c_reg[rpar1_reg] <= rr_value ^ SIGN;
    end else if (c_ln) begin
      neg_c_reg[mp_reg[3]] <= mul_p ^ SIGN;
    end
  end

  // -------------------------------------------------------------------------
  // Row request: recip(l) or rsqrt(fl(var + EPS)); held until accepted. A
  // row's pass 3 waits for its request's result, and the next row's pass 2
  // (the only other source of a request) comes after that pass 3, so one
  // request is held or open at a time; its row parity waits beside it.
  // -------------------------------------------------------------------------
  wire rq_sm = take && k_smax && rr_tag;
  reg [4:1] ap_reg;
  wire rq_ln = av_reg[4];
  wire rq_acc = row_valid && row_ready;
  reg open_reg;
  reg ign_reg;

  always @(posedge clk) begin
    if (mv_reg[3] && mk_reg[3]) begin
      ap_reg[1] <= mp_reg[3];
    end
    for (i = 2; i <= 4; i = i + 1) begin
      if (av_reg[i-1]) begin
        ap_reg[i] <= ap_reg[i-1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      row_valid <= 1'b0;
    end else if (rq_sm || rq_ln) begin
      row_valid <= 1'b1;
    end else if (rq_acc) begin
      row_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rq_sm) begin
      row_fn <= `NH_FNU_RECIP;
      row_x <= rr_value;
      rq_par_reg <= rpar2_reg;
    end else if (rq_ln) begin
      row_fn <= `NH_FNU_RSQRT;
      row_x <= add_s;
      rq_par_reg <= ap_reg[4];
    end
  end

  // One request open at most; a request open or held at an abort has its
  // result dropped (ign).
  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      ign_reg <= 1'b0;
    end else begin
      if (rq_acc) begin
        open_reg <= 1'b1;
      end else if (row_out_valid) begin
        open_reg <= 1'b0;
      end
      if (abort_req && (row_valid || open_reg)) begin
        ign_reg <= 1'b1;
      end else if (row_out_valid) begin
        ign_reg <= 1'b0;
      end
    end
  end

  assign s_set = row_out_valid && !ign_reg && !abort_req;

  always @(posedge clk) begin
    if (s_set) begin
      s_row_reg[rq_par_reg] <= row_out_y;
    end
  end

  assign busy = row_valid || open_reg || (|mv_reg) || (|av_reg);

endmodule
