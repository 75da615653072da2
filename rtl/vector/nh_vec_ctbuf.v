// nh_vec_ctbuf: corner-turn buffer of the transposed (C_TRANS) tile store.
// Function: a transposed tile's element (r, c) is stored at
// C + c*C_stride + r*size, so output word c of a row group holds column c of
// GR = 8 / size consecutive rows (GR = ARRAY_ROWS for INT8 when the tile has
// fewer than 8 rows). The buffer collects the GRV = GR / RPV drain vectors of
// a group (or the GR vectors of a transposed VEC's row group, one row of
// VEC_LANES columns each: in_vec), byte by byte at their place in the column
// words, and presents at the group's last vector the ARRAY_COLS (VEC:
// VEC_LANES) whole column words (beats of L words, column i*L + j in word j
// of beat i), merged with that last vector's bytes, with the word address of
// every column. The
// addresses (group base + c * stride) are formed while the group's first
// vector is in register 9 and registered, so they are ready when it reaches
// the output stage even when a group is one vector.
// Latency: combinational from in_result to out_beats; out_addr one cycle
// after ld_valid. Handshakes: none (the pipeline never stalls).
`include "nh_defs.vh"

module nh_vec_ctbuf #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer VEC_SP_LANES = 4,
    parameter integer WADDR_W      = 16
) (
    input wire clk,
    // Group's first vector in register 9: base word and column stride (words)
    input wire ld_valid,
    input wire [WADDR_W-1:0] ld_gbase,
    input wire [WADDR_W-1:0] ld_stride,
    // Transposed tile vector in the output stage: element size (NH_VSZ-like:
    // 0 one byte, 1 two, 2 four), index of the vector within its group
    input wire in_valid,
    input wire in_vec,
    input wire [1:0] in_sz,
    input wire [2:0] in_k,
    input wire [VEC_LANES*32-1:0] in_result,
    // Column words (word c = column c) and their word addresses
    output wire [VEC_LANES*64-1:0] out_words,
    output wire [VEC_LANES*WADDR_W-1:0] out_addr
);

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer GR8 = (ARRAY_ROWS < 8) ? ARRAY_ROWS : 8;

  generate
    if (RPV < 1 || RPV > 2 || (ARRAY_ROWS % GR8) != 0 || (GR8 % RPV) != 0 ||
        (ARRAY_COLS % VEC_SP_LANES) != 0 ||
        (((VEC_LANES / VEC_SP_LANES >= 8) ? 8 : 4) != GR8)) begin : g_param_check
      $fatal(1, "nh_vec_ctbuf: illegal ARRAY_ROWS, ARRAY_COLS or VEC_LANES");
    end
  endgenerate

  genvar c;
  genvar b;
  generate
    for (c = 0; c < VEC_LANES; c = c + 1) begin : g_col
      localparam [WADDR_W-1:0] C_W = c;
      reg [WADDR_W-1:0] addr_reg;

      always @(posedge clk) begin
        if (ld_valid) begin
          addr_reg <= ld_gbase + ld_stride * C_W;
        end
      end

      assign out_addr[c*WADDR_W+:WADDR_W] = addr_reg;

      for (b = 0; b < 8; b = b + 1) begin : g_byte
        // Per element size: row of the group in this byte, its vector and
        // row within the vector, the source lane and byte of the element
        localparam integer RO1 = b;
        localparam integer RO2 = b / 2;
        localparam integer RO4 = b / 4;
        localparam V1 = RO1 < GR8;
        localparam integer K1 = RO1 / RPV;
        localparam integer K2 = RO2 / RPV;
        localparam integer K4 = RO4 / RPV;
        localparam integer EB2 = b % 2;
        localparam integer EB4 = b % 4;
        localparam [2:0] K1_W = K1[2:0];
        localparam [2:0] K2_W = K2[2:0];
        localparam [2:0] K4_W = K4[2:0];
        // VEC group: vector k is row k, lane c is column c
        localparam [2:0] R1_W = RO1[2:0];
        localparam [2:0] R2_W = RO2[2:0];
        localparam [2:0] R4_W = RO4[2:0];
        // Drain columns are below ARRAY_COLS (the lane formula's column)
        localparam DR = c < ARRAY_COLS;
        localparam integer CD = DR ? c : 0;
        localparam integer LD1 = (V1 ? (RO1 % RPV) : 0) * ARRAY_COLS + CD;
        localparam integer LD2 = (RO2 % RPV) * ARRAY_COLS + CD;
        localparam integer LD4 = (RO4 % RPV) * ARRAY_COLS + CD;
        reg [7:0] byte_reg;
        reg [7:0] src;
        reg hit;

        always @* begin
          case (in_sz)
            2'd0: begin
              src = in_vec ? in_result[c*32+:8] : in_result[LD1*32+:8];
              hit = V1 && (in_vec ? (in_k == R1_W) : (DR && (in_k == K1_W)));
            end
            2'd1: begin
              src = in_vec ? in_result[c*32+EB2*8+:8] : in_result[LD2*32+EB2*8+:8];
              hit = in_vec ? (in_k == R2_W) : (DR && (in_k == K2_W));
            end
            default: begin
              src = in_vec ? in_result[c*32+EB4*8+:8] : in_result[LD4*32+EB4*8+:8];
              hit = in_vec ? (in_k == R4_W) : (DR && (in_k == K4_W));
            end
          endcase
        end

        always @(posedge clk) begin
          if (in_valid && hit) begin
            byte_reg <= src;
          end
        end

        assign out_words[c*64+b*8+:8] = hit ? src : byte_reg;
      end
    end
  endgenerate

endmodule
