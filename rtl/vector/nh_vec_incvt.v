// nh_vec_incvt: input conversion of a VEC operand vector (VEC stream engine).
// Function: turns the raw elements of a lane vector (nh_vec_unpack, element
// e in bits 32e and up) into the lanes' FP32 operands of the format fmt
// (NH_VF_*): INT8 in the signedness sgn is converted exactly; BF16 is widened
// (bits 31:16, a zero exponent field gives zero of its sign); FP32 is taken
// as it is, a zero exponent field giving zero of its sign. INT32 leaves as
// the integer itself with out_int set: its fl() is the lane adder's INT32
// conversion, as REQUANT takes the integer itself. Element enables, row end,
// last and poison pass with the vector.
// Handshakes: in_valid/in_ready, out_valid/out_ready (one pipeline register;
// in_ready is high while the register is empty or taken in that cycle).
// Latency: one cycle.
// Abort: the register clears in the first cycle.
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

  reg [VEC_LANES*32-1:0] cvt;
  integer e;

  always @* begin
    for (e = 0; e < VEC_LANES; e = e + 1) begin
      case (fmt)
        `NH_VF_INT8: cvt[e*32+:32] = int8_to_fp32(in_data[e*32+:8], sgn);
        `NH_VF_BF16: cvt[e*32+:32] = daz({in_data[e*32+:16], 16'd0});
        `NH_VF_FP32: cvt[e*32+:32] = daz(in_data[e*32+:32]);
        default: cvt[e*32+:32] = in_data[e*32+:32];
      endcase
    end
  end

  wire out_free = !out_valid || out_ready;
  wire take = in_valid && out_free && !abort_req;
  assign in_ready = out_free && !abort_req;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      out_data <= cvt;
      out_int <= fmt == `NH_VF_INT32;
      out_en <= in_en;
      out_row_end <= in_row_end;
      out_last <= in_last;
      out_poison <= in_poison;
    end
  end

endmodule
