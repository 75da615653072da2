// nh_attn_sched: sub-command issue of the attention sequencer. Holds the
// decode scheduler (nh_attn_seq with its descriptor builder nh_attn_desc)
// and the MANY schedulers (nh_attn_mq: resident, or streamed with
// KV_STREAM), which never run at once, and the parts they share: one completion tracking
// (nh_attn_cpl; the running scheduler pushes the types it issues and reads
// the completion counters), the K and V chunk streams (nh_attn_fetch), one
// error state and end of the command (nh_attn_status) and one offer
// register (nh_attn_offer: att_cmd_valid one-hot and att_cmd_desc, loaded
// from the P register stage of the running scheduler). Latency: pick to offer two
// cycles; the offer is taken in its first cycle when the engine's ready was
// high at the pick. Handshakes: owned engine issue ports (the offer is held
// until taken and withdrawn in the cycle abort_req rises); done pulses once
// per started command. Abort and command start clear the completion
// tracking, the chunk streams and the offer.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_sched #(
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
    // Command start (decode or MANY) and fields (stable while running)
    input  wire                       dec_start,
    input  wire                       many_start,
    // MANY with K and V streamed (KV_STREAM)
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
    input  wire [               15:0] nchunks,
    input  wire [               15:0] nlast,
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
    // Work area: region bases in the page's order (decode or MANY), the
    // second buffers and slots, row sizes
    input  wire [               31:0] base0,
    input  wire [               31:0] base1,
    input  wire [               31:0] base2,
    input  wire [               31:0] base3,
    input  wire [               31:0] base4,
    input  wire [               31:0] base5,
    input  wire [               31:0] base6,
    input  wire [               31:0] base7,
    input  wire [               31:0] base8,
    input  wire [               31:0] kb1,
    input  wire [               31:0] vb1,
    input  wire [               31:0] recv_dec,
    input  wire [               31:0] sb1,
    input  wire [               31:0] st1,
    input  wire [               31:0] pb1,
    input  wire [               31:0] recv_many,
    input  wire [               31:0] recd,
    input  wire [               15:0] e_bytes,
    input  wire [               15:0] ek_bytes,
    input  wire [               15:0] ks_bytes,
    input  wire [               31:0] tp,
    // Owned engine issue ports
    output wire [   `NH_AT_OWN_W-1:0] att_cmd_valid,
    input  wire [   `NH_AT_OWN_W-1:0] att_cmd_ready,
    output wire [     `NH_DESC_W-1:0] att_cmd_desc,
    input  wire [   `NH_AT_OWN_W-1:0] att_cpl_valid,
    input  wire [`NH_AT_OWN_W*8-1:0] att_cpl_status,
    // Flags of ATT_FLAG from the vector unit
    input  wire                       att_flag_valid,
    input  wire [      MAX_HEADS-1:0] att_flag,
    // Result of the running scheduler
    output wire                       done,
    output wire [       `NH_ST_W-1:0] done_status,
    output wire                       refetch_err,
    output wire [ `NH_AXI_ADDR_W-1:0] refetch_info,
    output wire                       progress
);

  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;  // completion FIFO entry: type, last, head

  generate
    if (ARRAY_ROWS < 4 || ARRAY_ROWS > 32 || RCL < 3 || MAX_HEADS < 1 || MAX_HEADS > 16 ||
        SA_W < 8 || SA_W > 31) begin : g_check_params
      $fatal(1, "nh_attn_sched: 4..32 array rows, RC >= 8, 1..16 heads, SA_W 8..31");
    end
  endgenerate

  // Shared completion tracking
  wire dec_run;
  wire many_run;
  wire [3:0] dec_push;
  wire [FW-1:0] dec_push_data;
  wire [3:0] many_push;
  wire [FW-1:0] many_push_data;
  wire [3:0] f_room;
  wire outstanding;
  wire any_pop;
  wire any_err;
  wire [`NH_ST_W-1:0] first_st;
  wire kl_axi_err;
  wire [3:0] err_head;
  wire [15:0] k_c;
  wire [15:0] kl_c;
  wire [15:0] v_c;
  wire [15:0] k2_c;
  wire [15:0] v2_c;
  wire [15:0] vl_c;
  wire [15:0] a_c;
  wire [15:0] la_c;
  wire [15:0] pv_c;
  wire [15:0] pvl_c;
  wire [15:0] la_last_c;
  wire [15:0] p1_c;
  wire [15:0] r1_c;
  wire [15:0] p2h_c;
  wire [15:0] flag_c;
  wire [15:0] p2u_c;
  wire [15:0] imp_c;
  wire [15:0] ts_c;

  nh_attn_cpl u_cpl (
      .clk           (clk),
      .rst           (rst),
      .clear         (abort_req | dec_start | many_start),
      .run           (dec_run | many_run),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .push          (dec_push | many_push),
      .push_data     (many_run ? many_push_data : dec_push_data),
      .room          (f_room),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .outstanding   (outstanding),
      .any_pop       (any_pop),
      .any_err       (any_err),
      .first_st      (first_st),
      .kl_axi_err    (kl_axi_err),
      .err_head      (err_head),
      .k_c           (k_c),
      .kl_c          (kl_c),
      .v_c           (v_c),
      .k2_c          (k2_c),
      .v2_c          (v2_c),
      .vl_c          (vl_c),
      .a_c           (a_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvl_c         (pvl_c),
      .la_last_c     (la_last_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2h_c         (p2h_c),
      .flag_c        (flag_c),
      .p2u_c         (p2u_c),
      .imp_c         (imp_c),
      .ts_c          (ts_c)
  );

  // Shared K and V chunk streams
  wire [15:0] k_i;
  wire [15:0] v_i;
  wire [`NH_AXI_ADDR_W-1:0] k_mem;
  wire [`NH_AXI_ADDR_W-1:0] v_mem;
  wire dec_take_k;
  wire dec_take_v;
  wire many_take_k;
  wire many_take_v;

  nh_attn_fetch #(
      .RCL(RCL)
  ) u_fetch (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req),
      .start    (dec_start | many_start),
      .kl_tok   (kl_tok),
      .k_tstride(k_tstride),
      .v_tstride(v_tstride),
      .k_addr   (k_addr),
      .v_addr   (v_addr),
      .take_k   (dec_take_k | many_take_k),
      .take_v   (dec_take_v | many_take_v),
      .k_i      (k_i),
      .v_i      (v_i),
      .k_mem    (k_mem),
      .v_mem    (v_mem)
  );

  // Decode scheduler and its descriptor builder
  wire offer_valid;
  wire err;
  wire dec_finish;
  wire dec_pick;
  wire dec_p_valid;
  wire [TW-1:0] dec_p_type;
  wire [15:0] dec_p_chunk;
  wire dec_p_first;
  wire dec_p_last;
  wire dec_p_buf;
  wire [15:0] dec_p_n;
  wire [`NH_AXI_ADDR_W-1:0] dec_p_mem;
  wire [15:0] dec_p_set;
  wire [31:0] dec_p_head_d;
  wire [31:0] dec_p_head_tp;
  wire [31:0] dec_p_head_8;
  wire [`NH_DESC_W-1:0] dec_desc;
  wire [2:0] dec_eng;

  nh_attn_seq #(
      .RCL      (RCL),
      .MAX_HEADS(MAX_HEADS)
  ) u_seq (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .start         (dec_start),
      .kl_tok        (kl_tok),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .dim_log       (dim_log),
      .nchunks       (nchunks),
      .nlast         (nlast),
      .kept_heads    (kept_heads),
      .k_tstride     (k_tstride),
      .v_tstride     (v_tstride),
      .v_addr        (v_addr),
      .klo_addr      (klo_addr),
      .tp            (tp),
      .k_i           (k_i),
      .v_i           (v_i),
      .k_mem         (k_mem),
      .v_mem         (v_mem),
      .take_k        (dec_take_k),
      .take_v        (dec_take_v),
      .att_cmd_ready (att_cmd_ready),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .push          (dec_push),
      .push_data     (dec_push_data),
      .room          (f_room),
      .outstanding   (outstanding),
      .any_err       (any_err),
      .k_c           (k_c),
      .kl_c          (kl_c),
      .v_c           (v_c),
      .vl_c          (vl_c),
      .a_c           (a_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvl_c         (pvl_c),
      .la_last_c     (la_last_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2h_c         (p2h_c),
      .flag_c        (flag_c),
      .p2u_c         (p2u_c),
      .imp_c         (imp_c),
      .offer_valid   (offer_valid),
      .pick          (dec_pick),
      .p_valid       (dec_p_valid),
      .p_type        (dec_p_type),
      .p_chunk       (dec_p_chunk),
      .p_first       (dec_p_first),
      .p_last        (dec_p_last),
      .p_buf         (dec_p_buf),
      .p_n           (dec_p_n),
      .p_mem         (dec_p_mem),
      .p_set         (dec_p_set),
      .p_head_d      (dec_p_head_d),
      .p_head_tp     (dec_p_head_tp),
      .p_head_8      (dec_p_head_8),
      .err           (err),
      .running       (dec_run),
      .finish        (dec_finish)
  );

  nh_attn_desc #(
      .RCL(RCL)
  ) u_desc (
      .p_type    (dec_p_type),
      .p_chunk   (dec_p_chunk),
      .p_first   (dec_p_first),
      .p_last    (dec_p_last),
      .p_buf     (dec_p_buf),
      .p_n       (dec_p_n),
      .p_mem     (dec_p_mem),
      .p_set     (dec_p_set),
      .p_head_d  (dec_p_head_d),
      .p_head_tp (dec_p_head_tp),
      .p_head_8  (dec_p_head_8),
      .job       (job),
      .kl_slot   (kl_slot),
      .kl_tok    (kl_tok),
      .pruned    (pruned),
      .nibble    (nibble),
      .imp_en    (imp_en),
      .out_fmt   (out_fmt),
      .out_signed(out_signed),
      .k_chan    (k_chan),
      .v_chan    (v_chan),
      .heads     (heads),
      .dim       (dim),
      .tokens    (tokens),
      .kept      (kept),
      .kept_heads(kept_heads),
      .k_tstride (k_tstride),
      .v_tstride (v_tstride),
      .q_addr    (q_addr),
      .o_addr    (o_addr),
      .scale     (scale),
      .l_thr     (l_thr),
      .k_zp      (k_zp),
      .v_zp      (v_zp),
      .out_zp    (out_zp),
      .slot_addr (slot_addr),
      .kb0       (base0),
      .kb1       (kb1),
      .vb0       (base1),
      .vb1       (vb1),
      .sb        (base2),
      .lb        (base3),
      .st        (base4),
      .pb        (base5),
      .opb       (base6),
      .recq      (base7),
      .recv      (recv_dec),
      .e_bytes   (e_bytes),
      .ek_bytes  (ek_bytes),
      .ks_bytes  (ks_bytes),
      .tp        (tp),
      .desc      (dec_desc),
      .eng       (dec_eng)
  );

  // MANY schedulers (resident and streamed) with their P registers and
  // descriptor builders
  wire many_finish;
  wire many_pick;
  wire many_p_valid;
  wire [`NH_DESC_W-1:0] many_desc;
  wire [2:0] many_eng;

  nh_attn_mq #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .RCL       (RCL),
      .MAX_HEADS (MAX_HEADS),
      .MAX_TOKENS(MAX_TOKENS),
      .SA_W      (SA_W)
  ) u_mq (
      .clk           (clk),
      .rst           (rst),
      .abort_req     (abort_req),
      .start         (many_start),
      .kvs           (kvs),
      .job           (job),
      .kl_slot       (kl_slot),
      .kl_tok        (kl_tok),
      .pruned        (pruned),
      .causal        (causal),
      .nibble        (nibble),
      .imp_en        (imp_en),
      .out_fmt       (out_fmt),
      .out_signed    (out_signed),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .heads         (heads),
      .dim           (dim),
      .dim_log       (dim_log),
      .tokens        (tokens),
      .kept          (kept),
      .kept_heads    (kept_heads),
      .nq            (nq),
      .q_pos0        (q_pos0),
      .k_tstride     (k_tstride),
      .v_tstride     (v_tstride),
      .k_addr        (k_addr),
      .v_addr        (v_addr),
      .klo_addr      (klo_addr),
      .q_addr        (q_addr),
      .o_addr        (o_addr),
      .o_stride      (o_stride),
      .scale         (scale),
      .l_thr         (l_thr),
      .k_zp          (k_zp),
      .v_zp          (v_zp),
      .out_zp        (out_zp),
      .slot_addr     (slot_addr),
      .base0         (base0),
      .base1         (base1),
      .base2         (base2),
      .base3         (base3),
      .base4         (base4),
      .base5         (base5),
      .base6         (base6),
      .base7         (base7),
      .base8         (base8),
      .sb1           (sb1),
      .st1           (st1),
      .pb1           (pb1),
      .recv_many     (recv_many),
      .recd          (recd),
      .e_bytes       (e_bytes),
      .ek_bytes      (ek_bytes),
      .ks_bytes      (ks_bytes),
      .tp            (tp),
      .k_i           (k_i),
      .v_i           (v_i),
      .k_mem         (k_mem),
      .v_mem         (v_mem),
      .take_k        (many_take_k),
      .take_v        (many_take_v),
      .att_cmd_ready (att_cmd_ready),
      .att_flag_valid(att_flag_valid),
      .att_flag      (att_flag),
      .push          (many_push),
      .push_data     (many_push_data),
      .room          (f_room),
      .outstanding   (outstanding),
      .any_err       (any_err),
      .k_c           (k_c),
      .kl_c          (kl_c),
      .v_c           (v_c),
      .k2_c          (k2_c),
      .v2_c          (v2_c),
      .a_c           (a_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvl_c         (pvl_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2h_c         (p2h_c),
      .flag_c        (flag_c),
      .p2u_c         (p2u_c),
      .imp_c         (imp_c),
      .ts_c          (ts_c),
      .offer_valid   (offer_valid),
      .p_valid       (many_p_valid),
      .desc          (many_desc),
      .eng           (many_eng),
      .pick          (many_pick),
      .err           (err),
      .running       (many_run),
      .finish        (many_finish)
  );

  // Offer register: one sub-command of the running scheduler at a time
  nh_attn_offer u_offer (
      .clk          (clk),
      .rst          (rst),
      .abort_req    (abort_req),
      .clear        (abort_req | dec_start | many_start),
      .dec_valid    (dec_p_valid),
      .dec_desc     (dec_desc),
      .dec_eng      (dec_eng),
      .many_valid   (many_p_valid),
      .many_desc    (many_desc),
      .many_eng     (many_eng),
      .offer_valid  (offer_valid),
      .att_cmd_valid(att_cmd_valid),
      .att_cmd_ready(att_cmd_ready),
      .att_cmd_desc (att_cmd_desc)
  );

  // Error state and end of the running scheduler's command
  nh_attn_status u_status (
      .clk         (clk),
      .rst         (rst),
      .abort_req   (abort_req),
      .start       (dec_start | many_start),
      .run         (dec_run | many_run),
      .finish      (dec_finish | many_finish),
      .pick        (dec_pick | many_pick),
      .any_pop     (any_pop),
      .any_err     (any_err),
      .first_st    (first_st),
      .kl_axi_err  (kl_axi_err),
      .err_head    (err_head),
      .klo_addr    (klo_addr),
      .dim_log     (dim_log),
      .err         (err),
      .done        (done),
      .done_status (done_status),
      .refetch_err (refetch_err),
      .refetch_info(refetch_info),
      .progress    (progress)
  );

endmodule
