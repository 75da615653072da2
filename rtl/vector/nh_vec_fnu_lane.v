// nh_vec_fnu_lane: one lane of the function evaluation unit's lane path.
// Function: y = exp(t), recip(x), rsqrt(x) or x (fn) as "Vector numerics"
// defines them, with the segment read from the working set: the argument
// decode (nh_vec_fnu_dec), a select of one of the 128 words of 64 bits of
// the two working-set slots by the slot of the segment's region (the region
// of fn, for RSQRT by the exponent's parity) and the segment, and the
// evaluation (nh_vec_fnu_eval).
// Latency: eleven registers: decode (1, 2), the word select and tau (3),
// evaluation (4 to 11). Register k loads when en[k-1] is high (on a clock
// gated by it, nh_cg_reg, except in nh_vec_fpmul and nh_vec_fpadd).
// Handshakes: none; nothing stalls. The working set must hold the region
// read by register 3 in the cycle it loads (the unit's ws_ready rule).
`include "nh_defs.vh"

module nh_vec_fnu_lane #(
    // Working-set words per slot (one region)
    parameter integer SEGS = `NH_FTAB_SEGS
) (
    input wire clk,
    // Register enables (bit k-1 loads register k)
    input wire [`NH_FNU_LAT-1:0] en,
    // Function code and argument, sampled by register 1
    input wire [`NH_FNU_FN_W-1:0] fn,
    input wire [31:0] x,
    // Working set: slot s word i in bits 64 * (SEGS * s + i) and up
    input wire [2*SEGS*`NH_SPAD_WORD_W-1:0] ws_data,
    // Bit g high: region g is held in slot 1 (else in slot 0)
    input wire [`NH_FTAB_REGIONS-1:0] rgn_slot1,
    // Result, held in register 11
    output wire [31:0] y
);

  localparam integer DEC_REGS = 2;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer SEG_W = `NH_FTAB_SEG_BITS;
  localparam integer TB = `NH_FTAB_TAU_BITS;
  // Register 3: word, tau, class, aux
  localparam integer R3_W = WORD_W + 32 + `NH_FNU_CLS_W + 32;

  generate
    if (SEGS != (1 << SEG_W) || SEG_W + TB != 23) begin : g_param_check
      $fatal(1, "nh_vec_fnu_lane: function-table layout does not match the FP32 fraction");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registers 1 and 2: decode
  // -------------------------------------------------------------------------
  wire [22:0] frac;
  wire [1:0] region;
  wire [`NH_FNU_CLS_W-1:0] cls;
  wire [31:0] aux;

  nh_vec_fnu_dec u_dec (
      .clk   (clk),
      .en    (en[DEC_REGS-1:0]),
      .fn    (fn),
      .x     (x),
      .frac  (frac),
      .region(region),
      .cls   (cls),
      .aux   (aux)
  );

  // -------------------------------------------------------------------------
  // Register 3: the word of the region's slot and segment, tau
  // -------------------------------------------------------------------------
  wire [SEG_W-1:0] seg = frac[22:TB];
  wire [31:0] tau_next;

  nh_vec_fnu_tau u_tau (
      .low(frac[TB-1:0]),
      .tau(tau_next)
  );

  // The word is an AND-OR of the 2 x 64 words of both slots under one
  // one-hot select of {slot of the region, segment}: one decode per lane,
  // then every data bit an OR of 128 gated bits (AND-OR cells and an OR
  // tree, shallower and smaller than a tree of 2:1 multiplexers). The slot
  // is chosen before the register, so register 3 holds one word.
  wire sel1 = rgn_slot1[region];
  wire [2*SEGS-1:0] word_hot = {{(2 * SEGS - 1) {1'b0}}, 1'b1} << {sel1, seg};
  reg [WORD_W-1:0] word_next;
  integer i;

  always @* begin
    word_next = {WORD_W{1'b0}};
    for (i = 0; i < 2 * SEGS; i = i + 1) begin
      word_next = word_next | (ws_data[i*WORD_W+:WORD_W] & {WORD_W{word_hot[i]}});
    end
  end

  wire [WORD_W-1:0] word;
  wire [31:0] r3_tau;
  wire [`NH_FNU_CLS_W-1:0] r3_cls;
  wire [31:0] r3_aux;

  nh_cg_reg #(
      .W(R3_W)
  ) u_r3 (
      .clk(clk),
      .en (en[DEC_REGS]),
      .d  ({word_next, tau_next, cls, aux}),
      .q  ({word, r3_tau, r3_cls, r3_aux})
  );

  // -------------------------------------------------------------------------
  // Registers 4 to 11: evaluation of the word
  // -------------------------------------------------------------------------
  nh_vec_fnu_eval u_eval (
      .clk(clk),
      .en (en[`NH_FNU_LAT-1:DEC_REGS+1]),
      .c0 (word[31:0]),
      .c1 (word[63:32]),
      .tau(r3_tau),
      .cls(r3_cls),
      .aux(r3_aux),
      .y  (y)
  );

endmodule
