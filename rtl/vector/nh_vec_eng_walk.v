// nh_vec_eng_walk: operand walks of the VEC stream engine.
// Function: reads A, B and the per-column records P with one nh_vec_src each,
// forms lane vectors (nh_vec_unpack), converts A and B (nh_vec_incvt; B's
// conversion takes the attention lanes' scores while an attention VEC is
// loaded, cx_sel), shares each lane's operand read port among the walks in
// turns and gathers the P vectors of one A vector (pflat).
// Handshakes: ord_valid/ord_take/ord_grant per lane; the joined vectors
// c_valid/c_ready (A and B) and P by p_pop.
// Latency: read grant to c_valid at least NH_SPAD_RD_LAT + 4 cycles.
// Abort: every walk, FIFO and the P buffer clear in the first cycle; s_idle
// stays low until no read is in flight.
`include "nh_defs.vh"

module nh_vec_eng_walk #(
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer L = VEC_SP_LANES,
    parameter integer VL = VEC_LANES,
    parameter integer NPV = 4,
    parameter integer NS = 3
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    input wire rst,
    // Command: descriptor sampled at eng_load (acceptance), walks started at eng_start (the next
    // cycle)
    input wire eng_start,
    // Operand read requests into the store's request registers, per lane
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] ord_take,
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    // Scratchpad VEC client responses; the responses due to the walks (checker)
    input wire [L-1:0] vec_rsp_poison,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_valid,
    output wire [L-1:0] rsp_due,
    // Command fields and row passes (nh_vec_eng)
    input wire [1:0] a_fmt_reg,
    input wire a_sgn_reg,
    input wire [WADDR_W-1:0] a_stride_reg,
    input wire [WADDR_W-1:0] a_word_reg,
    input wire [1:0] b_fmt_reg,
    input wire b_row_reg,
    input wire b_sgn_reg,
    input wire [WADDR_W-1:0] b_stride_reg,
    input wire [WADDR_W-1:0] b_word_reg,
    input wire [1:0] c_ready,
    input wire [15:0] cols_reg,
    input wire k_row,
    input wire k_rq,
    // Transposed store of whole words: walks in row groups of 2^grp_lg rows,
    // one vector's words of each row, then the next vector
    input wire k_tct,
    input wire [1:0] grp_lg,
    input wire p_pop,
    input wire [WADDR_W-1:0] p_word_reg,
    input wire [15:0] rows_reg,
    input wire use_b,
    input wire use_p,
    output wire [NS-1:0] s_idle,
    output wire [NS*WADDR_W-1:0] s_pois_word,
    output wire [NS-1:0] u_valid,
    output wire [NS-1:0] u_ready,
    output wire [1:0] c_valid,
    output wire [1:0] c_last,
    output wire [1:0] c_poison,
    output wire [2*VL-1:0] c_en,
    output reg pfull_reg,
    output reg ppois_reg,
    output reg plast_reg,
    // Command constants (held from eng_load to the completion): path, output format and the output
    // stage's constants, FP32 clip
    input wire [1:0] k_fmt,
    // Item operands and store information (nh_vec_eng_item)
    output wire [2*VL*32-1:0] c_data,
    output wire [1:0] c_row_end,
    output wire [NPV*VL*32-1:0] pflat,
    output wire [1:0] o_sz,
    // A's first vector of the command (SOFTMAX: B's, its pass 1) enters its
    // conversion's second register in the next cycle
    input wire k_smax,
    output reg first_due,
    // B's conversion serves the attention lanes while cx_sel is high (an
    // attention operation is loaded, no walk runs): INT32 to fl(value),
    // the output never held
    input wire cx_sel,
    input wire cx_valid,
    input wire [VL*32-1:0] cx_data,
    output wire [VL*32-1:0] cv_data
);

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || L != (VEC_SP_LANES) || VL != (VEC_LANES) || NPV != (4) ||
            NS != (3)) begin : g_param_check
      $fatal(1, "nh_vec_eng_walk: derived parameters overridden");
    end
  endgenerate

  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam [1:0] SZ1 = 2'd0;
  localparam [1:0] SZ2 = 2'd1;
  localparam [1:0] SZ4 = 2'd2;

  // Element sizes (NH_VSZ_*) and words per row of a format
  function automatic [1:0] fmt_sz;
    input [1:0] f;
    begin
      case (f)
        `NH_VF_INT8: fmt_sz = SZ1;
        `NH_VF_BF16: fmt_sz = SZ2;
        default: fmt_sz = SZ4;
      endcase
    end
  endfunction

  function automatic [16:0] row_words;
    input [15:0] c;
    input [1:0] f;
    begin
      case (f)
        `NH_VF_INT8: row_words = ({1'b0, c} + 17'd7) >> 3;
        `NH_VF_BF16: row_words = ({1'b0, c} + 17'd3) >> 2;
        default: row_words = ({1'b0, c} + 17'd1) >> 1;
      endcase
    end
  endfunction
  // -------------------------------------------------------------------------
  // Walks: A, B and P readers, vector formers, input conversion
  // -------------------------------------------------------------------------
  wire [NS-1:0] s_start = {eng_start && use_p, eng_start && use_b, eng_start};
  wire [NS*WADDR_W-1:0] s_word = {p_word_reg, b_word_reg, a_word_reg};
  wire [WADDR_W-1:0] b_stride = b_row_reg ? {WADDR_W{1'b0}} : b_stride_reg;
  wire [NS*WADDR_W-1:0] s_stride = {{WADDR_W{1'b0}}, b_stride, a_stride_reg};
  wire [16:0] p_nwr = k_rq ? {cols_reg, 1'b0} : {1'b0, cols_reg};
  wire [NS*17-1:0] s_nwr = {p_nwr, row_words(cols_reg, b_fmt_reg), row_words(cols_reg, a_fmt_reg)};
  wire [NS*2-1:0] s_sz = {SZ4, fmt_sz(b_fmt_reg), fmt_sz(a_fmt_reg)};
  // Row groups: the words of one vector (P: its pairs or records), rows per
  // group, group strides
  localparam [15:0] VL_C = VL[15:0];
  wire [16:0] p_seg = k_rq ? {VL_C, 1'b0} : {1'b0, VL_C};
  wire [NS*17-1:0] s_seg = k_tct ? {p_seg, row_words(VL_C, b_fmt_reg), row_words(VL_C, a_fmt_reg)} :
      {(NS * 17) {1'b0}};
  wire [3:0] s_grp = 4'd1 << grp_lg;
  wire [NS*WADDR_W-1:0] s_gstride = {{WADDR_W{1'b0}}, b_stride << grp_lg, a_stride_reg << grp_lg};
  wire [17:0] p_cols = k_rq ? {cols_reg, 2'b00} : {1'b0, cols_reg, 1'b0};
  wire [NS*18-1:0] s_cols = {p_cols, 2'b00, cols_reg, 2'b00, cols_reg};
  wire [NS*L-1:0] s_srd_valid;
  wire [NS*L*WADDR_W-1:0] s_srd_addr;
  reg [NS*L-1:0] s_srd_take;
  reg [NS*L-1:0] s_srd_grant;
  wire [NS*L-1:0] s_due;
  // Vectors of the formers
  wire [NS*VL*32-1:0] u_data;
  wire [NS-1:0] u_row_end;
  wire [NS-1:0] u_last;
  wire [NS-1:0] u_poison;
  // Element enables (P's vectors are gathered whole)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NS*VL-1:0] u_en;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar si;
  generate
    for (si = 0; si < NS; si = si + 1) begin : g_walk
      wire b_valid;
      wire b_ready;
      wire [L*WORD_W-1:0] b_data;
      wire b_row_end;
      wire b_last;
      wire b_poison;
      // Beat lanes: the former counts columns, not lanes
      /* verilator lint_off UNUSEDSIGNAL */
      wire [L-1:0] b_lanes;
      /* verilator lint_on UNUSEDSIGNAL */

      nh_vec_src #(
          .SPAD_KB     (SPAD_KB),
          .VEC_SP_LANES(VEC_SP_LANES)
      ) u_src (
          .clk          (clk),
          .rst          (rst),
          .abort_req    (abort_req),
          .start        (s_start[si]),
          .st_word      (s_word[si*WADDR_W+:WADDR_W]),
          .st_stride    (s_stride[si*WADDR_W+:WADDR_W]),
          .st_rows      (rows_reg),
          .st_nwr       (s_nwr[si*17+:17]),
          .st_rep       (((si == 0) && k_row) ? 2'd1 : 2'd0),
          .st_seg       (s_seg[si*17+:17]),
          .st_grp       (s_grp),
          .st_gstride   (s_gstride[si*WADDR_W+:WADDR_W]),
          .idle         (s_idle[si]),
          .srd_valid    (s_srd_valid[si*L+:L]),
          .srd_addr     (s_srd_addr[si*L*WADDR_W+:L*WADDR_W]),
          .srd_take     (s_srd_take[si*L+:L]),
          .srd_grant    (s_srd_grant[si*L+:L]),
          .vec_rsp_valid(vec_rsp_valid),
          .vec_rsp_rdata(vec_rsp_rdata),
          .vec_rsp_poison(vec_rsp_poison),
          .rsp_due      (s_due[si*L+:L]),
          .out_valid    (b_valid),
          .out_ready    (b_ready),
          .out_data     (b_data),
          .out_lanes    (b_lanes),
          .out_row_end  (b_row_end),
          .out_last     (b_last),
          .out_poison   (b_poison),
          .out_pois_word(s_pois_word[si*WADDR_W+:WADDR_W])
      );

      nh_vec_unpack #(
          .VEC_LANES   (VEC_LANES),
          .VEC_SP_LANES(VEC_SP_LANES)
      ) u_unpack (
          .clk        (clk),
          .rst        (rst),
          .abort_req  (abort_req),
          .cfg_load   (eng_start),
          .cfg_sz     (s_sz[si*2+:2]),
          .cfg_cols   (s_cols[si*18+:18]),
          .in_valid   (b_valid),
          .in_ready   (b_ready),
          .in_data    (b_data),
          .in_row_end (b_row_end),
          .in_last    (b_last),
          .in_poison  (b_poison),
          .out_valid  (u_valid[si]),
          .out_ready  (u_ready[si]),
          .out_data   (u_data[si*VL*32+:VL*32]),
          .out_en     (u_en[si*VL+:VL]),
          .out_row_end(u_row_end[si]),
          .out_last   (u_last[si]),
          .out_poison (u_poison[si])
      );
    end
  endgenerate

  assign rsp_due = s_due[0+:L] | s_due[L+:L] | s_due[2*L+:L];

  // Input conversion of A (REQUANT keeps the INT32 value) and B
  // B's rows end with A's
  // Element enables of B (B's columns are A's)
  // While cx_sel is high B's conversion takes the attention lanes' vectors
  // (signed INT32 to fl(value)); its output then goes to them and not to
  // the join.
  wire [1:0] c_fmt[0:1];
  wire [1:0] c_sgn = {b_sgn_reg || cx_sel, a_sgn_reg};
  wire [1:0] c_raw = {1'b0, k_rq};
  assign c_fmt[0] = a_fmt_reg;
  assign c_fmt[1] = cx_sel ? `NH_VF_INT32 : b_fmt_reg;
  wire [1:0] ci_valid = {cx_sel ? cx_valid : u_valid[1], u_valid[0]};
  wire [2*VL*32-1:0] ci_data = {cx_sel ? cx_data : u_data[VL*32+:VL*32], u_data[0+:VL*32]};
  // The attention lanes delay their element enables beside the conversion.
  wire [2*VL-1:0] ci_en = {cx_sel ? {VL{1'b1}} : u_en[VL+:VL], u_en[0+:VL]};
  wire [1:0] co_valid;
  wire [1:0] co_ready = {c_ready[1] || cx_sel, c_ready[0]};
  wire [2*VL*32-1:0] co_data;
  wire [2*VL-1:0] co_en;

  assign c_valid = {co_valid[1] && !cx_sel, co_valid[0]};
  assign c_data = co_data;
  assign c_en = co_en;
  assign cv_data = co_data[VL*32+:VL*32];

  genvar ci;
  generate
    for (ci = 0; ci < 2; ci = ci + 1) begin : g_cvt
      /* verilator lint_off UNUSEDSIGNAL */
      wire c_int;
      /* verilator lint_on UNUSEDSIGNAL */

      nh_vec_incvt #(
          .VEC_LANES(VEC_LANES)
      ) u_incvt (
          .clk        (clk),
          .rst        (rst),
          .abort_req  (abort_req),
          .fmt        (c_fmt[ci]),
          .sgn        (c_sgn[ci]),
          .int_raw    (c_raw[ci]),
          .in_valid   (ci_valid[ci]),
          .in_ready   (u_ready[ci]),
          .in_data    (ci_data[ci*VL*32+:VL*32]),
          .in_en      (ci_en[ci*VL+:VL]),
          .in_row_end (u_row_end[ci]),
          .in_last    (u_last[ci]),
          .in_poison  (u_poison[ci]),
          .out_valid  (co_valid[ci]),
          .out_ready  (co_ready[ci]),
          .out_data   (co_data[ci*VL*32+:VL*32]),
          .out_int    (c_int),
          .out_en     (co_en[ci*VL+:VL]),
          .out_row_end(c_row_end[ci]),
          .out_last   (c_last[ci]),
          .out_poison (c_poison[ci])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Read port sharing: per lane the walks take the operand read port in
  // turn; the owner of the read in the request register gets the grant.
  // -------------------------------------------------------------------------
  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_port
      reg [1:0] turn_reg;
      reg [1:0] own_reg;
      reg [1:0] sel;
      reg [WADDR_W-1:0] sel_addr;
      wire [NS-1:0] want = {s_srd_valid[2*L+j], s_srd_valid[L+j], s_srd_valid[j]};
      // want rotated so that bit 0 is the walk of the turn (bit 2 is the
      // walk taken when neither of the others wants)
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NS-1:0] want_rot = (turn_reg == 2'd1) ? {want[0], want[2:1]} :
          ((turn_reg == 2'd2) ? {want[1:0], want[2]} : want);
      /* verilator lint_on UNUSEDSIGNAL */
      integer k;

      // Round robin: the first wanting walk at or after the turn
      always @* begin
        if (want_rot[0]) begin
          sel = turn_reg;
        end else if (want_rot[1]) begin
          sel = (turn_reg == 2'd2) ? 2'd0 : turn_reg + 2'd1;
        end else begin
          sel = (turn_reg == 2'd0) ? 2'd2 : turn_reg - 2'd1;
        end
      end

      always @* begin
        case (sel)
          2'd1: sel_addr = s_srd_addr[L*WADDR_W+j*WADDR_W+:WADDR_W];
          2'd2: sel_addr = s_srd_addr[2*L*WADDR_W+j*WADDR_W+:WADDR_W];
          default: sel_addr = s_srd_addr[j*WADDR_W+:WADDR_W];
        endcase
      end

      always @* begin
        for (k = 0; k < NS; k = k + 1) begin
          s_srd_take[k*L+j] = ord_take[j] && (sel == k[1:0]);
          s_srd_grant[k*L+j] = ord_grant[j] && (own_reg == k[1:0]);
        end
      end

      always @(posedge clk) begin
        if (rst || abort_req) begin
          turn_reg <= 2'd0;
        end else if (ord_take[j]) begin
          turn_reg <= (sel == 2'd2) ? 2'd0 : sel + 2'd1;
        end
      end

      always @(posedge clk) begin
        if (ord_take[j]) begin
          own_reg <= sel;
        end
      end

      assign ord_valid[j] = |want;
      assign ord_addr[j*WADDR_W+:WADDR_W] = sel_addr;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // P gather: the P vectors of one A vector (two or four, fewer at a row end)
  // -------------------------------------------------------------------------
  reg [VL*32-1:0] pbuf_reg[0:NPV-1];
  reg [1:0] pcnt_reg;
  wire [1:0] p_npv_last = k_rq ? 2'd3 : 2'd1;
  wire p_in = u_valid[2] && !pfull_reg && !abort_req;
  wire p_close = (pcnt_reg == p_npv_last) || u_row_end[2] || u_poison[2];
  assign u_ready[2] = !pfull_reg && !abort_req;
  integer pv;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      pcnt_reg <= 2'd0;
      pfull_reg <= 1'b0;
    end else begin
      if (p_in) begin
        pcnt_reg <= p_close ? 2'd0 : pcnt_reg + 2'd1;
        pfull_reg <= p_close;
      end else if (p_pop) begin
        pfull_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (pv = 0; pv < NPV; pv = pv + 1) begin
      if (p_in && (pcnt_reg == pv[1:0])) begin
        pbuf_reg[pv] <= u_data[2*VL*32+:VL*32];
      end
    end
    if (p_in && p_close) begin
      ppois_reg <= u_poison[2];
      plast_reg <= u_last[2];
    end
  end
  // The P vectors of the A vector, flat (P0 in the low bits)
  assign pflat = {pbuf_reg[3], pbuf_reg[2], pbuf_reg[1], pbuf_reg[0]};

  assign o_sz = fmt_sz(k_fmt);

  // First-item prediction: the first vector of A (SOFTMAX: of B, whose
  // pass 1 item is the first) passes from its former to its conversion in
  // cycle x (both conversion registers are empty at the start, so it
  // reaches the second register at x + 2); first_due is high in x + 1.
  // Only the first vector of a command is flagged.
  reg a_first_reg;
  wire a_move = (k_smax ? (u_valid[1] && u_ready[1]) : (u_valid[0] && u_ready[0])) &&
      !abort_req;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      a_first_reg <= 1'b0;
      first_due <= 1'b0;
    end else begin
      if (eng_start) begin
        a_first_reg <= 1'b1;
      end else if (a_move) begin
        a_first_reg <= 1'b0;
      end
      first_due <= a_first_reg && a_move && !eng_start;
    end
  end



endmodule
