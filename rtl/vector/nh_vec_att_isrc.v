// nh_vec_att_isrc: item sources of the attention VEC operations.
// Function: selects, one per cycle, the item of nh_vec_att's sources in
// priority order (the completion, ATT_P1's row state, ATT_P1's a + b at
// admission, DELTA's sums of a group's last row, a DELTA copy vector, a
// zero item; ATT_P2's vectors are nh_vec_att_lane's items) into nh_vec_att_item; counts the item
// slots reserved at admission or taken by a push and freed by a take
// (iocc); and generates the zero items in the end phase once every other
// item was out (all_done): pq = 0 at the COLS positions of ATT_P2's rows
// below ROWS outside ROW_MASK (MANY), +0 words from vup to COLS in DELTA's
// copy form.
// Handshakes: pushes have no ready (the owner admits only with room; the
// zero generator checks iocc itself); it_valid/it_take.
// Latency: an item pushed in cycle t is offered from t + 1.
// Abort: the owner's rst clears the FIFO, the counter and the generator.
`include "nh_defs.vh"

module nh_vec_att_isrc #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer SPAD_KB    = 512,
    parameter integer NR         = 32,
    parameter integer RW         = 5,
    parameter integer DEPTH      = 16,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W    = $clog2(SPAD_KB * 128),
    parameter integer COLS_W     = $clog2(ARRAY_COLS + 1),
    parameter integer RPV        = VEC_LANES / ARRAY_COLS,
    parameter integer CW         = $clog2(VEC_LANES + 1),
    parameter integer ICNT_W     = $clog2(DEPTH + 1) + 1
) (
    input wire clk,
    input wire rst,
    // Command constants: the operation, ATT_P2 with MANY, DELTA's copy form
    // (dcp) with its zero start vup, rows, columns, row bases of C, rows
    // taking part, the state buffer and the delta buffer
    input wire op_p2,
    input wire many,
    input wire dcp,
    input wire [15:0] vup,
    input wire [15:0] rows,
    input wire [15:0] cols,
    input wire [NR*WADDR_W-1:0] cbase,
    input wire [NR-1:0] tp,
    input wire [WADDR_W-1:0] p_word,
    input wire [WADDR_W-1:0] d_word,
    // Poison stop; the owner's end phase and its every-item-out condition
    input wire pois,
    input wire ph_end,
    input wire all_done,
    // Completion item (status POISON after a poison stop)
    input wire cpl_push,
    // ATT_P1 row state after its last chunk
    input wire st_push,
    input wire [RW-1:0] st_row,
    input wire [31:0] st_m,
    input wire [31:0] st_l,
    // ATT_P1 a + b of an admitted vector (B_MODE 1)
    input wire ab_push,
    input wire [VEC_LANES*32-1:0] ab_x,
    input wire [RW-1:0] av_row,
    input wire [15:0] av_c0,
    input wire [CW-1:0] av_cnt,
    // DELTA's sums of a group's last row (the lanes' results)
    input wire ds_push,
    input wire [VEC_LANES*32-1:0] out_v,
    input wire [CW-1:0] ot_cnt,
    input wire [15:0] ot_pos0,
    // DELTA copy vector (lanes past the read positions +0) and its count
    input wire dc_push,
    input wire [VEC_LANES*32-1:0] dc_x,
    input wire [15:0] dc_pos,
    input wire [CW-1:0] dc_cnt,
    // Reservation at admission (items of the admitted vector)
    input wire [ICNT_W-1:0] adm_need,
    output reg [ICNT_W-1:0] iocc,
    // Zero items still to generate
    output wire z_due,
    // Item to the pipeline
    output wire it_valid,
    input wire it_take,
    output wire [VEC_LANES*32-1:0] it_x,
    output wire [RPV*WADDR_W-1:0] it_row_word,
    output wire [RPV-1:0] it_row_en,
    output wire [RPV*COLS_W-1:0] it_cols,
    output wire it_c_half,
    output wire it_cpl,
    output wire [`NH_ST_W-1:0] it_status
);

  localparam integer VL = VEC_LANES;
  localparam [15:0] VL16 = VL[15:0];
  localparam [CW-1:0] VL_CW = VL[CW-1:0];
  localparam [ICNT_W-1:0] DEPTH_C = DEPTH[ICNT_W-1:0];
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer ICNT_EXP = $clog2(DEPTH + 1) + 1;

  generate
    if (WADDR_W != WADDR_EXP || RW < 1 || (1 << RW) < NR || DEPTH < 2 ||
        ICNT_W != ICNT_EXP) begin : g_param_check
      $fatal(1, "nh_vec_att_isrc: illegal width or depth parameters");
    end
  endgenerate

  // Lanes at or past the element count are +0 (the sums' lanes past COLS,
  // the pair word's upper half)
  function automatic [VL*32-1:0] lanes_below;
    input [VL*32-1:0] v;
    input [CW-1:0] n;
    integer fe;
    begin
      for (fe = 0; fe < VL; fe = fe + 1) begin
        lanes_below[fe*32+:32] = (fe < n) ? v[fe*32+:32] : 32'd0;
      end
    end
  endfunction
  // DELTA writes whole words: an odd count takes the +0 of the next lane
  function automatic [CW-1:0] even_up;
    input [CW-1:0] n;
    even_up = n + {{(CW - 1) {1'b0}}, n[0]};
  endfunction

  wire i_room1 = iocc < DEPTH_C;

  // -------------------------------------------------------------------------
  // Zero items: ATT_P2 with MANY, the rows below ROWS outside ROW_MASK get
  // pq = 0 at their COLS positions (the pipeline's fl(+0 * 255) and u8 give
  // 0); DELTA's copy form, +0 words at the positions from vup to COLS
  // -------------------------------------------------------------------------
  reg [15:0] z2_row_reg;
  reg [15:0] z2_c0_reg;
  reg z2_go_reg;
  reg z2_done_reg;
  assign z_due = ((op_p2 && many) || dcp) && !pois && !z2_done_reg;
  wire [15:0] z2_pos = (dcp ? vup : 16'd0) + z2_c0_reg;
  wire [15:0] z2_left = cols - z2_pos;
  wire [CW-1:0] z2_cnt = (z2_left >= VL16) ? VL_CW : z2_left[CW-1:0];
  wire z2_skip = dcp ? (z2_pos >= cols) : (tp[z2_row_reg[RW-1:0]] || (cols == 16'd0));
  wire z2_on = ph_end && z_due && z2_go_reg;
  wire z2_push = z2_on && !z2_skip && i_room1;
  wire z2_rstep = (z2_on && z2_skip) || (z2_push && (z2_left <= VL16));
  wire [15:0] z2_rows = dcp ? 16'd1 : rows;

  always @(posedge clk) begin
    if (rst) begin
      z2_row_reg <= 16'd0;
      z2_c0_reg <= 16'd0;
      z2_go_reg <= 1'b0;
      z2_done_reg <= 1'b0;
    end else begin
      if (ph_end && all_done) begin
        z2_go_reg <= 1'b1;
      end
      if (z2_rstep) begin
        z2_row_reg <= z2_row_reg + 16'd1;
        z2_c0_reg <= 16'd0;
        z2_done_reg <= z2_row_reg == z2_rows - 16'd1;
      end else if (z2_push) begin
        z2_c0_reg <= z2_c0_reg + VL16;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Source select (at most one source pushes in a cycle but the completion,
  // which the owner pushes only when every other item is out)
  // -------------------------------------------------------------------------
  reg i_push;
  reg [VL*32-1:0] i_x;
  reg [WADDR_W-1:0] i_base;
  reg [15:0] i_c0;
  reg [CW-1:0] i_cnt;
  reg i_b1;
  reg i_cpl;
  reg [`NH_ST_W-1:0] i_st;
  // The FIFO's owner field is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire it_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    i_push = 1'b0;
    i_x = out_v;
    i_base = d_word;
    i_c0 = ot_pos0;
    i_cnt = ot_cnt;
    i_b1 = 1'b1;
    i_cpl = 1'b0;
    i_st = `NH_ST_OK;
    if (cpl_push) begin
      i_push = 1'b1;
      i_cnt = {CW{1'b0}};
      i_cpl = 1'b1;
      i_st = pois ? `NH_ST_POISON : `NH_ST_OK;
    end else if (st_push) begin
      i_push = 1'b1;
      i_x = {{(VL * 32 - 64) {1'b0}}, st_l, st_m};
      i_base = p_word + {{(WADDR_W - RW) {1'b0}}, st_row};
      i_c0 = 16'd0;
      i_cnt = 2;
      i_b1 = 1'b0;
    end else if (ab_push) begin
      i_push = 1'b1;
      i_x = ab_x;
      i_base = cbase[av_row*WADDR_W+:WADDR_W];
      i_c0 = av_c0;
      i_cnt = av_cnt;
      i_b1 = 1'b0;
    end else if (ds_push) begin
      // DELTA: a group's last row's sums, FP32 words at the delta buffer
      i_push = 1'b1;
      i_x = lanes_below(out_v, ot_cnt);
      i_base = d_word;
      i_c0 = ot_pos0;
      i_cnt = even_up(ot_cnt);
      i_b1 = 1'b0;
    end else if (dc_push) begin
      i_push = 1'b1;
      i_x = dc_x;
      i_base = d_word;
      i_c0 = dc_pos;
      i_cnt = even_up(dc_cnt);
      i_b1 = 1'b0;
    end else if (z2_push) begin
      i_push = 1'b1;
      i_x = {(VL * 32) {1'b0}};
      i_base = dcp ? d_word : cbase[z2_row_reg[RW-1:0]*WADDR_W+:WADDR_W];
      i_c0 = z2_pos;
      i_cnt = dcp ? even_up(z2_cnt) : z2_cnt;
      i_b1 = !dcp;
    end
  end

  nh_vec_att_item #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .SPAD_KB   (SPAD_KB),
      .DEPTH     (DEPTH)
  ) u_item (
      .clk        (clk),
      .rst        (rst),
      .in_push    (i_push),
      .in_x       (i_x),
      .in_base    (i_base),
      .in_c0      (i_c0),
      .in_cnt     (i_cnt),
      .in_b1      (i_b1),
      .in_cpl     (i_cpl),
      .in_status  (i_st),
      .in_aux     (1'b0),
      .it_valid   (it_valid),
      .it_take    (it_take),
      .it_x       (it_x),
      .it_row_word(it_row_word),
      .it_row_en  (it_row_en),
      .it_cols    (it_cols),
      .it_c_half  (it_c_half),
      .it_cpl     (it_cpl),
      .it_status  (it_status),
      .it_aux     (it_aux)
  );

  // Item slots reserved or held: admission reserves, a copy or zero item
  // takes one as it is pushed, a take frees one (the completion holds none)
  always @(posedge clk) begin
    if (rst) begin
      iocc <= {ICNT_W{1'b0}};
    end else begin
      iocc <= iocc + adm_need + {{(ICNT_W - 1) {1'b0}}, z2_push || dc_push} -
          ((it_take && !it_cpl) ? {{(ICNT_W - 1) {1'b0}}, 1'b1} : {ICNT_W{1'b0}});
    end
  end

endmodule
