// nh_opseq_intake: command intake of the operand sequencer.
// Function: the descriptor checks, command state, registered fields and
// stride products (nh_opseq_cmd), the keep-list header read during setup
// (nh_opseq_klhdr) and the sharing of OPA lane 0 between that read and the
// A side: the header read owns lane 0 while it requests it (the A side has
// no read in setup), and its response is kept from the A side.
// Latency: that of nh_opseq_cmd (tile_go at most 17 cycles after
// acceptance) and nh_opseq_klhdr; the lane sharing is combinational.
// Handshakes: cmd_valid/cmd_ready; the OPA lanes' request valid/ready.
// Abort (flush): both return to idle; the fields are not cleared.
`include "nh_defs.vh"

module nh_opseq_intake #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer OPA_LANES  = 4,
    parameter integer OPB_LANES  = 3,
    parameter integer WA_W       = 16,
    parameter integer BA_W       = WA_W + 3,
    parameter integer CHK_W      = 12
) (
    // Clock, reset and abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      flush,
    // ARRAY engine issue port
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire     [`NH_DESC_W-1:0] cmd_desc,
    output wire                      busy,
    // Keep-list slots: slot s is at scratchpad byte address kl_base + (s << kl_shift)
    input  wire           [BA_W-1:0] kl_base,
    input  wire                [4:0] kl_shift,
    // OPA lanes toward the scratchpad (lane 0 shared with the header read)
    output wire      [OPA_LANES-1:0] opa_req_valid,
    input  wire      [OPA_LANES-1:0] opa_req_ready,
    output wire [OPA_LANES*WA_W-1:0] opa_req_addr,
    input  wire      [OPA_LANES-1:0] opa_rsp_valid,
    input  wire               [31:0] opa_rsp_rdata0,
    input  wire                      opa_rsp_poison0,
    // OPA lanes of the A side (the datapath)
    input  wire      [OPA_LANES-1:0] op_a_req_valid,
    output wire      [OPA_LANES-1:0] op_a_req_ready,
    input  wire [OPA_LANES*WA_W-1:0] op_a_req_addr,
    output wire      [OPA_LANES-1:0] op_a_rsp_valid,
    // Command state: acceptance, checks, run and descriptor-error handshakes
    output wire                      accept,
    output wire                      cmd_err,
    output wire          [CHK_W-1:0] chk,
    output wire                      late_derr,
    input  wire                      zb_fail,
    input  wire                      rd_outstanding,
    output wire                      run_derr,
    output wire                      drop,
    input  wire                      run_done,
    input  wire                      derr_taken,
    output wire                      tile_go,
    output wire                      in_run,
    output wire                      in_derr,
    // Registered command fields and stride products (held from acceptance)
    output wire                      conv,
    output wire                      dw,
    output wire                      bf16,
    output wire                      f8,
    output wire                      f8_e5,
    output wire                      i4,
    output wire                      a_signed,
    output wire                      b_signed,
    output wire                      a_kmajor,
    output wire                      b_kmajor,
    output wire                      pace,
    output wire                      pace_lead,
    output wire                      grouped,
    output wire                [1:0] a_plane,
    output wire                      c_trans,
    output wire               [15:0] group_k,
    output wire                      a_gkmajor,
    output wire           [BA_W-1:0] a_gstride,
    output wire                      b_gstride,
    output wire               [15:0] group_skip,
    output wire                      acc_en,
    output wire           [BA_W-1:0] acc_base,
    output wire           [BA_W-1:0] acc_stride,
    output wire                [1:0] out_shift,
    output wire                [7:0] a_zp,
    output wire           [BA_W-1:0] a_base,
    output wire           [BA_W-1:0] b_base,
    output wire           [BA_W-1:0] c_base,
    output wire           [BA_W-1:0] p_base,
    output wire           [BA_W-1:0] a_stride,
    output wire           [BA_W-1:0] b_stride,
    output wire           [BA_W-1:0] c_stride,
    output wire           [BA_W-1:0] img_stride,
    output wire           [BA_W-1:0] c_pitch,
    output wire               [15:0] dim_m,
    output wire               [15:0] dim_n,
    output wire               [15:0] dim_k,
    output wire               [15:0] dim_batch,
    output wire               [15:0] dim_oh,
    output wire               [15:0] dim_ow,
    output wire                [3:0] dim_kh,
    output wire                [3:0] dim_kw,
    output wire           [BA_W-1:0] sh_as,
    output wire           [BA_W-1:0] sw_cp,
    output wire           [BA_W-1:0] dh_as,
    output wire           [BA_W-1:0] dw_cp,
    output wire           [BA_W-1:0] cp_bs,
    // Keep-list header: fields, row count check, poison, read in flight
    output wire                      kl_tokens,
    output wire               [15:0] kl_count,
    output wire                      kl_hm_n,
    output wire               [15:0] kl_hmask,
    output wire               [15:0] kl_nmask,
    output wire               [15:0] kl_head_n,
    output wire                      kl_hm_k,
    output wire               [16:0] kl_head_kw,
    output wire               [15:0] kl_kmask,
    output wire                      kl_k_tail,
    output wire                      kl_hm_g,
    output wire                      kl_zero,
    output wire                      kl_poison_valid,
    output wire           [BA_W-1:0] kl_poison_addr,
    output wire                      kl_inflight
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  // OPA lane 0 (the keep-list header read)
  localparam [OPA_LANES-1:0] OPA_LANE0 = 1;

  generate
    if (ROWS < 4 || COLS < 4 || OPA_LANES < 1 || OPB_LANES < 2 ||
        BA_W != WA_W + 3) begin : g_check_params
      $fatal(1, "nh_opseq_intake: illegal array size, lanes or address widths");
    end
  endgenerate

  wire            kl_done;
  wire            kl_err;
  wire            kl_rd_valid;
  wire [WA_W-1:0] kl_rd_addr;
  wire            kl_rsp_mine;

  nh_opseq_cmd #(
      .BA_W       (BA_W),
      .CHK_W      (CHK_W),
      .A_ROW_SLOTS(ROWS / OPA_LANES),
      .B_ROW_SLOTS(COLS / (OPB_LANES - 1)),
      .ARRAY_COLS (COLS)
  ) u_cmd (
      .clk       (clk),
      .rst       (rst),
      .flush     (flush),
      .cmd_valid (cmd_valid),
      .cmd_ready (cmd_ready),
      .cmd_desc  (cmd_desc),
      .accept    (accept),
      .cmd_err   (cmd_err),
      .chk       (chk),
      .busy      (busy),
      .kl_done   (kl_done),
      .kl_err    (kl_err),
      .late_derr (late_derr),
      .zb_fail   (zb_fail),
      .rd_outstanding(rd_outstanding),
      .run_derr  (run_derr),
      .drop      (drop),
      .run_done  (run_done),
      .derr_taken(derr_taken),
      .tile_go   (tile_go),
      .in_run    (in_run),
      .in_derr   (in_derr),
      .conv      (conv),
      .dw        (dw),
      .bf16      (bf16),
      .f8        (f8),
      .f8_e5     (f8_e5),
      .i4        (i4),
      .a_signed  (a_signed),
      .b_signed  (b_signed),
      .a_kmajor  (a_kmajor),
      .b_kmajor  (b_kmajor),
      .pace      (pace),
      .pace_lead (pace_lead),
      .grouped   (grouped),
      .a_plane   (a_plane),
      .c_trans   (c_trans),
      .group_k   (group_k),
      .a_gkmajor (a_gkmajor),
      .a_gstride (a_gstride),
      .b_gstride (b_gstride),
      .group_skip(group_skip),
      .acc_en    (acc_en),
      .acc_base  (acc_base),
      .acc_stride(acc_stride),
      .out_shift (out_shift),
      .a_zp      (a_zp),
      .a_base    (a_base),
      .b_base    (b_base),
      .c_base    (c_base),
      .p_base    (p_base),
      .a_stride  (a_stride),
      .b_stride  (b_stride),
      .c_stride  (c_stride),
      .img_stride(img_stride),
      .c_pitch   (c_pitch),
      .dim_m     (dim_m),
      .dim_n     (dim_n),
      .dim_k     (dim_k),
      .dim_batch (dim_batch),
      .dim_oh    (dim_oh),
      .dim_ow    (dim_ow),
      .dim_kh    (dim_kh),
      .dim_kw    (dim_kw),
      .sh_as     (sh_as),
      .sw_cp     (sw_cp),
      .dh_as     (dh_as),
      .dw_cp     (dw_cp),
      .cp_bs     (cp_bs)
  );

  nh_opseq_klhdr #(
      .BA_W(BA_W)
  ) u_klhdr (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .accept      (accept),
      .cmd_err     (cmd_err),
      .d_w1        (cmd_desc[`NH_DW(1)]),
      .conv        (conv),
      .dim_m       (dim_m),
      .dim_batch   (dim_batch),
      .dim_oh      (dim_oh),
      .dim_ow      (dim_ow),
      .dim_n       (dim_n),
      .d_hm_n      (cmd_desc[`NH_AR_FLAGS_WORD*32+`NH_AR_HM_N]),
      .d_head_n    (cmd_desc[`NH_AR_OUT_WORD*32+:16]),
      .d_hm_k      (cmd_desc[`NH_AR_FLAGS_WORD*32+`NH_AR_HM_K]),
      .d_grouped   ((cmd_desc[`NH_HDR_OPCODE] == `NH_OP_MATMUL) &
                    cmd_desc[`NH_AR_KERN_WORD*32]),
      .d_head_k    (cmd_desc[`NH_AR_OUT_WORD*32+16+:16]),
      .bf16        (bf16),
      .dim_k       (dim_k),
      .kl_base     (kl_base),
      .kl_shift    (kl_shift),
      .rd_valid    (kl_rd_valid),
      .rd_ready    (opa_req_ready[0]),
      .rd_addr     (kl_rd_addr),
      .rsp_valid   (opa_rsp_valid[0]),
      .rsp_data    (opa_rsp_rdata0),
      .rsp_poison  (opa_rsp_poison0),
      .rsp_mine    (kl_rsp_mine),
      .inflight    (kl_inflight),
      .done        (kl_done),
      .tokens      (kl_tokens),
      .count       (kl_count),
      .hm_n        (kl_hm_n),
      .hmask       (kl_hmask),
      .nmask       (kl_nmask),
      .head_n      (kl_head_n),
      .hm_k        (kl_hm_k),
      .head_kw     (kl_head_kw),
      .kmask       (kl_kmask),
      .k_tail      (kl_k_tail),
      .hm_g        (kl_hm_g),
      .zero_rows   (kl_zero),
      .count_err   (kl_err),
      .poison_valid(kl_poison_valid),
      .poison_addr (kl_poison_addr)
  );

  // -------------------------------------------------------------------------
  // OPA lane 0 carries the keep-list header read in setup, when the A side
  // has no read; its response is not the A side's.
  // -------------------------------------------------------------------------
  assign opa_req_valid  = op_a_req_valid | (OPA_LANE0 & {OPA_LANES{kl_rd_valid}});
  assign op_a_req_ready = opa_req_ready & ~(OPA_LANE0 & {OPA_LANES{kl_rd_valid}});
  assign op_a_rsp_valid = opa_rsp_valid & ~(OPA_LANE0 & {OPA_LANES{kl_rsp_mine}});

  // Lane 0 address: the header read while it is requested.
  genvar ga;
  generate
    for (ga = 0; ga < OPA_LANES; ga = ga + 1) begin : g_opa_addr
      if (ga == 0) begin : g_lane0
        assign opa_req_addr[WA_W-1:0] = kl_rd_valid ? kl_rd_addr : op_a_req_addr[WA_W-1:0];
      end else begin : g_lane
        assign opa_req_addr[ga*WA_W+:WA_W] = op_a_req_addr[ga*WA_W+:WA_W];
      end
    end
  endgenerate

endmodule
