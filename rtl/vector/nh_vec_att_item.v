// nh_vec_att_item: item FIFO of the attention VEC operations.
// Function: forms the row-major store information of an item (its vector's
// RPV groups of ARRAY_COLS elements at byte (c0 + k * ARRAY_COLS) * size of
// the row, size 1 or 4 bytes, each with its column count and row enable;
// the INT8 half-word flag for 4-lane vectors) and holds the items in a FIFO
// of DEPTH until the pipeline takes them, with AUX_W bits of the owner's
// (the row and partial index of an item computed on the lanes).
// Handshakes: in_push has no ready (the owner reserves room before it
// admits the work that pushes); it_valid/it_take.
// Latency: an item pushed in cycle t is offered from t + 1.
// Abort: the owner's rst clears the FIFO.
`include "nh_defs.vh"

module nh_vec_att_item #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer DEPTH      = 16,
    parameter integer AUX_W      = 1,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer COLS_W     = $clog2(ARRAY_COLS + 1),
    parameter integer RPV        = VEC_LANES / ARRAY_COLS,
    parameter integer CW         = $clog2(VEC_LANES + 1)
) (
    input wire clk,
    input wire rst,
    // Item: vector, row base word, first column, element count, INT8 size
    // (else 4 bytes), completion and status
    input wire in_push,
    input wire [VEC_LANES*32-1:0] in_x,
    input wire [WADDR_W-1:0] in_base,
    input wire [15:0] in_c0,
    input wire [CW-1:0] in_cnt,
    input wire in_b1,
    input wire in_cpl,
    input wire [`NH_ST_W-1:0] in_status,
    // Owner's information of the item
    input wire [AUX_W-1:0] in_aux,
    // Item to the pipeline
    output wire it_valid,
    input wire it_take,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status,
    output wire [AUX_W-1:0] it_aux
);

  localparam integer VL = VEC_LANES;
  localparam integer AC = ARRAY_COLS;
  localparam integer IW = VL * 32 + RPV * (WADDR_W + 1 + COLS_W) + 2 + `NH_ST_W + AUX_W;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);

  generate
    if (RPV * ARRAY_COLS != VEC_LANES || WADDR_W != WADDR_EXP || DEPTH < 2 ||
        AUX_W < 1) begin : g_param_check
      $fatal(1, "nh_vec_att_item: illegal lane, column or depth parameters");
    end
  endgenerate

  // Row-major store information of the item: group k of ARRAY_COLS elements
  // at byte (c0 + k * ARRAY_COLS) * size of its row
  reg [RPV*WADDR_W-1:0] i_rw;
  reg [RPV-1:0] i_ren;
  reg [RPV*COLS_W-1:0] i_cols;
  // Only the word part of the byte offset and the count's low bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  reg [18:0] i_byte;
  reg [15:0] i_rem;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [18:0] i_goff;
  reg [15:0] i_gcol;
  localparam [15:0] AC16 = AC[15:0];
  integer g;
  always @* begin
    for (g = 0; g < RPV; g = g + 1) begin
      i_gcol = AC16 * g[15:0];
      i_goff = {3'd0, in_c0} + {3'd0, i_gcol};
      i_byte = in_b1 ? i_goff : (i_goff << 2);
      i_rw[g*WADDR_W+:WADDR_W] = in_base + i_byte[3+:WADDR_W];
      i_ren[g] = {{(16 - CW) {1'b0}}, in_cnt} > i_gcol;
      i_rem = {{(16 - CW) {1'b0}}, in_cnt} - i_gcol;
      i_cols[g*COLS_W+:COLS_W] = (i_rem >= AC16) ? AC[COLS_W-1:0] : i_rem[COLS_W-1:0];
    end
  end
  wire i_half = in_b1 && in_c0[2];

  wire [IW-1:0] if_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire if_s_ready;
  wire [$clog2(DEPTH+1)-1:0] if_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
      .W    (IW),
      .DEPTH(DEPTH)
  ) u_items (
      .clk    (clk),
      .rst    (rst),
      .s_valid(in_push),
      .s_ready(if_s_ready),
      .s_data ({in_x, i_rw, i_ren, i_cols, i_half, in_cpl, in_status, in_aux}),
      .m_valid(it_valid),
      .m_ready(it_take),
      .m_data (if_out),
      .count  (if_cnt)
  );

  localparam integer O_ST = AUX_W;
  assign it_aux = if_out[AUX_W-1:0];
  assign it_status = if_out[O_ST+:`NH_ST_W];
  assign it_cpl = if_out[O_ST+`NH_ST_W];
  assign it_c_half = if_out[O_ST+`NH_ST_W+1];
  assign it_cols = if_out[O_ST+`NH_ST_W+2+:RPV*COLS_W];
  assign it_row_en = if_out[O_ST+`NH_ST_W+2+RPV*COLS_W+:RPV];
  assign it_row_word = if_out[O_ST+`NH_ST_W+2+RPV*COLS_W+RPV+:RPV*WADDR_W];
  assign it_x = if_out[IW-1-:VL*32];

endmodule
