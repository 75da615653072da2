// nh_vec_unpack: beats of one operand row to lane vectors (VEC stream engine).
// Function: takes the beats of nh_vec_src (L scratchpad words each, row by
// row) and cuts every row into lane vectors of VEC_LANES elements of the
// operand's size (1, 2 or 4 bytes, field sz). A vector of more bytes than a
// beat gathers K = VEC_LANES * size / (8 L) beats; a vector of fewer bytes
// takes M = 8 L / (VEC_LANES * size) vectors from one beat. The row's last
// vector may be partial: element e of a vector is enabled when its column
// (the vector's first column plus e) is below COLS. Element e of out_data is
// the element's raw bits in bits 32e and up, zero-extended to 32 bits; the
// input conversion is the consumer's. A poisoned beat gives one vector, with
// out_poison and out_last, and nothing follows.
// Handshakes: in_valid/in_ready (in_ready is combinational: high while the
// buffer is free or gives its last vector, so it follows out_ready),
// out_valid/out_ready (output register). cfg_load
// (only while no beat is held) sets the size and COLS of the next walk.
// Latency: the beat that completes a vector to out_valid one cycle.
// Abort: the buffer and the output register clear in the first cycle.
`include "nh_defs.vh"

module nh_vec_unpack #(
    parameter integer VEC_LANES    = 32,
    parameter integer VEC_SP_LANES = 4,
    // Derived (checked at elaboration; not to be overridden)
    parameter integer L            = VEC_SP_LANES
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port)
    input wire abort_req,
    // Walk configuration: element size (NH_VSZ_1, NH_VSZ_2, NH_VSZ_4), COLS
    input wire cfg_load,
    input wire [1:0] cfg_sz,
    // Elements per row: COLS, or 2 COLS or 4 COLS words of per-column records
    input wire [17:0] cfg_cols,
    // Beats of nh_vec_src
    input wire in_valid,
    output wire in_ready,
    input wire [L*`NH_SPAD_WORD_W-1:0] in_data,
    input wire in_row_end,
    input wire in_last,
    input wire in_poison,
    // Lane vectors
    output reg out_valid,
    input wire out_ready,
    output reg [VEC_LANES*32-1:0] out_data,
    output reg [VEC_LANES-1:0] out_en,
    output reg out_row_end,
    output reg out_last,
    output reg out_poison
);

  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer BEAT_B = L * WORD_W / 8;
  // Beats per FP32 vector (at least one) and INT8 vectors per beat
  localparam integer K_MAX = (VEC_LANES * 4 > BEAT_B) ? (VEC_LANES * 4) / BEAT_B : 1;
  localparam integer M_MAX = (BEAT_B > VEC_LANES) ? BEAT_B / VEC_LANES : 1;
  localparam integer BUF_W = K_MAX * L * WORD_W;
  localparam integer KC_W = (K_MAX > 1) ? $clog2(K_MAX) : 1;
  localparam integer MC_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam integer COL_W = 19;
  localparam [1:0] SZ1 = 2'd0;
  localparam [1:0] SZ2 = 2'd1;
  localparam [COL_W-1:0] VL_COL = VEC_LANES[COL_W-1:0];
  localparam [KC_W-1:0] KC_ONE = 1;
  localparam [MC_W-1:0] MC_ONE = 1;

  generate
    if (L < 1 || VEC_LANES < 4 || (VEC_LANES & (VEC_LANES - 1)) != 0 ||
        (L & (L - 1)) != 0 || L != VEC_SP_LANES || VEC_LANES > 4096) begin : g_param_check
      $fatal(1, "nh_vec_unpack: VEC_LANES and VEC_SP_LANES must be powers of two");
    end
  endgenerate

  // Beats per vector (K) and vectors per beat (M) of each element size
  localparam integer K1 = (VEC_LANES > BEAT_B) ? VEC_LANES / BEAT_B : 1;
  localparam integer K2 = (VEC_LANES * 2 > BEAT_B) ? (VEC_LANES * 2) / BEAT_B : 1;
  localparam integer K4 = K_MAX;
  localparam integer M1 = M_MAX;
  localparam integer M2 = (BEAT_B > VEC_LANES * 2) ? BEAT_B / (VEC_LANES * 2) : 1;
  localparam integer M4 = (BEAT_B > VEC_LANES * 4) ? BEAT_B / (VEC_LANES * 4) : 1;
  localparam integer K1L = K1 - 1;
  localparam integer K2L = K2 - 1;
  localparam integer K4L = K4 - 1;
  localparam integer M1L = M1 - 1;
  localparam integer M2L = M2 - 1;
  localparam integer M4L = M4 - 1;
  reg [1:0] sz_reg;
  reg [COL_W-1:0] cols_reg;
  reg [KC_W-1:0] k_last;
  reg [MC_W-1:0] m_last;

  always @* begin
    k_last = K4L[KC_W-1:0];
    m_last = M4L[MC_W-1:0];
    if (sz_reg == SZ1) begin
      k_last = K1L[KC_W-1:0];
      m_last = M1L[MC_W-1:0];
    end else if (sz_reg == SZ2) begin
      k_last = K2L[KC_W-1:0];
      m_last = M2L[MC_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (cfg_load) begin
      sz_reg <= cfg_sz;
      cols_reg <= {1'b0, cfg_cols};
    end
  end

  // -------------------------------------------------------------------------
  // Gather: beats into the buffer until a vector's worth or the row's end
  // -------------------------------------------------------------------------
  reg [BUF_W-1:0] buf_reg;
  reg [KC_W-1:0] bc_reg;
  reg hold_reg;
  reg hold_next;
  reg hrow_end_reg;
  reg hlast_reg;
  reg hpois_reg;
  reg [MC_W-1:0] seg_reg;
  reg [COL_W-1:0] col_reg;
  wire take = in_valid && in_ready;
  wire fill = take && ((bc_reg == k_last) || in_row_end || in_poison);
  wire out_free = !out_valid || out_ready;
  wire [COL_W-1:0] col_end = col_reg + VL_COL;
  // The held buffer gives its last vector: M vectors cut, the row's columns
  // used up, or a poisoned beat
  wire cut = hold_reg && out_free && !abort_req;
  wire cut_end = (seg_reg == m_last) || (hrow_end_reg && (col_end >= cols_reg)) || hpois_reg;
  // A beat is taken while the buffer is free or gives its last vector in this
  // cycle (the cut reads the buffer before the beat overwrites it), so one
  // vector per cycle holds when a vector is one beat.
  assign in_ready = (!hold_reg || (cut && cut_end)) && !abort_req;

  always @* begin
    hold_next = hold_reg;
    if (fill) begin
      hold_next = 1'b1;
    end else if (cut && cut_end) begin
      hold_next = 1'b0;
    end
    if (abort_req) begin
      hold_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hold_reg <= 1'b0;
      bc_reg <= {KC_W{1'b0}};
      seg_reg <= {MC_W{1'b0}};
      col_reg <= {COL_W{1'b0}};
    end else begin
      hold_reg <= hold_next;
      if (abort_req || cfg_load) begin
        bc_reg <= {KC_W{1'b0}};
        seg_reg <= {MC_W{1'b0}};
        col_reg <= {COL_W{1'b0}};
      end else begin
        if (fill) begin
          bc_reg <= {KC_W{1'b0}};
        end else if (take) begin
          bc_reg <= bc_reg + KC_ONE;
        end
        if (cut) begin
          seg_reg <= cut_end ? {MC_W{1'b0}} : seg_reg + MC_ONE;
          col_reg <= (cut_end && hrow_end_reg) ? {COL_W{1'b0}} : col_end;
        end
      end
    end
  end

  // Beat bc of a vector lands at bits bc * L * 64 of the buffer.
  integer bi;

  always @(posedge clk) begin
    for (bi = 0; bi < K_MAX; bi = bi + 1) begin
      if (take && (bc_reg == bi[KC_W-1:0])) begin
        buf_reg[bi*L*WORD_W+:L*WORD_W] <= in_data;
      end
    end
    if (fill) begin
      hrow_end_reg <= in_row_end;
      hlast_reg <= in_last;
      hpois_reg <= in_poison;
    end
  end

  // -------------------------------------------------------------------------
  // Cut: element e of segment seg at byte seg * VEC_LANES * size + e * size
  // -------------------------------------------------------------------------
  reg [VEC_LANES*32-1:0] vec;
  reg [VEC_LANES-1:0] ven;
  integer e;

  always @* begin
    for (e = 0; e < VEC_LANES; e = e + 1) begin
      if (sz_reg == SZ1) begin
        vec[e*32+:32] = {24'd0, buf_reg[(seg_reg*VEC_LANES+e)*8+:8]};
      end else if (sz_reg == SZ2) begin
        vec[e*32+:32] = {16'd0, buf_reg[(seg_reg*VEC_LANES+e)*16+:16]};
      end else begin
        vec[e*32+:32] = buf_reg[(seg_reg*VEC_LANES+e)*32+:32];
      end
      ven[e] = (col_reg + e[COL_W-1:0]) < cols_reg;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= cut;
    end
  end

  always @(posedge clk) begin
    if (cut) begin
      out_data <= vec;
      out_en <= ven;
      out_row_end <= cut_end && hrow_end_reg;
      out_last <= cut_end && (hlast_reg || hpois_reg);
      out_poison <= hpois_reg;
    end
  end

endmodule
