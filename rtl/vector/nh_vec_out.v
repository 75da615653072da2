// nh_vec_out: output stage of the vector unit.
// Function: head sums of IMP_HEAD tiles (nh_vec_imph, |v| of register 8),
// the corner-turn buffer of transposed tiles (nh_vec_ctbuf) and the output
// slots with the VEC scratchpad client (nh_vec_store); the item in register
// 10 writes its slot (a transposed tile vector with its row group's last).
// Handshakes: vec_req_valid/vec_req_ready per lane; slot_free returns a
// credit to nh_vec_issue; imp_head_valid/imp_head_ready.
// Latency: as nh_vec_store; array_cpl_valid two cycles after the grant of a
// command's last write.
// Abort: no write is presented from the cycle abort_req rises; the slots and
// the head sums clear.
`include "nh_defs.vh"

module nh_vec_out #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS = 16,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer L = VEC_SP_LANES,
    parameter integer HI_W = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    // Metadata word width (checked at elaboration; not to be overridden)
    parameter integer META_W =
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1),
                       ARRAY_COLS, HI_W),
    parameter integer STAGES = 10
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    // abort_req itself (unregistered): masks the store's grants as it rises
    input wire abort_now,
    input wire rst,
    // Head importance stream (IMP_HEAD tiles) to the importance tables
    input wire imp_head_ready,
    output wire imp_head_valid,
    output wire [HI_W-1:0] imp_head_index,
    output wire [31:0] imp_head_data,
    // VECTOR commands, stream engine and function table (nh_vec_seq)
    input wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_valid,
    input wire [VEC_LANES*WADDR_W-1:0] t_koff,
    input wire [WADDR_W-1:0] tbl_addr,
    input wire tbl_valid,
    output wire tbl_take,
    output wire tbl_grant,
    output wire veng_done,
    output wire [`NH_ST_W-1:0] veng_status,
    output wire [L-1:0] ord_take,
    output wire [L-1:0] ord_grant,
    // Scratchpad VEC client
    input wire [L-1:0] vec_req_ready,
    output wire [L-1:0] vec_req_valid,
    output wire [L-1:0] vec_req_write,
    output wire [L*WADDR_W-1:0] vec_req_addr,
    output wire [L*`NH_SPAD_WORD_W-1:0] vec_req_wdata,
    output wire [L*`NH_SPAD_MASK_W-1:0] vec_req_wmask,
    // Tile information and parameter reads (nh_vec_param)
    input wire [L*WADDR_W-1:0] prd_addr,
    input wire [L-1:0] prd_valid,
    input wire tile_imp_head,
    output wire [L-1:0] prd_take,
    output wire [L-1:0] prd_grant,
    // Pipeline sources, credits and tile walk (nh_vec_issue)
    input wire [L*WADDR_W-1:0] ard_addr,
    input wire [L-1:0] ard_valid,
    input wire dr_accept,
    input wire last_vec,
    input wire tile_first,
    input wire vfirst_reg,
    output wire slot_free,
    output wire ih_free,
    output wire [L-1:0] ard_take,
    output wire [L-1:0] ard_grant,
    // Lane pipeline and function evaluation (nh_vec_pipe)
    input wire [STAGES:1] katok_reg,
    input wire [STAGES:1] kvec_reg,
    input wire [VEC_LANES*32-1:0] lane_fp,
    input wire [VEC_LANES*32-1:0] lane_result,
    input wire [META_W-1:0] m5,
    input wire [1:0] m5_fmt,
    input wire [META_W-1:0] m8,
    input wire [META_W-1:0] m9,
    // Busy and ordering state (nh_vec_core)
    output wire ih_idle,
    output wire st_busy,
    output wire st_progress,
    // ARRAY engine completion and status (drain post-processing part)
    output wire array_cpl_valid,
    output wire [`NH_ST_W-1:0] array_cpl_status
);

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || COLS_W != ($clog2(
            ARRAY_COLS + 1
        )) || L != (VEC_SP_LANES) || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1) || STAGES != (10)) begin : g_param_check
      $fatal(1, "nh_vec_out: derived parameters overridden");
    end
  endgenerate

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer SLOTS = 16;
  localparam integer TC_W = $clog2(VEC_LANES + 1);
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vec_out: META_W does not match the metadata fields");
    end
  endgenerate
  wire [`NH_ST_W-1:0] m5_status = m5[M_STATUS+:`NH_ST_W];
  wire m5_cpl = m5[M_CPL];
  wire [RPV*COLS_W-1:0] m5_cols = m5[M_COLS+:RPV*COLS_W];
  wire m5_vec = m5[M_VEC];
  wire m5_trans = m5[M_TRANS];
  wire [2:0] m5_boff = m5[M_BOFF+:3];
  wire [TC_W-1:0] m5_tcnt = m5[M_TCNT+:TC_W];
  wire [RPV-1:0] m5_row_en = m5[M_ROW_EN+:RPV];
  wire [RPV*WADDR_W-1:0] m5_row_word = m5[M_ROW_WORD+:RPV*WADDR_W];
  wire m5_c_half = m5[M_C_HALF];
  reg [1:0] m5_sz;

  always @* begin
    case (m5_fmt)
      `NH_OUT_INT8: m5_sz = 2'd0;
      `NH_OUT_BF16: m5_sz = 2'd1;
      default: m5_sz = 2'd2;
    endcase
  end

  // -------------------------------------------------------------------------
  // Head sums of IMP_HEAD tiles (nh_vec_imph): |v| of register 8; a tile on
  // the integer path has no v and adds +0
  // -------------------------------------------------------------------------
  wire ih_flush_free;
  wire ih_gate_take = dr_accept && tile_imp_head && (tile_first || last_vec);
  assign ih_free = ih_flush_free && !ih_gate_take;

  nh_vec_imph #(
      .ARRAY_COLS(ARRAY_COLS),
      .VEC_LANES (VEC_LANES),
      .HI_W      (HI_W)
  ) u_imph (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .in_valid      (kvec_reg[8] && m8[M_IH]),
      .in_v          (lane_fp),
      .in_rows       (m8[M_IHR+:RPV] & {RPV{m8[M_FP]}}),
      .in_start      (m8[M_IHS]),
      .in_flush      (m8[M_IHF]),
      .in_end        (m8[M_IHE]),
      .in_kept       (m8[M_IHK+:ARRAY_COLS]),
      .in_col0       (m8[M_IHC+:HI_W]),
      .in_one        (m8[M_IHO]),
      .gate_take     (ih_gate_take),
      .in_gated      (m8[M_IHG]),
      .flush_free    (ih_flush_free),
      .idle          (ih_idle),
      .imp_head_valid(imp_head_valid),
      .imp_head_ready(imp_head_ready),
      .imp_head_index(imp_head_index),
      .imp_head_data (imp_head_data)
  );

  // -------------------------------------------------------------------------
  // Stage 6: results into the output slots
  // -------------------------------------------------------------------------
  // A transposed tile vector goes into the corner-turn buffer; the store
  // takes its group's column words with the group's last vector.
  wire m5_ct = m5[M_CT] && kvec_reg[STAGES];
  wire m5_cte = m5[M_CTE];
  wire wr_valid = (kvec_reg[STAGES] && (!m5_ct || m5_cte)) || katok_reg[STAGES];
  wire [VEC_LANES*`NH_SPAD_WORD_W-1:0] ct_words;
  wire [VEC_LANES*WADDR_W-1:0] ct_addr;

  nh_vec_ctbuf #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .VEC_SP_LANES(VEC_SP_LANES),
      .WADDR_W     (WADDR_W)
  ) u_ctbuf (
      .clk      (clk),
      .ld_valid (kvec_reg[9] && m9[M_CT] && m9[M_CTF]),
      .ld_gbase (m9[M_ROW_WORD+:WADDR_W]),
      .ld_stride(m9[M_CST+:WADDR_W]),
      .in_valid (m5_ct),
      .in_vec   (m5_vec),
      .in_sz    (m5_sz),
      .in_k     (m5[M_CTK+:3]),
      .in_result(lane_result),
      .out_words(ct_words),
      .out_addr (ct_addr)
  );
  wire [1:0] wr_sz = kvec_reg[STAGES] ? m5_sz : 2'd0;

  nh_vec_store #(
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .SPAD_KB     (SPAD_KB),
      .VEC_SP_LANES(VEC_SP_LANES),
      .SLOTS       (SLOTS)
  ) u_store (
      .clk             (clk),
      .rst             (rst),
      .abort_req       (abort_req),
      .abort_now       (abort_now),
      .wr_valid        (wr_valid && !abort_req),
      .wr_sz           (wr_sz),
      .wr_c_half       (m5_c_half),
      .wr_result       (lane_result),
      .wr_row_word     (m5_row_word),
      .wr_row_en       (m5_row_en),
      .wr_cols         (m5_cols),
      .wr_cpl          (m5_cpl),
      .wr_vec          (m5_vec),
      .wr_trans        (m5_trans && !m5[M_CT] && kvec_reg[STAGES]),
      .wr_boff         (m5_boff),
      .wr_tcnt         (m5_tcnt),
      .t_koff          (t_koff),
      .wr_status       (m5_status),
      .wr_ct           (m5_ct),
      .wr_ct_words     (ct_words),
      .wr_ct_addr      (ct_addr),
      .wr_ct_vrows     (m5[M_CTV+:4]),
      .wr_cmask        (m5[M_CMASK+:ARRAY_COLS]),
      .wr_cplw         (m5[M_IH]),
      .head_idle       (ih_idle),
      .slot_free       (slot_free),
      .array_cpl_valid (array_cpl_valid),
      .array_cpl_status(array_cpl_status),
      .vec_cpl_valid   (veng_done),
      .vec_cpl_status  (veng_status),
      .prd_valid       (prd_valid),
      .prd_addr        (prd_addr),
      .prd_take        (prd_take),
      .prd_grant       (prd_grant),
      .ard_valid       (ard_valid),
      .ard_addr        (ard_addr),
      .ard_take        (ard_take),
      .ard_grant       (ard_grant),
      .tbl_valid       (tbl_valid),
      .tbl_addr        (tbl_addr),
      .tbl_take        (tbl_take),
      .tbl_grant       (tbl_grant),
      .ord_valid       (ord_valid),
      .ord_addr        (ord_addr),
      .ord_take        (ord_take),
      .ord_grant       (ord_grant),
      .ord_lead        (vfirst_reg),
      .vec_req_valid   (vec_req_valid),
      .vec_req_ready   (vec_req_ready),
      .vec_req_write   (vec_req_write),
      .vec_req_addr    (vec_req_addr),
      .vec_req_wdata   (vec_req_wdata),
      .vec_req_wmask   (vec_req_wmask),
      .st_busy         (st_busy),
      .st_progress     (st_progress)
  );


endmodule
