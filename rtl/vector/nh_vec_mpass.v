// nh_vec_mpass: pass sequencing of the multi-pass VEC function items.
// Function: a function item loops from register 8 through nh_vec_fnu back to
// register 1; for the pass p in register 8 this block names the fnu
// function, and for the re-entry pass p + 1, whether it loops again, and m
// and a of t = fl(fl(x * m) + a), x the fnu's result. SILU: fl(x * -LOG2E)
// (EXP), fl(e + 1) (RECIP), fl(r * x'); GELU: fl(x * x), fl(fl(q * C2) + C1),
// fl(a * x) (PASS), fl(z * -LOG2E) (EXP), fl(e + 1) (RECIP), fl(r * x'), x'
// = x or -0 for x = -inf; EXP, RECIP, RSQRT one loop, result to the clip
// (k_dir). ATT_P2: fl(x * SCALE + (-m)) (PASS), fl(d * LOG2E) (EXP), fl(e *
// r) (PASS), fl(P * 255) out, r in the scalar FIFO; ATT_IMP as ATT_P2 to e,
// then fl(fl(e * r) + acc) (att_acc) out of register 8; ATT_P1 enters twice:
// code 6 (s to the reduction unit from register 8, no loop), code 2 (d =
// fl(x * SCALE + (-m')), PASS; fl(d * LOG2E), EXP; e to the reduction unit).
// Two FIFOs (nh_ram_1r1w, DEPTH vectors) keep x and x' of SILU and GELU
// items to their re-entries; the row passes are listed below the ports.
// Handshakes: inj_valid only while inj_room (every VEC item); a FIFO read is
// issued by rn_valid in the cycle before the re-entry that takes it.
// Latency: re_m and re_a one cycle after rn_valid; fn8, re_pass and re_p1
// combinational from flops. Abort: the FIFOs empty in the first cycle.
`include "nh_defs.vh"

module nh_vec_mpass #(
    parameter integer LANES = 32,
    parameter integer DEPTH = 16,
    parameter integer PS_W  = 3
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Start of a command: the FIFOs are empty; every pointer restarts at 0
    // (an OP that skips a FIFO's read would leave its pointer behind)
    input wire cmd_start,
    // Command constants: the OP (SILU, GELU or a one-loop function) and the
    // one-loop function's fnu code
    input wire k_silu,
    input wire k_gelu,
    input wire [`NH_FNU_FN_W-1:0] k_fnc,
    input wire k_smax,
    input wire k_lnorm,
    // ATT_P2 and ATT_IMP (nh_vec_att) on the lanes; ATT_IMP's partial for
    // the re-entry announced by acc_rd in the cycle before
    input wire k_att_p1,
    input wire k_att_p2,
    input wire k_att_imp,
    input wire [LANES*32-1:0] att_acc,
    output wire acc_rd,
    // An item entering register 1 with its pass code and x, the row scalar,
    // gamma and beta (a SILU or GELU item, or a row pass 3 item, is written)
    input wire inj_valid,
    input wire [PS_W-1:0] inj_pass,
    input wire [LANES*32-1:0] inj_x,
    input wire [31:0] inj_s,
    input wire [LANES*32-1:0] inj_g,
    input wire [LANES*32-1:0] inj_b,
    output wire inj_room,
    // The entering item's order is AM (LAYERNORM passes 2 and 3 entered as
    // codes 5 and 1), and it multiplies the adder's result by itself (code 5)
    output wire inj_am,
    output wire inj_sq,
    // The OP's items take one loop and the fnu's result is the item's result
    // (EXP, RECIP, RSQRT): it goes to the clip directly, not into register 1
    output wire k_dir,
    // Pass of the item in register 8, its fnu function, and whether it leaves
    // there for the reduction unit
    input wire [PS_W-1:0] p8_pass,
    // The item in register 8 is a first pass (it loops); not used since the
    // pass codes tell ATT_P1's entries from its raw-word items (pass 0)
    /* verilator lint_off UNUSEDSIGNAL */
    input wire p8_p1,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg [`NH_FNU_FN_W-1:0] fn8,
    output wire red8,
    // The fnu's result of the item in register 8 does not re-enter (it goes
    // to the reduction unit, or ATT_P1's first entry's is dropped)
    output wire redf8,
    // The entering item, and the re-entering one, leave at register 8 for
    // the reduction unit
    output wire inj_red8,
    output wire re_red8,
    // Pass of the item at the fnu's output: its result goes to the reduction
    // unit instead of re-entering
    input wire [PS_W-1:0] fo_pass,
    output wire redf,
    // The fnu's result (LAYERNORM's q = fl(d * d) takes d as m too)
    input wire [LANES*32-1:0] re_y,
    // Re-entry due in the next cycle, with the pass of the item that loops
    input wire rn_valid,
    input wire [PS_W-1:0] rn_pass,
    // Re-entry in this cycle: pass of the looping item, and its next pass
    input wire [PS_W-1:0] re_pass_in,
    output wire [PS_W-1:0] re_pass,
    output wire re_p1,
    output reg [LANES*32-1:0] re_m,
    output reg [LANES*32-1:0] re_a
);

  // Row passes (SOFTMAX, LAYERNORM; pass codes 6: pass 1, 4 and 5: pass 2,
  // 0 to 2: pass 3): SOFTMAX s = fl(x * SCALE) (6, to nh_vec_red from register
  // 8); d = fl(s - m) (4, 0: PASS), t = fl(d * LOG2E) (5, 1: EXP), e to
  // nh_vec_red from the fnu (5) or y = fl(e * rl) (2). LAYERNORM d = fl(x - mu)
  // (4, 0: PASS), q = fl(d * d) (5, to nh_vec_red), fl(d * rs) (1: PASS),
  // fl(fl(a * gamma) + beta) (2). A pass 3 item keeps its scalar (rl or rs) and
  // gamma and beta in the FIFOs (a third FIFO of one word for the scalar).
  // LAYERNORM's passes may also enter in AM order, t = fl(fl(x + a) * m):
  // pass 2 as code 5 with a = -mu and m the sum itself (q = fl(d * d) to
  // nh_vec_red from register 8, one entry), pass 3 as code 1 with a = -mu
  // and m = rs (fl(d * rs), PASS, then code 2; gamma and beta kept as for
  // code 0, the scalar FIFO not read). Codes 5 and 1 enter register 1 only
  // in that order (the MA passes enter as 4 and 0 and reach 5 and 1 by
  // re-entry), so the entering code selects the order.

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;
  localparam [31:0] FP_NLOG2E = 32'hBFB8_AA3B;
  localparam [31:0] FP_LOG2E = 32'h3FB8_AA3B;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_255 = 32'h437F_0000;
  localparam [PS_W-1:0] PS_1 = 1;
  localparam [PS_W-1:0] PS_2 = 2;
  localparam [PS_W-1:0] PS_3 = 3;
  localparam [PS_W-1:0] PS_4 = 4;
  localparam [PS_W-1:0] PS_5 = 5;
  localparam [PS_W-1:0] PS_6 = 6;
  localparam [PS_W-1:0] PS_0 = 0;

  generate
    if (LANES < 1 || DEPTH < 2 || (1 << PTR_W) != DEPTH || PS_W < 3) begin : g_param_check
      $fatal(1, "nh_vec_mpass: LANES at least 1, DEPTH a power of two, PS_W at least 3");
    end
  endgenerate

  // Last pass of the OP (the one that goes on to the output stage)
  wire k_row = k_smax || k_lnorm;
  wire k_att = k_att_p1 || k_att_p2 || k_att_imp;
  wire [PS_W-1:0] last_pass = k_gelu ? PS_5 : ((k_att_p1 || k_att_p2) ? PS_3 :
      ((k_silu || k_row || k_att_imp) ? PS_2 : PS_1));

  // Row passes: items that leave at register 8 or at the fnu's output for
  // the reduction unit
  assign red8 = ((k_row || k_att_p1) && (p8_pass == PS_6)) || (k_lnorm && (p8_pass == PS_5)) ||
      (k_att_imp && (p8_pass == PS_2));
  assign inj_red8 = ((k_row || k_att_p1) && (inj_pass == PS_6)) ||
      (k_lnorm && (inj_pass == PS_5));
  assign re_red8 = (k_row && (re_pass == PS_6)) || (k_lnorm && (re_pass == PS_5)) ||
      (k_att_imp && (re_pass == PS_2));
  assign redf = (k_smax && (fo_pass == PS_5)) || (k_att_p1 && (fo_pass == PS_3));
  // ATT_P1's first entry (code 6) passes the fnu without a loop: its result
  // neither re-enters nor goes to the reduction unit (redf)
  assign redf8 = (k_smax && (p8_pass == PS_5)) ||
      (k_att_p1 && ((p8_pass == PS_3) || (p8_pass == PS_6)));
  assign k_dir = !k_silu && !k_gelu && !k_row && !k_att;
  assign inj_am = k_lnorm && ((inj_pass == PS_5) || (inj_pass == PS_1));
  assign inj_sq = k_lnorm && (inj_pass == PS_5);

  // fnu function of the pass in register 8
  always @* begin
    fn8 = k_fnc;
    if (k_row) begin
      fn8 = `NH_FNU_PASS;
      if (k_smax && ((p8_pass == PS_1) || (p8_pass == PS_5))) begin
        fn8 = `NH_FNU_EXP;
      end
    end else if (k_att) begin
      fn8 = (p8_pass == (k_att_p1 ? PS_3 : PS_1)) ? `NH_FNU_EXP : `NH_FNU_PASS;
    end else if (k_silu) begin
      fn8 = (p8_pass == {PS_W{1'b0}}) ? `NH_FNU_EXP : `NH_FNU_RECIP;
    end else if (k_gelu) begin
      fn8 = `NH_FNU_PASS;
      if (p8_pass == PS_3) begin
        fn8 = `NH_FNU_EXP;
      end else if (p8_pass == PS_4) begin
        fn8 = `NH_FNU_RECIP;
      end
    end
  end

  assign re_pass = re_pass_in + PS_1;
  // Row passes loop again after passes 1 (to 2) and SOFTMAX 5 (to the
  // reduction unit); ATT_P2 after passes 1 and 2, ATT_IMP after pass 1,
  // ATT_P1 after passes 2 and 3 (its last to the reduction unit)
  assign re_p1 = k_att ? (k_att_p1 || (re_pass != last_pass)) :
      k_row ? ((re_pass == PS_1) || (k_smax && (re_pass == PS_5))) :
      (re_pass != last_pass);

  // -------------------------------------------------------------------------
  // FIFOs of x (GELU's z pass) and x' (the last pass of SILU and GELU).
  // Items of one command loop in order and every loop takes the same cycles,
  // so each read takes the oldest entry. The count holds the entries not yet
  // read by the last pass; an item enters only below DEPTH, so no write
  // reaches an entry still to be read.
  // -------------------------------------------------------------------------
  wire [PS_W-1:0] rn_next = rn_pass + PS_1;
  // A row pass 3 item reads gamma (x) and beta (x') at its last re-entry,
  // its scalar at the re-entry that takes it (LAYERNORM 1, SOFTMAX 2).
  wire rd_x = rn_valid && (k_gelu || k_lnorm) && (rn_next == PS_2);
  // ATT_P2 reads its r (scalar FIFO) at the re-entry of pass 2; its last
  // pass ends the item's entry in the count.
  wire rd_xl = rn_valid && (k_silu || k_gelu || k_row || k_att) && (rn_next == last_pass);
  wire rd_s = rn_valid && (((k_smax || k_att_p2 || k_att_imp) && (rn_next == PS_2)) ||
      (k_lnorm && (rn_next == PS_1)));
  // ATT_P1's looping entry is its second (code 2); it leaves the count with
  // its last re-entry as every other item
  wire inj_w = inj_valid && (k_silu || k_gelu ||
      ((k_row || k_att_p2 || k_att_imp) && (inj_pass == PS_0)) ||
      (k_lnorm && (inj_pass == PS_1)) || (k_att_p1 && (inj_pass == PS_2)));
  assign acc_rd = rn_valid && k_att_imp && (rn_next == PS_2);
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rx_ptr_reg;
  reg [PTR_W-1:0] rl_ptr_reg;
  reg [PTR_W-1:0] rs_ptr_reg;
  reg [CNT_W-1:0] cnt_reg;
  reg [CNT_W-1:0] cnt_next;

  assign inj_room = cnt_reg != CNT_FULL;

  always @* begin
    cnt_next = cnt_reg;
    if (inj_w && !rd_xl) begin
      cnt_next = cnt_reg + CNT_ONE;
    end else if (!inj_w && rd_xl) begin
      cnt_next = cnt_reg - CNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || cmd_start) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rx_ptr_reg <= {PTR_W{1'b0}};
      rl_ptr_reg <= {PTR_W{1'b0}};
      rs_ptr_reg <= {PTR_W{1'b0}};
      cnt_reg <= {CNT_W{1'b0}};
    end else begin
      cnt_reg <= cnt_next;
      if (inj_w) begin
        wr_ptr_reg <= wr_ptr_reg + PTR_ONE;
      end
      if (rd_x) begin
        rx_ptr_reg <= rx_ptr_reg + PTR_ONE;
      end
      if (rd_xl) begin
        rl_ptr_reg <= rl_ptr_reg + PTR_ONE;
      end
      if (rd_s) begin
        rs_ptr_reg <= rs_ptr_reg + PTR_ONE;
      end
    end
  end

  reg [LANES*32-1:0] inj_xl;
  integer e;

  always @* begin
    for (e = 0; e < LANES; e = e + 1) begin
      inj_xl[e*32+:32] = (inj_x[e*32+:32] == FP_NINF) ? FP_NZERO : inj_x[e*32+:32];
    end
  end

  wire [LANES*32-1:0] x_rd;
  wire [LANES*32-1:0] xl_rd;
  wire [31:0] s_rd;
  // LAYERNORM keeps gamma in the FIFO of x and beta in that of x'
  wire [LANES*32-1:0] x_wd = k_lnorm ? inj_g : inj_x;
  wire [LANES*32-1:0] xl_wd = k_lnorm ? inj_b : inj_xl;

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (LANES * 32)
  ) u_x_fifo (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (inj_w && (k_gelu || k_lnorm)),
      .wr_addr(wr_ptr_reg),
      .wr_data(x_wd),
      .rd_en  (rd_x),
      .rd_addr(rx_ptr_reg),
      .rd_data(x_rd)
  );

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (LANES * 32)
  ) u_xl_fifo (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (inj_w && !k_smax && !k_att),
      .wr_addr(wr_ptr_reg),
      .wr_data(xl_wd),
      .rd_en  (rd_xl && !k_smax && !k_att),
      .rd_addr(rl_ptr_reg),
      .rd_data(xl_rd)
  );

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (32)
  ) u_s_fifo (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (inj_w && (k_row || k_att)),
      .wr_addr(wr_ptr_reg),
      .wr_data(inj_s),
      .rd_en  (rd_s),
      .rd_addr(rs_ptr_reg),
      .rd_data(s_rd)
  );

  // -------------------------------------------------------------------------
  // Operands of the re-entry (selects from flops: the command constants and
  // the looping item's pass)
  // -------------------------------------------------------------------------
  always @* begin
    re_m = {LANES{FP_ONE}};
    re_a = {LANES{FP_NZERO}};
    if (k_att_p1) begin
      // The only re-entry of ATT_P1 is pass 3: t = fl(fl(d * LOG2E) + -0)
      re_m = {LANES{FP_LOG2E}};
    end else if (k_att) begin
      if (re_pass == PS_2) begin
        re_m = {LANES{s_rd}};
        re_a = k_att_imp ? att_acc : {LANES{FP_NZERO}};
      end else if (re_pass == PS_3) begin
        re_m = {LANES{FP_255}};
      end else begin
        re_m = {LANES{FP_LOG2E}};
      end
    end else if (k_row) begin
      if (re_pass == PS_2) begin
        re_m = k_lnorm ? x_rd : {LANES{s_rd}};
        re_a = k_lnorm ? xl_rd : {LANES{FP_NZERO}};
      end else if (re_pass == PS_5) begin
        re_m = k_lnorm ? re_y : {LANES{FP_LOG2E}};
      end else begin
        re_m = k_lnorm ? {LANES{s_rd}} : {LANES{FP_LOG2E}};
      end
    end else if (k_silu || k_gelu) begin
      if (re_pass == last_pass) begin
        re_m = xl_rd;
      end else if (k_silu || (re_pass == PS_4)) begin
        re_a = {LANES{FP_ONE}};
      end else if (re_pass == PS_1) begin
        re_m = {LANES{`NH_FP32_GELU_C2}};
        re_a = {LANES{`NH_FP32_GELU_C1}};
      end else if (re_pass == PS_2) begin
        re_m = x_rd;
      end else begin
        re_m = {LANES{FP_NLOG2E}};
      end
    end
  end

endmodule
