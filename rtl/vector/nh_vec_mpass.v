// nh_vec_mpass: pass sequencing of the multi-pass VEC function items.
// Function: a function item loops from register 8 through nh_vec_fnu back to
// register 1; this block gives each loop its operands. For the pass p of
// an item in register 8 it names the fnu function, and for the re-entry it
// gives pass p + 1, whether that pass loops again, and m and a of
// t = fl(fl(x * m) + a) with x the fnu's result. SILU: t = fl(x * -LOG2E)
// (EXP), d = fl(e + 1) (RECIP), y = fl(r * x'). GELU: q = fl(x * x), a =
// fl(fl(q * C2) + C1), z = fl(a * x) (each PASS), t = fl(z * -LOG2E) (EXP),
// d = fl(e + 1) (RECIP), y = fl(r * x'). EXP, RECIP, RSQRT: one loop, then
// t = y. x' is x, or -0 for x = -inf (the specified -0 result). Two FIFOs
// (nh_ram_1r1w, DEPTH vectors) keep x and x' of every SILU or GELU item
// from its first pass to the re-entries that take them.
// Handshakes: inj_valid only while inj_room; a FIFO read is issued by
// rn_valid in the cycle before the re-entry, whose operands are then valid.
// Latency: re_m and re_a one cycle after rn_valid; fn8, re_pass and re_p1
// combinational from flops.
// Abort: both FIFOs empty in the first cycle.
`include "nh_defs.vh"

module nh_vec_mpass #(
    parameter integer LANES = 32,
    parameter integer DEPTH = 16,
    parameter integer PS_W  = 3
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command constants: the OP (SILU, GELU or a one-loop function) and the
    // one-loop function's fnu code
    input wire k_silu,
    input wire k_gelu,
    input wire [`NH_FNU_FN_W-1:0] k_fnc,
    // First pass of a SILU or GELU item entering register 1 with x
    input wire inj_valid,
    input wire [LANES*32-1:0] inj_x,
    output wire inj_room,
    // Pass of the item in register 8 and its fnu function
    input wire [PS_W-1:0] p8_pass,
    output reg [`NH_FNU_FN_W-1:0] fn8,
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

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = PTR_W + 1;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_NZERO = 32'h8000_0000;
  localparam [31:0] FP_NLOG2E = 32'hBFB8_AA3B;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [PS_W-1:0] PS_1 = 1;
  localparam [PS_W-1:0] PS_2 = 2;
  localparam [PS_W-1:0] PS_3 = 3;
  localparam [PS_W-1:0] PS_4 = 4;
  localparam [PS_W-1:0] PS_5 = 5;

  generate
    if (LANES < 1 || DEPTH < 2 || (1 << PTR_W) != DEPTH || PS_W < 3) begin : g_param_check
      $fatal(1, "nh_vec_mpass: LANES at least 1, DEPTH a power of two, PS_W at least 3");
    end
  endgenerate

  // Last pass of the OP (the one that goes on to the output stage)
  wire [PS_W-1:0] last_pass = k_gelu ? PS_5 : (k_silu ? PS_2 : PS_1);

  // fnu function of the pass in register 8
  always @* begin
    fn8 = k_fnc;
    if (k_silu) begin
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
  assign re_p1 = re_pass != last_pass;

  // -------------------------------------------------------------------------
  // FIFOs of x (GELU's z pass) and x' (the last pass of SILU and GELU).
  // Items of one command loop in order and every loop takes the same cycles,
  // so each read takes the oldest entry. The count holds the entries not yet
  // read by the last pass; an item enters only below DEPTH, so no write
  // reaches an entry still to be read.
  // -------------------------------------------------------------------------
  wire [PS_W-1:0] rn_next = rn_pass + PS_1;
  wire rd_x = rn_valid && k_gelu && (rn_next == PS_2);
  wire rd_xl = rn_valid && (k_silu || k_gelu) && (rn_next == last_pass);
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rx_ptr_reg;
  reg [PTR_W-1:0] rl_ptr_reg;
  reg [CNT_W-1:0] cnt_reg;
  reg [CNT_W-1:0] cnt_next;

  assign inj_room = cnt_reg != CNT_FULL;

  always @* begin
    cnt_next = cnt_reg;
    if (inj_valid && !rd_xl) begin
      cnt_next = cnt_reg + CNT_ONE;
    end else if (!inj_valid && rd_xl) begin
      cnt_next = cnt_reg - CNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rx_ptr_reg <= {PTR_W{1'b0}};
      rl_ptr_reg <= {PTR_W{1'b0}};
      cnt_reg <= {CNT_W{1'b0}};
    end else begin
      cnt_reg <= cnt_next;
      if (inj_valid) begin
        wr_ptr_reg <= wr_ptr_reg + PTR_ONE;
      end
      if (rd_x) begin
        rx_ptr_reg <= rx_ptr_reg + PTR_ONE;
      end
      if (rd_xl) begin
        rl_ptr_reg <= rl_ptr_reg + PTR_ONE;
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

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (LANES * 32)
  ) u_x_fifo (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (inj_valid && k_gelu),
      .wr_addr(wr_ptr_reg),
      .wr_data(inj_x),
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
      .wr_en  (inj_valid),
      .wr_addr(wr_ptr_reg),
      .wr_data(inj_xl),
      .rd_en  (rd_xl),
      .rd_addr(rl_ptr_reg),
      .rd_data(xl_rd)
  );

  // -------------------------------------------------------------------------
  // Operands of the re-entry (selects from flops: the command constants and
  // the looping item's pass)
  // -------------------------------------------------------------------------
  always @* begin
    re_m = {LANES{FP_ONE}};
    re_a = {LANES{FP_NZERO}};
    if (k_silu || k_gelu) begin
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
