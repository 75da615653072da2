// nh_vec_red: row-reduction unit of the vector unit (RSUM, RMAX and the row
// passes of SOFTMAX and LAYERNORM): one FP32 result per row.
// Function: SUM is the row sum of "Vector numerics" (4 * LANES partial sums,
// vector v of a row into partial v mod 4 of each lane, the lane combination
// fl(fl(P0 + P1) + fl(P2 + P3)) and the pairwise tree over the lanes); MAX
// is the row maximum (-0 < +0, NaN if any element is NaN). Rows alternate
// between two sets of partial registers: one row accumulates while the
// previous one is combined by LANES / 2 shared adders (nh_vec_red_cadd) or,
// for MAX, by an in-place comparator tree.
// Handshakes: in_valid/in_ready (in_ready is a flop; it is low only between
// rows, while the set of the next row is still held by its earlier row),
// out_valid/out_ready (registered head of a two-entry output buffer).
// Latency: last vector accepted to out_valid: SUM 18 + 4 * log2(LANES)
// cycles, MAX 7 + log2(LANES), when the combination starts at once. Rate:
// one vector per cycle within a row; SUM combinations start at most one
// per 8 + 4 * log2(LANES) cycles (28 for 32 lanes, 16 for 4).
// Abort: every control register returns to reset in the first cycle; idle
// is a flop, high when no row is held and no result is buffered.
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
    // Row vectors (FP32 elements after input conversion)
    input wire in_valid,
    output reg in_ready,
    input wire in_op,
    input wire in_first,
    input wire in_last,
    input wire [LANES-1:0] in_en,
    input wire [LANES*32-1:0] in_data,
    input wire [TAG_W-1:0] in_tag,
    // Row results, in row order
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
  // Combination schedule of a SUM row, in cycles after its start (step 0):
  // X of lanes a and b at steps 0 and 1, Y at 2 and 3; X held in partial 0
  // at 4 and 5; S = X + Y at 6 and 7; S of lane a held at 10; the pair sum
  // at 11; tree level l (2 .. LOG2N) at 7 + 4 * l; the result leaves the
  // adder of pair 0 at step PUSH_SUM.
  localparam integer ST_HOLD_XA = 4;
  localparam integer ST_HOLD_XB = 5;
  localparam integer ST_SA = 6;
  localparam integer ST_SB = 7;
  localparam integer ST_HOLD_SA = 10;
  localparam integer ST_PAIR = 11;
  localparam integer SUM_LAST_ISSUE = 7 + 4 * LOG2N;
  localparam integer PUSH_SUM = 11 + 4 * LOG2N;
  // MAX: comparator tree steps 0 .. LOG2N - 1, result read at PUSH_MAX
  localparam integer PUSH_MAX = LOG2N;
  // A MAX result must leave after every earlier SUM result.
  localparam integer MAX_AFTER_SUM = PUSH_SUM - PUSH_MAX;
  localparam [1:0] OUT_DEPTH = 2'd2;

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
  reg             in_ready_next;
  reg             idle_next;
  // Row walk
  reg             row_open_reg;
  reg             row_open_next;
  reg             acc_set_reg;
  reg             acc_set_next;
  reg  [     1:0] vk_reg;
  reg  [     1:0] vk_next;
  reg             vfu_reg;
  reg             vfu_next;
  reg             row_max_reg;
  reg             row_max_next;
  // Operand selects of the next vector's lane adds (from the next state)
  reg             zero_reg;
  reg             zero_next;
  reg             byp_reg;
  reg             byp_next;
  // Sets
  reg  [     1:0] set_st_reg     [0:1];
  reg  [     1:0] set_st_next    [0:1];
  // Partials 1 to 3 used by the row (partial 0 always is)
  reg  [     3:1] set_used_reg   [0:1];
  reg  [     3:1] set_used_next  [0:1];
  reg  [TAG_W-1:0] set_tag_reg   [0:1];
  reg             set_max_reg    [0:1];
  // Accumulation stages 1 to 4: valid and {set, k, max, first, last}
  reg  [     4:1] st_v_reg;
  reg  [     4:1] st_v_next;
  reg  [     5:0] st_c_reg       [1:4];
  // Combination
  reg             cset_reg;
  reg             cset_next;
  reg  [PUSH_SUM:0] sum_tok_reg;
  reg  [PUSH_SUM:0] sum_tok_next;
  reg  [ ST_PAIR:0] sum_tset_reg;  // set of a SUM row, up to its release
  reg  [PUSH_MAX:0] max_tok_reg;
  reg  [PUSH_MAX:0] max_tok_next;
  reg  [PUSH_MAX:0] max_tset_reg;
  reg  [     1:0] resv_reg;
  reg  [     1:0] resv_next;
  // Tags of the rows in combination, in row order (at most two)
  reg  [TAG_W-1:0] ctag_reg      [0:1];
  reg             ctag_wp_reg;
  reg             ctag_wp_next;
  reg             ctag_rp_reg;
  reg             ctag_rp_next;
  // Output buffer: head (the out_* ports) and one spare entry
  reg             out_valid_next;
  reg             sp_valid_reg;
  reg             sp_valid_next;
  reg  [    31:0] sp_value_reg;
  reg  [TAG_W-1:0] sp_tag_reg;

  // -------------------------------------------------------------------------
  // Accumulation: vector taken, its partial and first use, bypass
  // -------------------------------------------------------------------------
  // A vector is a row's first exactly when no row is open (the checker
  // compares in_first with it), so the row state stands for in_first: the
  // lane operand selects then come from registers, formed a cycle ahead from
  // the next state, and in_first (a port driving every lane) is not on the
  // path into the lane adders.
  /* verilator lint_off UNUSEDSIGNAL */
  wire            unused_first = in_first;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            take = in_valid && in_ready && !abort_req;
  // The lane adders' data registers load without the abort term (a vector
  // taken in the abort cycle loads them, and its cleared stage valids keep
  // it from going further), so abort_req, late at the unit's port, drives
  // only control state and not the adders' enables.
  wire            take_data = in_valid && in_ready;
  wire            first = !row_open_reg;
  wire            in_max = in_op == OP_MAX;
  wire            acc_max = first ? in_max : row_max_reg;
  wire [     1:0] acc_k = first ? 2'd0 : vk_reg;
  wire            acc_fu = first || vfu_reg;
  // Stage 4 fields
  wire            wr_v = st_v_reg[4];
  wire            wr_set = st_c_reg[4][5];
  wire [     1:0] wr_k = st_c_reg[4][4:3];
  wire            wr_max = st_c_reg[4][2];
  wire            wr_first = st_c_reg[4][1];
  wire            wr_last = st_c_reg[4][0];

  always @* begin
    row_open_next = row_open_reg;
    acc_set_next = acc_set_reg;
    vk_next = vk_reg;
    vfu_next = vfu_reg;
    row_max_next = row_max_reg;
    if (take) begin
      row_open_next = !in_last;
      acc_set_next = acc_set_reg ^ in_last;
      vk_next = acc_k + 2'd1;
      vfu_next = acc_fu && (acc_k != 2'd3);
      row_max_next = acc_max;
    end
    if (abort_req) begin
      row_open_next = 1'b0;
      acc_set_next = 1'b0;
    end
  end

  always @* begin
    st_v_next = {st_v_reg[3:1], take};
    if (abort_req) begin
      st_v_next = 4'd0;
    end
  end

  // Selects of the vector taken in the next cycle. Its first operand is a
  // zero (+0 or -0 by acc_max) for a MAX row and a first use, and for a SUM
  // vector past its first use the adder output when the vector entering
  // stage 4 writes the partial it reads (a set holds one row, so the same
  // set means the same row); the partial is then vk_next, since a first
  // vector never reads it.
  always @* begin
    zero_next = !row_open_next || vfu_next || row_max_next;
    byp_next = st_v_next[4] && !st_c_reg[3][2] && (st_c_reg[3][5] == acc_set_next) &&
        (st_c_reg[3][4:3] == vk_next);
  end

  // -------------------------------------------------------------------------
  // Combination start: the sets are combined in row order (cset), a SUM
  // once the adders have issued the last tree step of the previous SUM, a
  // MAX once the comparator tree is free and so late that its result
  // follows every earlier SUM result; both need a free output entry.
  // -------------------------------------------------------------------------
  wire            sum_busy = (|sum_tok_reg[SUM_LAST_ISSUE-1:0]) || (|max_tok_reg[PUSH_MAX-1:0]);
  wire            max_busy = (|max_tok_reg[PUSH_MAX-1:0]) || (|sum_tok_reg[MAX_AFTER_SUM-1:0]);
  wire            cand = set_st_reg[cset_reg] == SET_FULL;
  wire            cand_max = set_max_reg[cset_reg];
  wire            out_room = resv_reg < OUT_DEPTH;
  wire            start = cand && out_room && !(cand_max ? max_busy : sum_busy) && !abort_req;

  always @* begin
    cset_next = cset_reg ^ start;
    sum_tok_next = {sum_tok_reg[PUSH_SUM-1:0], start && !cand_max};
    max_tok_next = {max_tok_reg[PUSH_MAX-1:0], start && cand_max};
    if (abort_req) begin
      cset_next = 1'b0;
      sum_tok_next = {(PUSH_SUM + 1) {1'b0}};
      max_tok_next = {(PUSH_MAX + 1) {1'b0}};
    end
  end

  // Set of the SUM row in its partial-reading steps (0 to 11) and of the
  // MAX row in its comparator and result steps; at most one row each.
  reg rs_sum;
  reg rs_max;

  always @* begin
    rs_sum = 1'b0;
    for (i = 0; i <= ST_PAIR; i = i + 1) begin
      rs_sum = rs_sum | (sum_tok_reg[i] & sum_tset_reg[i]);
    end
    rs_max = 1'b0;
    for (i = 0; i <= PUSH_MAX; i = i + 1) begin
      rs_max = rs_max | (max_tok_reg[i] & max_tset_reg[i]);
    end
  end

  // -------------------------------------------------------------------------
  // Results: push in row order, output buffer, reservations
  // -------------------------------------------------------------------------
  wire [    31:0] s_pair0;
  wire [    31:0] q_max0;
  wire            push_sum = sum_tok_reg[PUSH_SUM];
  wire            push_max = max_tok_reg[PUSH_MAX];
  wire            push = push_sum || push_max;
  wire [    31:0] push_value = push_sum ? s_pair0 : q_max0;
  wire [TAG_W-1:0] push_tag = ctag_reg[ctag_rp_reg];
  wire            pop = out_valid && out_ready;
  // Head and spare load (data registers)
  reg             head_load;
  reg             head_from_sp;
  reg             sp_load;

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

  // resv counts the rows started and not yet taken from the output, so
  // the output never overflows and at most two tags wait in ctag.
  always @* begin
    resv_next = resv_reg + {1'b0, start} - {1'b0, pop};
    ctag_wp_next = ctag_wp_reg ^ start;
    ctag_rp_next = ctag_rp_reg ^ push;
    if (abort_req) begin
      resv_next = 2'd0;
      ctag_wp_next = 1'b0;
      ctag_rp_next = 1'b0;
    end
  end

  // A SUM row's set is last read in the pair step (the tree reads adder
  // outputs only) and is released after it; a MAX row's set when its result
  // is read.
  wire rel_sum = sum_tok_reg[ST_PAIR];
  wire rel_sum_set = sum_tset_reg[ST_PAIR];
  wire rel_max = max_tok_reg[PUSH_MAX];
  wire rel_max_set = max_tset_reg[PUSH_MAX];

  // -------------------------------------------------------------------------
  // Set states, used partials, row tag and operation
  // -------------------------------------------------------------------------
  always @* begin
    for (i = 0; i < 2; i = i + 1) begin
      set_st_next[i] = set_st_reg[i];
      set_used_next[i] = set_used_reg[i];
      if (take && (acc_set_reg == i[0])) begin
        set_used_next[i] = (first ? 3'd0 : set_used_reg[i]) |
            {acc_k == 2'd3, acc_k == 2'd2, acc_k == 2'd1};
        if (first) begin
          set_st_next[i] = SET_ACC;
        end
      end
      if (wr_v && wr_last && (wr_set == i[0])) begin
        set_st_next[i] = SET_FULL;
      end
      if (start && (cset_reg == i[0])) begin
        set_st_next[i] = SET_COMB;
      end
      if ((rel_sum && (rel_sum_set == i[0])) || (rel_max && (rel_max_set == i[0]))) begin
        set_st_next[i] = SET_FREE;
      end
      if (abort_req) begin
        set_st_next[i] = SET_FREE;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Input ready (next row's set free) and idle
  // -------------------------------------------------------------------------
  always @* begin
    in_ready_next = !abort_req && (row_open_next || (set_st_next[acc_set_next] == SET_FREE));
    idle_next = (set_st_next[0] == SET_FREE) && (set_st_next[1] == SET_FREE) &&
        !(|sum_tok_next) && !(|max_tok_next) && !out_valid_next && !sp_valid_next;
  end

  // -------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      in_ready <= 1'b0;
      idle <= 1'b1;
      row_open_reg <= 1'b0;
      acc_set_reg <= 1'b0;
      vk_reg <= 2'd0;
      vfu_reg <= 1'b1;
      row_max_reg <= 1'b0;
      zero_reg <= 1'b1;
      byp_reg <= 1'b0;
      st_v_reg <= 4'd0;
      cset_reg <= 1'b0;
      sum_tok_reg <= {(PUSH_SUM + 1) {1'b0}};
      max_tok_reg <= {(PUSH_MAX + 1) {1'b0}};
      resv_reg <= 2'd0;
      ctag_wp_reg <= 1'b0;
      ctag_rp_reg <= 1'b0;
      out_valid <= 1'b0;
      sp_valid_reg <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        set_st_reg[i]   <= SET_FREE;
        set_used_reg[i] <= 3'd0;
      end
    end else begin
      in_ready <= in_ready_next;
      idle <= idle_next;
      row_open_reg <= row_open_next;
      acc_set_reg <= acc_set_next;
      vk_reg <= vk_next;
      vfu_reg <= vfu_next;
      row_max_reg <= row_max_next;
      zero_reg <= zero_next;
      byp_reg <= byp_next;
      st_v_reg <= st_v_next;
      cset_reg <= cset_next;
      sum_tok_reg <= sum_tok_next;
      max_tok_reg <= max_tok_next;
      resv_reg <= resv_next;
      ctag_wp_reg <= ctag_wp_next;
      ctag_rp_reg <= ctag_rp_next;
      out_valid <= out_valid_next;
      sp_valid_reg <= sp_valid_next;
      for (i = 0; i < 2; i = i + 1) begin
        set_st_reg[i]   <= set_st_next[i];
        set_used_reg[i] <= set_used_next[i];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Data registers (enables; meaningful only under their valid or state)
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (take && first) begin
      set_tag_reg[acc_set_reg] <= in_tag;
      set_max_reg[acc_set_reg] <= in_max;
    end
    if (take) begin
      st_c_reg[1] <= {acc_set_reg, acc_k, acc_max, first, in_last};
    end
    for (i = 2; i <= 4; i = i + 1) begin
      if (st_v_reg[i-1]) begin
        st_c_reg[i] <= st_c_reg[i-1];
      end
    end
    if (start) begin
      ctag_reg[ctag_wp_reg] <= set_tag_reg[cset_reg];
      if (cand_max) begin
        max_tset_reg[0] <= cset_reg;
      end else begin
        sum_tset_reg[0] <= cset_reg;
      end
    end
    for (i = 1; i <= ST_PAIR; i = i + 1) begin
      if (sum_tok_reg[i-1]) begin
        sum_tset_reg[i] <= sum_tset_reg[i-1];
      end
    end
    for (i = 1; i <= PUSH_MAX; i = i + 1) begin
      if (max_tok_reg[i-1]) begin
        max_tset_reg[i] <= max_tset_reg[i-1];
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
  // Lanes, combination adders and the comparator tree
  // -------------------------------------------------------------------------
  wire [4*32-1:0] q_sum[0:LANES-1];
  wire [    31:0] q_max[0:LANES-1];
  wire [    31:0] s_pair[0:PAIRS-1];
  wire [    31:0] max_y[0:PAIRS-1];
  wire            cw_sum_set_a = sum_tok_reg[ST_HOLD_XA] ? sum_tset_reg[ST_HOLD_XA] :
      sum_tset_reg[ST_HOLD_SA];
  wire            hold_a = sum_tok_reg[ST_HOLD_XA] || sum_tok_reg[ST_HOLD_SA];
  wire            hold_b = sum_tok_reg[ST_HOLD_XB];
  // MAX comparator steps: the set of the row in steps 0 .. LOG2N - 1
  wire            max_wr = |max_tok_reg[PUSH_MAX-1:0];

  assign s_pair0 = s_pair[0];
  assign q_max0  = q_max[0];

  genvar l;
  genvar p;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam integer PAIR = l / 2;
      localparam integer ODD = l % 2;
      wire        cw_hold = (ODD == 0) ? hold_a : hold_b;
      wire        cw_hold_set = (ODD == 0) ? cw_sum_set_a : sum_tset_reg[ST_HOLD_XB];
      wire        cw_max = (l < PAIRS) && max_wr;
      wire [31:0] cw_max_data;
      if (l < PAIRS) begin : g_max_src
        assign cw_max_data = max_y[l];
      end else begin : g_no_max_src
        assign cw_max_data = 32'd0;
      end
      nh_vec_red_lane u_lane (
          .clk     (clk),
          .take    (take_data),
          .acc_max (acc_max),
          .acc_set (acc_set_reg),
          .acc_k   (vk_reg),
          .acc_zero(zero_reg),
          .acc_byp (byp_reg),
          .in_en   (in_en[l]),
          .in_data (in_data[l*32+:32]),
          .st_v    (st_v_reg[3:1]),
          .wr_v    (wr_v),
          .wr_max  (wr_max),
          .wr_set  (wr_set),
          .wr_k    (wr_k),
          .wr_first(wr_first),
          .cw_en   (cw_hold || cw_max),
          .cw_set  (cw_hold ? cw_hold_set : rs_max),
          .cw_data (cw_hold ? s_pair[PAIR] : cw_max_data),
          .rs_sum  (rs_sum),
          .q_sum   (q_sum[l]),
          .rs_max  (rs_max),
          .q_max   (q_max[l])
      );
    end

    for (p = 0; p < PAIRS; p = p + 1) begin : g_pair
      // Tree level lv (2 .. LOG2N) uses the adders of pairs below
      // LANES >> lv, at step 7 + 4 * lv.
      reg sel_tree;
      integer lv;
      always @* begin
        sel_tree = 1'b0;
        for (lv = 2; lv <= LOG2N; lv = lv + 1) begin
          if (p < (LANES >> lv)) begin
            sel_tree = sel_tree | sum_tok_reg[7+4*lv];
          end
        end
      end
      wire [31:0] tree_a;
      wire [31:0] tree_b;
      if (2 * p + 1 < PAIRS) begin : g_tree_src
        assign tree_a = s_pair[2*p];
        assign tree_b = s_pair[2*p+1];
      end else begin : g_no_tree_src
        assign tree_a = 32'd0;
        assign tree_b = 32'd0;
      end
      nh_vec_red_cadd u_cadd (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .sel_xa   (sum_tok_reg[0]),
          .sel_xb   (sum_tok_reg[1]),
          .sel_ya   (sum_tok_reg[2]),
          .sel_yb   (sum_tok_reg[3]),
          .sel_sa   (sum_tok_reg[ST_SA]),
          .sel_sb   (sum_tok_reg[ST_SB]),
          .sel_pair (sum_tok_reg[ST_PAIR]),
          .sel_tree (sel_tree),
          .q_a      (q_sum[2*p]),
          .q_b      (q_sum[2*p+1]),
          .used     (set_used_reg[rs_sum]),
          .tree_a   (tree_a),
          .tree_b   (tree_b),
          .s        (s_pair[p])
      );
      nh_vec_red_fmax u_fmax (
          .a(q_max[2*p]),
          .b(q_max[2*p+1]),
          .y(max_y[p])
      );
    end
  endgenerate

endmodule
