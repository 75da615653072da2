// nh_attn_seq: decode sub-command scheduler of the attention sequencer.
// After start it issues the single-query sub-commands of the attention
// sequencer page (K, A, P1 per chunk; V; FLAG; P2 and PV of the unflagged
// heads; the refetch queue KL, LA, R1, P2 of each flagged head and their
// late V and PV stream; IMP) on the owned engines. Every issue rule is a
// compare of issue and completion counters, so the fetch of chunk c+1
// overlaps the array and vector work of chunk c and flagged heads never hold
// up the others. Pick (1 cycle: the first eligible type in a fixed order
// whose engine shows ready and whose completion FIFO has room) -> P register
// (p_*, to nh_attn_desc) -> the shared offer register of nh_attn_sched
// (taken in its first cycle because the engine's ready was high at the pick
// and stays high until it takes a command). One sub-command per three
// cycles at most. Completions: the shared nh_attn_cpl gives the counters; a
// nonzero status stops issuing; done pulses once nothing is outstanding,
// with the first nonzero status (and refetch_err for a failed low-plane
// fetch). Abort: every state returns to idle.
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
    input  wire                       kl_tok,
    input  wire                       nibble,
    input  wire                       imp_en,
    input  wire [                1:0] k_chan,
    input  wire [                1:0] v_chan,
    input  wire [                2:0] dim_log,
    input  wire [               15:0] nchunks,
    input  wire [               15:0] nlast,
    input  wire [               15:0] kept_heads,
    input  wire [               15:0] k_tstride,
    input  wire [               15:0] v_tstride,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_addr,
    input  wire [ `NH_AXI_ADDR_W-1:0] klo_addr,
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
    input  wire [               15:0] vl_c,
    input  wire [               15:0] a_c,
    input  wire [               15:0] la_c,
    input  wire [               15:0] pv_c,
    input  wire [               15:0] pvl_c,
    input  wire [               15:0] la_last_c,
    input  wire [               15:0] p1_c,
    input  wire [               15:0] r1_c,
    input  wire [               15:0] p2h_c,
    input  wire [               15:0] flag_c,
    input  wire [               15:0] p2u_c,
    input  wire [               15:0] imp_c,
    // Shared offer register busy
    input  wire                       offer_valid,
    // Pick of this cycle and the P register (to nh_attn_desc)
    output reg                        pick,
    output reg                        p_valid,
    output reg  [  `NH_AT_TYPE_W-1:0] p_type,
    output reg  [               15:0] p_chunk,
    output reg                        p_first,
    output reg                        p_last,
    output reg                        p_buf,
    output reg  [               15:0] p_n,
    output reg  [ `NH_AXI_ADDR_W-1:0] p_mem,
    output reg  [               15:0] p_set,
    output reg  [               31:0] p_head_d,
    output reg  [               31:0] p_head_tp,
    output reg  [               31:0] p_head_8,
    // Error state of the command (nh_attn_status); run and its end
    input  wire                       err,
    output wire                       running,
    output wire                       finish
);

  localparam integer TW = `NH_AT_TYPE_W;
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
  assign running = run_reg;

  // Issue and completion counters of the streams
  reg [15:0] a_i_reg, p1_i_reg, pv_i_reg;
  reg [15:0] vl_i_reg, pvl_i_reg, kl_i_reg, la_i_reg;
  reg [15:0] rk_ch_reg, la_ch_reg;
  reg [4:0] la_hd_reg, r1_i_reg, p2h_i_reg;
  reg [4:0] nflag_reg;
  reg flag_i_reg, flag_got_reg, p2u_i_reg, imp_i_reg;
  // At most 16 heads: five bits of the per-head counts, and the single
  // FLAG, P2U and IMP as completed bits.
  wire [4:0] la_last_n = la_last_c[4:0];
  wire [4:0] r1_n = r1_c[4:0];
  wire [4:0] p2h_n = p2h_c[4:0];
  wire flag_done = (flag_c != 16'd0);
  wire p2u_done = (p2u_c != 16'd0);
  wire imp_done = (imp_c != 16'd0);
  wire unused_cpl = ^{la_last_c[15:5], r1_c[15:5], p2h_c[15:5]};
  reg [15:0] flags_reg;
  reg [15:0] rk_rem_reg, la_rem_reg, r1_rem_reg, p2h_rem_reg;
  reg [`NH_AXI_ADDR_W-1:0] vl_mem_reg, kl_mem_reg;

  // Chunk shape
  wire no_tok = (nchunks == 16'd0);
  wire [15:0] nc_pv = no_tok ? ONE : nchunks;
  wire [15:0] unfl = kept_heads & ~flags_reg;
  wire flags_ready = no_tok | (nibble ? flag_done : (p1_c == nchunks));
  wire main_done = flags_ready & ((unfl == 16'd0) | (pv_c == nc_pv));
  wire p2u_ok = no_tok | (unfl == 16'd0) | p2u_done;
  wire late = (flags_reg != 16'd0);
  wire p2h_all = (p2h_n == nflag_reg);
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
  // Eligibility of each stream (counter compares)
  // ---------------------------------------------------------------------
  wire [15:0] k_prev = k_i - ONE;
  wire [15:0] v_prev = v_i - ONE;
  wire [15:0] vl_prev = vl_i_reg - ONE;
  wire [15:0] kl_prev = kl_i_reg - ONE;
  wire e_k = (k_i < nchunks) & ((k_i < TWO) | (a_c >= k_prev));
  wire e_a = (a_i_reg < nchunks) & (k_c > a_i_reg);
  wire e_p1 = (p1_i_reg < nchunks) & (a_c > p1_i_reg);
  wire e_v = (v_i < nchunks) & ((v_i < TWO) ? (k_i == nchunks) :
      (flags_ready & (unfl != 16'd0) & (pv_c >= v_prev)));
  wire e_flag = nibble & ~no_tok & ~flag_i_reg & (p1_c == nchunks);
  wire e_p2u = ~no_tok & flags_ready & (unfl != 16'd0) & ~p2u_i_reg;
  wire e_pv = (pv_i_reg < nc_pv) & flags_ready & (unfl != 16'd0) & p2u_ok &
      (no_tok | (v_c > pv_i_reg)) & ((pv_i_reg == 16'd0) | (pv_c == pv_i_reg));
  wire e_kl = late & (rk_rem_reg != 16'd0) & (a_c == nchunks) &
      ((kl_i_reg < TWO) | (la_c >= kl_prev));
  wire e_la = late & (la_i_reg < kl_c) & ((la_ch_reg != 16'd0) | (r1_n == la_hd_reg));
  wire e_r1 = late & (r1_i_reg < la_last_n);
  wire e_p2h = late & (p2h_i_reg < r1_n);
  wire e_vl = late & (vl_i_reg < nchunks) & main_done & (v_c == v_i) &
      ((vl_i_reg < TWO) | (pvl_c >= vl_prev));
  wire e_pvl = late & (pvl_i_reg < nchunks) & (vl_c > pvl_i_reg) & p2h_all &
      ((pvl_i_reg == 16'd0) | (pvl_c == pvl_i_reg));
  wire e_imp = imp_en & ~no_tok & ~imp_i_reg & p2u_ok & flags_ready & (~late | p2h_all);

  // Engine readiness and completion FIFO room per logical port
  wire go_k = att_cmd_ready[{1'b0, k_chan}] & room[PK];
  wire go_v = att_cmd_ready[{1'b0, v_chan}] & room[PV];
  wire go_a = att_cmd_ready[E_ARRAY] & room[PA];
  wire go_e = att_cmd_ready[E_VECTOR] & room[PE];

  // No pick in the cycle a failing completion arrives (err follows it);
  // a sub-command picked before it (at most one: P or offer) still issues.
  wire pick_en = run_reg & ~err & ~any_err & ~abort_req & ~p_valid & ~offer_valid;

  // Fixed order: memory streams first, then the array, then the vector unit.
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
  // Memory address of the next low-plane chunk (the head's plane at its
  // first chunk or with a keep list, else the running address); the next
  // running address is formed from it, apart from the pick.
  wire [`NH_AXI_ADDR_W-1:0] kl_mem = (kl_tok | (rk_ch_reg == 16'd0)) ? kl_head_base : kl_mem_reg;
  always @* begin
    pick_chunk = 16'd0;
    pick_head = 4'd0;
    pick_mem = {`NH_AXI_ADDR_W{1'b0}};
    pick_set = unfl;
    case (pick_type)
      `NH_AT_K: begin
        pick_chunk = k_i;
        pick_mem = k_mem;
      end
      `NH_AT_A: pick_chunk = a_i_reg;
      `NH_AT_P1: pick_chunk = p1_i_reg;
      `NH_AT_V: begin
        pick_chunk = v_i;
        pick_mem = v_mem;
      end
      `NH_AT_PV: pick_chunk = pv_i_reg;
      `NH_AT_KL: begin
        pick_chunk = rk_ch_reg;
        pick_head = rk_h;
        pick_mem = kl_mem;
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

  assign push_data = {pick_type, pick_last, pick_head};
  assign push = {4{pick}} & (4'b0001 << pick_port);

  // ---------------------------------------------------------------------
  // P register (the descriptor builder nh_attn_desc reads it)
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= pick;
    end
  end

  // Head offsets: h*D (the head's query), 4*h*TP and 8*h (its score, P and
  // state rows); h*TP as four shifted terms of the 4-bit head.
  wire [31:0] head_d = {28'd0, pick_head} << dim_log;
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire unused_tp = ^tp[31:30];
  wire [31:0] head_tp4 = (pick_head[0] ? tp4 : 32'd0) + (pick_head[1] ? {tp4[30:0], 1'b0} : 32'd0) +
      (pick_head[2] ? {tp4[29:0], 2'b00} : 32'd0) + (pick_head[3] ? {tp4[28:0], 3'b000} : 32'd0);
  always @(posedge clk) begin
    if (pick) begin
      p_type <= pick_type;
      p_chunk <= pick_chunk;
      p_first <= (pick_chunk == 16'd0);
      p_last <= pick_last;
      p_buf <= pick_buf;
      p_n <= pick_n;
      p_mem <= pick_mem;
      p_set <= pick_set;
      p_head_d <= head_d;
      p_head_tp <= head_tp4;
      p_head_8 <= {25'd0, pick_head, 3'b000};
    end
  end

  // ---------------------------------------------------------------------
  // Counters: issue at the pick, completion at the FIFO pop
  // ---------------------------------------------------------------------
  assign take_k = pick & (pick_type == `NH_AT_K);
  assign take_v = pick & (pick_type == `NH_AT_V);
  wire is_pick_kl = pick & (pick_type == `NH_AT_KL);
  wire is_pick_la = pick & (pick_type == `NH_AT_LA);

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      a_i_reg <= 16'd0;
      p1_i_reg <= 16'd0;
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
        `NH_AT_A: a_i_reg <= a_i_reg + ONE;
        `NH_AT_P1: p1_i_reg <= p1_i_reg + ONE;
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
        default: a_i_reg <= a_i_reg;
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

  // Running memory addresses of the late V stream and of the low-plane
  // chunks (one chunk further per issue); those of K and V are
  // nh_attn_fetch's.
  always @(posedge clk) begin
    if (start) begin
      vl_mem_reg <= v_addr;
      kl_mem_reg <= klo_addr;
    end else begin
      if (pick && pick_type == `NH_AT_VL) vl_mem_reg <= vl_mem_reg + v_step;
      if (is_pick_kl) kl_mem_reg <= kl_mem + k_step;
    end
  end

  // ---------------------------------------------------------------------
  // Run, error and end of the command
  // ---------------------------------------------------------------------
  wire all_done = flags_ready & main_done & (~late | (pvl_c == nchunks)) &
      (~imp_en | no_tok | imp_done);
  wire quiet = ~outstanding & ~p_valid & ~offer_valid;
  assign finish = run_reg & quiet & (err | all_done);

  always @(posedge clk) begin
    if (rst || abort_req) begin
      run_reg <= 1'b0;
    end else if (start) begin
      run_reg <= 1'b1;
    end else if (finish) begin
      run_reg <= 1'b0;
    end
  end

endmodule
