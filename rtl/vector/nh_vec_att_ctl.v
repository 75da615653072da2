// nh_vec_att_ctl: command fields, phases, row scalars and poison tracking
// of the attention VEC operations (nh_vec_att).
// Function: samples the descriptor's fields at eng_load (the operation,
// rows, columns, row bases and strides, SCALE or L_THR, ROW_MASK, the MANY,
// CAUSAL, DELTA and STREAM fields); runs the phases of a command from
// eng_start: the row bases, the state reads and the recip requests
// (nh_vec_att_rows), the walks, the end (every item out, then the completion
// item) and the completion's take; ATT_P1's row scalars and the row path
// (nh_vec_att_scl); keeps the first poisoned word's byte address and stops
// the command at it; asks for the function table's working set at the start.
// Handshakes: st_offer/st_take/st_grant (the state read on lane 0);
// row_valid/row_ready to the function unit's row path; rec_* and cs_* have
// no ready (the admission's chunk credits bound them); cpl_push pulses with
// the completion item.
// Latency: eng_start to the first row base one cycle; the walk phase after
// ROWS cycles (+ the state reads and recips).
// Abort: the phases and the poison flag clear in the first cycle; a held
// row-path request stays until accepted, results still due are dropped.
`include "nh_defs.vh"

module nh_vec_att_ctl #(
    parameter integer VEC_LANES = 32,
    parameter integer NR        = 32,
    parameter integer RW        = 5,
    parameter integer WADDR_W   = 16,
    // ATT_P1 chunks in flight (the row scalars' FIFOs)
    parameter integer CAP       = 16
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Command: descriptor sampled at eng_load, run from eng_start
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire eng_load,
    input wire eng_start,
    // An attention VEC is loaded; the loaded operation's items are computed
    // on the lanes
    output reg k_att,
    output reg k_att_p1,
    output reg k_att_p2,
    output reg k_att_imp,
    // Command fields (held for the command)
    output wire op_p1,
    output wire op_p2,
    output wire op_imp,
    output wire [15:0] rows,
    output wire [15:0] cols,
    output wire [WADDR_W-1:0] b_word,
    output wire [WADDR_W-1:0] p_word,
    output wire [31:0] scale,
    output wire many,
    output wire causal,
    output wire [16:0] qpos,
    output wire init,
    output wire klist,
    output wire withb,
    // ATT_IMP with MANY: DELTA, STREAM, the positions read (vr = min(INIT_FROM
    // or VALID, COLS)), vr rounded up to whole vectors (vup), the delta buffer
    output wire dlt,
    output wire strm,
    output wire [15:0] vr,
    output wire [15:0] vup,
    output wire [WADDR_W-1:0] d_word,
    // Phases: walks, end
    output wire ph_main,
    output wire ph_end,
    // Row bases, rows taking part, the first and last of them
    output wire [NR*WADDR_W-1:0] abase,
    output wire [NR*WADDR_W-1:0] bbase,
    output wire [NR*WADDR_W-1:0] cbase,
    output wire [NR-1:0] tp,
    output wire [RW-1:0] tp_first,
    output wire [RW-1:0] tp_last,
    output wire tp_any,
    // State reads on lane 0 (the readers' port), their responses
    output wire st_offer,
    output wire [WADDR_W-1:0] st_addr,
    input wire st_take,
    input wire st_grant,
    input wire [63:0] rsp0_rdata,
    input wire rsp0_poison,
    output wire st_rsp,
    // Row states m and recip(l) of each row
    output wire [NR*32-1:0] row_m,
    output wire [NR*32-1:0] row_r,
    // ATT_P1: chunk records (row, m, m') and sums of nh_vec_att_lane; the
    // row state after a row's last chunk; one pulse per chunk updated
    input wire rec_valid,
    input wire [RW-1:0] rec_row,
    input wire rec_cfirst,
    input wire rec_clast,
    input wire [31:0] rec_m,
    input wire [31:0] rec_mp,
    input wire cs_valid,
    input wire [31:0] cs_value,
    output wire st_push,
    output wire [RW-1:0] st_row,
    output wire [31:0] st_m,
    output wire [31:0] st_l,
    output wire chunk_done,
    // Function evaluation unit's row path
    output wire row_valid,
    input wire row_ready,
    output wire [`NH_FNU_FN_W-1:0] row_fn,
    output wire [31:0] row_x,
    input wire row_out_valid,
    input wire [31:0] row_out_y,
    // nh_vec_rowp's multiplier and adder: register enables, first operands,
    // results
    output wire [2:0] xm_en,
    output wire [31:0] xm_a,
    output wire [31:0] xm_b,
    output wire [3:0] xa_en,
    output wire [31:0] xa_a,
    output wire [31:0] xa_b,
    input wire [31:0] x_p,
    input wire [31:0] x_s,
    // ATT_FLAG result (pulse before the completion)
    output wire att_flag_valid,
    output wire [NR-1:0] att_flag,
    // Work still due: every walk idle and read out, the readers idle, the
    // walks generated, the items, the token unit, the lanes
    input wire walks_idle,
    input wire s_idle_all,
    input wire g_done,
    input wire it_valid,
    input wire it_take,
    input wire iocc_zero,
    input wire imp_busy,
    input wire l_busy,
    input wire z_due,
    input wire fn_busy,
    // Every item out and no work due; the completion item
    output wire all_done,
    output reg cpl_push,
    // Poison: a poisoned A or B vector at admission and its word, a poisoned
    // keep-list word and the B reader's poisoned word; the stop flag
    input wire adm_pois,
    input wire [WADDR_W-1:0] adm_pois_word,
    input wire kl_pois,
    input wire [WADDR_W-1:0] b_pois_word,
    output wire pois,
    output wire [`NH_FLT_INFO_W-1:0] pois_info,
    // Function table working set
    output wire ws_req,
    output wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    output wire eng_active
);

  localparam integer VL = VEC_LANES;
  localparam [15:0] VL16 = VL[15:0];

  generate
    if (NR < 1 || NR > 32 || RW < 1 || (1 << RW) < NR || VL < 1 || VL > 32768 ||
        WADDR_W + 3 > `NH_FLT_INFO_W) begin : g_param_check
      $fatal(1, "nh_vec_att_ctl: illegal row, lane or width parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Command fields
  // -------------------------------------------------------------------------
  // Fields checked by nh_vec_cmd
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] w2 = cmd_desc[2*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] w3 = cmd_desc[3*32+:32];
  wire [7:0] d_op = w2[`NH_VEC_OP];
  wire d_att = (d_op[7:2] == 6'b001000);
  reg [1:0] op_reg;
  wire op_flag;
  reg [15:0] rows_reg;
  reg [15:0] cols_reg;
  reg [WADDR_W-1:0] b_word_reg;
  reg [WADDR_W-1:0] p_word_reg;
  reg [31:0] scale_reg;
  reg many_reg;
  reg causal_reg;
  reg [16:0] qpos_reg;
  reg init_reg;
  reg klist_reg;
  reg withb_reg;
  reg dlt_reg;
  reg strm_reg;
  reg [15:0] vr_reg;
  reg [15:0] vup_reg;
  reg [WADDR_W-1:0] d_word_reg;
  reg [WADDR_W-1:0] a_word_reg;
  reg [WADDR_W-1:0] a_str_reg;
  reg [WADDR_W-1:0] b_str_reg;
  reg [WADDR_W-1:0] c_word_reg;
  reg [WADDR_W-1:0] c_str_reg;
  reg [31:0] mask_reg;
  wire [15:0] d_lim = cmd_desc[14*32+16+:16];
  wire [15:0] d_cols = w3[`NH_VEC_COLS];

  always @(posedge clk) begin
    if (rst) begin
      k_att <= 1'b0;
    end else if (eng_load) begin
      k_att <= d_att;
    end
  end

  // The operations on the lanes, as flops: they select the pipeline's
  // re-entry operands and the reduction unit's input
  always @(posedge clk) begin
    if (rst) begin
      k_att_p1 <= 1'b0;
      k_att_p2 <= 1'b0;
      k_att_imp <= 1'b0;
    end else if (eng_load) begin
      k_att_p1 <= d_att && (d_op[1:0] == 2'd0);
      k_att_p2 <= d_att && (d_op[1:0] == 2'd2);
      k_att_imp <= d_att && (d_op[1:0] == 2'd3);
    end
  end

  always @(posedge clk) begin
    if (eng_load) begin
      op_reg <= d_op[1:0];
      rows_reg <= w3[`NH_VEC_ROWS];
      cols_reg <= w3[`NH_VEC_COLS];
      a_word_reg <= cmd_desc[`NH_VEC_A_ADDR_WORD*32+3+:WADDR_W];
      a_str_reg <= cmd_desc[`NH_VEC_A_STRIDE_WORD*32+3+:WADDR_W];
      b_word_reg <= cmd_desc[`NH_VEC_B_ADDR_WORD*32+3+:WADDR_W];
      b_str_reg <= cmd_desc[`NH_VEC_B_STRIDE_WORD*32+3+:WADDR_W];
      c_word_reg <= cmd_desc[`NH_VEC_C_ADDR_WORD*32+3+:WADDR_W];
      c_str_reg <= cmd_desc[`NH_VEC_C_STRIDE_WORD*32+3+:WADDR_W];
      p_word_reg <= cmd_desc[`NH_VEC_P_ADDR_WORD*32+3+:WADDR_W];
      scale_reg <= cmd_desc[`NH_VEC_SCALE_WORD*32+:32];
      mask_reg <= cmd_desc[13*32+:32];
      many_reg <= cmd_desc[14*32];
      causal_reg <= cmd_desc[14*32+1];
      qpos_reg <= cmd_desc[12*32+:17];
      init_reg <= w2[22];
      klist_reg <= w2[23];
      withb_reg <= w2[`NH_VEC_B_MODE] == `NH_VB_TENSOR;
      dlt_reg <= cmd_desc[14*32+2];
      strm_reg <= cmd_desc[14*32+3];
      vr_reg <= (d_lim < d_cols) ? d_lim : d_cols;
      d_word_reg <= cmd_desc[15*32+3+:WADDR_W];
    end
  end

  always @(posedge clk) begin
    if (eng_start) begin
      vup_reg <= (vr_reg + VL16 - 16'd1) & ~(VL16 - 16'd1);
    end
  end

  assign op_p1 = op_reg == 2'd0;
  assign op_flag = op_reg == 2'd1;
  assign op_p2 = op_reg == 2'd2;
  assign op_imp = op_reg == 2'd3;
  assign rows = rows_reg;
  assign cols = cols_reg;
  assign b_word = b_word_reg;
  assign p_word = p_word_reg;
  assign scale = scale_reg;
  assign many = many_reg;
  assign causal = causal_reg;
  assign qpos = qpos_reg;
  assign init = init_reg;
  assign klist = klist_reg;
  assign withb = withb_reg;
  assign dlt = dlt_reg;
  assign strm = strm_reg;
  assign vr = vr_reg;
  assign vup = vup_reg;
  assign d_word = d_word_reg;

  // -------------------------------------------------------------------------
  // Row bases, rows taking part, state reads, recips, ATT_FLAG
  // -------------------------------------------------------------------------
  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_BASE = 3'd1;
  localparam [2:0] PH_STATE = 3'd2;
  localparam [2:0] PH_RCP = 3'd3;
  localparam [2:0] PH_MAIN = 3'd4;
  localparam [2:0] PH_END = 3'd5;
  localparam [2:0] PH_CPL = 3'd6;
  reg [2:0] ph_reg;
  reg [2:0] ph_next;
  reg pois_reg;
  reg [WADDR_W-1:0] pois_word_reg;
  wire r_end;
  wire sissue_done;
  wire st_idle;
  wire st_pois;
  wire [WADDR_W-1:0] st_pois_word;
  // A command is running (read by the bound checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire running;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rcp_done;
  wire flag_go;
  wire [NR*32-1:0] st_l_f;
  wire ext_valid;
  wire ext_ready;
  wire [31:0] ext_x;
  wire rs_valid;
  wire [31:0] rs_y;

  nh_vec_att_rows #(
      .NR     (NR),
      .RW     (RW),
      .WADDR_W(WADDR_W)
  ) u_rows (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .eng_start     (eng_start),
      .rows          (rows_reg),
      .mask          (mask_reg),
      .many          (many_reg),
      .a_word        (a_word_reg),
      .a_str         (a_str_reg),
      .b_word        (b_word_reg),
      .b_str         (b_str_reg),
      .c_word        (c_word_reg),
      .c_str         (c_str_reg),
      .p_word        (p_word_reg),
      .l_thr         (scale_reg),
      .ph_base       (ph_reg == PH_BASE),
      .ph_state      (ph_reg == PH_STATE),
      .ph_rcp        (ph_reg == PH_RCP),
      .base_end      (r_end),
      .abase         (abase),
      .bbase         (bbase),
      .cbase         (cbase),
      .tp            (tp),
      .tp_first      (tp_first),
      .tp_last       (tp_last),
      .tp_any        (tp_any),
      .st_offer      (st_offer),
      .st_addr       (st_addr),
      .st_take       (st_take),
      .st_grant      (st_grant),
      .rsp0_rdata    (rsp0_rdata),
      .rsp0_poison   (rsp0_poison),
      .st_rsp        (st_rsp),
      .st_issued     (sissue_done),
      .st_idle       (st_idle),
      .st_pois       (st_pois),
      .st_pois_word  (st_pois_word),
      .st_m          (row_m),
      .st_l          (st_l_f),
      .st_r          (row_r),
      .ext_valid     (ext_valid),
      .ext_ready     (ext_ready),
      .ext_x         (ext_x),
      .rs_valid      (rs_valid),
      .rs_y          (rs_y),
      .rcp_done      (rcp_done),
      .flag_go       (flag_go),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag)
  );


  // -------------------------------------------------------------------------
  // Row scalars (nh_vec_att_scl): the row path, ATT_P1's update of l
  // -------------------------------------------------------------------------
  wire scl_busy;
  wire [RW-1:0] lq_row;
  wire [31:0] lq_l = init_reg ? 32'd0 : st_l_f[lq_row*32+:32];

  nh_vec_att_scl #(
      .RW (RW),
      .CAP(CAP)
  ) u_scl (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .k_p1         (op_p1),
      .rec_valid    (rec_valid),
      .rec_row      (rec_row),
      .rec_cfirst   (rec_cfirst),
      .rec_clast    (rec_clast),
      .rec_m        (rec_m),
      .rec_mp       (rec_mp),
      .cs_valid     (cs_valid),
      .cs_value     (cs_value),
      .lq_row       (lq_row),
      .lq_l         (lq_l),
      .st_valid     (st_push),
      .st_row       (st_row),
      .st_m         (st_m),
      .st_l         (st_l),
      .chunk_done   (chunk_done),
      .ext_valid    (ext_valid),
      .ext_ready    (ext_ready),
      .ext_fn       (`NH_FNU_RECIP),
      .ext_x        (ext_x),
      .rs_valid     (rs_valid),
      .rs_y         (rs_y),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_fn       (row_fn),
      .row_x        (row_x),
      .row_out_valid(row_out_valid),
      .row_out_y    (row_out_y),
      .busy         (scl_busy),
      .xm_en        (xm_en),
      .xm_a         (xm_a),
      .xm_b         (xm_b),
      .xa_en        (xa_en),
      .xa_a         (xa_a),
      .xa_b         (xa_b),
      .x_p          (x_p),
      .x_s          (x_s)
  );

  // -------------------------------------------------------------------------
  // Phase control
  // -------------------------------------------------------------------------
  assign all_done = walks_idle && !scl_busy && !it_valid && iocc_zero && !imp_busy && st_idle &&
      !l_busy;
  assign flag_go = (ph_reg == PH_STATE) && op_flag && sissue_done && st_idle && !pois_reg;
  assign ph_main = ph_reg == PH_MAIN;
  assign ph_end = ph_reg == PH_END;
  assign running = ph_reg != PH_IDLE;

  always @* begin
    ph_next = ph_reg;
    cpl_push = 1'b0;
    case (ph_reg)
      PH_IDLE: if (eng_start && k_att) ph_next = PH_BASE;
      PH_BASE: if (r_end) ph_next = ((op_p1 && init_reg) || strm_reg) ? PH_MAIN : PH_STATE;
      PH_STATE: begin
        if (pois_reg) begin
          ph_next = PH_END;
        end else if (sissue_done && st_idle) begin
          ph_next = op_flag ? PH_END : (op_p1 ? PH_MAIN : PH_RCP);
        end
      end
      PH_RCP: if (rcp_done && !scl_busy) ph_next = PH_MAIN;
      PH_MAIN: if (pois_reg || (g_done && all_done)) ph_next = PH_END;
      PH_END: begin
        // The completion follows every item still looping on the lanes
        if (all_done && !z_due && !fn_busy) begin
          cpl_push = 1'b1;
          ph_next = PH_CPL;
        end
      end
      PH_CPL: if (it_valid && it_take) ph_next = PH_IDLE;
      default: ph_next = PH_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      ph_reg <= PH_IDLE;
    end else begin
      ph_reg <= ph_next;
    end
  end

  // -------------------------------------------------------------------------
  // Poison: the first poisoned word stops the command
  // -------------------------------------------------------------------------
  wire pois_hit = adm_pois || st_pois;
  wire [WADDR_W-1:0] pois_hit_word = st_pois ? st_pois_word : adm_pois_word;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      pois_reg <= 1'b0;
    end else if ((pois_hit || kl_pois) && (ph_reg != PH_IDLE)) begin
      pois_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if ((pois_hit || kl_pois) && !pois_reg) begin
      pois_word_reg <= kl_pois && !pois_hit ? b_pois_word : pois_hit_word;
    end
  end

  assign pois = pois_reg;
  assign pois_info = {{(`NH_FLT_INFO_W - WADDR_W - 3) {1'b0}}, pois_word_reg, 3'b000};

  // Function table working set: EXP2 (ATT_P1), EXP2 and RECIP (ATT_P2,
  // ATT_IMP); ATT_FLAG needs none
  // ATT_IMP with STREAM needs none (no exp or recip)
  assign ws_req = eng_start && k_att && !op_flag && !strm_reg;
  assign ws_regions = op_p1 ? 4'b0001 : 4'b0011;

  assign eng_active = (ph_reg != PH_IDLE) || !s_idle_all || scl_busy || !st_idle || imp_busy ||
      l_busy;

endmodule
