// nh_attn_many: sub-command scheduler of MANY (prefill) attention. After
// start (two setup cycles: fetch length and chunk count) it issues the
// sub-commands of the attention sequencer page, "Many queries (prefill)":
// the K and V fetch chunks into their resident regions and, per pair of a
// query block and a kept head (blocks ascending, heads ascending), one
// QK^T MATMUL over the block's keys, ATT_P1, ATT_FLAG (NIBBLE) and ATT_P2
// per row group, one PV MATMUL and ATT_IMP into the delta buffer (IMP_EN),
// then the token stream TS; flagged rows go through the refetch queue
// (nh_attn_many_rfq: KL, LA, R1, P2R, PVR, one row at a time). Every issue
// rule is a compare of issue and completion counters; the two slots let the
// array run QK^T of pair j+1 while the vector unit runs the passes of pair
// j. The pair walk writes the pair's block fields into a two-entry slot
// table that the later streams read. Pick (first eligible in the page's
// order whose engine is ready and whose completion FIFO has room) -> P
// register -> nh_attn_many_desc -> offer register, one sub-command per three
// cycles at most. Completions (nh_attn_cpl, in order per engine): a nonzero
// status stops issuing; done pulses once nothing is outstanding, with the
// first nonzero status (refetch_err for a failed low-plane fetch).
// Abort: the offer is gated in the cycle abort_req rises, state clears.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer RCL        = 5,
    parameter integer MAX_HEADS  = 16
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
    // Work-area bases and sizes
    input  wire [               31:0] kreg,
    input  wire [               31:0] vreg,
    input  wire [               31:0] sb0,
    input  wire [               31:0] sb1,
    input  wire [               31:0] st0,
    input  wire [               31:0] st1,
    input  wire [               31:0] pb0,
    input  wire [               31:0] pb1,
    input  wire [               31:0] recq,
    input  wire [               31:0] recv,
    input  wire [               31:0] recd,
    input  wire [               31:0] dlt,
    input  wire [               31:0] lpb,
    input  wire [               31:0] lsb,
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

  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);
  // Row group of the VEC passes: the largest power of two of at most
  // min(QB, MAX_HEADS) rows
  localparam integer VR_MAX = (QB < MAX_HEADS) ? QB : MAX_HEADS;
  localparam integer VRL = $clog2(VR_MAX + 1) - 1;
  localparam integer VR = 1 << VRL;
  localparam integer RC = 1 << RCL;
  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;  // completion FIFO entry: type, last, head
  localparam integer PK = 0;  // logical ports: K_CHAN, V_CHAN, ARRAY, VECTOR
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] RC16 = RC[15:0];
  localparam [16:0] RC_M1 = RC[16:0] - 17'd1;

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || RCL < QBL || RCL < 3 || MAX_HEADS > 16 ||
        MAX_HEADS < 1) begin : g_check_params
      $fatal(1, "nh_attn_many: power-of-two blocks of 4..32 rows, RC >= blocks, 1..16 heads");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Run state and setup: keys fetched for the command (n_max), its fetch
  // chunks and the length of the last one
  // ---------------------------------------------------------------------
  reg run_reg;
  reg [1:0] setup_reg;
  reg err_reg;
  reg [`NH_ST_W-1:0] err_st_reg;
  reg [15:0] nmax_reg;
  reg [15:0] nf_reg;
  reg [15:0] nflast_reg;
  assign running = run_reg;

  wire [16:0] q_end_all = {1'b0, q_pos0} + {1'b0, nq};
  wire [15:0] nmax_next = (causal && (q_end_all < {1'b0, kept})) ? q_end_all[15:0] : kept;
  wire [16:0] nmax_rc = {1'b0, nmax_reg} + RC_M1;
  wire [16:0] nf_shift = nmax_rc >> RCL;
  wire [15:0] nflast_low = {{(16 - RCL) {1'b0}}, nmax_reg[RCL-1:0]};

  always @(posedge clk) begin
    if (start) begin
      nmax_reg <= nmax_next;
    end
    if (setup_reg == 2'd2) begin
      // No kept head: nothing is fetched or computed.
      nf_reg <= (kept_heads == 16'd0) ? 16'd0 : nf_shift[15:0];
      nflast_reg <= (nflast_low == 16'd0) ? RC16 : nflast_low;
    end
  end

  // ---------------------------------------------------------------------
  // Completion tracking (FIFOs of issued types per owned engine, 16-bit
  // completion counters per type)
  // ---------------------------------------------------------------------
  wire [3:0] f_push;
  wire [3:0] f_room;
  wire [FW-1:0] f_in;
  wire outstanding;
  wire any_pop;
  wire any_err;
  wire [`NH_ST_W-1:0] first_st;
  wire kl_axi_err;
  wire [3:0] err_head;
  wire [15:0] k_c, v_c, qk_c, pv_c, p1_c;
  wire [15:0] kl_c, vl_c, la_c, pvr_c, la_last_c, r1_c, p2r_c;
  wire [15:0] flag_c, p2_c, imp_c, ts_c;
  wire [15:0] k2_c, v2_c;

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
      .err_head      (err_head),
      .k_c           (k_c),
      .kl_c          (kl_c),
      .v_c           (v_c),
      .k2_c          (k2_c),
      .v2_c          (v2_c),
      .vl_c          (vl_c),
      .a_c           (qk_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvl_c         (pvr_c),
      .la_last_c     (la_last_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2h_c         (p2r_c),
      .flag_c        (flag_c),
      .p2u_c         (p2_c),
      .imp_c         (imp_c),
      .ts_c          (ts_c)
  );

  // The decode-only counters have no use here.
  wire unused_cpl = ^{vl_c, la_last_c};

  // ---------------------------------------------------------------------
  // Pair walk of the QK^T stream and slot table (nh_attn_many_pair)
  // ---------------------------------------------------------------------
  wire it_done;
  wire it_ready;
  wire [3:0] it_h;
  wire [5:0] it_qb;
  wire [16:0] it_qp;
  wire [15:0] it_nb;
  wire [15:0] it_nk;
  wire [31:0] it_qrow;
  wire [3:0] sl_h[0:1];
  wire [5:0] sl_qb[0:1];
  wire [5:0] sl_ng[0:1];
  wire [16:0] sl_qp[0:1];
  wire [15:0] sl_nb[0:1];
  wire [15:0] sl_nk[0:1];
  wire [31:0] sl_qrow[0:1];
  wire [31:0] sl_orow[0:1];
  wire [15:0] sl_init[0:1];
  wire [15:0] sl_kpvr[0:1];
  wire pick_qk;
  reg [15:0] qk_i_reg;

  nh_attn_many_pair #(
      .QB (QB),
      .VRL(VRL),
      .RCL(RCL)
  ) u_pair (
      .clk       (clk),
      .rst       (rst),
      .abort_req (abort_req),
      .start     (start),
      .causal    (causal),
      .kept      (kept),
      .kept_heads(kept_heads),
      .nq        (nq),
      .q_pos0    (q_pos0),
      .q_addr    (q_addr),
      .o_addr    (o_addr),
      .o_stride  (o_stride),
      .e_bytes   (e_bytes),
      .pick_qk   (pick_qk),
      .qk_slot   (qk_i_reg[0]),
      .it_done   (it_done),
      .it_ready  (it_ready),
      .it_h      (it_h),
      .it_qb     (it_qb),
      .it_qp     (it_qp),
      .it_nb     (it_nb),
      .it_nk     (it_nk),
      .it_qrow   (it_qrow),
      .sl_h0     (sl_h[0]),
      .sl_h1     (sl_h[1]),
      .sl_qb0    (sl_qb[0]),
      .sl_qb1    (sl_qb[1]),
      .sl_ng0    (sl_ng[0]),
      .sl_ng1    (sl_ng[1]),
      .sl_qp0    (sl_qp[0]),
      .sl_qp1    (sl_qp[1]),
      .sl_nb0    (sl_nb[0]),
      .sl_nb1    (sl_nb[1]),
      .sl_nk0    (sl_nk[0]),
      .sl_nk1    (sl_nk[1]),
      .sl_qrow0  (sl_qrow[0]),
      .sl_qrow1  (sl_qrow[1]),
      .sl_orow0  (sl_orow[0]),
      .sl_orow1  (sl_orow[1]),
      .sl_init0  (sl_init[0]),
      .sl_init1  (sl_init[1]),
      .sl_kpvr0  (sl_kpvr[0]),
      .sl_kpvr1  (sl_kpvr[1])
  );

  // One kept head: consecutive pairs are blocks of the same head.
  wire one_head = ((kept_heads & (kept_heads - 16'd1)) == 16'd0);

  // ---------------------------------------------------------------------
  // Streams: issue counters, row-group walks, slot table
  // ---------------------------------------------------------------------
  reg [15:0] k_i_reg, v_i_reg, pv_i_reg, imp_i_reg;
  reg ts_i_reg;
  // Row-group walks of the passes (pair, first row of the group, score and
  // P offsets); FLAG and ATT_P2 also count their groups (the sequence of
  // ATT_P1), PV and IMP the groups of the pairs before their own.
  wire [15:0] p1_j, p1_ops, fl_j, fl_ops, p2_j, p2_ops;
  wire p1_s, fl_s, p2_s;
  wire [5:0] p1_rows, fl_rows, p2_rows, p1_r0, fl_r0, p2_r0;
  wire [31:0] p1_soff, p2_soff, p2_poff, p1_poff, fl_soff, fl_poff;
  wire p1_last, fl_last, p2_last;
  reg [15:0] pv_base_reg, imp_base_reg;
  reg [`NH_AXI_ADDR_W-1:0] k_mem_reg, v_mem_reg;
  reg [31:0] k_spad_reg, v_spad_reg;
  // Refetch queue (NIBBLE)
  wire rf_e_kl, rf_e_la, rf_e_r1, rf_e_p2r, rf_e_pvr;
  wire [QB-1:0] rf_f0, rf_f1;
  wire rf_kl_slot, rf_la_slot, rf_r1_slot, rf_p2r_slot, rf_pvr_slot;
  wire [3:0] rf_kl_head;
  wire [`NH_AXI_ADDR_W-1:0] rf_kl_mem;
  wire [31:0] rf_kl_spad, rf_la_qaddr, rf_r1_soff, rf_p2r_soff, rf_p2r_poff;
  wire [31:0] rf_pvr_poff, rf_pvr_orow;
  wire [15:0] rf_kl_first, rf_kl_n;
  wire [5:0] rf_r1_row, rf_p2r_row;
  wire rf_qk_ok, rf_pv_ok, rf_imp_ok, rf_done;

  // The fetch chunks alternate between the two channels (K: even chunks on
  // K_CHAN, odd on V_CHAN; V the other way round), so two descriptors are
  // in flight. Each channel completes its chunks in order: the chunks
  // completed without a gap are min(2e, 2o + 1) of e even and o odd ones.
  wire [16:0] k_even2 = {k_c, 1'b0};
  wire [16:0] k_odd2 = {k2_c, 1'b1};
  wire [16:0] k_pre = (k_even2 < k_odd2) ? k_even2 : k_odd2;
  wire [16:0] v_even2 = {v_c, 1'b0};
  wire [16:0] v_odd2 = {v2_c, 1'b1};
  wire [16:0] v_pre = (v_even2 < v_odd2) ? v_even2 : v_odd2;
  wire [15:0] qk_prev = qk_i_reg - ONE;
  wire e_k = (k_i_reg < nf_reg);
  // V after every K chunk has been issued: the first QK^T needs the block's
  // keys, PV only comes after the passes, so K gets the AXI read bus first.
  wire e_v = (v_i_reg < nf_reg) & (k_i_reg == nf_reg);
  // QK(j) for j >= 2: pair j - 2 done (its PV, IMP and refetch rows).
  wire pair_done = (pv_c >= qk_prev) & (~imp_en | (imp_c >= qk_prev)) & rf_qk_ok;
  wire e_qk = ~it_done & it_ready & (k_pre >= {1'b0, it_nk}) &
      ((qk_i_reg < 16'd2) | pair_done);
  wire e_p1 = (p1_j < qk_c);
  wire e_flag = nibble & (fl_ops < p1_c);
  wire e_p2 = (p2_ops < (nibble ? flag_c : p1_c));
  wire pv_s = pv_i_reg[0];
  wire [15:0] pv_need = pv_base_reg + {10'd0, sl_ng[pv_s]};
  wire e_pv = (pv_i_reg < qk_c) & (p2_c >= pv_need) & (v_pre >= {1'b0, sl_nk[pv_s]}) &
      rf_pv_ok;
  // IMP(j): the pair's ATT_P2 groups and refetch R1s done, IMP(j-1) done
  // (the delta buffer is updated in pair order).
  wire imp_s = imp_i_reg[0];
  wire [15:0] imp_need = imp_base_reg + {10'd0, sl_ng[imp_s]};
  wire e_imp = imp_en & (imp_i_reg < qk_i_reg) & (p2_c >= imp_need) & (imp_c == imp_i_reg) &
      rf_imp_ok;
  wire e_ts = imp_en & ~ts_i_reg & it_done & (imp_c == qk_i_reg);

  wire go_k = att_cmd_ready[{1'b0, k_chan}] & f_room[PK];
  wire go_v = att_cmd_ready[{1'b0, v_chan}] & f_room[PV];
  // Channel of the next K and V chunk: K_CHAN (port PK) or V_CHAN (PV)
  wire k_on_v = k_i_reg[0];
  wire v_on_k = v_i_reg[0];
  wire go_kc = k_on_v ? go_v : go_k;
  wire go_vc = v_on_k ? go_k : go_v;
  wire go_a = att_cmd_ready[E_ARRAY] & f_room[PA];
  wire go_e = att_cmd_ready[E_VECTOR] & f_room[PE];

  wire p_valid;
  wire offer_valid;
  // No pick in the cycle a failing completion arrives (err_reg follows it);
  // a sub-command picked before it (at most one: P or offer) still issues.
  wire pick_en = run_reg & (setup_reg == 2'd0) & ~err_reg & ~any_err & ~abort_req &
      ~p_valid & ~offer_valid;

  // Pick order of the page: K, V, QK, PV, P1, FLAG, P2, the refetch
  // sub-commands, IMP, TS.
  reg pick;
  reg [TW-1:0] pick_type;
  reg [1:0] pick_port;
  always @* begin
    pick = pick_en;
    pick_type = `NH_AT_K;
    pick_port = PK[1:0];
    if (e_k & go_kc) begin
      pick_type = `NH_AT_K;
      pick_port = k_on_v ? PV[1:0] : PK[1:0];
    end else if (e_v & go_vc) begin
      pick_type = `NH_AT_V;
      pick_port = v_on_k ? PK[1:0] : PV[1:0];
    end else if (e_qk & go_a) begin
      pick_type = `NH_AT_A;
      pick_port = PA[1:0];
    end else if (e_pv & go_a) begin
      pick_type = `NH_AT_PV;
      pick_port = PA[1:0];
    end else if (e_p1 & go_e) begin
      pick_type = `NH_AT_P1;
      pick_port = PE[1:0];
    end else if (e_flag & go_e) begin
      pick_type = `NH_AT_FLAG;
      pick_port = PE[1:0];
    end else if (e_p2 & go_e) begin
      pick_type = `NH_AT_P2U;
      pick_port = PE[1:0];
    end else if (rf_e_kl & go_k) begin
      pick_type = `NH_AT_KL;
    end else if (rf_e_la & go_a) begin
      pick_type = `NH_AT_LA;
      pick_port = PA[1:0];
    end else if (rf_e_r1 & go_e) begin
      pick_type = `NH_AT_R1;
      pick_port = PE[1:0];
    end else if (rf_e_p2r & go_e) begin
      pick_type = `NH_AT_P2H;
      pick_port = PE[1:0];
    end else if (rf_e_pvr & go_a) begin
      pick_type = `NH_AT_PVL;
      pick_port = PA[1:0];
    end else if (e_imp & go_e) begin
      pick_type = `NH_AT_IMP;
      pick_port = PE[1:0];
    end else if (e_ts & go_e) begin
      pick_type = `NH_AT_TS;
      pick_port = PE[1:0];
    end else begin
      pick = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Fields of the picked sub-command: a fetch chunk, a pair (from the walk
  // for QK^T, from the slot table for the others), a row group of a pass or
  // a flagged row of the refetch queue.
  // ---------------------------------------------------------------------
  // Mask of the first n rows
  function automatic [31:0] rows_mask;
    input [5:0] n;
    begin
      rows_mask = (n >= 6'd32) ? 32'hFFFF_FFFF : ((32'd1 << n[4:0]) - 32'd1);
    end
  endfunction

  wire [15:0] f_idx = (pick_type == `NH_AT_K) ? k_i_reg : v_i_reg;
  wire f_last = (f_idx == nf_reg - ONE);
  // Row groups of the three pass walks: rows of the group, last group of
  // its pair when at most VR rows remain.
  // ATT_P2 of a group: its flagged rows are left out (pq = 0 with MANY).
  wire [QB-1:0] p2_f = (p2_s ? rf_f1 : rf_f0) >> p2_r0;
  wire [31:0] p2_f32 = {{(32 - QB) {1'b0}}, p2_f} & rows_mask(p2_rows);
  wire [31:0] g_soff_step = tp << (VRL + 2);
  wire [31:0] g_poff_step = tp << VRL;

  reg pick_s;
  reg [15:0] pick_first;
  reg [15:0] pick_n;
  reg [`NH_AXI_ADDR_W-1:0] pick_mem;
  reg [31:0] pick_spad;
  reg [5:0] pick_rows;
  reg [5:0] pick_r0;
  reg [31:0] pick_soff;
  reg [31:0] pick_poff;
  reg [31:0] pick_qrow;
  reg [31:0] pick_orow;
  reg [3:0] pick_h;
  reg pick_hd;
  wire pick_alt = ((pick_type == `NH_AT_K) | (pick_type == `NH_AT_V)) & f_idx[0];
  reg [31:0] pick_rmask;
  reg pick_many;
  reg [15:0] pick_aux;
  always @* begin
    pick_s = 1'b0;
    pick_first = f_idx << RCL;
    pick_n = f_last ? nflast_reg : RC16;
    pick_mem = (pick_type == `NH_AT_K) ? (kl_tok ? k_addr : k_mem_reg) :
        (kl_tok ? v_addr : v_mem_reg);
    pick_spad = (pick_type == `NH_AT_K) ? k_spad_reg : v_spad_reg;
    pick_rows = 6'd1;
    pick_r0 = 6'd0;
    pick_soff = 32'd0;
    pick_poff = 32'd0;
    pick_qrow = 32'd0;
    pick_orow = 32'd0;
    pick_h = 4'd0;
    pick_hd = 1'b0;
    pick_rmask = 32'd1;
    pick_many = causal;
    pick_aux = 16'd0;
    case (pick_type)
      `NH_AT_KL: begin
        pick_s = rf_kl_slot;
        pick_first = rf_kl_first;
        pick_n = rf_kl_n;
        pick_mem = rf_kl_mem;
        pick_spad = rf_kl_spad;
        pick_h = rf_kl_head;
      end
      `NH_AT_A: begin
        pick_s = qk_i_reg[0];
        pick_h = it_h;
        pick_hd = 1'b1;
        pick_rows = it_qb;
        pick_n = it_nb;
        pick_qrow = it_qrow;
      end
      `NH_AT_PV: begin
        pick_s = pv_s;
        pick_h = sl_h[pv_s];
        pick_hd = 1'b1;
        pick_rows = sl_qb[pv_s];
        pick_n = sl_nb[pv_s];
        pick_orow = sl_orow[pv_s];
      end
      `NH_AT_P1: begin
        pick_s = p1_s;
        pick_rows = p1_rows;
        pick_r0 = p1_r0;
        pick_soff = p1_soff;
        pick_n = sl_nb[p1_s];
        pick_rmask = rows_mask(p1_rows);
      end
      `NH_AT_FLAG: begin
        pick_s = fl_s;
        pick_rows = fl_rows;
        pick_r0 = fl_r0;
        pick_rmask = rows_mask(fl_rows);
        pick_many = 1'b0;
      end
      `NH_AT_P2U: begin
        pick_s = p2_s;
        pick_rows = p2_rows;
        pick_r0 = p2_r0;
        pick_soff = p2_soff;
        pick_poff = p2_poff;
        pick_n = sl_nb[p2_s];
        pick_rmask = rows_mask(p2_rows) & ~p2_f32;
        pick_many = causal | (p2_f32 != 32'd0);
      end
      `NH_AT_LA: begin
        pick_s = rf_la_slot;
        pick_n = sl_nb[rf_la_slot];
        pick_qrow = rf_la_qaddr;
      end
      `NH_AT_R1: begin
        pick_s = rf_r1_slot;
        pick_r0 = rf_r1_row;
        pick_soff = rf_r1_soff;
        pick_n = sl_nb[rf_r1_slot];
      end
      `NH_AT_P2H: begin
        pick_s = rf_p2r_slot;
        pick_r0 = rf_p2r_row;
        pick_soff = rf_p2r_soff;
        pick_poff = rf_p2r_poff;
        pick_n = sl_nb[rf_p2r_slot];
      end
      `NH_AT_PVL: begin
        pick_s = rf_pvr_slot;
        pick_h = sl_h[rf_pvr_slot];
        pick_poff = rf_pvr_poff;
        pick_orow = rf_pvr_orow;
        pick_n = sl_nb[rf_pvr_slot];
        pick_aux = sl_kpvr[rf_pvr_slot];
      end
      `NH_AT_IMP: begin
        pick_s = imp_s;
        pick_rows = sl_qb[imp_s];
        pick_n = sl_nb[imp_s];
        pick_rmask = rows_mask(sl_qb[imp_s]);
        pick_many = 1'b1;
        pick_aux = sl_init[imp_s];
      end
      `NH_AT_TS: begin
        pick_n = kept;
        pick_many = 1'b1;
        // Every position a pair reached holds its delta; with no pair
        // nothing is read (every update +0).
        pick_aux = (qk_i_reg == 16'd0) ? 16'd0 : nmax_reg;
      end
      default: pick_s = 1'b0;
    endcase
  end

  // Slot of the pair-level fields (QP_b): from the walk for QK^T
  wire [16:0] pick_qp = (pick_type == `NH_AT_A) ? it_qp : sl_qp[pick_s];

  assign f_in = {pick_type, 1'b0, (pick_type == `NH_AT_KL) ? rf_kl_head : 4'd0};
  assign f_push = {4{pick}} & (4'b0001 << pick_port);

  // ---------------------------------------------------------------------
  // P register, descriptor build, offer register (nh_attn_many_desc)
  // ---------------------------------------------------------------------
  // h*D: the head's block of a Q row, of the K and V regions and of an O row
  wire [31:0] head_d = pick_hd ? ({28'd0, pick_h} << dim_log) : 32'd0;

  nh_attn_many_desc u_desc (
      .clk       (clk),
      .rst       (rst),
      .clear     (abort_req | start),
      .abort_req (abort_req),
      .pick      (pick),
      .pick_type    (pick_type),
      .pick_first   (pick_first),
      .pick_alt     (pick_alt),
      .pick_n       (pick_n),
      .pick_mem     (pick_mem),
      .pick_spad    (pick_spad),
      .pick_slot    (pick_s),
      .pick_rows    (pick_rows),
      .pick_r0      (pick_r0),
      .pick_soff    (pick_soff),
      .pick_poff    (pick_poff),
      .pick_qp      (pick_qp),
      .pick_head    (pick_h),
      .pick_head_d  (head_d),
      .pick_qrow    (pick_qrow),
      .pick_orow    (pick_orow),
      .pick_rmask   (pick_rmask),
      .pick_many    (pick_many),
      .pick_aux     (pick_aux),
      .job       (job),
      .kl_slot   (kl_slot),
      .kl_tok    (kl_tok),
      .pruned    (pruned),
      .causal    (causal),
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
      .k_tstride (k_tstride),
      .v_tstride (v_tstride),
      .o_stride  (o_stride),
      .scale     (scale),
      .l_thr     (l_thr),
      .k_zp      (k_zp),
      .v_zp      (v_zp),
      .out_zp    (out_zp),
      .slot_addr (slot_addr),
      .kreg      (kreg),
      .vreg      (vreg),
      .sb0       (sb0),
      .sb1       (sb1),
      .st0       (st0),
      .st1       (st1),
      .pb0       (pb0),
      .pb1       (pb1),
      .recq      (recq),
      .recv      (recv),
      .recd      (recd),
      .dlt       (dlt),
      .lpb       (lpb),
      .lsb       (lsb),
      .e_bytes   (e_bytes),
      .ek_bytes  (ek_bytes),
      .ks_bytes  (ks_bytes),
      .tp        (tp),
      .att_cmd_valid(att_cmd_valid),
      .att_cmd_ready(att_cmd_ready),
      .att_cmd_desc (att_cmd_desc),
      .p_valid      (p_valid),
      .offer_valid  (offer_valid)
  );

  // ---------------------------------------------------------------------
  // Counters and running addresses: issue at the pick
  // ---------------------------------------------------------------------
  wire pick_k = pick & (pick_type == `NH_AT_K);
  wire pick_v = pick & (pick_type == `NH_AT_V);
  assign pick_qk = pick & (pick_type == `NH_AT_A);
  wire pick_pv = pick & (pick_type == `NH_AT_PV);
  wire pick_p1 = pick & (pick_type == `NH_AT_P1);
  wire pick_fl = pick & (pick_type == `NH_AT_FLAG);
  wire pick_p2 = pick & (pick_type == `NH_AT_P2U);
  wire pick_imp = pick & (pick_type == `NH_AT_IMP);
  wire pick_ts = pick & (pick_type == `NH_AT_TS);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      k_i_reg <= 16'd0;
      v_i_reg <= 16'd0;
      qk_i_reg <= 16'd0;
      pv_i_reg <= 16'd0;
      imp_i_reg <= 16'd0;
      ts_i_reg <= 1'b0;
    end else begin
      if (pick_k) k_i_reg <= k_i_reg + ONE;
      if (pick_v) v_i_reg <= v_i_reg + ONE;
      if (pick_qk) qk_i_reg <= qk_i_reg + ONE;
      if (pick_pv) pv_i_reg <= pv_i_reg + ONE;
      if (pick_imp) imp_i_reg <= imp_i_reg + ONE;
      if (pick_ts) ts_i_reg <= 1'b1;
    end
  end

  // Row-group walks of the three passes (nh_attn_many_gw)
  nh_attn_many_gw #(
      .VR(VR)
  ) u_gw_p1 (
      .clk      (clk),
      .rst      (rst),
      .clear    (abort_req | start),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_p1),
      .j        (p1_j),
      .ops      (p1_ops),
      .slot     (p1_s),
      .rows     (p1_rows),
      .r0       (p1_r0),
      .soff     (p1_soff),
      .poff     (p1_poff),
      .last     (p1_last)
  );

  nh_attn_many_gw #(
      .VR(VR)
  ) u_gw_flag (
      .clk      (clk),
      .rst      (rst),
      .clear    (abort_req | start),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_fl),
      .j        (fl_j),
      .ops      (fl_ops),
      .slot     (fl_s),
      .rows     (fl_rows),
      .r0       (fl_r0),
      .soff     (fl_soff),
      .poff     (fl_poff),
      .last     (fl_last)
  );

  nh_attn_many_gw #(
      .VR(VR)
  ) u_gw_p2 (
      .clk      (clk),
      .rst      (rst),
      .clear    (abort_req | start),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_p2),
      .j        (p2_j),
      .ops      (p2_ops),
      .slot     (p2_s),
      .rows     (p2_rows),
      .r0       (p2_r0),
      .soff     (p2_soff),
      .poff     (p2_poff),
      .last     (p2_last)
  );

  // Outputs of the walks that P1 and FLAG do not use
  wire unused_gw = ^{p1_ops, p1_poff, fl_j, p2_j, fl_soff, fl_poff, p1_last, fl_last, p2_last};

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      pv_base_reg <= 16'd0;
      imp_base_reg <= 16'd0;
    end else begin
      if (pick_pv) pv_base_reg <= pv_need;
      if (pick_imp) imp_base_reg <= imp_need;
    end
  end

  // Dense fetches walk memory by RC tokens per chunk; both regions are
  // filled chunk after chunk (rows KS or E apart).
  always @(posedge clk) begin
    if (start) begin
      k_mem_reg <= k_addr;
      v_mem_reg <= v_addr;
      k_spad_reg <= kreg;
      v_spad_reg <= vreg;
    end else begin
      if (pick_k) begin
        k_mem_reg <= k_mem_reg + ({24'd0, k_tstride} << RCL);
        k_spad_reg <= k_spad_reg + ({16'd0, ks_bytes} << RCL);
      end
      if (pick_v) begin
        v_mem_reg <= v_mem_reg + ({24'd0, v_tstride} << RCL);
        v_spad_reg <= v_spad_reg + ({16'd0, e_bytes} << RCL);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Refetch queue of the flagged rows
  // ---------------------------------------------------------------------
  wire pick_kl = pick & (pick_type == `NH_AT_KL);
  wire pick_la = pick & (pick_type == `NH_AT_LA);
  wire pick_r1 = pick & (pick_type == `NH_AT_R1);
  wire pick_p2r = pick & (pick_type == `NH_AT_P2H);
  wire pick_pvr = pick & (pick_type == `NH_AT_PVL);
  wire [VR-1:0] flag_rows = att_flag[VR-1:0];

  nh_attn_many_rfq #(
      .QB (QB),
      .VR (VR),
      .RCL(RCL)
  ) u_rfq (
      .clk       (clk),
      .rst       (rst),
      .clear     (abort_req | start),
      .nibble    (nibble & run_reg),
      .flag_valid(att_flag_valid),
      .flag_rows (flag_rows),
      .qk_pick   (pick_qk),
      .qk_slot   (qk_i_reg[0]),
      .sl_qb0    (sl_qb[0]),
      .sl_qb1    (sl_qb[1]),
      .sl_h0     (sl_h[0]),
      .sl_h1     (sl_h[1]),
      .sl_nb0    (sl_nb[0]),
      .sl_nb1    (sl_nb[1]),
      .sl_nk0    (sl_nk[0]),
      .sl_nk1    (sl_nk[1]),
      .sl_qrow0  (sl_qrow[0]),
      .sl_qrow1  (sl_qrow[1]),
      .sl_orow0  (sl_orow[0]),
      .sl_orow1  (sl_orow[1]),
      .dim_log   (dim_log),
      .kl_tok    (kl_tok),
      .e_bytes   (e_bytes),
      .k_tstride (k_tstride),
      .o_stride  (o_stride),
      .tp        (tp),
      .klo_addr  (klo_addr),
      .lpb       (lpb),
      .qk_i      (qk_i_reg),
      .pv_i      (pv_i_reg),
      .imp_i     (imp_i_reg),
      .pv_c      (pv_c),
      .kl_c      (kl_c),
      .la_c      (la_c),
      .r1_c      (r1_c),
      .p2r_c     (p2r_c),
      .pvr_c     (pvr_c),
      .one_head  (one_head),
      .take_kl   (pick_kl),
      .take_la   (pick_la),
      .take_r1   (pick_r1),
      .take_p2r  (pick_p2r),
      .take_pvr  (pick_pvr),
      .e_kl      (rf_e_kl),
      .e_la      (rf_e_la),
      .e_r1      (rf_e_r1),
      .e_p2r     (rf_e_p2r),
      .e_pvr     (rf_e_pvr),
      .f_mask0   (rf_f0),
      .f_mask1   (rf_f1),
      .kl_slot   (rf_kl_slot),
      .kl_head   (rf_kl_head),
      .kl_mem    (rf_kl_mem),
      .kl_spad   (rf_kl_spad),
      .kl_first  (rf_kl_first),
      .kl_n      (rf_kl_n),
      .la_slot   (rf_la_slot),
      .la_qaddr  (rf_la_qaddr),
      .r1_slot   (rf_r1_slot),
      .r1_row    (rf_r1_row),
      .r1_soff   (rf_r1_soff),
      .p2r_slot  (rf_p2r_slot),
      .p2r_row   (rf_p2r_row),
      .p2r_soff  (rf_p2r_soff),
      .p2r_poff  (rf_p2r_poff),
      .pvr_slot  (rf_pvr_slot),
      .pvr_poff  (rf_pvr_poff),
      .pvr_orow  (rf_pvr_orow),
      .qk_ok     (rf_qk_ok),
      .pv_ok     (rf_pv_ok),
      .imp_ok    (rf_imp_ok),
      .rf_done   (rf_done)
  );

  // ---------------------------------------------------------------------
  // Run, error and end of the command
  // ---------------------------------------------------------------------
  wire all_done = it_done & (pv_c == qk_i_reg) & (k_i_reg == nf_reg) & (v_i_reg == nf_reg) &
      (~imp_en | ((imp_c == qk_i_reg) & (ts_c != 16'd0))) & rf_done;
  wire quiet = ~outstanding & ~p_valid & ~offer_valid;
  wire finish = run_reg & (setup_reg == 2'd0) & quiet & (err_reg | all_done);
  wire [`NH_AXI_ADDR_W-1:0] refetch_addr = klo_addr +
      ({{(`NH_AXI_ADDR_W - 4) {1'b0}}, err_head} << (dim_log - 3'd1));

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
      setup_reg <= 2'd0;
      err_reg <= 1'b0;
      err_st_reg <= `NH_ST_OK;
    end else if (start) begin
      run_reg <= 1'b1;
      setup_reg <= 2'd3;
      err_reg <= 1'b0;
      err_st_reg <= `NH_ST_OK;
    end else begin
      if (setup_reg != 2'd0) begin
        setup_reg <= setup_reg - 2'd1;
      end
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
      refetch_err <= any_err & ~err_reg & kl_axi_err & run_reg;
      progress <= pick | any_pop;
    end
  end

  always @(posedge clk) begin
    if (any_err && !err_reg) begin
      refetch_info <= refetch_addr;
    end
  end

  wire unused_fields = ^{nmax_rc[RCL-1:0], nf_shift[16]};

endmodule
