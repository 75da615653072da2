// nh_attn_many_rfq: refetch queue of MANY with NIBBLE (attention sequencer
// page, "Progressive precision per row"). Collects the flags of each pair
// from the att_flag pulses (one per ATT_FLAG row group, in issue order) into
// the flag mask of the pair's slot, and walks the flagged rows in pair
// order and row order, one row at a time, through four row walkers (LA,
// R1, P2R, PVR; nh_attn_many_rw) and the low-plane fetch KL of each pair
// with a flagged row (chunks of RC positions over [0, n_b)). Each issue
// rule is a compare of issue and completion counters; the rows of one pair
// hold only pair j + 2 (its slot), through pair_ok. Outputs the eligible
// refetch sub-commands and their fields for the scheduler's pick (take_*).
// Latency: a flag pulse is seen the next cycle; a walker's row is valid a
// cycle after its scan reaches it. Abort and command start: clear.
`include "nh_defs.vh"

module nh_attn_many_rfq #(
    parameter integer QB  = 32,
    parameter integer VR  = 16,
    parameter integer RCL = 5,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W = 20
) (
    // Clock, reset, clear at a command start or an abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    input  wire                      nibble,
    // Flags of the ATT_FLAG in progress (rows of its group)
    input  wire                      flag_valid,
    input  wire [            VR-1:0] flag_rows,
    // Slot table (entries 0 and 1) and the pick of QK (slot cleared)
    input  wire                      qk_pick,
    input  wire                      qk_slot,
    input  wire [               5:0] sl_qb0,
    input  wire [               5:0] sl_qb1,
    input  wire [               3:0] sl_h0,
    input  wire [               3:0] sl_h1,
    input  wire [              15:0] sl_nb0,
    input  wire [              15:0] sl_nb1,
    input  wire [              15:0] sl_nk0,
    input  wire [              15:0] sl_nk1,
    input  wire [              31:0] sl_qrow0,
    input  wire [              31:0] sl_qrow1,
    input  wire [              31:0] sl_orow0,
    input  wire [              31:0] sl_orow1,
    // Command fields and work-area addresses
    input  wire [               2:0] dim_log,
    input  wire                      kl_tok,
    input  wire [              15:0] e_bytes,
    input  wire [              15:0] k_tstride,
    input  wire [              31:0] o_stride,
    input  wire [              31:0] tp,
    input  wire [`NH_AXI_ADDR_W-1:0] klo_addr,
    input  wire [              31:0] lpb,
    // Counters of the scheduler: pairs picked for QK, PVs and IMPs issued,
    // and the completions of the refetch types and of PV
    input  wire [              15:0] qk_i,
    input  wire [              15:0] pv_i,
    input  wire [              15:0] imp_i,
    input  wire [              15:0] pv_c,
    input  wire [              15:0] kl_c,
    input  wire [              15:0] la_c,
    input  wire [              15:0] r1_c,
    input  wire [              15:0] p2r_c,
    input  wire [              15:0] pvr_c,
    input  wire                      one_head,
    // Picks of the scheduler
    input  wire                      take_kl,
    input  wire                      take_la,
    input  wire                      take_r1,
    input  wire                      take_p2r,
    input  wire                      take_pvr,
    // Eligible refetch sub-commands
    output wire                      e_kl,
    output wire                      e_la,
    output wire                      e_r1,
    output wire                      e_p2r,
    output wire                      e_pvr,
    // Flag masks of the two slots (rows outside them go on in P2 and PV)
    output wire [            QB-1:0] f_mask0,
    output wire [            QB-1:0] f_mask1,
    // KL chunk: slot, head, memory and scratchpad address, first position
    // and length
    output wire                      kl_slot,
    output wire [               3:0] kl_head,
    output wire [`NH_AXI_ADDR_W-1:0] kl_mem,
    output wire [              31:0] kl_spad,
    output wire [              15:0] kl_first,
    output wire [              15:0] kl_n,
    // Rows of the walkers: slot, row, offsets (LA: Q row address; R1 and
    // P2R: score row offset, P2R also P row offset; PVR: P row offset and
    // O row address)
    output wire                      la_slot,
    output wire [              31:0] la_qaddr,
    output wire                      r1_slot,
    output wire [               5:0] r1_row,
    output wire [              31:0] r1_soff,
    output wire                      p2r_slot,
    output wire [               5:0] p2r_row,
    output wire [              31:0] p2r_soff,
    output wire [              31:0] p2r_poff,
    output wire                      pvr_slot,
    output wire [              31:0] pvr_poff,
    output wire [              31:0] pvr_orow,
    // Issue rules of the main stream that depend on the refetch queue
    output wire                      qk_ok,
    output wire                      pv_ok,
    output wire                      imp_ok,
    output wire                      rf_done
);

  localparam integer GN = QB / VR;  // row groups per block
  localparam [5:0] VR6 = VR[5:0];
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] RC16 = 16'd1 << RCL;

  generate
    if (VR > QB || VR * GN != QB || VR > 16 || VR < 1 || RCL < 3 || SA_W > 31 ||
        SA_W < 8) begin : g_check_params
      $fatal(1, "nh_attn_many_rfq: row groups of at most 16 rows dividing the block");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Flags per slot: cleared at the pick of the pair's QK, one pulse per
  // row group in ATT_FLAG issue order (the flag walk: pair and first row)
  // ---------------------------------------------------------------------
  reg [QB-1:0] f_reg[0:1];
  reg [15:0] fin_j_reg;
  reg [5:0] fin_r0_reg;
  wire fin_s = fin_j_reg[0];
  wire [5:0] fin_qb = fin_s ? sl_qb1 : sl_qb0;
  wire [5:0] fin_left = fin_qb - fin_r0_reg;
  wire fin_last = (fin_left <= VR6);
  wire [QB-1:0] fin_wide = {{(QB - VR) {1'b0}}, flag_rows};
  wire [QB-1:0] fin_bits = fin_wide << fin_r0_reg;
  wire flag_in = flag_valid & nibble;

  always @(posedge clk) begin
    if (rst || clear) begin
      fin_j_reg <= 16'd0;
      fin_r0_reg <= 6'd0;
    end else if (flag_in) begin
      fin_j_reg <= fin_j_reg + {15'd0, fin_last};
      fin_r0_reg <= fin_last ? 6'd0 : fin_r0_reg + VR6;
    end
  end

  // A slot is cleared only by the QK of pair j + 2, after every flag of
  // pair j has arrived, so a pulse and a clear never meet in one slot.
  always @(posedge clk) begin
    if (qk_pick) begin
      f_reg[qk_slot] <= {QB{1'b0}};
    end
    if (flag_in) begin
      f_reg[fin_s] <= f_reg[fin_s] | fin_bits;
    end
  end

  assign f_mask0 = f_reg[0];
  assign f_mask1 = f_reg[1];

  // ---------------------------------------------------------------------
  // Row walkers of the four row stages
  // ---------------------------------------------------------------------
  wire la_v, r1_v, p2r_v, pvr_v;
  wire [15:0] la_j, r1_j, p2r_j, pvr_j;
  wire [5:0] la_r, pvr_r;
  wire [31:0] la_o1, r1_o1;
  wire la_leave, r1_leave, p2r_leave, pvr_leave;
  wire [31:0] tp4 = {tp[29:0], 2'b00};
  wire [31:0] e32 = {16'd0, e_bytes};

  // Slot fields of each walker's pair
  wire la_s = la_j[0];
  wire r1_s = r1_j[0];
  wire p2r_s = p2r_j[0];
  wire pvr_s = pvr_j[0];
  wire [3:0] la_h = la_s ? sl_h1 : sl_h0;
  wire [31:0] la_init = (la_s ? sl_qrow1 : sl_qrow0) + ({28'd0, la_h} << dim_log);

  nh_attn_many_rw #(
      .QB  (QB),
      .SA_W(SA_W)
  ) u_la (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .fin_j (fin_j_reg),
      .f_mask(f_reg[la_s]),
      .qb    (la_s ? sl_qb1 : sl_qb0),
      .init0 (la_init),
      .init1 (32'd0),
      .step0 (e32),
      .step1 (32'd0),
      .take  (take_la),
      .valid (la_v),
      .j     (la_j),
      .r     (la_r),
      .off0  (la_qaddr),
      .off1  (la_o1),
      .leave (la_leave)
  );

  nh_attn_many_rw #(
      .QB  (QB),
      .SA_W(SA_W)
  ) u_r1 (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .fin_j (fin_j_reg),
      .f_mask(f_reg[r1_s]),
      .qb    (r1_s ? sl_qb1 : sl_qb0),
      .init0 (32'd0),
      .init1 (32'd0),
      .step0 (tp4),
      .step1 (32'd0),
      .take  (take_r1),
      .valid (r1_v),
      .j     (r1_j),
      .r     (r1_row),
      .off0  (r1_soff),
      .off1  (r1_o1),
      .leave (r1_leave)
  );

  nh_attn_many_rw #(
      .QB  (QB),
      .SA_W(SA_W)
  ) u_p2r (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .fin_j (fin_j_reg),
      .f_mask(f_reg[p2r_s]),
      .qb    (p2r_s ? sl_qb1 : sl_qb0),
      .init0 (32'd0),
      .init1 (32'd0),
      .step0 (tp4),
      .step1 (tp),
      .take  (take_p2r),
      .valid (p2r_v),
      .j     (p2r_j),
      .r     (p2r_row),
      .off0  (p2r_soff),
      .off1  (p2r_poff),
      .leave (p2r_leave)
  );

  nh_attn_many_rw #(
      .QB  (QB),
      .SA_W(SA_W)
  ) u_pvr (
      .clk   (clk),
      .rst   (rst),
      .clear (clear),
      .fin_j (fin_j_reg),
      .f_mask(f_reg[pvr_s]),
      .qb    (pvr_s ? sl_qb1 : sl_qb0),
      .init0 (32'd0),
      .init1 (pvr_s ? sl_orow1 : sl_orow0),
      .step0 (tp),
      .step1 (o_stride),
      .take  (take_pvr),
      .valid (pvr_v),
      .j     (pvr_j),
      .r     (pvr_r),
      .off0  (pvr_poff),
      .off1  (pvr_orow),
      .leave (pvr_leave)
  );

  assign la_slot = la_s;
  assign r1_slot = r1_s;
  assign p2r_slot = p2r_s;
  assign pvr_slot = pvr_s;

  // ---------------------------------------------------------------------
  // Issue counters of the refetch types, the KL chunk walk, and the PVR
  // count at the end of each pair (slot) for the slot rule
  // ---------------------------------------------------------------------
  reg [15:0] kl_i_reg, la_i_reg, r1_i_reg, p2r_i_reg, pvr_i_reg;
  reg kl_have_reg;
  reg [15:0] kl_pair_reg;
  reg [15:0] kl_ch_reg;
  reg [`NH_AXI_ADDR_W-1:0] kl_mem_reg;
  reg [SA_W-1:0] kl_spad_reg;
  reg [15:0] pvr_end_reg[0:1];

  always @(posedge clk) begin
    if (rst || clear) begin
      kl_i_reg <= 16'd0;
      la_i_reg <= 16'd0;
      r1_i_reg <= 16'd0;
      p2r_i_reg <= 16'd0;
      pvr_i_reg <= 16'd0;
    end else begin
      if (take_kl) kl_i_reg <= kl_i_reg + ONE;
      if (take_la) la_i_reg <= la_i_reg + ONE;
      if (take_r1) r1_i_reg <= r1_i_reg + ONE;
      if (take_p2r) p2r_i_reg <= p2r_i_reg + ONE;
      if (take_pvr) pvr_i_reg <= pvr_i_reg + ONE;
    end
  end

  // PVRs picked up to the end of a pair: written as the PVR walker leaves
  // the pair, read for the QK of pair j + 2 (same slot), which waits for it.
  always @(posedge clk) begin
    if (pvr_leave) begin
      pvr_end_reg[pvr_s] <= pvr_i_reg;
    end
  end

  // KL: the low plane of the LA walker's pair over its n_b positions, one
  // chunk of RC per sub-command; the first chunk waits until every LA of
  // the previous flagged pair has completed (one low-plane buffer).
  wire [15:0] la_nk = la_s ? sl_nk1 : sl_nk0;
  wire [15:0] la_nb = la_s ? sl_nb1 : sl_nb0;
  wire kl_this = kl_have_reg & (kl_pair_reg == la_j);
  wire [15:0] kl_ch = kl_this ? kl_ch_reg : 16'd0;
  wire kl_all = kl_this & (kl_ch_reg == la_nk);
  wire kl_last = (kl_ch == la_nk - ONE);
  wire [15:0] kl_nlow = {{(16 - RCL) {1'b0}}, la_nb[RCL-1:0]};
  wire [`NH_AXI_ADDR_W-1:0] kl_head_base = klo_addr +
      ({{(`NH_AXI_ADDR_W - 4) {1'b0}}, la_h} << (dim_log - 3'd1));
  wire [15:0] dhalf = 16'd1 << (dim_log - 3'd1);
  wire [`NH_AXI_ADDR_W-1:0] kl_step = {24'd0, k_tstride} << RCL;
  wire [31:0] kl_spad_step = {16'd0, dhalf} << RCL;

  assign kl_slot = la_s;
  assign kl_head = la_h;
  assign kl_mem = (kl_tok | ~kl_this) ? kl_head_base : kl_mem_reg;
  assign kl_spad = kl_this ? {{(32 - SA_W) {1'b0}}, kl_spad_reg} : lpb;
  assign kl_first = kl_ch << RCL;
  assign kl_n = (kl_last && kl_nlow != 16'd0) ? kl_nlow : RC16;

  always @(posedge clk) begin
    if (rst || clear) begin
      kl_have_reg <= 1'b0;
    end else if (take_kl) begin
      kl_have_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take_kl) begin
      kl_pair_reg <= la_j;
      kl_ch_reg <= kl_ch + ONE;
      kl_mem_reg <= kl_mem + kl_step;
      kl_spad_reg <= kl_spad[SA_W-1:0] + kl_spad_step[SA_W-1:0];
    end
  end

  // ---------------------------------------------------------------------
  // Issue rules (counter compares)
  // ---------------------------------------------------------------------
  assign e_kl = nibble & la_v & ~kl_all & (la_c == la_i_reg);
  // LA: the pair's low plane in place, the previous row's R1 done (one
  // low-score buffer).
  assign e_la = nibble & la_v & kl_all & (kl_c == kl_i_reg) & (r1_c == la_i_reg);
  assign e_r1 = nibble & r1_v & (la_c > r1_i_reg);
  // P2R rewrites the row's pq, which PV(j) read as zeros: after PV(j).
  assign e_p2r = nibble & p2r_v & (r1_c > p2r_i_reg) & (pv_c > p2r_j);
  assign e_pvr = nibble & pvr_v & (p2r_c > pvr_i_reg);

  // QK(j) for j >= 2: every PVR of pair j - 2 picked and completed.
  wire [15:0] qk_j2 = qk_i - 16'd2;
  assign qk_ok = ~nibble | (qk_i < 16'd2) |
      ((pvr_j > qk_j2) & (pvr_c >= pvr_end_reg[qk_i[0]]));
  // One kept head: the head updates of a pair's flagged rows come before
  // the next pair's PV (same head); every PVR of the earlier pairs picked.
  assign pv_ok = ~nibble | ~one_head | (pvr_j >= pv_i);
  // IMP(j): every R1 of pair j completed.
  assign imp_ok = ~nibble | ((r1_j > imp_i) & (r1_c == r1_i_reg));
  assign rf_done = ~nibble | ((pvr_j == qk_i) & (pvr_c == pvr_i_reg));

  wire unused_rw = ^{la_r, pvr_r, la_o1, r1_o1, la_leave, r1_leave, p2r_leave, la_nb[15:RCL],
                     kl_spad_step[31:SA_W]};

endmodule
