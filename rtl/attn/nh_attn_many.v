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
// j. The pair walk (nh_attn_many_pair) writes the pair's block fields into
// a two-entry slot table that the later streams read. Pick
// (nh_attn_many_pick) -> P register (nh_attn_many_desc) -> the shared offer
// register, one sub-command per three cycles at most. Completions: the
// shared nh_attn_cpl gives the counters; a nonzero status stops issuing;
// done pulses once nothing is outstanding, with the first nonzero status
// (refetch_err for a failed low-plane fetch). Abort: state clears.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer RCL        = 5,
    parameter integer MAX_HEADS  = 16,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W       = 20
) (
    // Clock, reset, abort
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       abort_req,
    // Command start and fields (stable while running)
    input  wire                       start,
    input  wire                       kl_tok,
    input  wire                       causal,
    input  wire                       nibble,
    input  wire                       imp_en,
    input  wire [                1:0] k_chan,
    input  wire [                1:0] v_chan,
    input  wire [                2:0] dim_log,
    input  wire [               15:0] kept,
    input  wire [               15:0] kept_heads,
    input  wire [               15:0] nq,
    input  wire [               15:0] q_pos0,
    input  wire [               15:0] k_tstride,
    input  wire [ `NH_AXI_ADDR_W-1:0] klo_addr,
    input  wire [               31:0] q_addr,
    input  wire [               31:0] o_addr,
    input  wire [               31:0] o_stride,
    // Work area: K and V regions, low-plane buffer; row sizes
    input  wire [               31:0] kreg,
    input  wire [               31:0] vreg,
    input  wire [               31:0] lpb,
    input  wire [               15:0] e_bytes,
    input  wire [               15:0] ks_bytes,
    input  wire [               31:0] tp,
    // K and V chunk streams (nh_attn_fetch): chunks issued, memory address
    // of the next chunk, chunks taken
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
    // Completion tracking (nh_attn_cpl): issued types, FIFO room, anything
    // outstanding, a failing completion in this cycle, completion counters
    output wire [                3:0] push,
    output wire [ `NH_AT_TYPE_W+4:0] push_data,
    input  wire [                3:0] room,
    input  wire                       outstanding,
    input  wire                       any_err,
    input  wire [               15:0] k_c,
    input  wire [               15:0] kl_c,
    input  wire [               15:0] v_c,
    // K chunks completed on V_CHAN and V chunks on K_CHAN (the odd chunks,
    // which alternate between the two channels)
    input  wire [               15:0] k2_c,
    input  wire [               15:0] v2_c,
    input  wire [               15:0] qk_c,
    input  wire [               15:0] la_c,
    input  wire [               15:0] pv_c,
    input  wire [               15:0] pvr_c,
    input  wire [               15:0] p1_c,
    input  wire [               15:0] r1_c,
    input  wire [               15:0] p2r_c,
    input  wire [               15:0] flag_c,
    input  wire [               15:0] p2_c,
    input  wire [               15:0] imp_c,
    input  wire [               15:0] ts_c,
    // P register (nh_attn_many_desc) and shared offer register busy
    input  wire                       p_valid,
    input  wire                       offer_valid,
    // Picked sub-command and its fields (into the P register)
    output wire                       pick,
    output wire [  `NH_AT_TYPE_W-1:0] pick_type,
    output wire [               15:0] pick_first,
    output wire                       pick_alt,
    output wire [               15:0] pick_n,
    output wire [ `NH_AXI_ADDR_W-1:0] pick_mem,
    output wire [               31:0] pick_spad,
    output wire                       pick_slot,
    output wire [                5:0] pick_rows,
    output wire [                5:0] pick_r0,
    output wire [               31:0] pick_soff,
    output wire [               31:0] pick_poff,
    output wire [               16:0] pick_qp,
    output wire [                3:0] pick_head,
    output wire [               31:0] pick_head_d,
    output wire [               31:0] pick_qrow,
    output wire [               31:0] pick_orow,
    output wire [               31:0] pick_rmask,
    output wire                       pick_many,
    output wire [               15:0] pick_aux,
    // Error state of the command (nh_attn_status); run and its end
    input  wire                       err,
    output wire                       running,
    output wire                       finish
);

  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);
  // Row group of the VEC passes: the largest power of two of at most
  // min(QB, MAX_HEADS) rows
  localparam integer VR_MAX = (QB < MAX_HEADS) ? QB : MAX_HEADS;
  localparam integer VRL = $clog2(VR_MAX + 1) - 1;
  localparam integer VR = 1 << VRL;
  localparam integer RC = 1 << RCL;
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] RC16 = RC[15:0];
  localparam [16:0] RC_M1 = RC[16:0] - 17'd1;

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || RCL < QBL || RCL < 3 || MAX_HEADS > 16 ||
        MAX_HEADS < 1 || SA_W > 31 || SA_W < 8) begin : g_check_params
      $fatal(1, "nh_attn_many: power-of-two blocks of 4..32 rows, RC >= blocks, 1..16 heads");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Run state and setup: keys fetched for the command (n_max), its fetch
  // chunks and the length of the last one
  // ---------------------------------------------------------------------
  reg run_reg;
  reg [1:0] setup_reg;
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
      .QB  (QB),
      .VRL (VRL),
      .RCL (RCL),
      .SA_W(SA_W)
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
  reg [15:0] pv_i_reg, imp_i_reg;
  reg ts_i_reg;
  // PV and IMP count the row groups of the pairs before their own.
  reg [15:0] pv_base_reg, imp_base_reg;
  reg [SA_W-1:0] k_spad_reg, v_spad_reg;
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
  wire e_k = (k_i < nf_reg);
  // V after every K chunk has been issued: the first QK^T needs the block's
  // keys, PV only comes after the passes, so K gets the AXI read bus first.
  wire e_v = (v_i < nf_reg) & (k_i == nf_reg);
  // QK(j) for j >= 2: pair j - 2 done (its PV, IMP and refetch rows).
  wire pair_done = (pv_c >= qk_prev) & (~imp_en | (imp_c >= qk_prev)) & rf_qk_ok;
  wire e_qk = ~it_done & it_ready & (k_pre >= {1'b0, it_nk}) &
      ((qk_i_reg < 16'd2) | pair_done);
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

  // No pick in the cycle a failing completion arrives (err follows it);
  // a sub-command picked before it (at most one: P or offer) still issues.
  wire pick_en = run_reg & (setup_reg == 2'd0) & ~err & ~any_err & ~abort_req &
      ~p_valid & ~offer_valid;

  nh_attn_many_pick #(
      .QB  (QB),
      .VRL (VRL),
      .RCL (RCL),
      .SA_W(SA_W)
  ) u_pick (
      .clk          (clk),
      .rst          (rst),
      .clear        (abort_req | start),
      .pick_en      (pick_en),
      .e_k          (e_k),
      .e_v          (e_v),
      .e_qk         (e_qk),
      .e_pv         (e_pv),
      .e_imp        (e_imp),
      .e_ts         (e_ts),
      .rf_e_kl      (rf_e_kl),
      .rf_e_la      (rf_e_la),
      .rf_e_r1      (rf_e_r1),
      .rf_e_p2r     (rf_e_p2r),
      .rf_e_pvr     (rf_e_pvr),
      .att_cmd_ready(att_cmd_ready),
      .room         (room),
      .qk_c         (qk_c),
      .p1_c         (p1_c),
      .flag_c       (flag_c),
      .causal       (causal),
      .nibble       (nibble),
      .k_chan       (k_chan),
      .v_chan       (v_chan),
      .dim_log      (dim_log),
      .kept         (kept),
      .tp           (tp),
      .k_i          (k_i),
      .v_i          (v_i),
      .nf           (nf_reg),
      .nflast       (nflast_reg),
      .k_mem        (k_mem),
      .v_mem        (v_mem),
      .k_spad       ({{(32 - SA_W) {1'b0}}, k_spad_reg}),
      .v_spad       ({{(32 - SA_W) {1'b0}}, v_spad_reg}),
      .nmax         (nmax_reg),
      .qk_i         (qk_i_reg),
      .pv_s         (pv_s),
      .imp_s        (imp_s),
      .it_h         (it_h),
      .it_qb        (it_qb),
      .it_qp        (it_qp),
      .it_nb        (it_nb),
      .it_qrow      (it_qrow),
      .sl_h0        (sl_h[0]),
      .sl_h1        (sl_h[1]),
      .sl_qb0       (sl_qb[0]),
      .sl_qb1       (sl_qb[1]),
      .sl_qp0       (sl_qp[0]),
      .sl_qp1       (sl_qp[1]),
      .sl_nb0       (sl_nb[0]),
      .sl_nb1       (sl_nb[1]),
      .sl_orow0     (sl_orow[0]),
      .sl_orow1     (sl_orow[1]),
      .sl_init0     (sl_init[0]),
      .sl_init1     (sl_init[1]),
      .sl_kpvr0     (sl_kpvr[0]),
      .sl_kpvr1     (sl_kpvr[1]),
      .rf_f0        (rf_f0),
      .rf_f1        (rf_f1),
      .rf_kl_slot   (rf_kl_slot),
      .rf_kl_head   (rf_kl_head),
      .rf_kl_mem    (rf_kl_mem),
      .rf_kl_spad   (rf_kl_spad),
      .rf_kl_first  (rf_kl_first),
      .rf_kl_n      (rf_kl_n),
      .rf_la_slot   (rf_la_slot),
      .rf_la_qaddr  (rf_la_qaddr),
      .rf_r1_slot   (rf_r1_slot),
      .rf_r1_row    (rf_r1_row),
      .rf_r1_soff   (rf_r1_soff),
      .rf_p2r_slot  (rf_p2r_slot),
      .rf_p2r_row   (rf_p2r_row),
      .rf_p2r_soff  (rf_p2r_soff),
      .rf_p2r_poff  (rf_p2r_poff),
      .rf_pvr_slot  (rf_pvr_slot),
      .rf_pvr_poff  (rf_pvr_poff),
      .rf_pvr_orow  (rf_pvr_orow),
      .pick         (pick),
      .pick_type    (pick_type),
      .pick_first   (pick_first),
      .pick_alt     (pick_alt),
      .pick_n       (pick_n),
      .pick_mem     (pick_mem),
      .pick_spad    (pick_spad),
      .pick_slot    (pick_slot),
      .pick_rows    (pick_rows),
      .pick_r0      (pick_r0),
      .pick_soff    (pick_soff),
      .pick_poff    (pick_poff),
      .pick_qp      (pick_qp),
      .pick_head    (pick_head),
      .pick_head_d  (pick_head_d),
      .pick_qrow    (pick_qrow),
      .pick_orow    (pick_orow),
      .pick_rmask   (pick_rmask),
      .pick_many    (pick_many),
      .pick_aux     (pick_aux),
      .push         (push),
      .push_data    (push_data)
  );

  // ---------------------------------------------------------------------
  // Counters and running addresses: issue at the pick
  // ---------------------------------------------------------------------
  assign take_k = pick & (pick_type == `NH_AT_K);
  assign take_v = pick & (pick_type == `NH_AT_V);
  assign pick_qk = pick & (pick_type == `NH_AT_A);
  wire pick_pv = pick & (pick_type == `NH_AT_PV);
  wire pick_imp = pick & (pick_type == `NH_AT_IMP);
  wire pick_ts = pick & (pick_type == `NH_AT_TS);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      qk_i_reg <= 16'd0;
      pv_i_reg <= 16'd0;
      imp_i_reg <= 16'd0;
      ts_i_reg <= 1'b0;
    end else begin
      if (pick_qk) qk_i_reg <= qk_i_reg + ONE;
      if (pick_pv) pv_i_reg <= pv_i_reg + ONE;
      if (pick_imp) imp_i_reg <= imp_i_reg + ONE;
      if (pick_ts) ts_i_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      pv_base_reg <= 16'd0;
      imp_base_reg <= 16'd0;
    end else begin
      if (pick_pv) pv_base_reg <= pv_need;
      if (pick_imp) imp_base_reg <= imp_need;
    end
  end

  // Both regions are filled chunk after chunk (rows KS or E apart); the
  // memory addresses of the chunks are nh_attn_fetch's.
  wire [31:0] ks_chunk = {16'd0, ks_bytes} << RCL;
  wire [31:0] e_chunk = {16'd0, e_bytes} << RCL;
  always @(posedge clk) begin
    if (start) begin
      k_spad_reg <= kreg[SA_W-1:0];
      v_spad_reg <= vreg[SA_W-1:0];
    end else begin
      if (take_k) k_spad_reg <= k_spad_reg + ks_chunk[SA_W-1:0];
      if (take_v) v_spad_reg <= v_spad_reg + e_chunk[SA_W-1:0];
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
      .QB  (QB),
      .VR  (VR),
      .RCL (RCL),
      .SA_W(SA_W)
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
  wire all_done = it_done & (pv_c == qk_i_reg) & (k_i == nf_reg) & (v_i == nf_reg) &
      (~imp_en | ((imp_c == qk_i_reg) & (ts_c != 16'd0))) & rf_done;
  wire quiet = ~outstanding & ~p_valid & ~offer_valid;
  assign finish = run_reg & (setup_reg == 2'd0) & quiet & (err | all_done);

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
      setup_reg <= 2'd0;
    end else if (start) begin
      run_reg <= 1'b1;
      setup_reg <= 2'd3;
    end else begin
      if (setup_reg != 2'd0) begin
        setup_reg <= setup_reg - 2'd1;
      end
      if (finish) begin
        run_reg <= 1'b0;
      end
    end
  end

  wire unused_fields = ^{nmax_rc[RCL-1:0], nf_shift[16], kreg[31:SA_W], vreg[31:SA_W],
                         ks_chunk[31:SA_W], e_chunk[31:SA_W]};

endmodule
