// nh_vec_red: row-reduction unit of the vector unit (RSUM, RMAX and the row
// passes of SOFTMAX and LAYERNORM): one FP32 result per row.
// Function: SUM is the row sum of "Vector numerics" (4 * LANES partial sums,
// vector v of a row into partial v mod 4 of each lane, the lane combination
// fl(fl(P0 + P1) + fl(P2 + P3)) and the pairwise tree over the lanes); MAX
// is the row maximum (-0 < +0, NaN if any element is NaN). A row uses the
// set of partial registers that the owner names (in_set), so two rows may
// accumulate interleaved; LANES / 2 pair adders (nh_vec_red_cadd) combine a
// row's partials in 8 cycles of steps and add level 1 of the tree, whose
// further levels are pipelined (nh_vec_red_tree); a MAX row takes a
// comparator tree with the same latency. With in_one (every row is one
// vector) the lane adders' outputs enter level 1 directly, one row a cycle.
// Handshakes: in_valid/in_ready (in_ready[s] is a flop: set s takes a
// vector), out_valid/out_ready (registered head of a two-entry buffer);
// at most two rows are in the combination or the tree (with in_one:
// admitted) and not yet taken from the output, unless in_free (with
// in_one: the owner takes every result as it comes, so rows enter every
// cycle).
// Latency: last vector to out_valid 18 + 4 * log2(LANES) cycles (SUM and
// MAX), 5 + 4 * log2(LANES) with in_one; SUM starts 8 or 13+ cycles apart.
// Abort: control registers reset in the first cycle; idle is a flop.
`include "nh_defs.vh"

module nh_vec_red #(
    parameter integer LANES = 32,
    parameter integer TAG_W = 8
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port) and quiesce
    input wire abort_req,
    output reg idle,
    // Row vectors (FP32 elements after input conversion): the set of the
    // row (its first vector finds it free), every row one vector (in_one:
    // held for a command)
    input wire in_valid,
    output reg [1:0] in_ready,
    input wire in_set,
    input wire in_one,
    input wire in_free,
    input wire in_op,
    input wire in_first,
    input wire in_last,
    input wire [LANES-1:0] in_en,
    input wire [LANES*32-1:0] in_data,
    input wire [TAG_W-1:0] in_tag,
    // Row results, in the order in which the rows' combinations started
    output reg out_valid,
    input wire out_ready,
    output reg [31:0] out_value,
    output reg [TAG_W-1:0] out_tag
);

  // Operations (in_op)
  localparam OP_MAX = 1'b1;  // 0: SUM
  // Set states
  localparam [1:0] SET_FREE = 2'd0;  // no row
  localparam [1:0] SET_ACC = 2'd1;  // row accumulating
  localparam [1:0] SET_FULL = 2'd2;  // row complete, waiting for the combination
  localparam [1:0] SET_COMB = 2'd3;  // combination reading the set
  localparam integer LOG2N = $clog2(LANES);
  localparam integer PAIRS = LANES / 2;
  // Combination steps, in cycles after the start (step 0): X of lanes a and
  // b at steps 0 and 1, Y at 2 and 3; X held in partial 0 at 4 and 5; S = X
  // + Y at 6 and 7; S held in partial 0 at 10 and 11; level 1 (SUM: S_a +
  // S_b; MAX: the lane pair maxima of partial 0) at step 12. The pair
  // adders issue at steps 0, 1, 2, 3, 6, 7 and 12, so two SUM starts 8
  // cycles apart, or 13 and more, never meet on an adder.
  localparam integer ST_HOLD_XA = 4;
  localparam integer ST_HOLD_XB = 5;
  localparam integer ST_SA = 6;
  localparam integer ST_SB = 7;
  localparam integer ST_HOLD_SA = 10;
  localparam integer ST_HOLD_SB = 11;
  localparam integer ST_L1 = 12;
  // Rows held: up to the unit's latency with in_free
  localparam integer RESV_W = 6;
  localparam [RESV_W-1:0] OUT_DEPTH = 2;
  localparam [RESV_W-1:0] RESV_ONE = 1;

  generate
    if ((LANES < 4) || (LANES > 32) || ((1 << LOG2N) != LANES)) begin : g_lanes_check
      $fatal(1, "nh_vec_red: LANES must be a power of two from 4 to 32");
    end
    if (TAG_W < 1) begin : g_tag_check
      $fatal(1, "nh_vec_red: TAG_W must be at least 1");
    end
  endgenerate

  integer i;

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  reg [1:0] in_ready_next;
  reg idle_next;
  // Row walk per set
  reg [1:0] open_reg;
  reg [1:0] open_next;
  reg [1:0] vk_reg[0:1];
  reg [1:0] vk_next[0:1];
  reg [1:0] vfu_reg;
  reg [1:0] vfu_next;
  reg [1:0] rmax_reg;
  reg [1:0] rmax_next;
  // Operand selects of a set's next vector (formed from the next state)
  reg [1:0] zero_reg;
  reg [1:0] zero_next;
  reg [1:0] byp_reg;
  reg [1:0] byp_next;
  // Sets
  reg [1:0] set_st_reg[0:1];
  reg [1:0] set_st_next[0:1];
  reg [3:1] set_used_reg[0:1];
  reg [3:1] set_used_next[0:1];
  reg [TAG_W-1:0] set_tag_reg[0:1];
  reg set_max_reg[0:1];
  // The older of two full sets
  reg old_reg;
  reg old_next;
  // Accumulation stages 1 to 4: valid and {one, set, k, max, first, last}
  reg [4:1] st_v_reg;
  reg [4:1] st_v_next;
  reg [6:0] st_c_reg[1:4];
  // Combination steps 0 .. ST_L1: valid (control), {set, max} and tag
  reg [ST_L1:0] tok_reg;
  reg [ST_L1:0] tok_next;
  reg [ST_L1:0] tok_set_reg;
  reg [ST_L1:0] tok_max_reg;
  reg [TAG_W-1:0] tok_tag_reg[0:ST_L1];
  // Rows admitted and not yet taken from the output
  reg [RESV_W-1:0] resv_reg;
  reg [RESV_W-1:0] resv_next;
  // Output buffer: head (the out_* ports) and one spare entry
  reg out_valid_next;
  reg sp_valid_reg;
  reg sp_valid_next;
  reg [31:0] sp_value_reg;
  reg [TAG_W-1:0] sp_tag_reg;

  // -------------------------------------------------------------------------
  // Accumulation: vector taken, its partial and first use, bypass
  // -------------------------------------------------------------------------
  // A vector is its row's first exactly when no row is open in its set (the
  // checker compares in_first with it). The lane operand selects of each
  // set come from registers formed a cycle ahead from the next state, so
  // in_first does not reach the lane adders; in_set picks between the sets'
  // registered selects.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_first = in_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire take = in_valid && in_ready[in_set] && !abort_req;
  // The lane adders' data registers load without the abort term (a vector
  // taken in the abort cycle loads them, and its cleared stage valids keep
  // it from going further), so abort_req, late at the unit's port, drives
  // only control state and not the adders' enables.
  wire take_data = in_valid && in_ready[in_set];
  wire first = !open_reg[in_set];
  wire in_max = in_op == OP_MAX;
  wire acc_max = first ? in_max : rmax_reg[in_set];
  wire [1:0] acc_k = first ? 2'd0 : vk_reg[in_set];
  wire acc_fu = first || vfu_reg[in_set];
  wire take_first = take && first;
  // Stage 4 fields
  wire wr_v = st_v_reg[4];
  wire wr_one = st_c_reg[4][6];
  wire wr_set = st_c_reg[4][5];
  wire [1:0] wr_k = st_c_reg[4][4:3];
  wire wr_max = st_c_reg[4][2];
  wire wr_first = st_c_reg[4][1];
  wire wr_last = st_c_reg[4][0];
  // Partial writes (a one-vector row with in_one leaves the partials alone)
  wire wr_part = wr_v && !wr_one;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      open_next[i] = open_reg[i];
      vk_next[i] = vk_reg[i];
      vfu_next[i] = vfu_reg[i];
      rmax_next[i] = rmax_reg[i];
      if (take && (in_set == i[0]) && !in_one) begin
        open_next[i] = !in_last;
        vk_next[i] = acc_k + 2'd1;
        vfu_next[i] = acc_fu && (acc_k != 2'd3);
        rmax_next[i] = acc_max;
      end
      if (abort_req) begin
        open_next[i] = 1'b0;
      end
    end
  end

  always @* begin
    st_v_next = {st_v_reg[3:1], take};
    if (abort_req) begin
      st_v_next = 4'd0;
    end
  end

  // Selects of each set's next vector: a zero first operand (+0 or -0 by
  // the row's operation) for a MAX row, a first use or a one-vector row; for
  // a SUM vector past its first use the adder output when the vector
  // entering stage 4 writes the partial it reads.
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      zero_next[i] = !open_next[i] || vfu_next[i] || rmax_next[i];
      byp_next[i] = st_v_next[4] && !st_c_reg[3][6] && !st_c_reg[3][2] &&
          (st_c_reg[3][5] == i[0]) && (st_c_reg[3][4:3] == vk_next[i]);
    end
  end

  // -------------------------------------------------------------------------
  // Combination start: the oldest full set (one becoming full in this cycle
  // counts, so its steps read the partials from the next cycle). A SUM
  // start needs the pair adders: no combination 1 to 7 or 9 to 12 cycles
  // ahead of it.
  // -------------------------------------------------------------------------
  reg [1:0] full_now;
  reg [1:0] full_eff;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      full_now[i] = wr_part && wr_last && (wr_set == i[0]);
      full_eff[i] = (set_st_reg[i] == SET_FULL) || full_now[i];
    end
  end

  wire cset = (&full_eff) ? old_reg : full_eff[1];
  wire cand = |full_eff;
  wire cand_max = set_max_reg[cset];
  wire pa_busy = (|(tok_reg[6:0] & ~tok_max_reg[6:0])) ||
      (|(tok_reg[11:8] & ~tok_max_reg[11:8]));
  wire out_room = resv_reg < OUT_DEPTH;
  wire start = cand && out_room && (cand_max || !pa_busy) && !abort_req;

  always @* begin
    tok_next = {tok_reg[ST_L1-1:0], start};
    old_next = old_reg;
    if (full_now[0] && (set_st_reg[1] == SET_FULL)) begin
      old_next = 1'b1;
    end else if (full_now[1] && (set_st_reg[0] == SET_FULL)) begin
      old_next = 1'b0;
    end else if (full_now[0] || full_now[1]) begin
      old_next = full_now[1];
    end
    if (abort_req) begin
      tok_next = {(ST_L1 + 1) {1'b0}};
    end
  end

  // Steps of the SUM row in the pair adders' read steps (0 .. 3, 6, 7, 12:
  // at most one), of the MAX row at level 1
  wire [ST_L1:0] tok_sum = tok_reg & ~tok_max_reg;
  reg rs_sum;

  always @* begin
    rs_sum = 1'b0;
    for (i = 0; i <= ST_L1; i = i + 1) begin
      if ((i < 4 || i == ST_SA || i == ST_SB || i == ST_L1) && tok_sum[i]) begin
        rs_sum = tok_set_reg[i];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Level 1 into the tree: a combined row at step 12, or a one-vector row
  // (in_one) at its partial write cycle
  // -------------------------------------------------------------------------
  wire l1_comb = tok_reg[ST_L1];
  wire l1_one = wr_v && wr_one;
  wire l1_valid = (l1_comb || l1_one) && !abort_req;
  wire l1_max = l1_one ? wr_max : tok_max_reg[ST_L1];
  wire [TAG_W-1:0] wr_tag;
  wire [TAG_W-1:0] l1_tag = l1_one ? wr_tag : tok_tag_reg[ST_L1];
  wire rs_max = tok_set_reg[ST_L1];
  wire push;
  wire [31:0] push_value;
  wire [TAG_W-1:0] push_tag;
  wire pop = out_valid && out_ready;
  // Head and spare load (data registers)
  reg head_load;
  reg head_from_sp;
  reg sp_load;

  always @* begin
    out_valid_next = out_valid;
    sp_valid_next = sp_valid_reg;
    head_load = 1'b0;
    head_from_sp = 1'b0;
    sp_load = 1'b0;
    if (!out_valid || pop) begin
      // Head free in this cycle: the spare moves up first, then the push.
      if (sp_valid_reg) begin
        head_load = 1'b1;
        head_from_sp = 1'b1;
        out_valid_next = 1'b1;
        sp_valid_next = push;
        sp_load = push;
      end else begin
        head_load = push;
        out_valid_next = push;
      end
    end else if (push) begin
      sp_load = 1'b1;
      sp_valid_next = 1'b1;
    end
    if (abort_req) begin
      out_valid_next = 1'b0;
      sp_valid_next  = 1'b0;
    end
  end

  // resv counts the rows started in the combination (with in_one: admitted,
  // since a one-vector row cannot wait) and not yet taken from the output,
  // so the output buffer never overflows.
  wire resv_inc = in_one ? take_first : start;

  always @* begin
    resv_next = resv_reg + (resv_inc ? RESV_ONE : {RESV_W{1'b0}}) -
        (pop ? RESV_ONE : {RESV_W{1'b0}});
    if (abort_req) begin
      resv_next = {RESV_W{1'b0}};
    end
  end

  // -------------------------------------------------------------------------
  // Set states, used partials, row tag and operation; a set is released
  // after its level 1 step
  // -------------------------------------------------------------------------
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      set_st_next[i] = set_st_reg[i];
      set_used_next[i] = set_used_reg[i];
      if (take && (in_set == i[0]) && !in_one) begin
        set_used_next[i] = (first ? 3'd0 : set_used_reg[i]) |
            {acc_k == 2'd3, acc_k == 2'd2, acc_k == 2'd1};
        if (first) begin
          set_st_next[i] = SET_ACC;
        end
      end
      if (full_now[i]) begin
        set_st_next[i] = SET_FULL;
      end
      if (start && (cset == i[0])) begin
        set_st_next[i] = SET_COMB;
      end
      if (l1_comb && (tok_set_reg[ST_L1] == i[0])) begin
        set_st_next[i] = SET_FREE;
      end
      if (abort_req) begin
        set_st_next[i] = SET_FREE;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Input ready (row open in the set, or the set free and room for a row)
  // and idle
  // -------------------------------------------------------------------------
  wire room_next = resv_next < OUT_DEPTH;

  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      in_ready_next[i] = !abort_req && (open_next[i] ||
          (in_one ? (room_next || in_free) : (set_st_next[i] == SET_FREE)));
    end
    idle_next = (set_st_next[0] == SET_FREE) && (set_st_next[1] == SET_FREE) &&
        !(|st_v_next) && !(|tok_next) && (resv_next == {RESV_W{1'b0}});
  end

  // -------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      in_ready <= 2'b00;
      idle <= 1'b1;
      open_reg <= 2'b00;
      vfu_reg <= 2'b11;
      rmax_reg <= 2'b00;
      zero_reg <= 2'b11;
      byp_reg <= 2'b00;
      st_v_reg <= 4'd0;
      old_reg <= 1'b0;
      tok_reg <= {(ST_L1 + 1) {1'b0}};
      resv_reg <= {RESV_W{1'b0}};
      out_valid <= 1'b0;
      sp_valid_reg <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        vk_reg[i] <= 2'd0;
        set_st_reg[i] <= SET_FREE;
        set_used_reg[i] <= 3'd0;
      end
    end else begin
      in_ready <= in_ready_next;
      idle <= idle_next;
      open_reg <= open_next;
      vfu_reg <= vfu_next;
      rmax_reg <= rmax_next;
      zero_reg <= zero_next;
      byp_reg <= byp_next;
      st_v_reg <= st_v_next;
      old_reg <= old_next;
      tok_reg <= tok_next;
      resv_reg <= resv_next;
      out_valid <= out_valid_next;
      sp_valid_reg <= sp_valid_next;
      for (i = 0; i < 2; i = i + 1) begin
        vk_reg[i] <= vk_next[i];
        set_st_reg[i] <= set_st_next[i];
        set_used_reg[i] <= set_used_next[i];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Data registers (enables; meaningful only under their valid or state)
  // -------------------------------------------------------------------------
  // The tag of a one-vector row travels beside the lane adders.
  reg [TAG_W-1:0] st_tag_reg[1:4];
  assign wr_tag = st_tag_reg[4];

  always @(posedge clk) begin
    if (take && first) begin
      set_tag_reg[in_set] <= in_tag;
      set_max_reg[in_set] <= in_max;
    end
    if (take) begin
      st_c_reg[1] <= {in_one, in_set, acc_k, acc_max, first, in_last};
      st_tag_reg[1] <= in_tag;
    end
    for (i = 2; i <= 4; i = i + 1) begin
      if (st_v_reg[i-1]) begin
        st_c_reg[i] <= st_c_reg[i-1];
        st_tag_reg[i] <= st_tag_reg[i-1];
      end
    end
    if (start) begin
      tok_set_reg[0] <= cset;
      tok_max_reg[0] <= cand_max;
      tok_tag_reg[0] <= set_tag_reg[cset];
    end
    for (i = 1; i <= ST_L1; i = i + 1) begin
      if (tok_reg[i-1]) begin
        tok_set_reg[i] <= tok_set_reg[i-1];
        tok_max_reg[i] <= tok_max_reg[i-1];
        tok_tag_reg[i] <= tok_tag_reg[i-1];
      end
    end
    if (head_load) begin
      out_value <= head_from_sp ? sp_value_reg : push_value;
      out_tag   <= head_from_sp ? sp_tag_reg : push_tag;
    end
    if (sp_load) begin
      sp_value_reg <= push_value;
      sp_tag_reg   <= push_tag;
    end
  end

  // -------------------------------------------------------------------------
  // Lanes, pair adders and the tree
  // -------------------------------------------------------------------------
  wire [4*32-1:0] q_sum[0:LANES-1];
  wire [31:0] q_max[0:LANES-1];
  wire [31:0] q_acc[0:LANES-1];
  wire [31:0] q_accm[0:LANES-1];
  wire [PAIRS*32-1:0] s_pair_flat;
  wire [LANES*32-1:0] l1_lane;
  // Held sums: X at steps 4 (lane a) and 5 (lane b), S at 10 and 11
  wire hold_a = tok_sum[ST_HOLD_XA] || tok_sum[ST_HOLD_SA];
  wire hold_b = tok_sum[ST_HOLD_XB] || tok_sum[ST_HOLD_SB];
  wire hold_a_set = tok_sum[ST_HOLD_XA] ? tok_set_reg[ST_HOLD_XA] : tok_set_reg[ST_HOLD_SA];
  wire hold_b_set = tok_sum[ST_HOLD_XB] ? tok_set_reg[ST_HOLD_XB] : tok_set_reg[ST_HOLD_SB];
  wire sel_one = l1_one && !wr_max;

  genvar l;
  genvar p;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam integer PAIR = l / 2;
      localparam integer ODD = l % 2;
      wire cw_hold = (ODD == 0) ? hold_a : hold_b;
      wire cw_hold_set = (ODD == 0) ? hold_a_set : hold_b_set;
      nh_vec_red_lane u_lane (
          .clk     (clk),
          .take    (take_data),
          .acc_max (acc_max),
          .acc_set (in_set),
          .acc_k   (vk_reg[in_set]),
          .acc_zero(zero_reg[in_set] || in_one),
          .acc_byp (byp_reg[in_set] && !in_one),
          .in_en   (in_en[l]),
          .in_data (in_data[l*32+:32]),
          .st_v    (st_v_reg[3:1]),
          .wr_v    (wr_part),
          .wr_max  (wr_max),
          .wr_set  (wr_set),
          .wr_k    (wr_k),
          .wr_first(wr_first),
          .cw_en   (cw_hold),
          .cw_set  (cw_hold_set),
          .cw_data (s_pair_flat[PAIR*32+:32]),
          .rs_sum  (rs_sum),
          .q_sum   (q_sum[l]),
          .rs_max  (rs_max),
          .q_max   (q_max[l]),
          .q_acc   (q_acc[l]),
          .q_accm  (q_accm[l])
      );
      assign l1_lane[l*32+:32] = l1_one ? q_accm[l] : q_max[l];
    end

    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      nh_vec_red_cadd u_cadd (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .sel_xa   (tok_sum[0]),
          .sel_xb   (tok_sum[1]),
          .sel_ya   (tok_sum[2]),
          .sel_yb   (tok_sum[3]),
          .sel_sa   (tok_sum[ST_SA]),
          .sel_sb   (tok_sum[ST_SB]),
          .sel_pair (tok_sum[ST_L1]),
          .sel_one  (sel_one),
          .q_a      (q_sum[2*p]),
          .q_b      (q_sum[2*p+1]),
          .used     (set_used_reg[rs_sum]),
          .one_a    (q_acc[2*p]),
          .one_b    (q_acc[2*p+1]),
          .s        (s_pair_flat[p*32+:32])
      );
    end
  endgenerate

  nh_vec_red_tree #(
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_tree (
      .clk       (clk),
      .rst       (rst),
      .abort_req (abort_req),
      .l1_valid  (l1_valid),
      .l1_max    (l1_max),
      .l1_tag    (l1_tag),
      .l1_sum    (s_pair_flat),
      .l1_lane   (l1_lane),
      .push      (push),
      .push_value(push_value),
      .push_tag  (push_tag)
  );

endmodule
