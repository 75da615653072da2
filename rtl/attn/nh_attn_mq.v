// nh_attn_mq: the MANY (prefill) schedulers of the attention sequencer,
// which never run at once: the resident form (nh_attn_many with its P
// register and builder nh_attn_many_desc) and, with KV_STREAM, the
// streamed form (nh_attn_kvs with nh_attn_kvs_desc). The running one's
// completion-FIFO pushes, P register stage (valid, descriptor, engine),
// pick, run and end go out; the other's are idle. Latency: that of the
// running scheduler (pick to P register one cycle). Handshakes: those of
// the two schedulers (picks only while the P register and the offer are
// empty, pushes only with room). Abort and command start clear both.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_mq #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer RCL        = 5,
    parameter integer MAX_HEADS  = 16,
    parameter integer MAX_TOKENS = 4096,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W       = 20
) (
    // Clock, reset, abort
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       abort_req,
    // MANY command start (KV_STREAM: the streamed form) and fields
    // (stable while running)
    input  wire                       start,
    input  wire                       kvs,
    input  wire [                7:0] job,
    input  wire [                3:0] kl_slot,
    input  wire                       kl_tok,
    input  wire                       pruned,
    input  wire                       causal,
    input  wire                       nibble,
    input  wire                       imp_en,
    input  wire [                1:0] out_fmt,
    input  wire                       out_signed,
    input  wire [                1:0] k_chan,
    input  wire [                1:0] v_chan,
    input  wire [                7:0] heads,
    input  wire [                7:0] dim,
    input  wire [                2:0] dim_log,
    input  wire [               15:0] tokens,
    input  wire [               15:0] kept,
    input  wire [               15:0] kept_heads,
    input  wire [               15:0] nq,
    input  wire [               15:0] q_pos0,
    input  wire [               15:0] k_tstride,
    input  wire [               15:0] v_tstride,
    input  wire [ `NH_AXI_ADDR_W-1:0] k_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] klo_addr,
    input  wire [               31:0] q_addr,
    input  wire [               31:0] o_addr,
    input  wire [               31:0] o_stride,
    input  wire [               31:0] scale,
    input  wire [               31:0] l_thr,
    input  wire [                7:0] k_zp,
    input  wire [                7:0] v_zp,
    input  wire [                7:0] out_zp,
    input  wire [               31:0] slot_addr,
    // Work area: region bases in the page's order (MANY or streamed), the
    // second slots and the PV records of MANY, row sizes
    input  wire [               31:0] base0,
    input  wire [               31:0] base1,
    input  wire [               31:0] base2,
    input  wire [               31:0] base3,
    input  wire [               31:0] base4,
    input  wire [               31:0] base5,
    input  wire [               31:0] base6,
    input  wire [               31:0] base7,
    input  wire [               31:0] base8,
    input  wire [               31:0] sb1,
    input  wire [               31:0] st1,
    input  wire [               31:0] pb1,
    input  wire [               31:0] recv_many,
    input  wire [               31:0] recd,
    input  wire [               15:0] e_bytes,
    input  wire [               15:0] ek_bytes,
    input  wire [               15:0] ks_bytes,
    input  wire [               31:0] tp,
    // K and V chunk streams of the resident form (nh_attn_fetch)
    input  wire [               15:0] k_i,
    input  wire [               15:0] v_i,
    input  wire [ `NH_AXI_ADDR_W-1:0] k_mem,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_mem,
    output wire                       take_k,
    output wire                       take_v,
    // Owned engines' ready
    input  wire [   `NH_AT_OWN_W-1:0] att_cmd_ready,
    // Flags of ATT_FLAG from the vector unit
    input  wire                       att_flag_valid,
    input  wire [      MAX_HEADS-1:0] att_flag,
    // Completion tracking (nh_attn_cpl)
    output wire [                3:0] push,
    output wire [ `NH_AT_TYPE_W+4:0] push_data,
    input  wire [                3:0] room,
    input  wire                       outstanding,
    input  wire                       any_err,
    input  wire [               15:0] k_c,
    input  wire [               15:0] kl_c,
    input  wire [               15:0] v_c,
    input  wire [               15:0] k2_c,
    input  wire [               15:0] v2_c,
    input  wire [               15:0] a_c,
    input  wire [               15:0] la_c,
    input  wire [               15:0] pv_c,
    input  wire [               15:0] pvl_c,
    input  wire [               15:0] p1_c,
    input  wire [               15:0] r1_c,
    input  wire [               15:0] p2h_c,
    input  wire [               15:0] flag_c,
    input  wire [               15:0] p2u_c,
    input  wire [               15:0] imp_c,
    input  wire [               15:0] ts_c,
    // Shared offer register busy; P register stage of the running form
    input  wire                       offer_valid,
    output wire                       p_valid,
    output wire [     `NH_DESC_W-1:0] desc,
    output wire [                2:0] eng,
    // Pick, error state of the command, run and end
    output wire                       pick,
    input  wire                       err,
    output wire                       running,
    output wire                       finish
);

  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;

  // ---------------------------------------------------------------------
  // Resident form: nh_attn_many and its P register and descriptor builder
  // ---------------------------------------------------------------------
  wire res_start = start & ~kvs;
  wire res_finish;
  wire res_pick;
  wire res_p_valid;
  wire res_run;
  wire [3:0] res_push;
  wire [FW-1:0] res_push_data;
  wire [TW-1:0] pick_type;
  wire [15:0] pick_first;
  wire pick_alt;
  wire [15:0] pick_n;
  wire [`NH_AXI_ADDR_W-1:0] pick_mem;
  wire [31:0] pick_spad;
  wire pick_slot;
  wire [5:0] pick_rows;
  wire [5:0] pick_r0;
  wire [31:0] pick_soff;
  wire [31:0] pick_poff;
  wire [16:0] pick_qp;
  wire [3:0] pick_head;
  wire [31:0] pick_head_d;
  wire [31:0] pick_qrow;
  wire [31:0] pick_orow;
  wire [31:0] pick_rmask;
  wire pick_many;
  wire [15:0] pick_aux;
  wire [`NH_DESC_W-1:0] res_desc;
  wire [2:0] res_eng;

  nh_attn_many #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL),
      .MAX_HEADS (MAX_HEADS),
      .SA_W      (SA_W)
  ) u_many (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .start         (res_start),
      .kl_tok        (kl_tok),
      .causal        (causal),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .dim_log       (dim_log),
      .kept          (kept),
      .kept_heads    (kept_heads),
      .nq            (nq),
      .q_pos0        (q_pos0),
      .k_tstride     (k_tstride),
      .klo_addr      (klo_addr),
      .q_addr        (q_addr),
      .o_addr        (o_addr),
      .o_stride      (o_stride),
      .kreg          (base0),
      .vreg          (base1),
      .lpb           (base7),
      .e_bytes       (e_bytes),
      .ks_bytes      (ks_bytes),
      .tp            (tp),
      .k_i           (k_i),
      .v_i           (v_i),
      .k_mem         (k_mem),
      .v_mem         (v_mem),
      .take_k        (take_k),
      .take_v        (take_v),
      .att_cmd_ready (att_cmd_ready),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .push          (res_push),
      .push_data     (res_push_data),
      .room          (room),
      .outstanding   (outstanding),
      .any_err       (any_err),
      .k_c           (k_c),
      .kl_c          (kl_c),
      .v_c           (v_c),
      .k2_c          (k2_c),
      .v2_c          (v2_c),
      .qk_c          (a_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvr_c         (pvl_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2r_c         (p2h_c),
      .flag_c        (flag_c),
      .p2_c          (p2u_c),
      .imp_c         (imp_c),
      .ts_c          (ts_c),
      .p_valid       (res_p_valid),
      .offer_valid   (offer_valid),
      .pick          (res_pick),
      .pick_type     (pick_type),
      .pick_first    (pick_first),
      .pick_alt      (pick_alt),
      .pick_n        (pick_n),
      .pick_mem      (pick_mem),
      .pick_spad     (pick_spad),
      .pick_slot     (pick_slot),
      .pick_rows     (pick_rows),
      .pick_r0       (pick_r0),
      .pick_soff     (pick_soff),
      .pick_poff     (pick_poff),
      .pick_qp       (pick_qp),
      .pick_head     (pick_head),
      .pick_head_d   (pick_head_d),
      .pick_qrow     (pick_qrow),
      .pick_orow     (pick_orow),
      .pick_rmask    (pick_rmask),
      .pick_many     (pick_many),
      .pick_aux      (pick_aux),
      .err           (err),
      .running       (res_run),
      .finish        (res_finish)
  );

  nh_attn_many_desc u_many_desc (
      .clk        (clk),
      .rst        (rst),
      .clear      (abort_req | start),
      .pick       (res_pick),
      .pick_type  (pick_type),
      .pick_first (pick_first),
      .pick_alt   (pick_alt),
      .pick_n     (pick_n),
      .pick_mem   (pick_mem),
      .pick_spad  (pick_spad),
      .pick_slot  (pick_slot),
      .pick_rows  (pick_rows),
      .pick_r0    (pick_r0),
      .pick_soff  (pick_soff),
      .pick_poff  (pick_poff),
      .pick_qp    (pick_qp),
      .pick_head  (pick_head),
      .pick_head_d(pick_head_d),
      .pick_qrow  (pick_qrow),
      .pick_orow  (pick_orow),
      .pick_rmask (pick_rmask),
      .pick_many  (pick_many),
      .pick_aux   (pick_aux),
      .job        (job),
      .kl_slot    (kl_slot),
      .kl_tok     (kl_tok),
      .pruned     (pruned),
      .causal     (causal),
      .nibble     (nibble),
      .imp_en     (imp_en),
      .out_fmt    (out_fmt),
      .out_signed (out_signed),
      .k_chan     (k_chan),
      .v_chan     (v_chan),
      .heads      (heads),
      .dim        (dim),
      .tokens     (tokens),
      .kept       (kept),
      .k_tstride  (k_tstride),
      .v_tstride  (v_tstride),
      .o_stride   (o_stride),
      .scale      (scale),
      .l_thr      (l_thr),
      .k_zp       (k_zp),
      .v_zp       (v_zp),
      .out_zp     (out_zp),
      .slot_addr  (slot_addr),
      .kreg       (base0),
      .vreg       (base1),
      .sb0        (base2),
      .sb1        (sb1),
      .st0        (base3),
      .st1        (st1),
      .pb0        (base4),
      .pb1        (pb1),
      .recq       (base5),
      .recv       (recv_many),
      .recd       (recd),
      .dlt        (base6),
      .lpb        (base7),
      .lsb        (base8),
      .e_bytes    (e_bytes),
      .ek_bytes   (ek_bytes),
      .ks_bytes   (ks_bytes),
      .tp         (tp),
      .p_valid    (res_p_valid),
      .desc       (res_desc),
      .eng        (res_eng)
  );

  // ---------------------------------------------------------------------
  // Streamed form: nh_attn_kvs and its P register and descriptor builder
  // ---------------------------------------------------------------------
  wire kvs_start = start & kvs;
  wire kvs_finish;
  wire kvs_pick;
  wire kvs_p_valid;
  wire kvs_run;
  wire [3:0] kvs_push;
  wire [FW-1:0] kvs_push_data;
  wire [TW-1:0] kp_type;
  wire [15:0] kp_c;
  wire [15:0] kp_n;
  wire kp_buf;
  wire [`NH_AXI_ADDR_W-1:0] kp_mem;
  wire [1:0] kp_off;
  wire [5:0] kp_rows;
  wire [5:0] kp_r0;
  wire [16:0] kp_qpos;
  wire kp_init;
  wire kp_last;
  wire kp_acc;
  wire [31:0] kp_qrow;
  wire [31:0] kp_orow;
  wire [31:0] kp_head_d;
  wire [`NH_DESC_W-1:0] kvs_desc;
  wire [2:0] kvs_eng;

  nh_attn_kvs #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL),
      .MAX_HEADS (MAX_HEADS),
      .MAX_TOKENS(MAX_TOKENS),
      .SA_W      (SA_W)
  ) u_kvs (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .start        (kvs_start),
      .causal       (causal),
      .kl_tok       (kl_tok),
      .k_chan       (k_chan),
      .v_chan       (v_chan),
      .dim_log      (dim_log),
      .kept         (kept),
      .kept_heads   (kept_heads),
      .nq           (nq),
      .q_pos0       (q_pos0),
      .k_tstride    (k_tstride),
      .v_tstride    (v_tstride),
      .k_addr       (k_addr),
      .v_addr       (v_addr),
      .q_addr       (q_addr),
      .o_addr       (o_addr),
      .o_stride     (o_stride),
      .e_bytes      (e_bytes),
      .att_cmd_ready(att_cmd_ready),
      .push         (kvs_push),
      .push_data    (kvs_push_data),
      .room         (room),
      .outstanding  (outstanding),
      .any_err      (any_err),
      .k_c          (k_c),
      .v_c          (v_c),
      .qk_c         (a_c),
      .p1_c         (p1_c),
      .p2_c         (p2u_c),
      .pv_c         (pv_c),
      .p_valid      (kvs_p_valid),
      .offer_valid  (offer_valid),
      .pick         (kvs_pick),
      .pick_type    (kp_type),
      .pick_c       (kp_c),
      .pick_n       (kp_n),
      .pick_buf     (kp_buf),
      .pick_mem     (kp_mem),
      .pick_off     (kp_off),
      .pick_rows    (kp_rows),
      .pick_r0      (kp_r0),
      .pick_qpos    (kp_qpos),
      .pick_init    (kp_init),
      .pick_last    (kp_last),
      .pick_acc     (kp_acc),
      .pick_qrow    (kp_qrow),
      .pick_orow    (kp_orow),
      .pick_head_d  (kp_head_d),
      .err          (err),
      .running      (kvs_run),
      .finish       (kvs_finish)
  );

  nh_attn_kvs_desc #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL)
  ) u_kvs_desc (
      .clk        (clk),
      .rst        (rst),
      .clear      (abort_req | start),
      .pick       (kvs_pick),
      .pick_type  (kp_type),
      .pick_c     (kp_c),
      .pick_n     (kp_n),
      .pick_buf   (kp_buf),
      .pick_mem   (kp_mem),
      .pick_off   (kp_off),
      .pick_rows  (kp_rows),
      .pick_r0    (kp_r0),
      .pick_qpos  (kp_qpos),
      .pick_init  (kp_init),
      .pick_last  (kp_last),
      .pick_acc   (kp_acc),
      .pick_qrow  (kp_qrow),
      .pick_orow  (kp_orow),
      .pick_head_d(kp_head_d),
      .job        (job),
      .kl_slot    (kl_slot),
      .kl_tok     (kl_tok),
      .causal     (causal),
      .out_fmt    (out_fmt),
      .out_signed (out_signed),
      .k_chan     (k_chan),
      .v_chan     (v_chan),
      .dim        (dim),
      .tokens     (tokens),
      .k_tstride  (k_tstride),
      .v_tstride  (v_tstride),
      .o_stride   (o_stride),
      .scale      (scale),
      .k_zp       (k_zp),
      .v_zp       (v_zp),
      .out_zp     (out_zp),
      .e_bytes    (e_bytes),
      .kbuf       (base0),
      .vbuf       (base1),
      .sbuf       (base2),
      .stbuf      (base3),
      .pbuf       (base4),
      .recq       (base5),
      .opart      (base6),
      .p_valid    (kvs_p_valid),
      .desc       (kvs_desc),
      .eng        (kvs_eng)
  );

  // ---------------------------------------------------------------------
  // Outputs of the running form (the other one is idle: no push, no P
  // register stage, no pick)
  // ---------------------------------------------------------------------
  assign push = res_push | kvs_push;
  assign push_data = kvs_run ? kvs_push_data : res_push_data;
  assign p_valid = res_p_valid | kvs_p_valid;
  assign desc = kvs_run ? kvs_desc : res_desc;
  assign eng = kvs_run ? kvs_eng : res_eng;
  assign pick = res_pick | kvs_pick;
  assign running = res_run | kvs_run;
  assign finish = res_finish | kvs_finish;

endmodule
