// nh_vec_incvt: input conversion of a VEC operand vector (VEC stream engine).
// Function: turns the raw elements of a lane vector (nh_vec_unpack, element
// e in bits 32e and up) into the lanes' FP32 operands of the format fmt
// (NH_VF_*): INT8 in the signedness sgn is converted exactly; BF16 is widened
// (bits 31:16, a zero exponent field gives zero of its sign); FP32 is taken
// as it is, a zero exponent field giving zero of its sign. INT32 becomes
// fl(value) (round to nearest even), or with int_raw (REQUANT) leaves as the
// integer itself with out_int set. Element enables, row end, last and
// poison pass with the vector.
// Handshakes: in_valid/in_ready, out_valid/out_ready (two pipeline
// registers; in_ready is high while the first is empty or moves on in that
// cycle, so it follows out_ready combinationally).
// Latency: two cycles (register 1: the INT8, BF16 and FP32 conversions, and
// the INT32 magnitude with its leading-zero count; register 2: the INT32
// normalization and rounding).
// Abort: both registers clear in the first cycle.
`include "nh_defs.vh"

module nh_vec_incvt #(
    parameter integer VEC_LANES = 32
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port)
    input wire abort_req,
    // Operand format (NH_VF_*) and INT8 signedness of the walk
    input wire [1:0] fmt,
    input wire sgn,
    // INT32 leaves as the integer (REQUANT), else as fl(value)
    input wire int_raw,
    // Raw lane vectors
    input wire in_valid,
    output wire in_ready,
    input wire [VEC_LANES*32-1:0] in_data,
    input wire [VEC_LANES-1:0] in_en,
    input wire in_row_end,
    input wire in_last,
    input wire in_poison,
    // FP32 (or INT32 with out_int) lane vectors
    output reg out_valid,
    input wire out_ready,
    output reg [VEC_LANES*32-1:0] out_data,
    output reg out_int,
    output reg [VEC_LANES-1:0] out_en,
    output reg out_row_end,
    output reg out_last,
    output reg out_poison
);

  localparam integer EXP_W = 8;
  localparam integer MAN_W = 23;
  localparam [EXP_W-1:0] BIAS = 8'd127;

  generate
    if (VEC_LANES < 1) begin : g_param_check
      $fatal(1, "nh_vec_incvt: VEC_LANES must be at least 1");
    end
  endgenerate

  // INT8 to FP32, exact: magnitude m < 256, normalized by its leading one.
  function automatic [31:0] int8_to_fp32;
    input [7:0] b;
    input s;
    reg neg;
    reg [7:0] m;
    reg [3:0] lz;
    reg [6:0] mn;
    integer k;
    begin
      neg = s && b[7];
      m = neg ? (~b + 8'd1) : b;
      lz = 4'd8;
      for (k = 0; k < 8; k = k + 1) begin
        if (m[k]) begin
          lz = 4'd7 - k[3:0];
        end
      end
      mn = m[6:0] << lz[2:0];
      if (m == 8'd0) begin
        int8_to_fp32 = 32'd0;
      end else begin
        // Leading one at bit 7 of mn: value 2^(7 - lz) * 1.f
        int8_to_fp32 = {neg, BIAS + {4'd0, 4'd7 - lz}, mn[6:0], {(MAN_W - 7) {1'b0}}};
      end
    end
  endfunction

  // A zero exponent field gives zero of its sign (FP32 or widened BF16).
  function automatic [31:0] daz;
    input [31:0] f;
    begin
      daz = (f[30:23] == {EXP_W{1'b0}}) ? {f[31], 31'd0} : f;
    end
  endfunction

  // INT32 magnitude and its leading-zero count (register 1)
  function automatic [5:0] lzc32;
    input [31:0] m;
    integer k;
    begin
      lzc32 = 6'd32;
      for (k = 0; k < 32; k = k + 1) begin
        if (m[k]) begin
          lzc32 = 6'd31 - k[5:0];
        end
      end
    end
  endfunction

  // INT32 to FP32 from the magnitude m (nonzero, below 2^32) and its
  // leading-zero count lz (register 2): shift the leading one to bit 31,
  // round to nearest even at bit 8; a carry out of the fraction raises the
  // exponent (the largest value, 2^31, is exact).
  function automatic [30:0] i2f_mag;
    input [31:0] m;
    input [4:0] lz;
    // Bit 31 of the normalized magnitude is the leading one
    /* verilator lint_off UNUSEDSIGNAL */
    reg [31:0] n;
    /* verilator lint_on UNUSEDSIGNAL */
    reg inc;
    begin
      n = m << lz;
      inc = n[7] && (n[8] || (|n[6:0]));
      i2f_mag = {8'd158 - {3'd0, lz}, n[30:8]} + {30'd0, inc};
    end
  endfunction

  reg [VEC_LANES*32-1:0] cvt;
  reg [VEC_LANES*6-1:0] lz;
  wire int_cvt = (fmt == `NH_VF_INT32) && !int_raw;
  integer e;

  always @* begin
    for (e = 0; e < VEC_LANES; e = e + 1) begin
      lz[e*6+:6] = 6'd0;
      case (fmt)
        `NH_VF_INT8: cvt[e*32+:32] = int8_to_fp32(in_data[e*32+:8], sgn);
        `NH_VF_BF16: cvt[e*32+:32] = daz({in_data[e*32+:16], 16'd0});
        `NH_VF_FP32: cvt[e*32+:32] = daz(in_data[e*32+:32]);
        default: begin
          // INT32: the magnitude with the sign in bit 31 of the register is
          // not enough (2^31 has no room), so the sign goes beside it.
          cvt[e*32+:32] = in_data[e*32+:32];
          if (int_cvt) begin
            cvt[e*32+:32] = in_data[e*32+31] ? (~in_data[e*32+:32] + 32'd1) : in_data[e*32+:32];
            lz[e*6+:6] = lzc32(cvt[e*32+:32]);
          end
        end
      endcase
    end
  end

  // Register 1
  reg v1_reg;
  reg [VEC_LANES*32-1:0] d1_reg;
  reg [VEC_LANES*6-1:0] lz1_reg;
  reg [VEC_LANES-1:0] sg1_reg;
  reg icvt1_reg;
  reg int1_reg;
  reg [VEC_LANES-1:0] en1_reg;
  reg row_end1_reg;
  reg last1_reg;
  reg pois1_reg;

  wire out_free = !out_valid || out_ready;
  wire move = v1_reg && out_free && !abort_req;
  wire s1_free = !v1_reg || move;
  wire take = in_valid && s1_free && !abort_req;
  assign in_ready = s1_free && !abort_req;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      v1_reg <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (s1_free) begin
        v1_reg <= take;
      end
      if (out_free) begin
        out_valid <= move;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      d1_reg <= cvt;
      lz1_reg <= lz;
      for (e = 0; e < VEC_LANES; e = e + 1) begin
        sg1_reg[e] <= in_data[e*32+31];
      end
      icvt1_reg <= int_cvt;
      int1_reg <= (fmt == `NH_VF_INT32) && int_raw;
      en1_reg <= in_en;
      row_end1_reg <= in_row_end;
      last1_reg <= in_last;
      pois1_reg <= in_poison;
    end
  end

  // Register 2
  reg [VEC_LANES*32-1:0] d2;

  always @* begin
    for (e = 0; e < VEC_LANES; e = e + 1) begin
      d2[e*32+:32] = d1_reg[e*32+:32];
      if (icvt1_reg) begin
        if (lz1_reg[e*6+5]) begin
          d2[e*32+:32] = 32'd0;
        end else begin
          d2[e*32+:32] = {sg1_reg[e], i2f_mag(d1_reg[e*32+:32], lz1_reg[e*6+:5])};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (move) begin
      out_data <= d2;
      out_int <= int1_reg;
      out_en <= en1_reg;
      out_row_end <= row_end1_reg;
      out_last <= last1_reg;
      out_poison <= pois1_reg;
    end
  end

endmodule
