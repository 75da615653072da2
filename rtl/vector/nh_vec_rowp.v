// nh_vec_rowp: row-pass controller of SOFTMAX and LAYERNORM (VEC stream engine).
// Function: the engine reads each row of A three times (passes 1, 2, 3);
// this block names the pass of the next A vector, says when that pass may
// go on (its row scalars are ready) and forms the scalars from the row
// results of nh_vec_red: SOFTMAX m (row maximum of pass 1, given as -m) and
// rl = recip(l) (row sum l of pass 2, through the function evaluation unit's
// row path); LAYERNORM -mu with mu = fl(sum * INV_N) (pass 1) and rs =
// rsqrt(fl(fl(sum * INV_N) + EPS)) (pass 2), with one FP32 multiplier and
// one adder of its own. Rows are strictly in order: a row's pass 3 waits for
// its second scalar, so at most one row result and one row request are open.
// Handshakes: adv (the A vector that ends a pass-row was consumed); rr_valid
// (a row result, always taken); row_valid/row_ready to nh_vec_fnu's row
// path, the request held until accepted (also through an abort).
// Latency: SOFTMAX -m one cycle after its row result, LAYERNORM -mu four;
// row request one (SOFTMAX) or eight (LAYERNORM) cycles after the result,
// the scalar with row_out_valid (12 cycles after an immediate accept).
// Abort: pass, scalars and the FP32 pipeline clear in the first cycle; a row
// request still held is kept until accepted and its result is dropped.
`include "nh_defs.vh"

module nh_vec_rowp (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command: start (pass 1 of row 0), the OP, INV_N and EPS (LAYERNORM)
    input wire start,
    input wire k_smax,
    input wire k_lnorm,
    input wire [31:0] k_inv_n,
    input wire [31:0] k_eps,
    // An A vector that ends its pass-row was consumed; poison: no new request
    input wire adv,
    input wire stop,
    // Pass of the next A vector (NH_RP_P1, P2, P3) and whether it may go on
    output wire [1:0] pass,
    output wire go,
    // Row scalars: -m or -mu (passes 2 and 3), rl or rs (pass 3)
    output reg [31:0] neg_c,
    output reg [31:0] s_row,
    // Row results of nh_vec_red: tag 0 the pass 1 result, tag 1 the pass 2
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
    output wire busy
);

  localparam [1:0] P1 = 2'd0;
  localparam [1:0] P2 = 2'd1;
  localparam [1:0] P3 = 2'd2;
  localparam [31:0] SIGN = 32'h8000_0000;

  // -------------------------------------------------------------------------
  // Pass of the next A vector and the readiness of its scalars
  // -------------------------------------------------------------------------
  reg [1:0] pass_reg;
  reg c_ok_reg;
  reg s_ok_reg;
  wire c_set;
  wire s_set;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      pass_reg <= P1;
    end else if (adv) begin
      pass_reg <= (pass_reg == P3) ? P1 : pass_reg + 2'd1;
    end
  end

  // A row's scalars are cleared when its pass 3 ends; the next row's come
  // only after its own passes 1 and 2, so a set never meets a clear.
  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      c_ok_reg <= 1'b0;
      s_ok_reg <= 1'b0;
    end else begin
      if (adv && (pass_reg == P3)) begin
        c_ok_reg <= 1'b0;
        s_ok_reg <= 1'b0;
      end
      if (c_set) begin
        c_ok_reg <= 1'b1;
      end
      if (s_set) begin
        s_ok_reg <= 1'b1;
      end
    end
  end

  assign pass = pass_reg;
  assign go = (pass_reg == P1) || ((pass_reg == P2) && c_ok_reg) || ((pass_reg == P3) && s_ok_reg);

  // -------------------------------------------------------------------------
  // LAYERNORM scalar pipeline: fl(sum * INV_N) (three registers), then for
  // the pass 2 result fl(var + EPS) (four registers)
  // -------------------------------------------------------------------------
  wire take = rr_valid && !stop && !abort_req;
  wire m_in = take && k_lnorm;
  reg [3:1] mv_reg;
  reg [3:1] mk_reg;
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

  // The result's tag travels beside the multiplier.
  always @(posedge clk) begin
    if (m_in) begin
      mk_reg[1] <= rr_tag;
    end
    if (mv_reg[1]) begin
      mk_reg[2] <= mk_reg[1];
    end
    if (mv_reg[2]) begin
      mk_reg[3] <= mk_reg[2];
    end
  end

  nh_vec_fpmul u_mul (
      .clk(clk),
      .en ({mv_reg[2:1], m_in}),
      .a  (rr_value),
      .b  (k_inv_n),
      .p  (mul_p)
  );

  nh_vec_fpadd u_add (
      .clk(clk),
      .en ({av_reg[3:1], mv_reg[3] && mk_reg[3]}),
      .a  (mul_p),
      .b  (k_eps),
      .cvt(1'b0),
      .s  (add_s)
  );

  // -m (SOFTMAX) or -mu (LAYERNORM); the results are flushed and canonical,
  // so the sign flip is the exact negation.
  wire c_sm = take && k_smax && !rr_tag;
  wire c_ln = mv_reg[3] && !mk_reg[3];
  assign c_set = c_sm || c_ln;

  always @(posedge clk) begin
    if (c_sm) begin
      neg_c <= rr_value ^ SIGN;
    end else if (c_ln) begin
      neg_c <= mul_p ^ SIGN;
    end
  end

  // -------------------------------------------------------------------------
  // Row request: recip(l) or rsqrt(fl(var + EPS)); held until accepted
  // -------------------------------------------------------------------------
  wire rq_sm = take && k_smax && rr_tag;
  wire rq_ln = av_reg[4];
  wire rq_acc = row_valid && row_ready;
  reg open_reg;
  reg ign_reg;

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
    end else if (rq_ln) begin
      row_fn <= `NH_FNU_RSQRT;
      row_x <= add_s;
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
      s_row <= row_out_y;
    end
  end

  assign busy = row_valid || open_reg || (|mv_reg) || (|av_reg);

endmodule
