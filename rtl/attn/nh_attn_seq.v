// nh_attn_seq: sub-command scheduler of the attention sequencer. After
// start it issues the single-query sub-commands of the attention sequencer
// page (K, A, P1 per chunk; V; FLAG; P2 and PV of the unflagged heads; the
// refetch queue KL, LA, R1, P2 of each flagged head and their late V and PV
// stream; IMP) on the owned engines. Every issue rule is a compare of
// issue and completion counters, so the fetch of chunk c+1 overlaps the
// array and vector work of chunk c and flagged heads never hold up the
// others. Pick (1 cycle: the first eligible type in a fixed order whose
// engine shows ready and whose completion FIFO has room) -> P register ->
// descriptor build -> offer register (att_cmd_valid one-hot, taken in its
// first cycle because the engine's ready was high at the pick and stays
// high until it takes a command). One sub-command per three cycles at most.
// Completions (nh_attn_cpl): each owned engine completes in order, so a
// FIFO of the issued types per engine names what each cpl_valid completes.
// A nonzero
// status stops issuing; done pulses once nothing is outstanding, with the
// first nonzero status (and refetch_err for a failed low-plane fetch).
// Abort: the offer is gated in the cycle abort_req rises and every state
// returns to idle.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_seq #(
    parameter integer RCL       = 5,
    parameter integer MAX_HEADS = 16
) (
    // Clock, reset, abort
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       abort_req,
    // Command start and fields (stable while running)
    input  wire                       start,
    input  wire [                7:0] job,
    input  wire [                3:0] kl_slot,
    input  wire                       kl_tok,
    input  wire                       pruned,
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
    input  wire [               15:0] k_tstride,
    input  wire [               15:0] v_tstride,
    input  wire [ `NH_AXI_ADDR_W-1:0] k_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] klo_addr,
    input  wire [               31:0] q_addr,
    input  wire [               31:0] o_addr,
    input  wire [               31:0] scale,
    input  wire [               31:0] l_thr,
    input  wire [                7:0] k_zp,
    input  wire [                7:0] v_zp,
    input  wire [                7:0] out_zp,
    input  wire [               31:0] slot_addr,
    input  wire [               31:0] kb0,
    input  wire [               31:0] kb1,
    input  wire [               31:0] vb0,
    input  wire [               31:0] vb1,
    input  wire [               31:0] sb,
    input  wire [               31:0] lb,
    input  wire [               31:0] st,
    input  wire [               31:0] pb,
    input  wire [               31:0] opb,
    input  wire [               31:0] recq,
    input  wire [               31:0] recv,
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
    // Result
    output reg                        done,
    output reg  [       `NH_ST_W-1:0] done_status,
    output reg                        refetch_err,
    output reg  [ `NH_AXI_ADDR_W-1:0] refetch_info,
    output reg                        progress,
    output wire                       running
);

  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;  // FIFO entry: type, last, head
  localparam integer NOWN = `NH_AT_OWN_W;
  localparam integer PK = 0;  // logical ports: K_CHAN, V_CHAN, ARRAY, VECTOR
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] TWO = 16'd2;

  generate
    if (MAX_HEADS > 16 || MAX_HEADS < 1 || RCL < 3) begin : g_check_params
      $fatal(1, "nh_attn_seq: MAX_HEADS 1..16 and a fetch chunk of at least 8 tokens");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------
  reg run_reg;
  reg err_reg;
  reg [`NH_ST_W-1:0] err_st_reg;
  assign running = run_reg;

  // Issue and completion counters of the streams
  reg [15:0] k_i_reg, a_i_reg, p1_i_reg, v_i_reg, pv_i_reg;
  reg [15:0] vl_i_reg, pvl_i_reg, kl_i_reg, la_i_reg;
  reg [15:0] rk_ch_reg, la_ch_reg;
  reg [4:0] la_hd_reg, r1_i_reg, p2h_i_reg;
  reg [4:0] nflag_reg;
  reg flag_i_reg, flag_got_reg, p2u_i_reg, imp_i_reg;
  // Completion counters (nh_attn_cpl)
  wire [15:0] k_c_reg, a_c_reg, p1_c_reg, v_c_reg, pv_c_reg;
  wire [15:0] vl_c_reg, pvl_c_reg, kl_c_reg, la_c_reg;
  wire [15:0] la_last_c_w, r1_c_w, p2h_c_w, flag_c_w, p2u_c_w, imp_c_w, ts_c_w;
  // At most 16 heads: five bits of the per-head counts, and the single
  // FLAG, P2U and IMP as completed bits.
  wire [4:0] la_last_c_reg = la_last_c_w[4:0];
  wire [4:0] r1_c_reg = r1_c_w[4:0];
  wire [4:0] p2h_c_reg = p2h_c_w[4:0];
  wire flag_c_reg = (flag_c_w != 16'd0);
  wire p2u_c_reg = (p2u_c_w != 16'd0);
  wire imp_c_reg = (imp_c_w != 16'd0);
  // Decode fetches every K chunk on K_CHAN and every V chunk on V_CHAN.
  wire [15:0] k2_c_w, v2_c_w;
  wire unused_cpl_w = ^{la_last_c_w[15:5], r1_c_w[15:5], p2h_c_w[15:5], ts_c_w, k2_c_w, v2_c_w};
  reg [15:0] flags_reg;
  reg [15:0] rk_rem_reg, la_rem_reg, r1_rem_reg, p2h_rem_reg;
  reg [`NH_AXI_ADDR_W-1:0] k_mem_reg, v_mem_reg, vl_mem_reg, kl_mem_reg;

  // Chunk shape
  wire no_tok = (nchunks == 16'd0);
  wire [15:0] nc_pv = no_tok ? ONE : nchunks;
  wire [15:0] unfl = kept_heads & ~flags_reg;
  wire flags_ready = no_tok | (nibble ? flag_c_reg : (p1_c_reg == nchunks));
  wire main_done = flags_ready & ((unfl == 16'd0) | (pv_c_reg == nc_pv));
  wire p2u_ok = no_tok | (unfl == 16'd0) | p2u_c_reg;
  wire late = (flags_reg != 16'd0);
  wire p2h_all = (p2h_c_reg == nflag_reg);
  wire [`NH_AXI_ADDR_W-1:0] k_step = {24'd0, k_tstride} << RCL;
  wire [`NH_AXI_ADDR_W-1:0] v_step = {24'd0, v_tstride} << RCL;

  // Lowest set bit of a head set (16-bit priority encoder)
  function automatic [3:0] low_head;
    input [15:0] m;
    integer b;
    begin
      low_head = 4'd0;
      for (b = 15; b >= 0; b = b - 1) if (m[b]) low_head = b[3:0];
    end
  endfunction

  function automatic [4:0] pop16;
    input [15:0] m;
    integer b;
    begin
      pop16 = 5'd0;
      for (b = 0; b < 16; b = b + 1) pop16 = pop16 + {4'd0, m[b]};
    end
  endfunction

  // Flags of the kept heads, widened to 16 heads
  wire [MAX_HEADS+15:0] flag_wide = {16'd0, att_flag};
  wire [15:0] flag_kept = flag_wide[15:0] & kept_heads;
  wire unused_flag_wide = ^flag_wide[MAX_HEADS+15:16];

  wire [3:0] rk_h = low_head(rk_rem_reg);
  wire [3:0] la_h = low_head(la_rem_reg);
  wire [3:0] r1_h = low_head(r1_rem_reg);
  wire [3:0] p2h_h = low_head(p2h_rem_reg);

  // ---------------------------------------------------------------------
  // Completion tracking (FIFOs of issued types per owned engine)
  // ---------------------------------------------------------------------
  wire [3:0] f_push;
  wire [3:0] f_room;
  wire [FW-1:0] f_in;
  wire [2:0] port_eng[0:3];
  assign port_eng[PK] = {1'b0, k_chan};
  assign port_eng[PV] = {1'b0, v_chan};
  assign port_eng[PA] = E_ARRAY[2:0];
  assign port_eng[PE] = E_VECTOR[2:0];
  wire outstanding;
  wire any_pop;
  wire any_err;
  wire [`NH_ST_W-1:0] first_st;
  wire kl_axi_err;
  wire [3:0] head_k;

  nh_attn_cpl u_cpl (
      .clk           (clk),
      .rst           (rst),
      .clear         (abort_req | start),
      .run           (run_reg),
      .k_chan        (k_chan),
      .v_chan        (v_chan),
      .push          (f_push),
      .push_data     (f_in),
      .room          (f_room),
      .att_cpl_valid (att_cpl_valid),
      .att_cpl_status(att_cpl_status),
      .outstanding   (outstanding),
      .any_pop       (any_pop),
      .any_err       (any_err),
      .first_st      (first_st),
      .kl_axi_err    (kl_axi_err),
      .err_head      (head_k),
      .k_c           (k_c_reg),
      .kl_c          (kl_c_reg),
      .v_c           (v_c_reg),
      .k2_c          (k2_c_w),
      .v2_c          (v2_c_w),
      .vl_c          (vl_c_reg),
      .a_c           (a_c_reg),
      .la_c          (la_c_reg),
      .pv_c          (pv_c_reg),
      .pvl_c         (pvl_c_reg),
      .la_last_c     (la_last_c_w),
      .p1_c          (p1_c_reg),
      .r1_c          (r1_c_w),
      .p2h_c         (p2h_c_w),
      .flag_c        (flag_c_w),
      .p2u_c         (p2u_c_w),
      .imp_c         (imp_c_w),
      .ts_c          (ts_c_w)
  );

  // ---------------------------------------------------------------------
  // Eligibility of each stream (counter compares)
  // ---------------------------------------------------------------------
  wire [15:0] k_prev = k_i_reg - ONE;
  wire [15:0] v_prev = v_i_reg - ONE;
  wire [15:0] vl_prev = vl_i_reg - ONE;
  wire [15:0] kl_prev = kl_i_reg - ONE;
  wire e_k = (k_i_reg < nchunks) & ((k_i_reg < TWO) | (a_c_reg >= k_prev));
  wire e_a = (a_i_reg < nchunks) & (k_c_reg > a_i_reg);
  wire e_p1 = (p1_i_reg < nchunks) & (a_c_reg > p1_i_reg);
  wire e_v = (v_i_reg < nchunks) & ((v_i_reg < TWO) ? (k_i_reg == nchunks) :
      (flags_ready & (unfl != 16'd0) & (pv_c_reg >= v_prev)));
  wire e_flag = nibble & ~no_tok & ~flag_i_reg & (p1_c_reg == nchunks);
  wire e_p2u = ~no_tok & flags_ready & (unfl != 16'd0) & ~p2u_i_reg;
  wire e_pv = (pv_i_reg < nc_pv) & flags_ready & (unfl != 16'd0) & p2u_ok &
      (no_tok | (v_c_reg > pv_i_reg)) & ((pv_i_reg == 16'd0) | (pv_c_reg == pv_i_reg));
  wire e_kl = late & (rk_rem_reg != 16'd0) & (a_c_reg == nchunks) &
      ((kl_i_reg < TWO) | (la_c_reg >= kl_prev));
  wire e_la = late & (la_i_reg < kl_c_reg) & ((la_ch_reg != 16'd0) | (r1_c_reg == la_hd_reg));
  wire e_r1 = late & (r1_i_reg < la_last_c_reg);
  wire e_p2h = late & (p2h_i_reg < r1_c_reg);
  wire e_vl = late & (vl_i_reg < nchunks) & main_done & (v_c_reg == v_i_reg) &
      ((vl_i_reg < TWO) | (pvl_c_reg >= vl_prev));
  wire e_pvl = late & (pvl_i_reg < nchunks) & (vl_c_reg > pvl_i_reg) & p2h_all &
      ((pvl_i_reg == 16'd0) | (pvl_c_reg == pvl_i_reg));
  wire e_imp = imp_en & ~no_tok & ~imp_i_reg & p2u_ok & flags_ready & (~late | p2h_all);

  // Engine readiness and completion FIFO room per logical port
  wire go_k = att_cmd_ready[port_eng[PK]] & f_room[PK];
  wire go_v = att_cmd_ready[port_eng[PV]] & f_room[PV];
  wire go_a = att_cmd_ready[port_eng[PA]] & f_room[PA];
  wire go_e = att_cmd_ready[port_eng[PE]] & f_room[PE];

  reg p_valid_reg;
  reg offer_valid_reg;
  // No pick in the cycle a failing completion arrives (err_reg follows it);
  // a sub-command picked before it (at most one: P or offer) still issues.
  wire pick_en = run_reg & ~err_reg & ~any_err & ~abort_req & ~p_valid_reg & ~offer_valid_reg;

  // Fixed order: memory streams first, then the array, then the vector unit.
  reg pick;
  reg [TW-1:0] pick_type;
  reg [1:0] pick_port;
  always @* begin
    pick = pick_en;
    pick_type = `NH_AT_K;
    pick_port = PK[1:0];
    if (e_k & go_k) begin
      pick_type = `NH_AT_K;
    end else if (e_kl & go_k) begin
      pick_type = `NH_AT_KL;
    end else if (e_v & go_v) begin
      pick_type = `NH_AT_V;
      pick_port = PV[1:0];
    end else if (e_vl & go_v) begin
      pick_type = `NH_AT_VL;
      pick_port = PV[1:0];
    end else if (e_a & go_a) begin
      pick_type = `NH_AT_A;
      pick_port = PA[1:0];
    end else if (e_la & go_a) begin
      pick_type = `NH_AT_LA;
      pick_port = PA[1:0];
    end else if (e_pv & go_a) begin
      pick_type = `NH_AT_PV;
      pick_port = PA[1:0];
    end else if (e_pvl & go_a) begin
      pick_type = `NH_AT_PVL;
      pick_port = PA[1:0];
    end else if (e_p1 & go_e) begin
      pick_type = `NH_AT_P1;
      pick_port = PE[1:0];
    end else if (e_flag & go_e) begin
      pick_type = `NH_AT_FLAG;
      pick_port = PE[1:0];
    end else if (e_r1 & go_e) begin
      pick_type = `NH_AT_R1;
      pick_port = PE[1:0];
    end else if (e_p2h & go_e) begin
      pick_type = `NH_AT_P2H;
      pick_port = PE[1:0];
    end else if (e_p2u & go_e) begin
      pick_type = `NH_AT_P2U;
      pick_port = PE[1:0];
    end else if (e_imp & go_e) begin
      pick_type = `NH_AT_IMP;
      pick_port = PE[1:0];
    end else begin
      pick = 1'b0;
    end
  end

  // Chunk, head and memory address of the picked sub-command
  reg [15:0] pick_chunk;
  reg [3:0] pick_head;
  reg [`NH_AXI_ADDR_W-1:0] pick_mem;
  reg [15:0] pick_set;
  wire [`NH_AXI_ADDR_W-1:0] kl_head_base = klo_addr +
      ({{(`NH_AXI_ADDR_W - 4) {1'b0}}, rk_h} << (dim_log - 3'd1));
  always @* begin
    pick_chunk = 16'd0;
    pick_head = 4'd0;
    pick_mem = {`NH_AXI_ADDR_W{1'b0}};
    pick_set = unfl;
    case (pick_type)
      `NH_AT_K: begin
        pick_chunk = k_i_reg;
        pick_mem = kl_tok ? k_addr : k_mem_reg;
      end
      `NH_AT_A: pick_chunk = a_i_reg;
      `NH_AT_P1: pick_chunk = p1_i_reg;
      `NH_AT_V: begin
        pick_chunk = v_i_reg;
        pick_mem = kl_tok ? v_addr : v_mem_reg;
      end
      `NH_AT_PV: pick_chunk = pv_i_reg;
      `NH_AT_KL: begin
        pick_chunk = rk_ch_reg;
        pick_head = rk_h;
        pick_mem = (kl_tok | (rk_ch_reg == 16'd0)) ? kl_head_base : kl_mem_reg;
      end
      `NH_AT_LA: begin
        pick_chunk = la_ch_reg;
        pick_head = la_h;
      end
      `NH_AT_R1: pick_head = r1_h;
      `NH_AT_P2H: pick_head = p2h_h;
      `NH_AT_VL: begin
        pick_chunk = vl_i_reg;
        pick_mem = kl_tok ? v_addr : vl_mem_reg;
      end
      `NH_AT_PVL: begin
        pick_chunk = pvl_i_reg;
        pick_set = flags_reg;
      end
      default: pick_chunk = 16'd0;
    endcase
  end

  wire pick_last_k = (pick_chunk == nchunks - ONE);
  wire pick_last_pv = (pick_chunk == nc_pv - ONE);
  wire pick_is_pv = (pick_type == `NH_AT_PV) | (pick_type == `NH_AT_PVL);
  wire pick_last = pick_is_pv ? pick_last_pv : pick_last_k;
  // Buffer of a KL or LA is the parity of its place in the refetch
  // sequence, so the double-buffer rule runs across heads.
  wire pick_buf = (pick_type == `NH_AT_KL) ? kl_i_reg[0] :
      ((pick_type == `NH_AT_LA) ? la_i_reg[0] : pick_chunk[0]);
  wire [15:0] pick_n = (no_tok | pick_last) ? (no_tok ? ONE : nlast) : (ONE << RCL);

  assign f_in = {pick_type, pick_last, pick_head};
  assign f_push = {4{pick}} & (4'b0001 << pick_port);

  // ---------------------------------------------------------------------
  // P register, descriptor build, offer register
  // ---------------------------------------------------------------------
  reg [TW-1:0] p_type_reg;
  reg [15:0] p_chunk_reg;
  reg p_first_reg;
  reg p_last_reg;
  reg p_buf_reg;
  reg [15:0] p_n_reg;
  reg [`NH_AXI_ADDR_W-1:0] p_mem_reg;
  reg [15:0] p_set_reg;
  reg [31:0] p_head_d_reg;
  reg [31:0] p_head_tp_reg;
  reg [31:0] p_head_8_reg;
  reg [`NH_DESC_W-1:0] offer_desc_reg;
  reg [NOWN-1:0] offer_oh_reg;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= pick;
    end
  end

  // Head offsets: h*D (the head's query), 4*h*TP and 8*h (its score, P and
  // state rows); h*TP as four shifted terms of the 4-bit head.
  wire [31:0] head_d = {28'd0, pick_head} << dim_log;
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire [31:0] head_tp4 = (pick_head[0] ? tp4 : 32'd0) + (pick_head[1] ? {tp4[30:0], 1'b0} : 32'd0) +
      (pick_head[2] ? {tp4[29:0], 2'b00} : 32'd0) + (pick_head[3] ? {tp4[28:0], 3'b000} : 32'd0);
  always @(posedge clk) begin
    if (pick) begin
      p_type_reg <= pick_type;
      p_chunk_reg <= pick_chunk;
      p_first_reg <= (pick_chunk == 16'd0);
      p_last_reg <= pick_last;
      p_buf_reg <= pick_buf;
      p_n_reg <= pick_n;
      p_mem_reg <= pick_mem;
      p_set_reg <= pick_set;
      p_head_d_reg <= head_d;
      p_head_tp_reg <= head_tp4;
      p_head_8_reg <= {25'd0, pick_head, 3'b000};
    end
  end

  wire [`NH_DESC_W-1:0] b_desc;
  wire [2:0] b_eng;

  nh_attn_desc #(
      .RCL(RCL)
  ) u_desc (
      .p_type    (p_type_reg),
      .p_chunk   (p_chunk_reg),
      .p_first   (p_first_reg),
      .p_last    (p_last_reg),
      .p_buf     (p_buf_reg),
      .p_n       (p_n_reg),
      .p_mem     (p_mem_reg),
      .p_set     (p_set_reg),
      .p_head_d  (p_head_d_reg),
      .p_head_tp (p_head_tp_reg),
      .p_head_8  (p_head_8_reg),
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
      .kb0       (kb0),
      .kb1       (kb1),
      .vb0       (vb0),
      .vb1       (vb1),
      .sb        (sb),
      .lb        (lb),
      .st        (st),
      .pb        (pb),
      .opb       (opb),
      .recq      (recq),
      .recv      (recv),
      .e_bytes   (e_bytes),
      .ek_bytes  (ek_bytes),
      .ks_bytes  (ks_bytes),
      .tp        (tp),
      .desc      (b_desc),
      .eng       (b_eng)
  );

  wire offer_taken = |(att_cmd_valid & att_cmd_ready);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      offer_valid_reg <= 1'b0;
      offer_oh_reg <= {NOWN{1'b0}};
    end else if (p_valid_reg) begin
      offer_valid_reg <= 1'b1;
      offer_oh_reg <= {{(NOWN - 1) {1'b0}}, 1'b1} << b_eng;
    end else if (offer_taken) begin
      offer_valid_reg <= 1'b0;
      offer_oh_reg <= {NOWN{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (p_valid_reg) begin
      offer_desc_reg <= b_desc;
    end
  end

  // The offer is withdrawn in the cycle abort_req rises.
  assign att_cmd_valid = offer_oh_reg & {NOWN{offer_valid_reg & ~abort_req}};
  assign att_cmd_desc = offer_desc_reg;

  // ---------------------------------------------------------------------
  // Counters: issue at the pick, completion at the FIFO pop
  // ---------------------------------------------------------------------
  wire is_pick_k = pick & (pick_type == `NH_AT_K);
  wire is_pick_kl = pick & (pick_type == `NH_AT_KL);
  wire is_pick_la = pick & (pick_type == `NH_AT_LA);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      k_i_reg <= 16'd0;
      a_i_reg <= 16'd0;
      p1_i_reg <= 16'd0;
      v_i_reg <= 16'd0;
      pv_i_reg <= 16'd0;
      vl_i_reg <= 16'd0;
      pvl_i_reg <= 16'd0;
      kl_i_reg <= 16'd0;
      la_i_reg <= 16'd0;
      rk_ch_reg <= 16'd0;
      la_ch_reg <= 16'd0;
      la_hd_reg <= 5'd0;
      r1_i_reg <= 5'd0;
      p2h_i_reg <= 5'd0;
      flag_i_reg <= 1'b0;
      p2u_i_reg <= 1'b0;
      imp_i_reg <= 1'b0;
    end else if (pick) begin
      case (pick_type)
        `NH_AT_K: k_i_reg <= k_i_reg + ONE;
        `NH_AT_A: a_i_reg <= a_i_reg + ONE;
        `NH_AT_P1: p1_i_reg <= p1_i_reg + ONE;
        `NH_AT_V: v_i_reg <= v_i_reg + ONE;
        `NH_AT_PV: pv_i_reg <= pv_i_reg + ONE;
        `NH_AT_VL: vl_i_reg <= vl_i_reg + ONE;
        `NH_AT_PVL: pvl_i_reg <= pvl_i_reg + ONE;
        `NH_AT_FLAG: flag_i_reg <= 1'b1;
        `NH_AT_P2U: p2u_i_reg <= 1'b1;
        `NH_AT_IMP: imp_i_reg <= 1'b1;
        `NH_AT_R1: r1_i_reg <= r1_i_reg + 5'd1;
        `NH_AT_P2H: p2h_i_reg <= p2h_i_reg + 5'd1;
        `NH_AT_KL: begin
          kl_i_reg <= kl_i_reg + ONE;
          rk_ch_reg <= pick_last_k ? 16'd0 : rk_ch_reg + ONE;
        end
        `NH_AT_LA: begin
          la_i_reg <= la_i_reg + ONE;
          la_ch_reg <= pick_last_k ? 16'd0 : la_ch_reg + ONE;
          la_hd_reg <= la_hd_reg + {4'd0, pick_last_k};
        end
        default: k_i_reg <= k_i_reg;
      endcase
    end
  end

  // Head sets of the refetch queue: loaded with the flags, a head leaves
  // each set when its last sub-command of that kind is picked.
  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      flags_reg <= 16'd0;
      flag_got_reg <= 1'b0;
      nflag_reg <= 5'd0;
      rk_rem_reg <= 16'd0;
      la_rem_reg <= 16'd0;
      r1_rem_reg <= 16'd0;
      p2h_rem_reg <= 16'd0;
    end else begin
      if (att_flag_valid && flag_i_reg && !flag_got_reg) begin
        flags_reg <= flag_kept;
        flag_got_reg <= 1'b1;
        nflag_reg <= pop16(flag_kept);
        rk_rem_reg <= flag_kept;
        la_rem_reg <= flag_kept;
        r1_rem_reg <= flag_kept;
        p2h_rem_reg <= flag_kept;
      end
      if (is_pick_kl && pick_last_k) begin
        rk_rem_reg <= rk_rem_reg & ~(ONE << rk_h);
      end
      if (is_pick_la && pick_last_k) begin
        la_rem_reg <= la_rem_reg & ~(ONE << la_h);
      end
      if (pick && pick_type == `NH_AT_R1) begin
        r1_rem_reg <= r1_rem_reg & ~(ONE << r1_h);
      end
      if (pick && pick_type == `NH_AT_P2H) begin
        p2h_rem_reg <= p2h_rem_reg & ~(ONE << p2h_h);
      end
    end
  end

  // Running memory addresses of the dense fetches (one chunk further per
  // issue).
  always @(posedge clk) begin
    if (start) begin
      k_mem_reg <= k_addr;
      v_mem_reg <= v_addr;
      vl_mem_reg <= v_addr;
      kl_mem_reg <= klo_addr;
    end else begin
      if (is_pick_k) k_mem_reg <= k_mem_reg + k_step;
      if (pick && pick_type == `NH_AT_V) v_mem_reg <= v_mem_reg + v_step;
      if (pick && pick_type == `NH_AT_VL) vl_mem_reg <= vl_mem_reg + v_step;
      if (is_pick_kl) kl_mem_reg <= pick_mem + k_step;
    end
  end

  // ---------------------------------------------------------------------
  // Run, error and end of the command
  // ---------------------------------------------------------------------
  wire all_done = flags_ready & main_done & (~late | (pvl_c_reg == nchunks)) &
      (~imp_en | no_tok | imp_c_reg);
  wire quiet = ~outstanding & ~p_valid_reg & ~offer_valid_reg;
  wire finish = run_reg & quiet & (err_reg | all_done);
  wire [`NH_AXI_ADDR_W-1:0] refetch_addr = klo_addr +
      ({{(`NH_AXI_ADDR_W - 4) {1'b0}}, head_k} << (dim_log - 3'd1));

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
      err_reg <= 1'b0;
      err_st_reg <= `NH_ST_OK;
    end else if (start) begin
      run_reg <= 1'b1;
      err_reg <= 1'b0;
      err_st_reg <= `NH_ST_OK;
    end else begin
      if (finish) begin
        run_reg <= 1'b0;
      end
      if (any_err && !err_reg) begin
        err_reg <= 1'b1;
        err_st_reg <= first_st;
      end
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      done <= 1'b0;
      done_status <= `NH_ST_OK;
      refetch_err <= 1'b0;
      progress <= 1'b0;
    end else begin
      done <= finish;
      done_status <= err_reg ? err_st_reg : `NH_ST_OK;
      refetch_err <= any_err & ~err_reg & kl_axi_err;
      progress <= pick | any_pop;
    end
  end

  always @(posedge clk) begin
    if (any_err && !err_reg) begin
      refetch_info <= refetch_addr;
    end
  end

endmodule
