// nh_vec_acc: ACC_C partial reader of the drain path.
// Function: for the presented tile with ti_acc_en, reads the INT32 partial
// of every element of each drain vector (row-major at ti_acc_addr +
// r*ti_acc_stride + 4c, with ti_c_trans at ti_acc_addr + c*ti_acc_stride +
// 4r) through the VEC scratchpad lanes into a FIFO of DEPTH vectors, adds the
// column's bias (BIAS_EN) and presents the oldest complete vector as the
// drain's register-1 addend. Lane j reads word i*L + j of a vector; words
// with no valid row or kept column are not read.
// Ordering: a tile's reads start only when the owner reports no earlier
// ARRAY item in the pipeline or the output slots (order_ok: every store of
// every earlier tile granted); the scratchpad applies a bank's accesses in
// grant order, so each read sees those stores.
// Handshakes: per lane ard_valid, taken by the store's request register
// (ard_take), issued at its grant (ard_grant); data returns NH_SPAD_RD_LAT
// cycles after the grant (tag delay line), is registered and written with
// the bias add a cycle later. pop: the head vector was taken. pev: the
// tile's first complete poisoned head (one pulse per tile), pev_word its
// lowest poisoned word; pev_abort instead for a tile that an abort drops
// after a poisoned response (the cycle after the abort's first cycle).
// Latency: a vector is complete NH_SPAD_RD_LAT + 2 cycles after its last grant.
`include "nh_defs.vh"

module nh_vec_acc #(
    parameter integer ARRAY_ROWS   = 32,
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer VEC_SP_LANES = 4,
    parameter integer WADDR_W      = 16,
    parameter integer ROWS_W       = $clog2(ARRAY_ROWS + 1),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Presented tile
    input wire tile_ready,
    input wire tile_acc_en,
    input wire tile_desc_err,
    input wire tile_ct,
    input wire [WADDR_W-1:0] tile_acc_word,
    input wire [WADDR_W-1:0] tile_acc_stride_word,
    input wire [ROWS_W-1:0] tile_rows,
    input wire [COLS_W-1:0] tile_cols,
    input wire [ARRAY_COLS-1:0] tile_cmask,
    input wire tile_bias_en,
    input wire [ARRAY_COLS*32-1:0] tile_bias,
    input wire tile_release,
    // No earlier ARRAY item in the pipeline or the output slots
    input wire order_ok,
    // Head vector taken by the drain
    input wire pop,
    output wire head_valid,
    output wire [VEC_LANES*32-1:0] head_data,
    output wire head_poison,
    // The head vector is complete in the next cycle (registered drain ready)
    output wire nxt_head_valid,
    // First poisoned vector of the tile complete at the head: its lowest
    // poisoned word (pulse, at most one per tile)
    output wire pev,
    output wire pev_abort,
    output wire [WADDR_W-1:0] pev_word,
    // Partial reads, one per scratchpad lane
    output wire [L-1:0] ard_valid,
    output wire [L*WADDR_W-1:0] ard_addr,
    input wire [L-1:0] ard_take,
    input wire [L-1:0] ard_grant,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // A partial read response is due on the lane (checker); reads in flight
    output wire [L-1:0] rsp_due,
    output wire acc_rd_pending
);

  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer RPV_LOG = (RPV > 1) ? $clog2(RPV) : 0;
  localparam integer NV = ARRAY_ROWS / RPV;
  localparam integer NV_W = $clog2(NV + 1);
  // Reads per lane and vector: ARRAY_COLS / L words (transposed: one per
  // column; row-major: VEC_LANES / 2 words, at most as many with RPV <= 2)
  localparam integer NRD = ARRAY_COLS / L;
  localparam integer NWR = VEC_LANES / 2;
  localparam integer WPR32 = ARRAY_COLS / 2;
  localparam integer I_W = $clog2(NRD + 1);
  localparam integer IT_W = (NRD > 1) ? $clog2(NRD) : 1;
  localparam integer DEPTH = 2;
  localparam integer NEED_W = $clog2(ARRAY_COLS + 1);
  localparam integer DL = `NH_SPAD_RD_LAT;
  // Tag of a read: entry, word index, half (row r0's half with RPV 1)
  localparam integer TAG_W = 1 + IT_W + 1;
  localparam [NV_W-1:0] NV_C = NV[NV_W-1:0];
  // Word index i*L + j of a read within its vector (below ARRAY_COLS)
  localparam integer WI_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;
  localparam [I_W-1:0] NRD_C = NRD[I_W-1:0];

  generate
    if (RPV < 1 || RPV > 2 || (ARRAY_COLS % L) != 0 || (NWR % L) != 0 || NWR > ARRAY_COLS ||
        DL < 2 || L != VEC_SP_LANES || WORD_W != 64) begin : g_param_check
      $fatal(1, "nh_vec_acc: illegal ARRAY_COLS, VEC_LANES or VEC_SP_LANES");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Tile walk: started, vector count, vector being read, its base word
  // -------------------------------------------------------------------------
  reg started_reg;
  reg vact_reg;
  reg [NV_W-1:0] vcnt_reg;
  reg [7:0] vr0_reg;
  reg wptr_reg;
  reg rptr_reg;
  reg [DEPTH-1:0] val_reg;
  reg [NEED_W-1:0] need_reg[0:DEPTH-1];
  reg [DEPTH-1:0] pois_reg;
  // Per entry: the vector's base word and its lowest poisoned word index
  reg [WADDR_W-1:0] ebase_reg[0:DEPTH-1];
  reg [WI_W-1:0] pwi_reg[0:DEPTH-1];
  reg [WADDR_W-1:0] vbase_reg;
  reg [WADDR_W-1:0] step_reg;
  reg half_reg;
  // Offsets of word (j, i) from the vector's base word, per tile
  reg [WADDR_W-1:0] off_reg[0:L-1][0:NRD-1];

  // abort_req resets the control registers ahead of these events and gates
  // the store's takes; it is kept out of the events themselves, which load
  // wide datapath registers (its fan-out is the unit's port timing).
  wire start = tile_ready && tile_acc_en && !tile_desc_err && !started_reg && order_ok;
  wire [L-1:0] lane_fin;
  wire vfin = vact_reg && (&lane_fin);
  wire room = !val_reg[wptr_reg];
  wire alloc = started_reg && !vact_reg && (vcnt_reg != NV_C) && room;

  // Word enables of the vector at vr0_reg: a valid row and a kept column
  wire [7:0] rows8 = {{(8 - ROWS_W) {1'b0}}, tile_rows};
  wire [7:0] cols8 = {{(8 - COLS_W) {1'b0}}, tile_cols};
  wire [NRD-1:0] wen[0:L-1];
  reg [NEED_W-1:0] need_init;
  integer p;
  integer q;

  genvar j;
  genvar i;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_wen
      for (i = 0; i < NRD; i = i + 1) begin : g_i
        localparam integer W = i * L + j;
        localparam integer RO = W / WPR32;
        localparam integer CW = W % WPR32;
        localparam integer C0I = 2 * CW;
        localparam [7:0] RO8 = RO[7:0];
        localparam [7:0] C0 = C0I[7:0];
        localparam [7:0] CT = W[7:0];
        wire rm_on = (W < NWR) && ((vr0_reg + RO8) < rows8) && (C0 < cols8) &&
            (tile_cmask[2*CW] || tile_cmask[2*CW+1]);
        wire t_on = (vr0_reg < rows8) && (CT < cols8) && tile_cmask[W];
        assign wen[j][i] = tile_ct ? t_on : rm_on;
      end
    end
  endgenerate

  always @* begin
    need_init = {NEED_W{1'b0}};
    for (p = 0; p < L; p = p + 1) begin
      for (q = 0; q < NRD; q = q + 1) begin
        need_init = need_init + {{(NEED_W - 1) {1'b0}}, wen[p][q]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      started_reg <= 1'b0;
      vact_reg <= 1'b0;
      vcnt_reg <= {NV_W{1'b0}};
      wptr_reg <= 1'b0;
    end else begin
      if (start) begin
        started_reg <= 1'b1;
        vcnt_reg <= {NV_W{1'b0}};
      end else if (tile_release) begin
        started_reg <= 1'b0;
      end
      if (alloc) begin
        vact_reg <= 1'b1;
      end else if (vfin) begin
        vact_reg <= 1'b0;
        vcnt_reg <= vcnt_reg + 1'b1;
        wptr_reg <= !wptr_reg;
      end
    end
  end

  // Base word of the vector: row-major walks by RPV rows, transposed by
  // 4 * RPV bytes (a word per vector, or a half with RPV 1).
  always @(posedge clk) begin
    if (start) begin
      vbase_reg <= tile_acc_word;
      half_reg <= 1'b0;
      vr0_reg <= 8'd0;
      step_reg <= tile_ct ? {{(WADDR_W - 1) {1'b0}}, 1'b1} : (tile_acc_stride_word << RPV_LOG);
    end else if (vfin) begin
      vr0_reg <= vr0_reg + RPV[7:0];
      if (tile_ct && RPV == 1) begin
        half_reg <= !half_reg;
        if (half_reg) begin
          vbase_reg <= vbase_reg + step_reg;
        end
      end else begin
        vbase_reg <= vbase_reg + step_reg;
      end
    end
  end

  generate
    for (j = 0; j < L; j = j + 1) begin : g_off
      for (i = 0; i < NRD; i = i + 1) begin : g_i
        localparam integer W = i * L + j;
        localparam integer ROI = W / WPR32;
        localparam integer CWI = W % WPR32;
        localparam [WADDR_W-1:0] RO_W = ROI[WADDR_W-1:0];
        localparam [WADDR_W-1:0] CW_W = CWI[WADDR_W-1:0];
        localparam [WADDR_W-1:0] C_W = W[WADDR_W-1:0];
        always @(posedge clk) begin
          if (start) begin
            off_reg[j][i] <= tile_ct ? tile_acc_stride_word * C_W :
                (tile_acc_stride_word * RO_W + CW_W);
          end
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lanes: read index, the taken read waiting for its grant, tag delay line
  // -------------------------------------------------------------------------
  wire [L-1:0] rsp_hit;
  wire [L*TAG_W-1:0] rsp_tag;
  wire [L-1:0] dl_busy;
  // A taken read waits for its grant (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] infl_w;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (j = 0; j < L; j = j + 1) begin : g_lane
      reg [I_W-1:0] i_reg;
      // Taken read in flight and the tag delay line (tag: FIFO entry, read
      // index and half of the partial)
      wire infl;
      wire due;
      wire [IT_W-1:0] i_idx = i_reg[IT_W-1:0];
      wire i_more = i_reg != NRD_C;
      wire cur_on = i_more && wen[j][i_idx];
      wire skip = vact_reg && i_more && !cur_on;

      assign ard_valid[j] = vact_reg && cur_on;
      assign ard_addr[j*WADDR_W+:WADDR_W] = vbase_reg + off_reg[j][i_idx];
      assign lane_fin[j] = !i_more;
      assign infl_w[j] = infl;

      always @(posedge clk) begin
        if (rst || abort_req) begin
          i_reg <= NRD_C;
        end else begin
          if (alloc) begin
            i_reg <= {I_W{1'b0}};
          end else if (ard_take[j] || skip) begin
            i_reg <= i_reg + 1'b1;
          end
        end
      end

      // Not cleared by abort: the reads are still in flight in the
      // scratchpad, and quiesce waits for them.
      nh_rd_tag_dl #(
          .TAG_W(TAG_W),
          .DL   (DL)
      ) u_tag_dl (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .take     (ard_take[j]),
          .take_tag ({wptr_reg, i_idx, half_reg}),
          .grant    (ard_grant[j]),
          .infl     (infl),
          .due      (due),
          .due_tag  (rsp_tag[j*TAG_W+:TAG_W]),
          .busy     (dl_busy[j])
      );

      assign rsp_due[j] = due;
      assign rsp_hit[j] = due && vec_rsp_valid[j] && started_reg;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Response register, then the write with the bias add
  // -------------------------------------------------------------------------
  reg [L-1:0] rv_reg;
  reg [L-1:0] rp_reg;
  reg [L*TAG_W-1:0] rt_reg;
  reg [L*WORD_W-1:0] rd_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      rv_reg <= {L{1'b0}};
    end else begin
      rv_reg <= rsp_hit;
    end
  end

  always @(posedge clk) begin
    if (|rsp_hit) begin
      rp_reg <= vec_rsp_poison & rsp_hit;
      rt_reg <= rsp_tag;
      rd_reg <= vec_rsp_rdata;
    end
  end

  // Responses written per entry in this cycle (need counts down by them),
  // and the lowest word index among this cycle's poisoned ones
  reg [NEED_W-1:0] dec[0:DEPTH-1];
  reg [DEPTH-1:0] pset;
  reg [WI_W-1:0] pwi_cyc[0:DEPTH-1];
  reg [WI_W-1:0] wi_k;
  // Word index in integer arithmetic; only its low WI_W bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  integer wi_int;
  /* verilator lint_on UNUSEDSIGNAL */
  integer e;
  integer k;

  always @* begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      dec[e] = {NEED_W{1'b0}};
      pset[e] = 1'b0;
      pwi_cyc[e] = {WI_W{1'b0}};
      for (k = 0; k < L; k = k + 1) begin
        wi_int = rt_reg[k*TAG_W+1+:IT_W] * L + k;
        wi_k = wi_int[WI_W-1:0];
        if (rv_reg[k] && (rt_reg[k*TAG_W+TAG_W-1] == e[0])) begin
          dec[e] = dec[e] + 1'b1;
          if (rp_reg[k] && (!pset[e] || (wi_k < pwi_cyc[e]))) begin
            pwi_cyc[e] = wi_k;
          end
          pset[e] = pset[e] | rp_reg[k];
        end
      end
    end
  end

  reg [31:0] pdata_reg[0:DEPTH-1][0:VEC_LANES-1];

  genvar x;
  genvar ee;
  generate
    for (ee = 0; ee < DEPTH; ee = ee + 1) begin : g_ent
      for (x = 0; x < VEC_LANES; x = x + 1) begin : g_el
        localparam integer RR = x / ARRAY_COLS;
        localparam integer COL = x % ARRAY_COLS;
        // Row-major source: word w = RR * WPR32 + COL / 2, part COL % 2
        localparam integer WM = RR * WPR32 + COL / 2;
        localparam integer JM = WM % L;
        localparam integer IM = WM / L;
        localparam integer PM = COL % 2;
        // Transposed source: word COL, part RR (RPV 2) or the tag's half
        localparam integer JT = COL % L;
        localparam integer IT = COL / L;
        localparam [0:0] EE = ee;
        localparam [IT_W-1:0] IM_W = IM[IT_W-1:0];
        localparam [IT_W-1:0] IT_C = IT[IT_W-1:0];
        wire [TAG_W-1:0] tm = rt_reg[JM*TAG_W+:TAG_W];
        wire [TAG_W-1:0] tt = rt_reg[JT*TAG_W+:TAG_W];
        wire hit_m = rv_reg[JM] && (tm[TAG_W-1] == EE) && (tm[1+:IT_W] == IM_W);
        wire hit_t = rv_reg[JT] && (tt[TAG_W-1] == EE) && (tt[1+:IT_W] == IT_C);
        wire pt = (RPV == 2) ? (RR == 1) : tt[0];
        wire [31:0] dm = rd_reg[JM*WORD_W+PM*32+:32];
        wire [31:0] dt = pt ? rd_reg[JT*WORD_W+32+:32] : rd_reg[JT*WORD_W+:32];
        wire [31:0] part = tile_ct ? dt : dm;
        wire [31:0] bias = tile_bias_en ? tile_bias[COL*32+:32] : 32'd0;
        wire we = tile_ct ? hit_t : hit_m;

        always @(posedge clk) begin
          if (alloc && (wptr_reg == EE)) begin
            pdata_reg[ee][x] <= bias;
          end else if (we) begin
            pdata_reg[ee][x] <= part + bias;
          end
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Entries: allocated, responses still due, poison; head and pop
  // -------------------------------------------------------------------------
  reg [DEPTH-1:0] val_next;
  reg [NEED_W-1:0] need_next[0:DEPTH-1];
  reg rptr_next;

  always @* begin
    val_next = val_reg;
    rptr_next = rptr_reg;
    for (e = 0; e < DEPTH; e = e + 1) begin
      need_next[e] = need_reg[e] - dec[e];
    end
    if (alloc) begin
      val_next[wptr_reg] = 1'b1;
      need_next[wptr_reg] = need_init;
    end
    if (pop) begin
      val_next[rptr_reg] = 1'b0;
      rptr_next = !rptr_reg;
    end
    if (abort_req) begin
      val_next = {DEPTH{1'b0}};
      rptr_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      val_reg <= {DEPTH{1'b0}};
      rptr_reg <= 1'b0;
      pois_reg <= {DEPTH{1'b0}};
      for (e = 0; e < DEPTH; e = e + 1) begin
        need_reg[e] <= {NEED_W{1'b0}};
      end
    end else begin
      val_reg <= val_next;
      rptr_reg <= rptr_next;
      for (e = 0; e < DEPTH; e = e + 1) begin
        need_reg[e] <= need_next[e];
        if (alloc && (wptr_reg == e[0])) begin
          pois_reg[e] <= 1'b0;
        end else if (pset[e]) begin
          pois_reg[e] <= 1'b1;
        end
      end
    end
  end

  // Base word and lowest poisoned word index of each entry. Responses of a
  // vector can return after the walk has moved on, so the base is kept per
  // entry; a lane's reads return in order, but lanes return independently.
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (alloc && (wptr_reg == e[0])) begin
        ebase_reg[e] <= vbase_reg;
      end
      if (pset[e] && (!pois_reg[e] || (pwi_cyc[e] < pwi_reg[e]))) begin
        pwi_reg[e] <= pwi_cyc[e];
      end
    end
  end

  assign head_valid = val_reg[rptr_reg] && (need_reg[rptr_reg] == {NEED_W{1'b0}});
  assign nxt_head_valid = val_next[rptr_next] && (need_next[rptr_next] == {NEED_W{1'b0}});
  assign head_poison = pois_reg[rptr_reg];

  // Tile poison event: vectors leave the FIFO in drain order, so the first
  // complete and poisoned head holds the tile's first poisoned word in drain
  // order (vector order, then word order within the vector).
  reg pev_done_reg;
  reg [WADDR_W-1:0] pev_off;
  // Entry whose poisoned word the event names: the head, or the one chosen
  // for an abort
  wire pev_ent;
  wire [WI_W-1:0] pwi_head = pwi_reg[pev_ent];

  assign pev = head_valid && head_poison && started_reg && !pev_done_reg && !abort_req;

  // Abort of a started tile whose event is not out yet. In the abort's first
  // cycle the entries and the head are kept (ab_val, ab_rptr); the responses
  // registered in that cycle (rv_reg: returned before the abort) reach
  // pois_reg and pwi_reg at its end, while the responses of the abort's
  // first cycle are dropped (rv_reg is cleared). One cycle later the first
  // poisoned entry in drain order, head first, names the event. The abort
  // clears started_reg, so ab_first holds in its first cycle only.
  reg ab_reg;
  reg [DEPTH-1:0] ab_val_reg;
  reg ab_rptr_reg;
  wire ab_first = abort_req && started_reg && !pev_done_reg;
  wire ab_head_p = ab_val_reg[ab_rptr_reg] && pois_reg[ab_rptr_reg];
  wire ab_next_p = ab_val_reg[!ab_rptr_reg] && pois_reg[!ab_rptr_reg];

  always @(posedge clk) begin
    if (rst) begin
      ab_reg <= 1'b0;
    end else begin
      ab_reg <= ab_first;
    end
  end

  always @(posedge clk) begin
    if (ab_first) begin
      ab_val_reg <= val_reg;
      ab_rptr_reg <= rptr_reg;
    end
  end

  assign pev_abort = ab_reg && (ab_head_p || ab_next_p);
  assign pev_ent = ab_reg ? (ab_head_p ? ab_rptr_reg : !ab_rptr_reg) : rptr_reg;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      pev_done_reg <= 1'b0;
    end else if (start) begin
      pev_done_reg <= 1'b0;
    end else if (pev) begin
      pev_done_reg <= 1'b1;
    end
  end

  always @* begin
    pev_off = {WADDR_W{1'b0}};
    for (p = 0; p < L; p = p + 1) begin
      for (q = 0; q < NRD; q = q + 1) begin
        if ({{(32 - WI_W) {1'b0}}, pwi_head} == (q * L + p)) begin
          pev_off = off_reg[p][q];
        end
      end
    end
  end

  assign pev_word = ebase_reg[pev_ent] + pev_off;

  generate
    for (x = 0; x < VEC_LANES; x = x + 1) begin : g_head
      assign head_data[x*32+:32] = pdata_reg[rptr_reg][x];
    end
  endgenerate

  // Quiesce also waits for the abort's poison decision.
  assign acc_rd_pending = (|dl_busy) || (|rv_reg) || ab_reg;

endmodule
