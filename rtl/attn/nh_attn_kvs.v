// nh_attn_kvs: scheduler of MANY with K and V streamed (KV_STREAM). Walks
// the pairs (block, kept head) with nh_attn_many_pair, one pair at a time;
// per pair the chunk sequence u = 0 .. 2*N_b - 1 (pass 1, then pass 2) of
// K fetches and QK^T, the steps of each pass (ATT_P1, then ATT_P2, per row
// group; with CAUSAL the last two chunks form one step when the last one
// starts after QP_b), the V fetches and the grouped PV per chunk (ACC_C
// after the first). Every issue rule is a compare of the pair's issued and
// completed counts (completion counters minus their value at the pair's
// start). Latency: pick to P register one cycle (nh_attn_kvs_desc), one
// pick every three cycles at most; a pair starts once the previous one is
// quiet, its fields valid three cycles later. Handshakes: push only with
// room; picks only while the P register and the offer are empty; no pick
// in the cycle of a failing completion or after err. Abort: state clears.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_kvs #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer RCL        = 5,
    parameter integer MAX_HEADS  = 16,
    parameter integer MAX_TOKENS = 4096,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W       = 20
) (
    // Clock, reset, abort, command start
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       abort_req,
    input  wire                       start,
    // Command fields (stable while running)
    input  wire                       causal,
    input  wire                       kl_tok,
    input  wire [                1:0] k_chan,
    input  wire [                1:0] v_chan,
    input  wire [                2:0] dim_log,
    input  wire [               15:0] kept,
    input  wire [               15:0] kept_heads,
    input  wire [               15:0] nq,
    input  wire [               15:0] q_pos0,
    input  wire [               15:0] k_tstride,
    input  wire [               15:0] v_tstride,
    input  wire [ `NH_AXI_ADDR_W-1:0] k_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_addr,
    input  wire [               31:0] q_addr,
    input  wire [               31:0] o_addr,
    input  wire [               31:0] o_stride,
    input  wire [               15:0] e_bytes,
    // Owned engines' ready
    input  wire [   `NH_AT_OWN_W-1:0] att_cmd_ready,
    // Completion tracking (nh_attn_cpl)
    output wire [                3:0] push,
    output wire [ `NH_AT_TYPE_W+4:0] push_data,
    input  wire [                3:0] room,
    input  wire                       outstanding,
    input  wire                       any_err,
    input  wire [               15:0] k_c,
    input  wire [               15:0] v_c,
    input  wire [               15:0] qk_c,
    input  wire [               15:0] p1_c,
    input  wire [               15:0] p2_c,
    input  wire [               15:0] pv_c,
    // P register and offer state
    input  wire                       p_valid,
    input  wire                       offer_valid,
    // Picked sub-command (to nh_attn_kvs_desc)
    output wire                       pick,
    output reg  [ `NH_AT_TYPE_W-1:0] pick_type,
    output reg  [               15:0] pick_c,
    output reg  [               15:0] pick_n,
    output reg                        pick_buf,
    output reg  [`NH_AXI_ADDR_W-1:0] pick_mem,
    output reg  [                1:0] pick_off,
    output reg  [                5:0] pick_rows,
    output wire [                5:0] pick_r0,
    output wire [               16:0] pick_qpos,
    output wire                       pick_init,
    output wire                       pick_last,
    output wire                       pick_acc,
    output wire [               31:0] pick_qrow,
    output wire [               31:0] pick_orow,
    output wire [               31:0] pick_head_d,
    // Error state, run, end of the command
    input  wire                       err,
    output wire                       running,
    output wire                       finish
);

  localparam integer QB = ARRAY_ROWS;
  localparam integer QBL = $clog2(QB);
  // Row group of the VEC passes, as in MANY
  localparam integer VR_MAX = (QB < MAX_HEADS) ? QB : MAX_HEADS;
  localparam integer VRL = $clog2(VR_MAX + 1) - 1;
  localparam integer VR = 1 << VRL;
  localparam integer RC = 1 << RCL;
  // Widths of the pair's chunk counts (the sequence u < 2*N_b, N_b at most
  // ceil(MAX_TOKENS / RC)) and of its VEC operation counts (G_j per step)
  localparam integer NCMAX = (MAX_TOKENS + RC - 1) / RC;
  localparam integer CW = $clog2(2 * NCMAX + 2);
  localparam integer EW = $clog2((NCMAX + 1) * (QB / VR) + 1) + 1;
  localparam [CW-1:0] ONE = 1;
  localparam [CW-1:0] TWO = 2;
  localparam [15:0] RC16 = RC[15:0];
  localparam [5:0] VR6 = VR[5:0];
  localparam [2:0] P_SETTLE = 3'd3;
  // Logical ports of the completion tracking
  localparam integer PK = 0;
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  // Score and P buffer offsets of a chunk: 0, RC or 2*RC positions
  localparam [1:0] OFF_0 = 2'd0;
  localparam [1:0] OFF_RC = 2'd1;
  localparam [1:0] OFF_2RC = 2'd2;

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || RCL < QBL || RCL < 3 || MAX_HEADS > 16 ||
        MAX_HEADS < 1 || SA_W > 31 || SA_W < 8 || MAX_TOKENS < 1 || MAX_TOKENS > 65535 ||
        CW > 15 || EW > 15) begin : g_check_params
      $fatal(1, "nh_attn_kvs: power-of-two blocks of 4..32 rows, RC >= blocks, 1..16 heads");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------
  reg run_reg;
  reg [1:0] setup_reg;
  reg pair_reg;
  reg [2:0] psettle_reg;
  assign running = run_reg;
  wire quiet = ~outstanding & ~p_valid & ~offer_valid;

  // ---------------------------------------------------------------------
  // Pair walk (the slot table's entry 0 holds the running pair)
  // ---------------------------------------------------------------------
  wire it_done;
  wire it_ready;
  wire [3:0] it_h;
  wire [5:0] it_qb;
  wire [16:0] it_qp;
  wire [15:0] it_nb;
  wire [15:0] it_nk;
  wire [31:0] it_qrow;
  wire [3:0] sl_h0;
  wire [3:0] sl_h1;
  wire [5:0] sl_qb0;
  wire [5:0] sl_qb1;
  wire [5:0] sl_ng0;
  wire [5:0] sl_ng1;
  wire [16:0] sl_qp0;
  wire [16:0] sl_qp1;
  wire [15:0] sl_nb0;
  wire [15:0] sl_nb1;
  wire [15:0] sl_nk0;
  wire [15:0] sl_nk1;
  wire [31:0] sl_qrow0;
  wire [31:0] sl_qrow1;
  wire [31:0] sl_orow0;
  wire [31:0] sl_orow1;
  wire [15:0] sl_init0;
  wire [15:0] sl_init1;
  wire [15:0] sl_kpvr0;
  wire [15:0] sl_kpvr1;
  wire pair_go = run_reg & (setup_reg == 2'd0) & ~pair_reg & it_ready & ~it_done & ~err &
      ~any_err & ~abort_req & quiet;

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
      .pick_qk   (pair_go),
      .qk_slot   (1'b0),
      .it_done   (it_done),
      .it_ready  (it_ready),
      .it_h      (it_h),
      .it_qb     (it_qb),
      .it_qp     (it_qp),
      .it_nb     (it_nb),
      .it_nk     (it_nk),
      .it_qrow   (it_qrow),
      .sl_h0     (sl_h0),
      .sl_h1     (sl_h1),
      .sl_qb0    (sl_qb0),
      .sl_qb1    (sl_qb1),
      .sl_ng0    (sl_ng0),
      .sl_ng1    (sl_ng1),
      .sl_qp0    (sl_qp0),
      .sl_qp1    (sl_qp1),
      .sl_nb0    (sl_nb0),
      .sl_nb1    (sl_nb1),
      .sl_nk0    (sl_nk0),
      .sl_nk1    (sl_nk1),
      .sl_qrow0  (sl_qrow0),
      .sl_qrow1  (sl_qrow1),
      .sl_orow0  (sl_orow0),
      .sl_orow1  (sl_orow1),
      .sl_init0  (sl_init0),
      .sl_init1  (sl_init1),
      .sl_kpvr0  (sl_kpvr0),
      .sl_kpvr1  (sl_kpvr1)
  );

  // ---------------------------------------------------------------------
  // Pair fields: chunks N_b, the merged last step, the last chunk's
  // length, the heads' memory blocks (two register stages after the step)
  // ---------------------------------------------------------------------
  reg [CW-1:0] nch_reg;
  reg [CW-1:0] nm1_reg;
  reg [CW-1:0] n2_reg;
  reg [CW-1:0] nsm1_reg;
  reg [15:0] nlast_reg;
  reg merge_reg;
  // h*D: at most 15*128
  reg [10:0] hd_reg;
  reg [`NH_AXI_ADDR_W-1:0] khb_reg;
  reg [`NH_AXI_ADDR_W-1:0] vhb_reg;
  wire [15:0] nm1_sh = {{(16 - CW) {1'b0}}, nm1_reg} << RCL;
  wire merge_next = causal & (nm1_reg != {CW{1'b0}}) & ({1'b0, nm1_sh} > sl_qp0);

  always @(posedge clk) begin
    if (psettle_reg == P_SETTLE) begin
      nch_reg <= sl_nk0[CW-1:0];
      nm1_reg <= sl_nk0[CW-1:0] - ONE;
      n2_reg <= {sl_nk0[CW-2:0], 1'b0};
      hd_reg <= {7'd0, sl_h0} << dim_log;
    end
    if (psettle_reg == P_SETTLE - 3'd1) begin
      merge_reg <= merge_next;
      nsm1_reg <= merge_next ? (nm1_reg - ONE) : nm1_reg;
      nlast_reg <= sl_nb0 - nm1_sh;
      khb_reg <= k_addr + {{(`NH_AXI_ADDR_W - 11) {1'b0}}, hd_reg};
      vhb_reg <= v_addr + {{(`NH_AXI_ADDR_W - 11) {1'b0}}, hd_reg};
    end
  end

  // Completion counts of the pair: counters minus their values at the
  // pair's start (every earlier sub-command had completed then)
  // (modulo 2^CW or 2^EW: a pair completes fewer of each type)
  reg [CW-1:0] k_base_reg;
  reg [CW-1:0] v_base_reg;
  reg [CW-1:0] qk_base_reg;
  reg [EW-1:0] p1_base_reg;
  reg [EW-1:0] p2_base_reg;
  reg [CW-1:0] pv_base_reg;
  wire [CW-1:0] kd = k_c[CW-1:0] - k_base_reg;
  wire [CW-1:0] vd = v_c[CW-1:0] - v_base_reg;
  wire [CW-1:0] qd = qk_c[CW-1:0] - qk_base_reg;
  wire [EW-1:0] p1d = p1_c[EW-1:0] - p1_base_reg;
  wire [EW-1:0] p2d = p2_c[EW-1:0] - p2_base_reg;
  wire [CW-1:0] pvd = pv_c[CW-1:0] - pv_base_reg;

  always @(posedge clk) begin
    if (pair_go) begin
      k_base_reg <= k_c[CW-1:0];
      v_base_reg <= v_c[CW-1:0];
      qk_base_reg <= qk_c[CW-1:0];
      p1_base_reg <= p1_c[EW-1:0];
      p2_base_reg <= p2_c[EW-1:0];
      pv_base_reg <= pv_c[CW-1:0];
    end
  end

  // ---------------------------------------------------------------------
  // Stream state of the pair (issue counts, chunk of the next entry,
  // running memory addresses)
  // ---------------------------------------------------------------------
  reg [CW-1:0] ku_reg;
  reg [CW-1:0] kc_reg;
  reg [`NH_AXI_ADDR_W-1:0] kmem_reg;
  reg [CW-1:0] vc_reg;
  reg [`NH_AXI_ADDR_W-1:0] vmem_reg;
  reg [CW-1:0] qu_reg;
  reg [CW-1:0] qc_reg;
  reg [CW-1:0] wc_reg;
  reg wpass_reg;
  reg [CW-1:0] es_reg;
  reg [5:0] eg_reg;
  reg [5:0] er0_reg;
  reg epass_reg;
  reg edone_reg;
  reg [CW-1:0] pc_reg;
  // Steps of each pass whose VEC operations all completed
  reg [CW-1:0] sd1_reg;
  reg [CW-1:0] sd2_reg;
  reg [EW-1:0] thr1_reg;
  reg [EW-1:0] thr2_reg;

  wire pick_k;
  wire pick_v;
  wire pick_qk;
  wire pick_pv;
  wire pick_vec;
  wire [`NH_AXI_ADDR_W-1:0] kstep = {{(`NH_AXI_ADDR_W - 16) {1'b0}}, k_tstride} << RCL;
  wire [`NH_AXI_ADDR_W-1:0] vstep = {{(`NH_AXI_ADDR_W - 16) {1'b0}}, v_tstride} << RCL;
  wire k_wrap = (kc_reg == nm1_reg);
  wire v_last = (vc_reg == nm1_reg);
  wire q_wrap = (qc_reg == nm1_reg);
  wire w_wrap = (wc_reg == nm1_reg);
  wire e_lastg = ({1'b0, er0_reg} + {1'b0, VR6}) >= {1'b0, sl_qb0};
  wire e_laststep = (es_reg == nsm1_reg);
  wire [EW-1:0] ng_e = {{(EW - 6) {1'b0}}, sl_ng0};
  wire [CW-1:0] nsteps = nsm1_reg + ONE;

  // Chunk sequence and stream counters
  always @(posedge clk) begin
    if (rst || pair_go) begin
      ku_reg <= {CW{1'b0}};
      kc_reg <= {CW{1'b0}};
      vc_reg <= {CW{1'b0}};
      qu_reg <= {CW{1'b0}};
      qc_reg <= {CW{1'b0}};
      wc_reg <= {CW{1'b0}};
      wpass_reg <= 1'b0;
      pc_reg <= {CW{1'b0}};
    end else begin
      if (pick_k) begin
        ku_reg <= ku_reg + ONE;
        kc_reg <= k_wrap ? {CW{1'b0}} : kc_reg + ONE;
      end
      if (pick_v) vc_reg <= vc_reg + ONE;
      if (pick_qk) begin
        qu_reg <= qu_reg + ONE;
        qc_reg <= q_wrap ? {CW{1'b0}} : qc_reg + ONE;
        // The entry u - 2 whose step frees the score offset of u
        if (qu_reg >= ONE) begin
          wc_reg <= (qu_reg == ONE) ? {CW{1'b0}} : (w_wrap ? {CW{1'b0}} : wc_reg + ONE);
          wpass_reg <= (qu_reg == ONE) ? 1'b0 : (wpass_reg | w_wrap);
        end
      end
      if (pick_pv) pc_reg <= pc_reg + ONE;
    end
  end

  // Running memory addresses of the dense fetches: K + h*D (V + h*D) at
  // the first chunk of a pass, plus TSTRIDE << log2(RC) per chunk
  always @(posedge clk) begin
    if (psettle_reg == P_SETTLE - 3'd1) begin
      kmem_reg <= k_addr + {{(`NH_AXI_ADDR_W - 11) {1'b0}}, hd_reg};
      vmem_reg <= v_addr + {{(`NH_AXI_ADDR_W - 11) {1'b0}}, hd_reg};
    end else begin
      if (pick_k) kmem_reg <= k_wrap ? khb_reg : kmem_reg + kstep;
      if (pick_v) vmem_reg <= vmem_reg + vstep;
    end
  end

  // VEC walk: steps of pass 1, then of pass 2; row groups within a step
  always @(posedge clk) begin
    if (rst || pair_go) begin
      es_reg <= {CW{1'b0}};
      eg_reg <= 6'd0;
      er0_reg <= 6'd0;
      epass_reg <= 1'b0;
      edone_reg <= 1'b0;
    end else if (pick_vec) begin
      if (e_lastg) begin
        eg_reg <= 6'd0;
        er0_reg <= 6'd0;
        es_reg <= e_laststep ? {CW{1'b0}} : es_reg + ONE;
        epass_reg <= epass_reg | e_laststep;
        edone_reg <= epass_reg & e_laststep;
      end else begin
        eg_reg <= eg_reg + 6'd1;
        er0_reg <= er0_reg + VR6;
      end
    end
  end

  // Steps done: a step of a pass is done once G_j more of its operations
  // completed (the vector unit completes in order)
  always @(posedge clk) begin
    if (rst) begin
      sd1_reg <= {CW{1'b0}};
      sd2_reg <= {CW{1'b0}};
      thr1_reg <= {EW{1'b0}};
      thr2_reg <= {EW{1'b0}};
    end else if (psettle_reg == P_SETTLE - 3'd1) begin
      sd1_reg <= {CW{1'b0}};
      sd2_reg <= {CW{1'b0}};
      thr1_reg <= ng_e;
      thr2_reg <= ng_e;
    end else begin
      if (p1d >= thr1_reg && sd1_reg != nsteps) begin
        sd1_reg <= sd1_reg + ONE;
        thr1_reg <= thr1_reg + ng_e;
      end
      if (p2d >= thr2_reg && sd2_reg != nsteps) begin
        sd2_reg <= sd2_reg + ONE;
        thr2_reg <= thr2_reg + ng_e;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Issue rules
  // ---------------------------------------------------------------------
  // Step of a chunk: the chunk itself, the last chunk of a merged pass in
  // the step of the chunk before it
  wire [CW-1:0] w_step = (merge_reg & w_wrap) ? (wc_reg - ONE) : wc_reg;
  wire v_last_pv = (pc_reg == nm1_reg);
  wire [CW-1:0] pv_step = (merge_reg & v_last_pv) ? (pc_reg - ONE) : pc_reg;
  wire [CW-1:0] e_lastc = (merge_reg & e_laststep) ? nm1_reg : es_reg;
  wire w_free = wpass_reg ? (sd2_reg > w_step) : (sd1_reg > w_step);
  wire [CW-1:0] e_qneed = epass_reg ? (nch_reg + e_lastc) : e_lastc;

  wire e_k = (ku_reg < n2_reg) & ((ku_reg < TWO) | ((qd + ONE) >= ku_reg));
  wire e_v = (vc_reg < nch_reg) & ((vc_reg < TWO) | ((pvd + ONE) >= vc_reg));
  wire e_qk = (qu_reg < n2_reg) & (kd > qu_reg) & ((qu_reg < TWO) | w_free);
  wire e_vec = ~edone_reg & (qd > e_qneed) &
      (~epass_reg | ((sd1_reg == nsteps) & ((pvd + TWO) > e_lastc)));
  wire e_pv = (pc_reg < nch_reg) & (vd > pc_reg) & (sd2_reg > pv_step) & (pvd == pc_reg);

  // ---------------------------------------------------------------------
  // Pick: K, V, QK, PV, VEC, one per pick
  // ---------------------------------------------------------------------
  wire go_k = att_cmd_ready[{1'b0, k_chan}] & room[PK];
  wire go_v = att_cmd_ready[{1'b0, v_chan}] & room[PV];
  wire go_a = att_cmd_ready[E_ARRAY] & room[PA];
  wire go_e = att_cmd_ready[E_VECTOR] & room[PE];
  wire pick_en = run_reg & pair_reg & (psettle_reg == 3'd0) & ~err & ~any_err & ~abort_req &
      ~p_valid & ~offer_valid;
  wire s_k = e_k & go_k;
  wire s_v = ~s_k & e_v & go_v;
  wire s_qk = ~s_k & ~s_v & e_qk & go_a;
  wire s_pv = ~s_k & ~s_v & ~s_qk & e_pv & go_a;
  wire s_vec = ~s_k & ~s_v & ~s_qk & ~s_pv & e_vec & go_e;
  assign pick_k = pick_en & s_k;
  assign pick_v = pick_en & s_v;
  assign pick_qk = pick_en & s_qk;
  assign pick_pv = pick_en & s_pv;
  assign pick_vec = pick_en & s_vec;
  assign pick = pick_k | pick_v | pick_qk | pick_pv | pick_vec;

  // Offsets: entry u at (u mod 2)*RC, the last chunk of a merged pass at
  // 2*RC when u is even (so a merged step's chunks are adjacent)
  wire pv_par = nch_reg[0] ^ pc_reg[0];
  wire [1:0] q_off = (merge_reg & q_wrap & ~qu_reg[0]) ? OFF_2RC : (qu_reg[0] ? OFF_RC : OFF_0);
  wire [1:0] pv_off = (merge_reg & v_last_pv & ~pv_par) ? OFF_2RC : (pv_par ? OFF_RC : OFF_0);
  wire [1:0] e_off = (es_reg[0] ^ (epass_reg & nch_reg[0])) ? OFF_RC : OFF_0;
  wire [15:0] e_len = e_laststep ? (merge_reg ? (RC16 + nlast_reg) : nlast_reg) : RC16;
  wire [5:0] e_left = sl_qb0 - er0_reg;
  wire [16:0] cs_pos = {{(17 - CW) {1'b0}}, es_reg} << RCL;

  always @* begin
    pick_type = `NH_AT_P1;
    pick_c = 16'd0;
    pick_n = RC16;
    pick_buf = 1'b0;
    pick_mem = kl_tok ? khb_reg : kmem_reg;
    pick_off = OFF_0;
    pick_rows = sl_qb0;
    if (s_k) begin
      pick_type = `NH_AT_K;
      pick_c = {{(16 - CW) {1'b0}}, kc_reg};
      pick_n = k_wrap ? nlast_reg : RC16;
      pick_buf = ku_reg[0];
    end else if (s_v) begin
      pick_type = `NH_AT_V;
      pick_c = {{(16 - CW) {1'b0}}, vc_reg};
      pick_n = v_last ? nlast_reg : RC16;
      pick_buf = vc_reg[0];
      pick_mem = kl_tok ? vhb_reg : vmem_reg;
    end else if (s_qk) begin
      pick_type = `NH_AT_A;
      pick_c = {{(16 - CW) {1'b0}}, qc_reg};
      pick_n = q_wrap ? nlast_reg : RC16;
      pick_buf = qu_reg[0];
      pick_off = q_off;
    end else if (s_pv) begin
      pick_type = `NH_AT_PV;
      pick_c = {{(16 - CW) {1'b0}}, pc_reg};
      pick_n = v_last_pv ? nlast_reg : RC16;
      pick_buf = pc_reg[0];
      pick_off = pv_off;
    end else begin
      pick_type = epass_reg ? `NH_AT_P2U : `NH_AT_P1;
      pick_c = {{(16 - CW) {1'b0}}, es_reg};
      pick_n = e_len;
      pick_off = e_off;
      pick_rows = e_lastg ? e_left : VR6;
    end
  end

  // The row group is the VEC walk's: a PV picked while the walk is at a
  // later group still reads the P buffer from the block's first query
  assign pick_r0 = s_vec ? er0_reg : 6'd0;
  assign pick_qpos = causal ? (sl_qp0 + {11'd0, er0_reg} - cs_pos) : 17'd0;
  assign pick_init = ~epass_reg & (es_reg == {CW{1'b0}});
  assign pick_last = v_last_pv;
  assign pick_acc = (pc_reg != {CW{1'b0}});
  assign pick_qrow = sl_qrow0 + {21'd0, hd_reg};
  assign pick_orow = sl_orow0;
  assign pick_head_d = {21'd0, hd_reg};

  wire [1:0] pick_port = s_k ? PK[1:0] : (s_v ? PV[1:0] : ((s_qk | s_pv) ? PA[1:0] : PE[1:0]));
  assign push_data = {pick_type, 1'b0, 4'd0};
  assign push = {4{pick}} & (4'b0001 << pick_port);

  // ---------------------------------------------------------------------
  // Pairs, run and end of the command
  // ---------------------------------------------------------------------
  wire pair_end = pair_reg & (psettle_reg == 3'd0) & (pc_reg == nch_reg) & quiet;
  assign finish = run_reg & (setup_reg == 2'd0) & quiet & ~pair_go & (err | (it_done & ~pair_reg));

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
      setup_reg <= 2'd0;
      pair_reg <= 1'b0;
      psettle_reg <= 3'd0;
    end else if (start) begin
      run_reg <= 1'b1;
      setup_reg <= 2'd2;
      pair_reg <= 1'b0;
      psettle_reg <= 3'd0;
    end else begin
      if (setup_reg != 2'd0) setup_reg <= setup_reg - 2'd1;
      if (psettle_reg != 3'd0) psettle_reg <= psettle_reg - 3'd1;
      if (pair_go) begin
        pair_reg <= 1'b1;
        psettle_reg <= P_SETTLE;
      end else if (pair_end || (pair_reg && err && quiet)) begin
        pair_reg <= 1'b0;
      end
      if (finish) run_reg <= 1'b0;
    end
  end

  // Walk outputs of the next pair and the second slot: not used here
  wire unused_walk = ^{it_h, it_qb, it_qp, it_nb, it_nk, it_qrow, sl_h1, sl_qb1, sl_ng1, sl_qp1,
                       sl_nb1, sl_nk1, sl_qrow1, sl_orow1, sl_init0, sl_init1, sl_kpvr0,
                       sl_kpvr1, eg_reg, sl_nk0[15:CW], k_c[15:CW], v_c[15:CW],
                       qk_c[15:CW], pv_c[15:CW], p1_c[15:EW], p2_c[15:EW]};

endmodule
