// nh_vec_issue: pipeline sources, slot credits and tile walk of the vector unit.
// Function: picks the source of register 1 each cycle: function re-entry
// (nh_vec_pipe), the drain, ARRAY descriptor-error tokens, VECTOR tokens,
// VEC items, with a reserved VECTOR cycle after 15 waiting and the first
// item's reserved slots and cycle, the order hazard of the lanes' shared
// multiplier and adder (AM and MA entries) and the register-1 cycles of
// direct function results; counts free output slots (credits);
// walks the rows of a drained tile (row addresses and enables, C_TRANS
// row groups), reads ACC_C partials (nh_vec_acc) with their poison event
// (aflt_*, registered) and forms the metadata word of a drain vector
// (meta_tile, fields in nh_vec_meta.vh).
// Handshakes: dr_ready from a flop, high only with slot credit for the
// vector presented next cycle; tile_release returns the tile to
// nh_vec_param; it_valid is taken by vinj.
// Latency: dr_accept, vinj, atok_inject and vtok_inject are decided in the
// cycle; the pipeline registers them.
// Abort: credits, the row walk and every reservation reset in the cycle
// abort_req is high; nothing is injected while it is high.
`include "nh_defs.vh"

module nh_vec_issue #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES = 32,
    parameter integer SPAD_KB = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer MAX_HEADS = 16,
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer ROWS_W = $clog2(ARRAY_ROWS + 1),
    parameter integer COLS_W = $clog2(ARRAY_COLS + 1),
    parameter integer L = VEC_SP_LANES,
    parameter integer HI_W = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    // Metadata word width (checked at elaboration; not to be overridden)
    parameter integer META_W =
        `NH_VEC_META_W(VEC_LANES / ARRAY_COLS, COLS_W, WADDR_W, $clog2(VEC_LANES + 1),
                       ARRAY_COLS, HI_W)
) (
    // Clock, reset and abort
    input wire clk,
    input wire abort_req,
    input wire rst,
    // VECTOR engine issue port
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    // Accumulator drain
    input wire dr_valid,
    // VECTOR commands, stream engine and function table (nh_vec_seq)
    input wire first_due,
    input wire it_nowr,
    input wire it_valid,
    // The VEC item may not enter in this cycle (an ATT_P1 item whose result
    // would meet another's at the reduction unit's input); it stays offered
    input wire it_blk,
    input wire [1:0] k_fmt,
    input wire k_trans,
    input wire vcmd_pend,
    input wire veng_load,
    output wire vtok_inject,
    // Scratchpad VEC client
    input wire [L-1:0] vec_rsp_poison,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_valid,
    // Busy and ordering state (nh_vec_core)
    input wire acc_order_ok,
    output wire acc_rd_pending,
    // Tile information and parameter reads (nh_vec_param)
    input wire nxt_tile_acc_en,
    input wire nxt_tile_desc_err,
    input wire [1:0] nxt_tile_fmt,
    input wire nxt_tile_fp,
    input wire nxt_tile_imp_head,
    input wire nxt_tile_ready,
    input wire tile_acc_en,
    input wire [WADDR_W-1:0] tile_acc_stride_word,
    input wire [WADDR_W-1:0] tile_acc_word,
    input wire [ARRAY_COLS*32-1:0] tile_bias,
    input wire tile_bias_en,
    input wire tile_blk_first,
    input wire tile_blk_flush,
    input wire tile_c_half,
    input wire [WADDR_W-1:0] tile_c_word,
    input wire [ARRAY_COLS-1:0] tile_cmask,
    input wire [15:0] tile_col0,
    input wire [COLS_W-1:0] tile_cols,
    input wire tile_ct,
    input wire tile_desc_err,
    input wire [1:0] tile_fmt,
    // FP8 output {E5M2, FP8} (tile_fmt INT8)
    input wire [1:0] tile_f8,
    input wire tile_fp,
    input wire tile_imp_head,
    // The head sums of every column go to the one head tile_col0
    input wire tile_imp_one,
    input wire tile_in_fp32,
    input wire tile_int32,
    input wire tile_last,
    input wire [7:0] tile_out_hi,
    input wire [7:0] tile_out_lo,
    input wire [7:0] tile_out_zp,
    input wire tile_poison,
    input wire [7:0] tile_job,
    input wire tile_ready,
    input wire [ROWS_W-1:0] tile_rows,
    input wire [WADDR_W-1:0] tile_stride_word,
    input wire [10:0] tile_thr_hi,
    input wire [10:0] tile_thr_lo,
    output wire tile_release,
    // Head sums, corner turn and stores (nh_vec_out)
    input wire [L-1:0] ard_grant,
    input wire [L-1:0] ard_take,
    input wire ih_free,
    input wire slot_free,
    output reg vfirst_reg,
    output wire last_vec,
    output wire tile_first,
    output wire [L-1:0] ard_valid,
    output wire [L*WADDR_W-1:0] ard_addr,
    // Lane pipeline and function evaluation (nh_vec_pipe)
    input wire mp_room,
    input wire reent,
    input wire reent_next,
    // Order hazard of the lanes' multiplier and adder: the VEC item's path
    // and order, whether it leaves at register 8 (a first pass), re-entries
    // four and five cycles ahead, the cycles of the direct function results
    input wire k_vf,
    input wire inj_am,
    input wire it_p1,
    input wire reent_in4,
    input wire reent_in5,
    input wire dslot,
    input wire dslot_next,
    output wire dr_accept,
    output wire atok_inject,
    output wire [VEC_LANES*32-1:0] acc_head,
    output wire [META_W-1:0] meta_tile,
    output wire vinj,
    output reg dr_ready,
    // ACC_C partial poison event (one per tile, to the fault event port)
    output reg aflt_valid,
    output reg [7:0] aflt_job,
    output reg [`NH_FLT_INFO_W-1:0] aflt_info
);

  generate
    if (WADDR_W != ($clog2(
            SPAD_KB * 128
        )) || ROWS_W != ($clog2(
            ARRAY_ROWS + 1
        )) || COLS_W != ($clog2(
            ARRAY_COLS + 1
        )) || L != (VEC_SP_LANES) || HI_W != ((MAX_HEADS > 1) ? $clog2(
            MAX_HEADS
        ) : 1)) begin : g_param_check
      $fatal(1, "nh_vec_issue: derived parameters overridden");
    end
  endgenerate

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer RPV_LOG = $clog2(RPV);
  localparam integer SLOTS = 16;
  localparam integer CRED_W = $clog2(SLOTS + 1);
  localparam integer NB32 = VEC_LANES / (2 * L);
  localparam integer NB16 = (NB32 > 1) ? NB32 / 2 : 1;
  localparam integer VEC_WIN = 16;
  localparam integer VWAIT_W = $clog2(VEC_WIN);
  localparam integer VWAIT_LAST_I = VEC_WIN - 1;
  localparam [VWAIT_W-1:0] VWAIT_LAST = VWAIT_LAST_I[VWAIT_W-1:0];
  localparam [VWAIT_W-1:0] VWAIT_ONE = 1;
  localparam [CRED_W-1:0] SLOTS_CRED = SLOTS[CRED_W-1:0];
  localparam [CRED_W-1:0] NB32_CRED = NB32[CRED_W-1:0];
  localparam [CRED_W-1:0] NB16_CRED = NB16[CRED_W-1:0];
  localparam [CRED_W-1:0] ONE_CRED = 1;
  localparam integer NBT = 2 * NB32;
  localparam [CRED_W-1:0] NBT_CRED = NBT[CRED_W-1:0];
  localparam integer TC_W = $clog2(VEC_LANES + 1);
  localparam [ROWS_W-1:0] RPV_ROWS = RPV[ROWS_W-1:0];
  localparam integer LAST_R0_I = ARRAY_ROWS - RPV;
  localparam [ROWS_W-1:0] LAST_R0 = LAST_R0_I[ROWS_W-1:0];
  localparam integer CT_GR8 = (ARRAY_ROWS < 8) ? ARRAY_ROWS : 8;
  localparam integer CT_GR8_LOG = $clog2(CT_GR8);
  localparam [7:0] RPV_8 = RPV[7:0];
  localparam integer IHG = 4 * RPV;
  localparam integer IHG_W = $clog2(IHG);
  localparam integer IHG_LOAD_I = IHG - 1;
  localparam [IHG_W-1:0] IHG_LOAD = IHG_LOAD_I[IHG_W-1:0];
  `include "nh_vec_meta.vh"

  generate
    if (META_W != M_P1 + 1) begin : g_meta_check
      $fatal(1, "nh_vec_issue: META_W does not match the metadata fields");
    end
  endgenerate
  // -------------------------------------------------------------------------
  // Pipeline sources: drain (priority), ARRAY descriptor-error token, VECTOR
  // command token. Credits count free output slots, including those reserved
  // by items in flight in the pipeline.
  // -------------------------------------------------------------------------
  reg [CRED_W-1:0] credit_reg;
  reg [CRED_W-1:0] credit_next;
  reg [CRED_W-1:0] credit_cost;
  reg dr_ready_next;
  reg [CRED_W-1:0] tile_cost;
  reg [CRED_W-1:0] nxt_tile_cost;

  // Output slots per vector: one beat of INT8, NB16 of BF16, NB32 of INT32
  // or FP32.
  always @* begin
    case (tile_fmt)
      `NH_OUT_INT8: tile_cost = ONE_CRED;
      `NH_OUT_BF16: tile_cost = NB16_CRED;
      default: tile_cost = NB32_CRED;
    endcase
    case (nxt_tile_fmt)
      `NH_OUT_INT8: nxt_tile_cost = ONE_CRED;
      `NH_OUT_BF16: nxt_tile_cost = NB16_CRED;
      default: nxt_tile_cost = NB32_CRED;
    endcase
  end

  assign dr_accept = dr_valid && dr_ready && !abort_req;
  // VEC stream engine item and its slot cost (its output format)
  reg [CRED_W-1:0] it_cost;

  // Slots of an item that writes (its output format, or transposed)
  reg [CRED_W-1:0] it_wcost;

  always @* begin
    case (k_fmt)
      `NH_OUT_INT8: it_wcost = ONE_CRED;
      `NH_OUT_BF16: it_wcost = NB16_CRED;
      default: it_wcost = NB32_CRED;
    endcase
    // Transposed: one element per word, 2 NB32 slots
    if (k_trans) begin
      it_wcost = NBT_CRED;
    end
  end

  // Row passes 1 and 2 leave at register 8 or through the fnu: no slot
  always @* begin
    it_cost = it_nowr ? {CRED_W{1'b0}} : it_wcost;
  end

  // VECTOR window: a held VECTOR command that has waited VEC_WIN - 1 cycles
  // behind the other sources takes the next cycle (vec_slot): dr_ready is
  // low in it and no ARRAY token enters, so the wait is at most VEC_WIN
  // cycles however long the drain streams.
  reg [VWAIT_W-1:0] vwait_reg;
  reg [VWAIT_W-1:0] vwait_next;
  wire vec_slot = vwait_reg == VWAIT_LAST;
  // First item of a VEC whose first item is A's first vector (every OP but
  // RMAX, RSUM and LAYERNORM, whose first item follows a row reduction):
  // from the cycle after acceptance until it enters (vfirst), its operand
  // reads lead in the store's request registers, its slots are reserved
  // (rsv: the drain and the ARRAY tokens leave that many credits), and the
  // cycle in which it is valid is reserved for it (vfslot: predicted by
  // first_due, or the cycle after it was valid and did not enter).
  reg vfirst_next;
  reg vfslot_reg;
  reg vfslot_next;
  // The VEC is accepted and sampled by the stream engine (nh_vec_cmd)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] vf_w2 = cmd_desc[2*32+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] vf_op = vf_w2[`NH_VEC_OP];
  wire vf_direct = (vf_op != `NH_VOP_RMAX) && (vf_op != `NH_VOP_RSUM) &&
      (vf_op != `NH_VOP_LAYERNORM);
  // The item's slots (none for SOFTMAX's first, a row pass)
  wire [CRED_W-1:0] rsv = vfirst_reg ? it_cost : {CRED_W{1'b0}};
  // Order hazard: each lane has one FP32 multiplier and one adder. An AM
  // entry (adder first) takes the adder one cycle after register 1 and the
  // multiplier five cycles after; an MA entry the multiplier one cycle
  // after and the adder four. So an AM entry must not come three cycles
  // after an MA entry nor four before one, and an MA entry not four cycles
  // after an AM entry. Re-entries (MA) cannot move, so the AM sources look
  // ahead at them. am_hist_reg[k] and ma_hist_reg[k]: an entry of that
  // order k cycles ago. The integer path's entries take neither unit.
  reg [4:1] am_hist_reg;
  reg [3:1] ma_hist_reg;
  // The VEC item's own hazard (it waits; a reserved cycle then repeats)
  wire it_ord_blk = k_vf && (inj_am ? (ma_hist_reg[3] || reent_in4) : am_hist_reg[4]);
  // A direct function result takes register 9 eight cycles after this
  // cycle's entry: only an entry that leaves at register 8 may enter.
  assign atok_inject = tile_ready && tile_desc_err && (credit_reg > rsv) && !vec_slot &&
      !vfslot_reg && !reent && !dslot && !abort_req;
  assign vtok_inject = vcmd_pend && !dr_accept && !atok_inject && !reent && !abort_req;
  // A VEC item enters in a cycle the drain and the ARRAY token leave free,
  // against slot credits; the window reserves a cycle for it as for a token.
  // A SILU or GELU item also needs an entry in the multi-pass FIFOs.
  assign vinj = it_valid && (credit_reg >= it_cost) && !dr_accept && !atok_inject && !reent &&
      !abort_req && mp_room && !it_ord_blk && !(dslot && !it_p1) && !it_blk;
  wire ent_am = (dr_accept && tile_fp) || (vinj && k_vf && inj_am);
  wire ent_ma = (vinj && k_vf && !inj_am) || reent;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      am_hist_reg <= 4'd0;
      ma_hist_reg <= 3'd0;
    end else begin
      am_hist_reg <= {am_hist_reg[3:1], ent_am};
      ma_hist_reg <= {ma_hist_reg[2:1], ent_ma};
    end
  end

  // A floating-point drain vector (AM) in the next cycle: no MA entry three
  // cycles before it and no re-entry four cycles after it. A waiting MA item
  // also keeps it out of the cycle four before the VECTOR slot, so that the
  // item can enter in its slot.
  localparam integer VWAIT_PRE_I = VEC_WIN - 5;
  localparam [VWAIT_W-1:0] VWAIT_PRE = VWAIT_PRE_I[VWAIT_W-1:0];
  wire it_ma = it_valid && k_vf && !inj_am;
  wire dr_ord_blk_next = nxt_tile_fp && (ma_hist_reg[2] || reent_in5 ||
      (it_ma && (vwait_next == VWAIT_PRE)));
  wire vwant = vcmd_pend || it_valid;

  always @* begin
    vwait_next = vwait_reg;
    if (!vwant || vtok_inject || vinj || abort_req) begin
      vwait_next = {VWAIT_W{1'b0}};
    end else if (!vec_slot) begin
      vwait_next = vwait_reg + VWAIT_ONE;
    end
  end

  always @* begin
    vfirst_next = vfirst_reg;
    if (veng_load) begin
      vfirst_next = vf_direct;
    end else if (vinj) begin
      vfirst_next = 1'b0;
    end
    if (abort_req) begin
      vfirst_next = 1'b0;
    end
  end

  // The reserved cycle of the first item: the drain is not ready in it and
  // no ARRAY token enters, so the item enters unless its slots are not yet
  // free (the slot is then reserved again in the next cycle).
  always @* begin
    vfslot_next = vfirst_reg && !vinj && (first_due || it_valid) && !abort_req;
  end

  // The reservation ends with the first item's entry (its own credits are
  // then taken by credit_cost).
  wire [CRED_W-1:0] rsv_dr = vinj ? {CRED_W{1'b0}} : rsv;
  wire [CRED_W-1:0] nxt_need = nxt_tile_cost + rsv_dr;

  always @(posedge clk) begin
    if (rst) begin
      vwait_reg <= {VWAIT_W{1'b0}};
      vfirst_reg <= 1'b0;
      vfslot_reg <= 1'b0;
    end else begin
      vwait_reg <= vwait_next;
      vfirst_reg <= vfirst_next;
      vfslot_reg <= vfslot_next;
    end
  end

  always @* begin
    credit_cost = {CRED_W{1'b0}};
    if (dr_accept) begin
      credit_cost = tile_cost;
    end else if (atok_inject) begin
      credit_cost = ONE_CRED;
    end else if (vinj) begin
      credit_cost = it_cost;
    end
  end

  always @* begin
    credit_next = credit_reg - credit_cost + {{(CRED_W - 1) {1'b0}}, slot_free};
    if (abort_req) begin
      credit_next = SLOTS_CRED;
    end
  end

  // Drain ready for the next cycle: the tile presented next cycle is loaded,
  // is not a descriptor-error entry, its vector's slots are free, and the
  // next cycle is neither the VECTOR slot nor a function result's re-entry.
  always @(posedge clk) begin
    if (rst) begin
      credit_reg <= SLOTS_CRED;
      dr_ready <= 1'b0;
    end else begin
      credit_reg <= credit_next;
      dr_ready <= dr_ready_next;
    end
  end

  // -------------------------------------------------------------------------
  // Tile walk: row counter and row address of the vector's first row
  // -------------------------------------------------------------------------
  reg [ROWS_W-1:0] rcnt_reg;
  reg [ROWS_W-1:0] rcnt_next;
  reg [WADDR_W-1:0] walk_reg;
  reg cmd_poison_reg;
  reg cmd_poison_next;
  // ACC_C: the head vector's partials, or an earlier one of the tile, were
  // poisoned
  wire acc_pois_w;
  wire acc_pois = tile_acc_en && acc_pois_w;
  reg acc_tpois_reg;

  assign last_vec = rcnt_reg == LAST_R0;
  assign tile_first = rcnt_reg == {ROWS_W{1'b0}};
  wire [WADDR_W-1:0] r0_word = tile_first ? tile_c_word : walk_reg;
  wire [WADDR_W-1:0] walk_next = r0_word + (tile_stride_word << RPV_LOG);
  assign tile_release = (dr_accept && last_vec) || atok_inject;

  always @* begin
    rcnt_next = rcnt_reg;
    if (dr_accept) begin
      rcnt_next = last_vec ? {ROWS_W{1'b0}} : rcnt_reg + RPV_ROWS;
    end
    if (abort_req) begin
      rcnt_next = {ROWS_W{1'b0}};
    end
  end

  // Poison of any tile of the command so far (ti_poison or a poisoned record).
  always @* begin
    cmd_poison_next = cmd_poison_reg;
    if (tile_release) begin
      cmd_poison_next = tile_last ? 1'b0 : (cmd_poison_reg || tile_poison || acc_tpois_reg ||
          acc_pois);
    end
    if (abort_req) begin
      cmd_poison_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rcnt_reg <= {ROWS_W{1'b0}};
      cmd_poison_reg <= 1'b0;
    end else begin
      rcnt_reg <= rcnt_next;
      cmd_poison_reg <= cmd_poison_next;
    end
  end

  // ACC_C: the vector's partials are complete. IMP_HEAD: the vector comes
  // 4 * RPV cycles after the previous one (one dependent add per row and
  // column), and a tile's first or last vector (which may move the head
  // sums to the send buffer) only while the send buffer is free.
  wire acc_nxt_ok;
  reg [IHG_W-1:0] ihgap_reg;
  reg [IHG_W-1:0] ihgap_next;
  wire ih_gated_next = (rcnt_next == {ROWS_W{1'b0}}) || (rcnt_next == LAST_R0);

  always @* begin
    ihgap_next = (ihgap_reg != {IHG_W{1'b0}}) ? ihgap_reg - 1'b1 : ihgap_reg;
    if (dr_accept && tile_imp_head) begin
      ihgap_next = IHG_LOAD;
    end
    if (abort_req) begin
      ihgap_next = {IHG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ihgap_reg <= {IHG_W{1'b0}};
    end else begin
      ihgap_reg <= ihgap_next;
    end
  end

  wire ih_ok_next = !nxt_tile_imp_head || ((ihgap_next == {IHG_W{1'b0}}) &&
      (!ih_gated_next || ih_free));

  always @* begin
    dr_ready_next = !abort_req && nxt_tile_ready && !nxt_tile_desc_err &&
        (credit_next >= nxt_need) && (vwait_next != VWAIT_LAST) && !vfslot_next &&
        !reent_next && !dslot_next && !dr_ord_blk_next && (!nxt_tile_acc_en || acc_nxt_ok) &&
        ih_ok_next;
  end

  // -------------------------------------------------------------------------
  // ACC_C partials (nh_vec_acc): the head vector of partials plus bias is
  // the drain's register-1 addend. Its reads start only when no earlier
  // ARRAY item is in the pipeline or the slots (every earlier tile's stores
  // granted), so a chain of MATMULs rereads its partials in place.
  // -------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire acc_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  // Responses due (checker); the head is complete whenever a vector of an
  // ACC_C tile is accepted (checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] acc_rsp_due;
  /* verilator lint_on UNUSEDSIGNAL */

  // Partial poison event: the tile's first poisoned vector of partials is
  // complete (nh_vec_acc); info is the byte address of its first poisoned
  // word, the job that of the presented tile (the tile stays presented until
  // its last vector is taken, which is no earlier than this head's).
  // The event of a tile dropped by an abort (acc_pev_abort, a cycle after the
  // abort's first cycle, when the presented tile is gone) takes the job held
  // from the last cycle before the abort.
  wire acc_pev;
  wire acc_pev_abort;
  wire [WADDR_W-1:0] acc_pev_word;
  reg [7:0] ab_job_reg;

  always @(posedge clk) begin
    if (!abort_req) begin
      ab_job_reg <= tile_job;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      aflt_valid <= 1'b0;
    end else begin
      aflt_valid <= (acc_pev && !abort_req) || acc_pev_abort;
    end
  end

  always @(posedge clk) begin
    if (acc_pev || acc_pev_abort) begin
      aflt_job  <= acc_pev_abort ? ab_job_reg : tile_job;
      aflt_info <= {{(`NH_FLT_INFO_W - WADDR_W - 3) {1'b0}}, acc_pev_word, 3'b000};
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      acc_tpois_reg <= 1'b0;
    end else if (tile_release) begin
      acc_tpois_reg <= 1'b0;
    end else if (dr_accept && acc_pois) begin
      acc_tpois_reg <= 1'b1;
    end
  end

  nh_vec_acc #(
      .ARRAY_ROWS  (ARRAY_ROWS),
      .ARRAY_COLS  (ARRAY_COLS),
      .VEC_LANES   (VEC_LANES),
      .VEC_SP_LANES(VEC_SP_LANES),
      .WADDR_W     (WADDR_W)
  ) u_acc (
      .clk                 (clk),
      .rst                 (rst),
      .abort_req           (abort_req),
      .tile_ready          (tile_ready),
      .tile_acc_en         (tile_acc_en),
      .tile_desc_err       (tile_desc_err),
      .tile_ct             (tile_ct),
      .tile_acc_word       (tile_acc_word),
      .tile_acc_stride_word(tile_acc_stride_word),
      .tile_rows           (tile_rows),
      .tile_cols           (tile_cols),
      .tile_cmask          (tile_cmask),
      .tile_bias_en        (tile_bias_en),
      .tile_bias           (tile_bias),
      .tile_release        (tile_release),
      .order_ok            (acc_order_ok),
      .pop                 (dr_accept && tile_acc_en),
      .head_valid          (acc_head_valid),
      .head_data           (acc_head),
      .head_poison         (acc_pois_w),
      .nxt_head_valid      (acc_nxt_ok),
      .pev                 (acc_pev),
      .pev_abort           (acc_pev_abort),
      .pev_word            (acc_pev_word),
      .ard_valid           (ard_valid),
      .ard_addr            (ard_addr),
      .ard_take            (ard_take),
      .ard_grant           (ard_grant),
      .vec_rsp_valid       (vec_rsp_valid),
      .vec_rsp_rdata       (vec_rsp_rdata),
      .vec_rsp_poison      (vec_rsp_poison),
      .rsp_due             (acc_rsp_due),
      .acc_rd_pending      (acc_rd_pending)
  );

  always @(posedge clk) begin
    if (dr_accept) begin
      walk_reg <= walk_next;
    end
  end

  // Transposed tile (C_TRANS): row groups of GR = 8 / size rows (INT8: at
  // most ARRAY_ROWS) form one whole word per column; the vector's index in
  // its group, whether it opens or ends the group, the group's first word
  // (the tile's first word plus the group index: GR * size is 8 bytes, or
  // the only group of a 4-row INT8 tile) and its valid rows (none for a
  // poisoned tile).
  reg [2:0] ct_gr_log;
  always @* begin
    case (tile_fmt)
      `NH_OUT_INT8: ct_gr_log = CT_GR8_LOG[2:0];
      `NH_OUT_BF16: ct_gr_log = 3'd2;
      default: ct_gr_log = 3'd1;
    endcase
  end
  // Row arithmetic in 8 bits (ARRAY_ROWS is at most 128)
  wire [7:0] ct_r0 = {{(8 - ROWS_W) {1'b0}}, rcnt_reg};
  wire [7:0] ct_rows = {{(8 - ROWS_W) {1'b0}}, tile_rows};
  wire [7:0] ct_gmask = ~(8'hFF << ct_gr_log);
  wire [7:0] ct_rin = ct_r0 & ct_gmask;
  wire [7:0] ct_gstart = ct_r0 & ~ct_gmask;
  wire [7:0] ct_glast = ct_gmask & ~(RPV_8 - 8'd1);
  wire [2:0] ct_k = ct_rin[2:0] >> RPV_LOG;
  wire ct_first = ct_rin == 8'd0;
  wire ct_end = ct_rin == ct_glast;
  wire [7:0] ct_gidx = ct_gstart >> ct_gr_log;
  wire [WADDR_W-1:0] ct_gbase = tile_c_word + {{(WADDR_W - 8) {1'b0}}, ct_gidx};
  wire [7:0] ct_rem = ct_rows - ct_gstart;
  wire [7:0] ct_gr = ct_gmask + 8'd1;
  wire [3:0] ct_vrows = (tile_poison || (ct_rows <= ct_gstart)) ? 4'd0 :
      ((ct_rem > ct_gr) ? ct_gr[3:0] : ct_rem[3:0]);

  // Row addresses and row enables of the vector (a poisoned tile writes nothing)
  wire [RPV*WADDR_W-1:0] in_row_word;
  wire [RPV-1:0] in_row_en;
  // Valid rows (head sums)
  wire [RPV-1:0] in_row_ok;
  genvar r;
  generate
    for (r = 0; r < RPV; r = r + 1) begin : g_row
      localparam [ROWS_W-1:0] R_OFF = r;
      localparam [WADDR_W-1:0] R_MUL = r;
      if (r == 0) begin : g_r0
        assign in_row_word[0+:WADDR_W] = tile_ct ? ct_gbase : r0_word;
      end else begin : g_rk
        assign in_row_word[r*WADDR_W+:WADDR_W] = r0_word + tile_stride_word * R_MUL;
      end
      assign in_row_en[r] = dr_accept && !tile_poison && !acc_pois &&
          ((rcnt_reg + R_OFF) < tile_rows);
      assign in_row_ok[r] = (rcnt_reg + R_OFF) < tile_rows;
    end
  endgenerate


  reg [`NH_ST_W-1:0] in_status;
  always @* begin
    in_status = `NH_ST_OK;
    if (tile_desc_err) begin
      in_status = `NH_ST_DESC_ERR;
    end else if (cmd_poison_reg || tile_poison || acc_tpois_reg || acc_pois) begin
      in_status = `NH_ST_POISON;
    end
  end

  wire in_cpl = tile_release && tile_last;
  // Head sums are sent for the kept columns whose head is in the table
  wire [ARRAY_COLS-1:0] ih_kept;
  genvar hc;
  generate
    for (hc = 0; hc < ARRAY_COLS; hc = hc + 1) begin : g_ih_kept
      localparam [16:0] HC_W = hc;
      localparam [16:0] MAXH_W = MAX_HEADS[16:0];
      localparam [COLS_W-1:0] HC_C = hc;
      assign ih_kept[hc] = tile_cmask[hc] && (HC_C < tile_cols) &&
          (({1'b0, tile_col0} + (tile_imp_one ? 17'd0 : HC_W)) < MAXH_W);
    end
  endgenerate
  assign meta_tile = {
    1'b0,
    {PS_W{1'b0}},
    tile_imp_one,
    tile_col0[HI_W-1:0],
    ih_kept,
    in_row_ok,
    last_vec && tile_last,
    tile_first && tile_blk_flush,
    tile_first && tile_blk_first,
    tile_first || last_vec,
    tile_imp_head,
    tile_cmask,
    tile_stride_word,
    ct_vrows,
    ct_end,
    ct_first,
    ct_k,
    tile_ct,
    1'b0,
    {TC_W{1'b0}},
    3'd0,
    1'b0,
    1'b0,
    1'b0,
    1'b0,
    !tile_in_fp32,
    tile_fp,
    tile_f8,
    tile_fmt,
    tile_c_half,
    tile_int32,
    tile_out_zp,
    tile_thr_hi,
    tile_thr_lo,
    tile_out_hi,
    tile_out_lo,
    in_row_word,
    in_row_en,
    {RPV{tile_cols}},
    in_cpl,
    in_status
  };

endmodule
