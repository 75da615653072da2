// nh_vec_att_rows: row information of the attention VEC operations.
// Function: in the base phase, one row per cycle, the row bases of A, B and
// C (one adder each, no multiply), the rows taking part (ROW_MASK; rows at
// or above 16 always take part; MANY: all 32 bits) and the first and last; in the
// state phase the state word (m, l) of each row taking part, one 64-bit
// read per row at P + 8r on scratchpad lane 0, responses in order; in the
// recip phase recip(l) of every row from the row path; ATT_FLAG's
// l > L_THR per row (FP32, zeros equal, false with a NaN).
// Handshakes: st_offer/st_take/st_grant on lane 0's request register;
// ext_valid/ext_ready to the row path, rs_valid with each result.
// Latency: the base phase ROWS cycles; a state read NH_SPAD_RD_LAT cycles
// from its grant; att_flag_valid one cycle after flag_go.
// Abort: the read delay line, the pending read and the flag pulse clear in
// the first cycle; the owner's phase leaves the other counters idle.
`include "nh_defs.vh"

module nh_vec_att_rows #(
    parameter integer NR      = 16,
    parameter integer RW      = 4,
    parameter integer WADDR_W = 16
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command fields (held for the command)
    input wire [15:0] rows,
    // ROW_MASK: bits 15:0, or with MANY all 32 bits (rows 16..31 in 31:16)
    input wire [31:0] mask,
    input wire many,
    input wire [WADDR_W-1:0] a_word,
    input wire [WADDR_W-1:0] a_str,
    input wire [WADDR_W-1:0] b_word,
    input wire [WADDR_W-1:0] b_str,
    input wire [WADDR_W-1:0] c_word,
    input wire [WADDR_W-1:0] c_str,
    input wire [WADDR_W-1:0] p_word,
    input wire [31:0] l_thr,
    // Phases of the owner
    input wire ph_base,
    input wire ph_state,
    input wire ph_rcp,
    // Base phase: its last row is in the counter
    output wire base_end,
    // Row bases, rows taking part, the first and last of them
    output reg [NR*WADDR_W-1:0] abase,
    output reg [NR*WADDR_W-1:0] bbase,
    output reg [NR*WADDR_W-1:0] cbase,
    output reg [NR-1:0] tp,
    output reg [RW-1:0] tp_first,
    output reg [RW-1:0] tp_last,
    output reg tp_any,
    // State reads on lane 0
    output wire st_offer,
    output wire [WADDR_W-1:0] st_addr,
    input wire st_take,
    input wire st_grant,
    input wire [63:0] rsp0_rdata,
    input wire rsp0_poison,
    // A state response is due on lane 0 (its delay line's last stage)
    output wire st_rsp,
    // Every read issued and answered; a poisoned response and its word
    output reg st_issued,
    output wire st_idle,
    output wire st_pois,
    output wire [WADDR_W-1:0] st_pois_word,
    // Row states and recip(l) of each row
    output reg [NR*32-1:0] st_m,
    output reg [NR*32-1:0] st_l,
    output reg [NR*32-1:0] st_r,
    // Row path requests recip(l) (argument l of the row in turn)
    output wire ext_valid,
    input wire ext_ready,
    output wire [31:0] ext_x,
    input wire rs_valid,
    input wire [31:0] rs_y,
    // Every recip requested and returned
    output wire rcp_done,
    // ATT_FLAG
    input wire flag_go,
    output reg att_flag_valid,
    output reg [NR-1:0] att_flag
);

  localparam integer DL = `NH_SPAD_RD_LAT;

  generate
    if (NR < 1 || NR > 32 || RW < 1 || (1 << RW) < NR || WADDR_W < 4) begin : g_param_check
      $fatal(1, "nh_vec_att_rows: illegal row or width parameters");
    end
  endgenerate

  // Row counter of the base and state phases
  reg [15:0] r_reg;
  wire [RW-1:0] r_i = r_reg[RW-1:0];
  wire r_tp = many ? mask[r_reg[4:0]] : ((r_reg >= 16'd16) || mask[{1'b0, r_reg[3:0]}]);
  wire r_end = r_reg == rows - 16'd1;
  assign base_end = r_end;

  // -------------------------------------------------------------------------
  // Row bases and taking-part bits
  // -------------------------------------------------------------------------
  reg [WADDR_W-1:0] acur_reg;
  reg [WADDR_W-1:0] bcur_reg;
  reg [WADDR_W-1:0] ccur_reg;

  always @(posedge clk) begin
    if (eng_start) begin
      acur_reg <= a_word;
      bcur_reg <= b_word;
      ccur_reg <= c_word;
    end else if (ph_base) begin
      abase[r_i*WADDR_W+:WADDR_W] <= acur_reg;
      bbase[r_i*WADDR_W+:WADDR_W] <= bcur_reg;
      cbase[r_i*WADDR_W+:WADDR_W] <= ccur_reg;
      acur_reg <= acur_reg + a_str;
      bcur_reg <= bcur_reg + b_str;
      ccur_reg <= ccur_reg + c_str;
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      tp <= {NR{1'b0}};
      tp_any <= 1'b0;
    end else if (ph_base) begin
      tp[r_i] <= r_tp;
      if (r_tp) begin
        tp_any <= 1'b1;
        tp_last <= r_i;
        if (!tp_any) begin
          tp_first <= r_i;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // State reads (lane 0): one per row taking part, responses in order
  // -------------------------------------------------------------------------
  reg [DL:1] sdl_v_reg;
  reg [RW-1:0] sdl_row_reg[1:DL];
  reg [RW-1:0] sgrant_row_reg;
  reg st_pend_reg;
  integer q;

  assign st_offer = ph_state && !st_issued && tp[r_i] && !abort_req;
  assign st_addr = p_word + {{(WADDR_W - RW) {1'b0}}, r_i};
  assign st_rsp = sdl_v_reg[DL];
  assign st_pois = st_rsp && rsp0_poison;
  assign st_pois_word = p_word + {{(WADDR_W - RW) {1'b0}}, sdl_row_reg[DL]};

  // Not cleared by abort: a state read granted before it is still answered,
  // and st_idle (quiesce) waits for that response, so that it cannot reach
  // a later command's reader on lane 0.
  always @(posedge clk) begin
    if (rst) begin
      sdl_v_reg <= {DL{1'b0}};
    end else begin
      sdl_v_reg <= {sdl_v_reg[DL-1:1], st_grant};
    end
  end

  always @(posedge clk) begin
    if (st_grant) begin
      sdl_row_reg[1] <= sgrant_row_reg;
    end
    for (q = 2; q <= DL; q = q + 1) begin
      if (sdl_v_reg[q-1]) begin
        sdl_row_reg[q] <= sdl_row_reg[q-1];
      end
    end
  end

  // The delay line's first stage takes the row at the take; a read is
  // granted in the cycle after its take at the earliest and one read is in
  // the request register at a time, so the row is that of the grant.
  always @(posedge clk) begin
    if (st_take) begin
      sgrant_row_reg <= r_i;
    end
  end

  always @(posedge clk) begin
    if (st_rsp && !rsp0_poison) begin
      st_m[sdl_row_reg[DL]*32+:32] <= rsp0_rdata[31:0];
      st_l[sdl_row_reg[DL]*32+:32] <= rsp0_rdata[63:32];
    end
  end

  // A state read taken by the request register and not yet granted is in
  // no delay-line stage: it is pending here until its grant
  always @(posedge clk) begin
    if (rst || abort_req) begin
      st_pend_reg <= 1'b0;
    end else if (st_take) begin
      st_pend_reg <= 1'b1;
    end else if (st_grant) begin
      st_pend_reg <= 1'b0;
    end
  end

  assign st_idle = !st_pend_reg && !(|sdl_v_reg);

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      r_reg <= 16'd0;
      st_issued <= 1'b0;
    end else if (ph_base) begin
      r_reg <= r_end ? 16'd0 : r_reg + 16'd1;
    end else if (ph_state && !st_issued && (!tp[r_i] || st_take)) begin
      r_reg <= r_reg + 16'd1;
      st_issued <= r_end;
    end
  end

  // -------------------------------------------------------------------------
  // Row path requests of ATT_P2 and ATT_IMP: recip(l) of every row
  // -------------------------------------------------------------------------
  reg [15:0] rr_reg;
  reg rissue_done_reg;
  reg [15:0] rres_row_reg;
  wire ext_take = ext_valid && ext_ready;

  assign ext_valid = ph_rcp && !rissue_done_reg;
  assign ext_x = st_l[rr_reg[RW-1:0]*32+:32];
  assign rcp_done = rissue_done_reg && (rres_row_reg == rows);

  always @(posedge clk) begin
    if (rs_valid) begin
      st_r[rres_row_reg[RW-1:0]*32+:32] <= rs_y;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      rr_reg <= 16'd0;
      rissue_done_reg <= 1'b0;
      rres_row_reg <= 16'd0;
    end else begin
      if (ext_take) begin
        rr_reg <= rr_reg + 16'd1;
        rissue_done_reg <= rr_reg == rows - 16'd1;
      end
      if (rs_valid) begin
        rres_row_reg <= rres_row_reg + 16'd1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // ATT_FLAG: l > L_THR as FP32 values (zeros equal, false with a NaN)
  // -------------------------------------------------------------------------
  function automatic [31:0] okey;
    input [31:0] x;
    reg [31:0] z;
    begin
      z = (x[30:23] == 8'd0) ? 32'd0 : x;
      okey = z[31] ? ~z : {1'b1, z[30:0]};
    end
  endfunction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic is_nan;
    input [31:0] x;
    is_nan = (x[30:23] == 8'hFF) && (x[22:0] != 23'd0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [NR-1:0] flag_v;
  integer fr;
  always @* begin
    for (fr = 0; fr < NR; fr = fr + 1) begin
      flag_v[fr] = (fr < rows) && tp[fr] && !is_nan(st_l[fr*32+:32]) && !is_nan(l_thr) &&
          (okey(st_l[fr*32+:32]) > okey(l_thr));
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      att_flag_valid <= 1'b0;
    end else begin
      att_flag_valid <= flag_go;
    end
  end

  always @(posedge clk) begin
    if (flag_go) begin
      att_flag <= flag_v;
    end
  end

endmodule
