// nh_attn_many: sub-command scheduler of MANY (prefill) attention. After
// start (two setup cycles: fetch length and chunk count) it issues the
// sub-commands of the attention sequencer page, "Many queries (prefill)":
// the K and V fetch chunks into their resident regions and, per pair of a
// query block and a kept head (blocks ascending, heads ascending), one
// QK^T MATMUL over the block's keys, ATT_P1 and ATT_P2 per row group of
// at most MAX_HEADS rows, and one PV MATMUL.
// Every issue rule is a compare of issue and completion counters; the two
// slots of the score, state and P buffers let the array run QK^T of pair
// j+1 while the vector unit runs the passes of pair j. The pair walk of the
// QK^T stream writes the pair's block fields into a two-entry slot table
// that the later streams of the pair read. Pick (first eligible in the order
// K, V, QK, PV, P1, P2 whose engine is ready and whose completion FIFO has
// room) -> P register -> nh_attn_many_desc -> offer register, one
// sub-command per three cycles at most, as in decode. Completions
// (nh_attn_cpl, in order per engine): a nonzero status stops issuing; done
// pulses once nothing is outstanding, with the first nonzero status.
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
    input  wire [               31:0] q_addr,
    input  wire [               31:0] o_addr,
    input  wire [               31:0] o_stride,
    input  wire [               31:0] scale,
    input  wire [                7:0] k_zp,
    input  wire [                7:0] out_zp,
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
    // Result
    output reg                        done,
    output reg  [       `NH_ST_W-1:0] done_status,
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
  localparam [5:0] VR6 = VR[5:0];
  localparam integer RC = 1 << RCL;
  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;  // completion FIFO entry: type, last, head
  localparam integer NOWN = `NH_AT_OWN_W;
  localparam integer PK = 0;  // logical ports: K_CHAN, V_CHAN, ARRAY, VECTOR
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] RC16 = RC[15:0];
  localparam [16:0] QB17 = QB[16:0];
  localparam [16:0] RC_M1 = RC[16:0] - 17'd1;
  // Cycles for the pipelined block fields to follow a block step
  localparam [2:0] SETTLE = 3'd4;

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || RCL < QBL || RCL < 3 || MAX_HEADS > 16 ||
        MAX_HEADS < 1) begin : g_check_params
      $fatal(1, "nh_attn_many: power-of-two blocks of 4..32 rows, RC >= blocks, 1..16 heads");
    end
  endgenerate

  // Lowest set bit of a head set (16-bit priority encoder)
  function automatic [3:0] low_head;
    input [15:0] m;
    integer b;
    begin
      low_head = 4'd0;
      for (b = 15; b >= 0; b = b - 1) if (m[b]) low_head = b[3:0];
    end
  endfunction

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
  // Completion tracking (FIFOs of issued types per owned engine). ATT_P2
  // has no counter of its own there: its completions are the vector
  // engine's completions minus those of ATT_P1.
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
  wire [15:0] kl_c, vl_c, la_c, pvl_c;
  wire [4:0] la_last_c, r1_c, p2h_c;
  wire flag_c, p2u_c, imp_c;
  reg [15:0] vec_c_reg;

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
      .vl_c          (vl_c),
      .a_c           (qk_c),
      .la_c          (la_c),
      .pv_c          (pv_c),
      .pvl_c         (pvl_c),
      .la_last_c     (la_last_c),
      .p1_c          (p1_c),
      .r1_c          (r1_c),
      .p2h_c         (p2h_c),
      .flag_c        (flag_c),
      .p2u_c         (p2u_c),
      .imp_c         (imp_c)
  );

  // The decode-only counters and the refetch outputs have no use here.
  wire unused_cpl = ^{kl_c, vl_c, la_c, pvl_c, la_last_c, r1_c, p2h_c, flag_c, p2u_c, imp_c,
                      kl_axi_err, err_head};

  // Vector completions of this command (the FIFO pops of the VECTOR port)
  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      vec_c_reg <= 16'd0;
    end else if (run_reg && att_cpl_valid[E_VECTOR]) begin
      vec_c_reg <= vec_c_reg + ONE;
    end
  end
  wire [15:0] p2_c = vec_c_reg - p1_c;

  // ---------------------------------------------------------------------
  // Pair walk of the QK^T stream: block (q0, remaining queries, Q and O
  // row addresses) and kept head; the block fields that follow from q0
  // are pipelined (settle cycles after each block step).
  // ---------------------------------------------------------------------
  reg [3:0] it_h_reg;
  reg [15:0] it_rem_reg;
  reg [16:0] it_qp_reg;
  reg [31:0] it_qrow_reg;
  reg [31:0] it_orow_reg;
  reg it_done_reg;
  reg [2:0] settle_reg;
  reg [5:0] it_qb_reg;
  reg [5:0] it_ng_reg;
  reg [16:0] it_qend_reg;
  reg [15:0] it_nb_reg;
  reg [15:0] it_nk_reg;

  wire [3:0] first_head = low_head(kept_heads);
  wire [15:0] above_h = kept_heads & (16'hFFFE << it_h_reg);
  wire head_wrap = (above_h == 16'd0);
  wire [3:0] next_head = head_wrap ? first_head : low_head(above_h);
  wire last_block = ({1'b0, it_rem_reg} <= QB17);
  wire [31:0] q_blk_step = {16'd0, e_bytes} << QBL;
  wire [31:0] o_blk_step = o_stride << QBL;

  // Block fields: rows QB_b, end position QP_b + QB_b, keys n_b and the
  // fetch chunks they need, one register stage each.
  wire [5:0] qb_next = last_block ? it_rem_reg[5:0] : QB17[5:0];
  wire [5:0] ng_round = it_qb_reg + (VR6 - 6'd1);
  wire [16:0] nk_rc = {1'b0, it_nb_reg} + RC_M1;
  wire [16:0] nk_shift = nk_rc >> RCL;
  always @(posedge clk) begin
    it_qb_reg <= qb_next;
    it_ng_reg <= ng_round >> VRL;
    it_qend_reg <= it_qp_reg + {11'd0, it_qb_reg};
    it_nb_reg <= (causal && (it_qend_reg < {1'b0, kept})) ? it_qend_reg[15:0] : kept;
    it_nk_reg <= nk_shift[15:0];
  end

  // ---------------------------------------------------------------------
  // Streams: issue counters, slot table
  // ---------------------------------------------------------------------
  reg [15:0] k_i_reg, v_i_reg, qk_i_reg, pv_i_reg;
  // Row-group walks of the two passes: pair, first row of the group and
  // its score and P offsets; ATT_P2 also counts its groups (the same
  // sequence as ATT_P1's), PV the groups of the pairs before its own.
  reg [15:0] p1_j_reg, p2_j_reg, p2_ops_reg, pv_base_reg;
  reg [5:0] p1_r0_reg, p2_r0_reg;
  reg [31:0] p1_soff_reg, p2_soff_reg, p2_poff_reg;
  reg [`NH_AXI_ADDR_W-1:0] k_mem_reg, v_mem_reg;
  reg [31:0] k_spad_reg, v_spad_reg;
  // Slot table, entry j mod 2 written at the pick of QK(j)
  reg [3:0] sl_h_reg[0:1];
  reg [5:0] sl_qb_reg[0:1];
  reg [5:0] sl_ng_reg[0:1];
  reg [16:0] sl_qp_reg[0:1];
  reg [15:0] sl_nb_reg[0:1];
  reg [15:0] sl_nk_reg[0:1];
  reg [31:0] sl_qrow_reg[0:1];
  reg [31:0] sl_orow_reg[0:1];

  wire [15:0] qk_prev = qk_i_reg - ONE;
  wire e_k = (k_i_reg < nf_reg);
  // V after every K chunk has been issued: the first QK^T needs the block's
  // keys, PV only comes after the passes, so K gets the AXI read bus first.
  wire e_v = (v_i_reg < nf_reg) & (k_i_reg == nf_reg);
  wire e_qk = ~it_done_reg & (settle_reg == 3'd0) & (k_c >= it_nk_reg) &
      ((qk_i_reg < 16'd2) | (pv_c >= qk_prev));
  wire e_p1 = (p1_j_reg < qk_c);
  wire e_p2 = (p2_ops_reg < p1_c);
  wire pv_s = pv_i_reg[0];
  wire [15:0] pv_need = pv_base_reg + {10'd0, sl_ng_reg[pv_s]};
  wire e_pv = (pv_i_reg < qk_c) & (p2_c >= pv_need) & (v_c >= sl_nk_reg[pv_s]);

  wire go_k = att_cmd_ready[{1'b0, k_chan}] & f_room[PK];
  wire go_v = att_cmd_ready[{1'b0, v_chan}] & f_room[PV];
  wire go_a = att_cmd_ready[E_ARRAY] & f_room[PA];
  wire go_e = att_cmd_ready[E_VECTOR] & f_room[PE];

  reg p_valid_reg;
  reg offer_valid_reg;
  wire pick_en = run_reg & (setup_reg == 2'd0) & ~err_reg & ~any_err & ~abort_req &
      ~p_valid_reg & ~offer_valid_reg;

  reg pick;
  reg [TW-1:0] pick_type;
  reg [1:0] pick_port;
  always @* begin
    pick = pick_en;
    pick_type = `NH_AT_K;
    pick_port = PK[1:0];
    if (e_k & go_k) begin
      pick_type = `NH_AT_K;
    end else if (e_v & go_v) begin
      pick_type = `NH_AT_V;
      pick_port = PV[1:0];
    end else if (e_qk & go_a) begin
      pick_type = `NH_AT_A;
      pick_port = PA[1:0];
    end else if (e_pv & go_a) begin
      pick_type = `NH_AT_PV;
      pick_port = PA[1:0];
    end else if (e_p1 & go_e) begin
      pick_type = `NH_AT_P1;
      pick_port = PE[1:0];
    end else if (e_p2 & go_e) begin
      pick_type = `NH_AT_P2U;
      pick_port = PE[1:0];
    end else begin
      pick = 1'b0;
    end
  end

  assign f_in = {pick_type, 1'b0, 4'd0};
  assign f_push = {4{pick}} & (4'b0001 << pick_port);

  // Fields of the picked sub-command: a fetch chunk, or a pair (from the
  // walk for QK^T, from the slot table for the others).
  wire is_fetch = (pick_type == `NH_AT_K) | (pick_type == `NH_AT_V);
  wire is_qk = (pick_type == `NH_AT_A);
  wire [15:0] f_idx = (pick_type == `NH_AT_K) ? k_i_reg : v_i_reg;
  wire f_last = (f_idx == nf_reg - ONE);
  reg pick_s;
  always @* begin
    case (pick_type)
      `NH_AT_P1: pick_s = p1_j_reg[0];
      `NH_AT_P2U: pick_s = p2_j_reg[0];
      `NH_AT_PV: pick_s = pv_i_reg[0];
      default: pick_s = qk_i_reg[0];
    endcase
  end
  wire [3:0] pick_h = is_qk ? it_h_reg : sl_h_reg[pick_s];
  wire [5:0] pick_qb = is_qk ? it_qb_reg : sl_qb_reg[pick_s];
  wire [16:0] pick_qp = is_qk ? it_qp_reg : sl_qp_reg[pick_s];
  wire [15:0] pick_nb = is_qk ? it_nb_reg : sl_nb_reg[pick_s];
  wire [31:0] pick_qrow = is_qk ? it_qrow_reg : sl_qrow_reg[pick_s];
  wire [31:0] pick_orow = sl_orow_reg[pick_s];
  wire [15:0] pick_n = is_fetch ? (f_last ? nflast_reg : RC16) : pick_nb;
  // Row group of a pass: first row, rows, score and P offsets; last group
  // of its pair when at most VR rows remain.
  wire is_p1 = (pick_type == `NH_AT_P1);
  wire is_p2 = (pick_type == `NH_AT_P2U);
  wire [5:0] pick_r0 = is_p1 ? p1_r0_reg : (is_p2 ? p2_r0_reg : 6'd0);
  wire [5:0] g_left = pick_qb - pick_r0;
  wire g_last = (g_left <= VR6);
  wire [5:0] pick_rows = (is_p1 | is_p2) ? (g_last ? g_left : VR6) : pick_qb;
  wire [31:0] pick_soff = is_p1 ? p1_soff_reg : (is_p2 ? p2_soff_reg : 32'd0);
  wire [31:0] pick_poff = is_p2 ? p2_poff_reg : 32'd0;
  wire [31:0] g_soff_step = tp << (VRL + 2);
  wire [31:0] g_poff_step = tp << VRL;

  // ---------------------------------------------------------------------
  // P register, descriptor build, offer register
  // ---------------------------------------------------------------------
  reg [TW-1:0] p_type_reg;
  reg [15:0] p_first_reg;
  reg [15:0] p_n_reg;
  reg [`NH_AXI_ADDR_W-1:0] p_mem_reg;
  reg [31:0] p_spad_reg;
  reg p_slot_reg;
  reg [5:0] p_rows_reg;
  reg [5:0] p_r0_reg;
  reg [31:0] p_soff_reg;
  reg [31:0] p_poff_reg;
  reg [16:0] p_qp_reg;
  reg [31:0] p_head_d_reg;
  reg [31:0] p_qrow_reg;
  reg [31:0] p_orow_reg;
  reg [`NH_DESC_W-1:0] offer_desc_reg;
  reg [NOWN-1:0] offer_oh_reg;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      p_valid_reg <= 1'b0;
    end else begin
      p_valid_reg <= pick;
    end
  end

  wire [31:0] head_d = {28'd0, pick_h} << dim_log;
  always @(posedge clk) begin
    if (pick) begin
      p_type_reg <= pick_type;
      p_first_reg <= f_idx << RCL;
      p_n_reg <= pick_n;
      p_mem_reg <= (pick_type == `NH_AT_K) ? (kl_tok ? k_addr : k_mem_reg) :
          (kl_tok ? v_addr : v_mem_reg);
      p_spad_reg <= (pick_type == `NH_AT_K) ? k_spad_reg : v_spad_reg;
      p_slot_reg <= pick_s;
      p_rows_reg <= pick_rows;
      p_r0_reg <= pick_r0;
      p_soff_reg <= pick_soff;
      p_poff_reg <= pick_poff;
      p_qp_reg <= pick_qp;
      p_head_d_reg <= head_d;
      p_qrow_reg <= pick_qrow;
      p_orow_reg <= pick_orow;
    end
  end

  wire [`NH_DESC_W-1:0] b_desc;
  wire [2:0] b_eng;

  nh_attn_many_desc u_desc (
      .p_type    (p_type_reg),
      .p_first   (p_first_reg),
      .p_n       (p_n_reg),
      .p_mem     (p_mem_reg),
      .p_spad    (p_spad_reg),
      .p_slot    (p_slot_reg),
      .p_rows    (p_rows_reg),
      .p_r0      (p_r0_reg),
      .p_soff    (p_soff_reg),
      .p_poff    (p_poff_reg),
      .p_qp      (p_qp_reg),
      .p_head_d  (p_head_d_reg),
      .p_qrow    (p_qrow_reg),
      .p_orow    (p_orow_reg),
      .job       (job),
      .kl_slot   (kl_slot),
      .kl_tok    (kl_tok),
      .pruned    (pruned),
      .causal    (causal),
      .out_fmt   (out_fmt),
      .out_signed(out_signed),
      .k_chan    (k_chan),
      .v_chan    (v_chan),
      .heads     (heads),
      .dim       (dim),
      .tokens    (tokens),
      .k_tstride (k_tstride),
      .v_tstride (v_tstride),
      .o_stride  (o_stride),
      .scale     (scale),
      .k_zp      (k_zp),
      .out_zp    (out_zp),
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
  // Counters and running addresses: issue at the pick
  // ---------------------------------------------------------------------
  wire pick_k = pick & (pick_type == `NH_AT_K);
  wire pick_v = pick & (pick_type == `NH_AT_V);
  wire pick_qk = pick & is_qk;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      k_i_reg <= 16'd0;
      v_i_reg <= 16'd0;
      qk_i_reg <= 16'd0;
      pv_i_reg <= 16'd0;
    end else if (pick) begin
      case (pick_type)
        `NH_AT_K: k_i_reg <= k_i_reg + ONE;
        `NH_AT_V: v_i_reg <= v_i_reg + ONE;
        `NH_AT_A: qk_i_reg <= qk_i_reg + ONE;
        `NH_AT_PV: pv_i_reg <= pv_i_reg + ONE;
        default: pv_i_reg <= pv_i_reg;
      endcase
    end
  end

  // Row-group walks: the next group of the pair, or group 0 of the next
  // pair.
  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      p1_j_reg <= 16'd0;
      p1_r0_reg <= 6'd0;
      p1_soff_reg <= 32'd0;
    end else if (pick && is_p1) begin
      p1_j_reg <= p1_j_reg + {15'd0, g_last};
      p1_r0_reg <= g_last ? 6'd0 : p1_r0_reg + VR6;
      p1_soff_reg <= g_last ? 32'd0 : p1_soff_reg + g_soff_step;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      p2_j_reg <= 16'd0;
      p2_r0_reg <= 6'd0;
      p2_soff_reg <= 32'd0;
      p2_poff_reg <= 32'd0;
      p2_ops_reg <= 16'd0;
    end else if (pick && is_p2) begin
      p2_j_reg <= p2_j_reg + {15'd0, g_last};
      p2_r0_reg <= g_last ? 6'd0 : p2_r0_reg + VR6;
      p2_soff_reg <= g_last ? 32'd0 : p2_soff_reg + g_soff_step;
      p2_poff_reg <= g_last ? 32'd0 : p2_poff_reg + g_poff_step;
      p2_ops_reg <= p2_ops_reg + ONE;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      pv_base_reg <= 16'd0;
    end else if (pick && pick_type == `NH_AT_PV) begin
      pv_base_reg <= pv_need;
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

  // Pair walk: next kept head, or the first kept head of the next block.
  always @(posedge clk) begin
    if (rst || abort_req) begin
      it_done_reg <= 1'b1;
      settle_reg <= 3'd0;
    end else if (start) begin
      it_done_reg <= (kept_heads == 16'd0);
      settle_reg <= SETTLE;
    end else if (pick_qk) begin
      it_done_reg <= head_wrap & last_block;
      settle_reg <= head_wrap ? SETTLE : 3'd0;
    end else if (settle_reg != 3'd0) begin
      settle_reg <= settle_reg - 3'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      it_h_reg <= first_head;
      it_rem_reg <= nq;
      it_qp_reg <= {1'b0, q_pos0};
      it_qrow_reg <= q_addr;
      it_orow_reg <= o_addr;
    end else if (pick_qk) begin
      it_h_reg <= next_head;
      if (head_wrap) begin
        it_rem_reg <= it_rem_reg - QB17[15:0];
        it_qp_reg <= it_qp_reg + QB17;
        it_qrow_reg <= it_qrow_reg + q_blk_step;
        it_orow_reg <= it_orow_reg + o_blk_step;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_qk) begin
      sl_h_reg[qk_i_reg[0]] <= it_h_reg;
      sl_qb_reg[qk_i_reg[0]] <= it_qb_reg;
      sl_ng_reg[qk_i_reg[0]] <= it_ng_reg;
      sl_qp_reg[qk_i_reg[0]] <= it_qp_reg;
      sl_nb_reg[qk_i_reg[0]] <= it_nb_reg;
      sl_nk_reg[qk_i_reg[0]] <= it_nk_reg;
      sl_qrow_reg[qk_i_reg[0]] <= it_qrow_reg;
      sl_orow_reg[qk_i_reg[0]] <= it_orow_reg;
    end
  end

  // ---------------------------------------------------------------------
  // Run, error and end of the command
  // ---------------------------------------------------------------------
  wire all_done = it_done_reg & (pv_c == qk_i_reg) & (k_i_reg == nf_reg) & (v_i_reg == nf_reg);
  wire quiet = ~outstanding & ~p_valid_reg & ~offer_valid_reg;
  wire finish = run_reg & (setup_reg == 2'd0) & quiet & (err_reg | all_done);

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
      progress <= 1'b0;
    end else begin
      done <= finish;
      done_status <= err_reg ? err_st_reg : `NH_ST_OK;
      progress <= pick | any_pop;
    end
  end

  wire unused_fields = ^{nmax_rc[RCL-1:0], nf_shift[16], nk_rc[RCL-1:0], nk_shift[16],
                         it_qend_reg[16], ng_round[VRL-1:0]};

endmodule
