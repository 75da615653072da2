// nh_opseq_fetch: one operand side (A rows or B columns) of the operand sequencer.
// Function: expands group descriptors into word reads on LANES scratchpad
// lanes, tracks each read for NH_SPAD_RD_LAT cycles, queues the responses
// per lane and loads them into the load half of a double-buffered
// corner-turn register of LINES x 8 bytes. The emitter reads byte column
// emit_e of the current half; a release swaps the halves without a bubble
// when the load half is complete. Group kinds ROW, COL, BCAST and COL2 are
// described below the ports.
// Latency: first read one cycle after the group is queued; a half is ready
// NH_SPAD_RD_LAT + 2 cycles after its last read is granted.
// Handshakes: g_valid/g_ready (group queue); lanes of one side issue a slot
// together (when go_ok permits) and a lane holds its request stable until
// granted; a slot issues only when every lane has room for its response (no
// response back-pressure exists).
`include "nh_defs.vh"

module nh_opseq_fetch #(
    parameter integer LINES     = 32,
    parameter integer LANES     = 4,
    parameter integer BA_W      = 19,
    parameter integer RSP_DEPTH = 16,
    parameter integer ROW_ORDER = 0
) (
    // Clock, reset and abort flush
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          flush,
    // Line base table writes (tile walker)
    input  wire                          tbl_wr_valid,
    input  wire                          tbl_wr_sel,
    input  wire [   $clog2(LINES)-1:0]   tbl_wr_idx,
    input  wire [            BA_W-1:0]   tbl_wr_addr,
    output wire                          tbl_rel_valid,
    output wire                          tbl_rel_sel,
    // Group queue (k-step loop)
    input  wire                          g_valid,
    output wire                          g_ready,
    input  wire [                 1:0]   g_kind,
    input  wire [            BA_W-1:0]   g_goff,
    input  wire [                 3:0]   g_len,
    input  wire [                 2:0]   g_sb,
    input  wire                          g_cont,
    input  wire [ $clog2(LINES+1)-1:0]   g_lines,
    input  wire                          g_tsel,
    input  wire                          g_last,
    // Command constant: byte step between the k-steps of a COL group
    input  wire [            BA_W-1:0]   slot_step,
    // Slot pacing with the other operand side (nh_opseq_pace)
    input  wire                          go_ok,
    output wire                          self_ok,
    output wire                          has_grp,
    output wire                          slot_last_now,
    // Scratchpad read lanes
    output wire [           LANES-1:0]   req_valid,
    input  wire [           LANES-1:0]   req_ready,
    output wire [    LANES*(BA_W-3)-1:0] req_addr,
    input  wire [           LANES-1:0]   rsp_valid,
    input  wire [         LANES*64-1:0]  rsp_rdata,
    input  wire [           LANES-1:0]   rsp_poison,
    // Emission: byte column of the current half
    input  wire [                 2:0]   emit_e,
    output wire [         LINES*8-1:0]   emit_bytes,
    output wire                          cur_valid,
    input  wire                          release_cur,
    // Status
    output wire                          poison_valid,
    output wire [            BA_W-1:0]   poison_addr,
    output wire                          idle,
    output wire                          outstanding,
    output wire                          progress
);

  // Group kinds: ROW (one word per line: eight K-contiguous k-steps), COL (one
  // word per 8 lines per k-step: K-major vectors), BCAST (one word written to
  // every line: depthwise scalars), COL2 (K-major BF16: per element k-step two
  // bytes per line, so two words per 8 lines, or one word of four lines, per
  // k-step; byte pair j of a word fills byte columns e, e+1 of line j of its
  // half). A BCAST word is rotated so that the byte at the group's offset lands
  // in byte column sb; a COL group with g_cont starts at the running k-step
  // address that the previous group left (the next k-step of the same grouped
  // column).

  // Group kinds (the k-step loop uses the same encoding)
  localparam [1:0] KIND_ROW = 2'd0;
  localparam [1:0] KIND_COL = 2'd1;
  localparam [1:0] KIND_BCAST = 2'd2;
  localparam [1:0] KIND_COL2 = 2'd3;

  localparam integer WA_W = BA_W - 3;
  localparam integer LINE_W = $clog2(LINES);
  localparam integer LCNT_W = $clog2(LINES + 1);
  localparam integer SLOTS = LINES / LANES;
  localparam integer SLOT_MAX = (SLOTS > 8) ? SLOTS : 8;
  localparam integer SLOT_W = $clog2(SLOT_MAX);
  localparam integer LANE_LINES = (LINES >= 8) ? 8 : LINES;
  // COL2: words per element k-step and lane (two bytes per line)
  localparam integer WPK = (LANE_LINES >= 8) ? 2 : 1;
  // ROW_ORDER 1 (eight slots only): slot s reads lines l + LANES * s' with
  // s' = {s[2], ~s[0], s[1]}, so that line bit 2 of this side is the
  // complement of the other side's in every slot (see the bank schedule).
  localparam PERM = (ROW_ORDER != 0) && (SLOTS == 8);
  localparam integer DL = `NH_SPAD_RD_LAT;
  localparam integer TAG_W = 2 + LINE_W + 3 + 3 + 1;
  localparam integer GD_W = 2 + BA_W + 4 + 3 + 1 + LCNT_W + 1 + 1;
  localparam integer RF_W = TAG_W + 1 + 64;
  localparam integer RSV_W = $clog2(RSP_DEPTH + 1);
  localparam integer GRP_DEPTH = 4;
  localparam [RSV_W-1:0] RSV_FULL = RSP_DEPTH[RSV_W-1:0];
  localparam integer SLOT_ROW_LAST_I = SLOTS - 1;
  localparam [SLOT_W-1:0] SLOT_ROW_LAST = SLOT_ROW_LAST_I[SLOT_W-1:0];
  // Tag fields
  localparam integer T_GEND = 0;
  localparam integer T_LOFF = 1;
  localparam integer T_E = 4;
  localparam integer T_LINE = 7;
  localparam integer T_KIND = 7 + LINE_W;

  generate
    if (LINES < 4 || (LINES & (LINES - 1)) != 0 || LANES != ((LINES >= 8) ? LINES / 8 : 1) ||
        `NH_SPAD_RD_LAT < 2 || RSP_DEPTH < `NH_SPAD_RD_LAT + 2 || BA_W < 8) begin : g_check_params
      $fatal(1, "nh_opseq_fetch: LINES a power of two >= 4, LANES = max(1, LINES/8)");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Group queue
  // -------------------------------------------------------------------------
  wire              gq_valid;
  wire              gq_pop;
  wire [GD_W-1:0]   gq_data;
  wire [$clog2(GRP_DEPTH+1)-1:0] gq_count;
  wire [     1:0]   h_kind;
  wire [BA_W-1:0]   h_goff;
  wire [     3:0]   h_len;
  wire [     2:0]   h_sb;
  wire              h_cont;
  wire [LCNT_W-1:0] h_lines;
  wire              h_tsel;
  wire              h_last;

  nh_fifo_rf #(
      .W    (GD_W),
      .DEPTH(GRP_DEPTH)
  ) u_grp_fifo (
      .clk    (clk),
      .rst    (rst | flush),
      .s_valid(g_valid),
      .s_ready(g_ready),
      .s_data ({g_kind, g_goff, g_len, g_sb, g_cont, g_lines, g_tsel, g_last}),
      .m_valid(gq_valid),
      .m_ready(gq_pop),
      .m_data (gq_data),
      .count  (gq_count)
  );

  assign {h_kind, h_goff, h_len, h_sb, h_cont, h_lines, h_tsel, h_last} = gq_data;

  // -------------------------------------------------------------------------
  // Slot sequencing: all lanes of the side issue one slot together.
  // -------------------------------------------------------------------------
  reg  [  SLOT_W-1:0] slot_reg;
  reg  [  SLOT_W-1:0] slot_next;
  reg  [    BA_W-1:0] col_addr_reg;
  reg  [  SLOT_W-1:0] slot_last;
  reg                 rel_valid_reg;
  reg                 rel_sel_reg;
  wire [    BA_W-1:0] slot_addr;
  wire [  SLOT_W-1:0] row_slot;
  wire                slot_is_last;
  wire                slot_go;
  wire [   LANES-1:0] lane_free;
  wire [   LANES-1:0] lane_room;

  // COL2 groups have an even byte-step count: len/2 element k-steps of
  // WPK slots each.
  wire [       2:0] col2_half = h_len[3:1] - 3'd1;
  wire [SLOT_W-1:0] col2_last = (WPK == 2) ? (h_len[SLOT_W-1:0] - 1'b1) :
      {{(SLOT_W - 3) {1'b0}}, col2_half};
  // COL2 slot: element k-step of the group and word half of the lane
  wire [       1:0] col2_k = (WPK == 2) ? slot_reg[2:1] : slot_reg[1:0];
  wire              col2_h = (WPK == 2) ? slot_reg[0] : 1'b0;

  always @* begin
    case (h_kind)
      KIND_COL:   slot_last = h_len[SLOT_W-1:0] - 1'b1;
      KIND_COL2:  slot_last = col2_last;
      KIND_BCAST: slot_last = {SLOT_W{1'b0}};
      default:    slot_last = SLOT_ROW_LAST;
    endcase
  end

  assign slot_is_last = (slot_reg == slot_last);
  generate
    if (PERM) begin : g_perm
      assign row_slot = {slot_reg[2], ~slot_reg[0], slot_reg[1]};
    end else begin : g_natural
      assign row_slot = slot_reg;
    end
  endgenerate
  assign slot_addr    = ((slot_reg == {SLOT_W{1'b0}}) && !h_cont) ? h_goff : col_addr_reg;
  // With pacing, both sides issue their slots in the same cycle, so the two
  // sides keep a fixed phase and a bank-aware line order stays conflict
  // free; nh_opseq_pace grants the slot.
  assign self_ok       = gq_valid & (&lane_free) & (&lane_room) & ~flush;
  assign slot_go       = self_ok & go_ok;
  assign has_grp       = gq_valid;
  assign slot_last_now = slot_is_last;
  assign gq_pop       = slot_go & slot_is_last;

  always @* begin
    slot_next = slot_reg;
    if (slot_go) begin
      slot_next = slot_is_last ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      slot_reg      <= {SLOT_W{1'b0}};
      rel_valid_reg <= 1'b0;
    end else begin
      slot_reg      <= slot_next;
      rel_valid_reg <= gq_pop & h_last;
    end
  end

  // The k-step address advances by the stride per k-step: every slot for
  // COL, after the second word of a COL2 k-step.
  always @(posedge clk) begin
    if (slot_go) begin
      col_addr_reg <= (h_kind == KIND_COL2 && WPK == 2 && !slot_reg[0]) ? slot_addr :
          slot_addr + slot_step;
    end
  end

  always @(posedge clk) begin
    if (gq_pop) begin
      rel_sel_reg <= h_tsel;
    end
  end

  // -------------------------------------------------------------------------
  // Line base tables (two halves, one per tile in preparation or in use)
  // -------------------------------------------------------------------------
  reg [BA_W-1:0] tbl_reg[0:2*LINES-1];

  always @(posedge clk) begin
    if (tbl_wr_valid) begin
      tbl_reg[{tbl_wr_sel, tbl_wr_idx}] <= tbl_wr_addr;
    end
  end

  // -------------------------------------------------------------------------
  // Lanes: request register, latency tracking, response queue
  // -------------------------------------------------------------------------
  wire [   LANES-1:0] rf_valid;
  wire [   LANES-1:0] rf_pop;
  wire [RF_W*LANES-1:0] rf_data;
  wire [   LANES-1:0] dl_any;
  wire [   LANES-1:0] lane_pend;
  wire [   LANES-1:0] lane_poison;
  wire [WA_W*LANES-1:0] lane_poison_addr;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam [LINE_W-1:0] LANE_IDX = l;
      localparam [LINE_W+SLOT_W-1:0] LANE_W = l;
      localparam [LINE_W+SLOT_W-1:0] LANES_W = LANES[LINE_W+SLOT_W-1:0];
      localparam integer LANE_WPK_I = l * WPK;
      localparam [WA_W-1:0] LANE_WPK = LANE_WPK_I[WA_W-1:0];
      reg  [ LINE_W+SLOT_W-1:0] line_wide;
      reg  [      LINE_W-1:0]   line;
      reg  [        BA_W-1:0]   addr_b;
      reg  [        WA_W-1:0]   addr_w;
      reg                       is_null;
      reg  [       TAG_W-1:0]   tag;
      reg                       pend_reg;
      reg                       real_reg;
      reg  [        WA_W-1:0]   waddr_reg;
      reg  [       TAG_W-1:0]   tag_reg;
      reg  [       RSV_W-1:0]   rsv_reg;
      reg  [       RSV_W-1:0]   rsv_next;
      reg  [          DL-1:0]   dl_v_reg;
      reg  [          DL-1:0]   dl_real_reg;
      reg  [       TAG_W-1:0]   dl_tag_reg  [0:DL-1];
      reg  [        WA_W-1:0]   dl_addr_reg [0:DL-1];
      wire                      launch;
      wire                      rf_push;
      wire                      rf_wr;
      wire                      rf_s_ready;
      wire [$clog2(RSP_DEPTH+1)-1:0] rf_count;
      integer i;

      // Slot address of this lane. A ROW slot takes line slot * LANES +
      // lane; a COL slot reads the lane's eight lines of one k-step; a BCAST
      // group reads one word on lane 0.
      always @* begin
        line_wide = {{LINE_W{1'b0}}, (h_kind == KIND_ROW) ? row_slot : slot_reg} * LANES_W +
            LANE_W;
        line      = line_wide[LINE_W-1:0];
        case (h_kind)
          KIND_ROW:  addr_b = tbl_reg[{h_tsel, line}] + h_goff;
          KIND_COL:  addr_b = slot_addr;
          KIND_COL2: addr_b = slot_addr;
          default:   addr_b = h_goff;
        endcase
        addr_w = addr_b[BA_W-1:3];
        if (h_kind == KIND_COL) begin
          addr_w = slot_addr[BA_W-1:3] + l;
        end
        if (h_kind == KIND_COL2) begin
          addr_w = slot_addr[BA_W-1:3] + LANE_WPK + {{(WA_W - 1) {1'b0}}, col2_h};
        end
      end

      always @* begin
        case (h_kind)
          KIND_ROW: is_null = (line_wide >= {{(SLOT_W - 1) {1'b0}}, h_lines});
          KIND_COL:          is_null = (l * 8 >= h_lines);
          KIND_COL2:         is_null = (l * 8 + {31'd0, col2_h} * 4 >= h_lines);
          default:           is_null = (l != 0);
        endcase
      end

      always @* begin
        tag         = {TAG_W{1'b0}};
        tag[T_KIND+:2] = h_kind;
        tag[T_LINE+:LINE_W] = (h_kind == KIND_COL || h_kind == KIND_COL2) ? LANE_IDX : line;
        tag[T_E+:3] = h_sb + slot_reg[2:0];
        tag[T_LOFF+:3] = slot_addr[2:0];
        // COL2: first byte column of the k-step and the word half (the
        // words are aligned, so the offset field carries the half).
        if (h_kind == KIND_COL2) begin
          tag[T_E+:3]    = h_sb + {col2_k, 1'b0};
          tag[T_LOFF+:3] = {2'b00, col2_h};
        end
        tag[T_GEND] = slot_is_last;
      end

      assign launch       = pend_reg & (~real_reg | (req_valid[l] & req_ready[l]));
      assign lane_free[l] = ~pend_reg | launch;
      assign lane_room[l] = (rsv_reg != RSV_FULL);
      assign lane_pend[l] = pend_reg;

      always @(posedge clk) begin
        if (rst || flush) begin
          pend_reg <= 1'b0;
        end else if (slot_go) begin
          pend_reg <= 1'b1;
        end else if (launch) begin
          pend_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (slot_go) begin
          real_reg  <= ~is_null;
          waddr_reg <= addr_w;
          tag_reg   <= tag;
        end
      end

      // Response room reserved at slot issue, returned when the loader
      // takes the response.
      always @* begin
        rsv_next = rsv_reg;
        if (slot_go && !rf_pop[l]) begin
          rsv_next = rsv_reg + 1'b1;
        end else if (!slot_go && rf_pop[l]) begin
          rsv_next = rsv_reg - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (rst || flush) begin
          rsv_reg <= {RSV_W{1'b0}};
        end else begin
          rsv_reg <= rsv_next;
        end
      end

      // Latency tracking: the response of a read granted in cycle t arrives
      // in cycle t + NH_SPAD_RD_LAT, when its entry leaves the last stage.
      // Abort does not clear the valids, so quiesce waits for every
      // outstanding read.
      always @(posedge clk) begin
        if (rst) begin
          dl_v_reg <= {DL{1'b0}};
        end else begin
          dl_v_reg <= {dl_v_reg[DL-2:0], launch & ~flush};
        end
      end

      always @(posedge clk) begin
        if (launch) begin
          dl_real_reg[0] <= real_reg;
          dl_tag_reg[0]  <= tag_reg;
          dl_addr_reg[0] <= waddr_reg;
        end
        for (i = 1; i < DL; i = i + 1) begin
          if (dl_v_reg[i-1]) begin
            dl_real_reg[i] <= dl_real_reg[i-1];
            dl_tag_reg[i]  <= dl_tag_reg[i-1];
            dl_addr_reg[i] <= dl_addr_reg[i-1];
          end
        end
      end

      assign dl_any[l]   = |dl_v_reg;
      assign rf_push     = dl_v_reg[DL-1] & ~flush;
      // The queue takes the response without the abort term: an abort
      // empties the queue at the same edge (its reset wins), and the push
      // select then enables the entry's clock gate from registers alone,
      // well before the gate's latch opens.
      assign rf_wr       = dl_v_reg[DL-1];
      assign lane_poison[l] = rf_push & dl_real_reg[DL-1] & rsp_poison[l];
      assign lane_poison_addr[l*WA_W+:WA_W] = dl_addr_reg[DL-1];

      nh_fifo_rf #(
          .W    (RF_W),
          .DEPTH(RSP_DEPTH)
      ) u_rsp_fifo (
          .clk    (clk),
          .rst    (rst | flush),
          .s_valid(rf_wr),
          .s_ready(rf_s_ready),
          .s_data ({dl_tag_reg[DL-1], dl_real_reg[DL-1], rsp_rdata[l*64+:64]}),
          .m_valid(rf_valid[l]),
          .m_ready(rf_pop[l]),
          .m_data (rf_data[l*RF_W+:RF_W]),
          .count  (rf_count)
      );

      assign req_valid[l] = pend_reg & real_reg & ~flush;
      assign req_addr[l*WA_W+:WA_W] = waddr_reg;

      // rsp_valid is implied by the latency tracking (the checker compares
      // them); the queue never refuses a push (room is reserved).
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_lane = rsp_valid[l] ^ rf_s_ready ^ (^rf_count) ^ (^addr_b[2:0]);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Loader: response queue heads into the load half
  // -------------------------------------------------------------------------
  reg                 ld_sel_reg;
  reg                 cur_valid_reg;
  reg  [   LANES-1:0] grp_done_reg;
  wire                load_full;
  wire                swap;
  wire [       1:0]   hd_kind  [0:LANES-1];
  wire [LINE_W-1:0]   hd_line  [0:LANES-1];
  wire [       2:0]   hd_e     [0:LANES-1];
  wire [       2:0]   hd_loff  [0:LANES-1];
  wire [   LANES-1:0] hd_gend;
  wire [   LANES-1:0] hd_real;
  wire [      63:0]   hd_data  [0:LANES-1];
  wire [      63:0]   hd_rot   [0:LANES-1];

  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_head
      wire [RF_W-1:0] d;
      assign d          = rf_data[l*RF_W+:RF_W];
      assign hd_data[l] = d[63:0];
      assign hd_real[l] = d[64];
      assign hd_gend[l] = d[65+T_GEND];
      assign hd_loff[l] = d[65+T_LOFF+:3];
      assign hd_e[l]    = d[65+T_E+:3];
      assign hd_line[l] = d[65+T_LINE+:LINE_W];
      assign hd_kind[l] = d[65+T_KIND+:2];
      // A lane takes words while its part of the load half is not complete.
      assign rf_pop[l]  = rf_valid[l] & ~flush & ~grp_done_reg[l];
    end
  endgenerate

  // One byte rotation per lane serves every kind: byte i of hd_rot is byte
  // i + rot of the word. ROW and COL2 words are not rotated (COL2 takes
  // fixed byte pairs). COL: rotation by loff, so that byte XI of the
  // rotated word is the byte of line XI of the lane. BCAST (lane 0): byte
  // loff of the word (the group's first element) goes to byte column e
  // (the group's sb), a rotation by loff - e.
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_rot
      reg  [  2:0] rot;
      wire [127:0] pair;
      wire [127:0] shifted;

      always @* begin
        case (hd_kind[l])
          KIND_COL:   rot = hd_loff[l];
          KIND_BCAST: rot = hd_loff[l] - hd_e[l];
          default:    rot = 3'd0;
        endcase
      end

      assign pair      = {hd_data[l], hd_data[l]};
      assign shifted   = pair >> {rot, 3'b000};
      assign hd_rot[l] = shifted[63:0];

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rot = ^shifted[127:64];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // The half is complete in the cycle its last words are written, so a
  // release in that cycle swaps without a bubble (the writes land in the
  // half that becomes current at the same edge).
  assign load_full = &(grp_done_reg | (rf_pop & hd_gend));
  assign swap      = load_full & (~cur_valid_reg | release_cur);

  always @(posedge clk) begin
    if (rst || flush) begin
      ld_sel_reg    <= 1'b0;
      cur_valid_reg <= 1'b0;
      grp_done_reg  <= {LANES{1'b0}};
    end else begin
      if (swap) begin
        ld_sel_reg <= ~ld_sel_reg;
      end
      if (swap) begin
        cur_valid_reg <= 1'b1;
      end else if (release_cur) begin
        cur_valid_reg <= 1'b0;
      end
      grp_done_reg <= swap ? {LANES{1'b0}} : (grp_done_reg | (rf_pop & hd_gend));
    end
  end


  // Corner-turn register: two halves of LINES x 8 bytes with byte enables.
  reg [63:0] buf_reg[0:2*LINES-1];

  genvar x;
  generate
    for (x = 0; x < LINES; x = x + 1) begin : g_line
      localparam integer LR = x % LANES;
      localparam integer LC = (LINES >= 8) ? x / 8 : 0;
      localparam integer XI = x % LANE_LINES;
      localparam [LINE_W-1:0] XL = x;
      // COL2: word half and byte pair of this line within its lane's words
      localparam integer XH = (LANE_LINES >= 8) ? (XI / 4) : 0;
      localparam integer XJ = 2 * (XI % 4);
      reg  [ 7:0] we;
      reg  [63:0] wd;
      wire [ 7:0] k_lo;
      wire [ 7:0] k_hi;
      integer y;

      // The bytes of this line from a K-major word of lane LC: COL writes
      // byte XI of the rotated word into column e; COL2 writes bytes XJ and
      // XJ + 1 into columns e and e + 1.
      assign k_lo = (hd_kind[LC] == KIND_COL) ? hd_rot[LC][XI*8+:8] : hd_rot[LC][XJ*8+:8];
      assign k_hi = (hd_kind[LC] == KIND_COL) ? hd_rot[LC][XI*8+:8] : hd_rot[LC][(XJ+1)*8+:8];

      always @* begin
        for (y = 0; y < 8; y = y + 1) begin
          we[y]      = 1'b0;
          wd[y*8+:8] = hd_rot[LR][y*8+:8];
          if (rf_pop[LR] && hd_real[LR] && hd_kind[LR] == KIND_ROW && hd_line[LR] == XL) begin
            we[y] = 1'b1;
          end
          if (rf_pop[LC] && hd_real[LC] && hd_kind[LC] == KIND_COL && hd_e[LC] == y[2:0]) begin
            we[y]      = 1'b1;
            wd[y*8+:8] = k_lo;
          end
          if (rf_pop[LC] && hd_real[LC] && hd_kind[LC] == KIND_COL2 &&
              hd_loff[LC][0] == XH[0] && (hd_e[LC] == y[2:0] || hd_e[LC] + 3'd1 == y[2:0])) begin
            we[y]      = 1'b1;
            wd[y*8+:8] = (hd_e[LC] == y[2:0]) ? k_lo : k_hi;
          end
          if (rf_pop[0] && hd_real[0] && hd_kind[0] == KIND_BCAST) begin
            we[y]      = 1'b1;
            wd[y*8+:8] = hd_rot[0][y*8+:8];
          end
        end
      end

      always @(posedge clk) begin
        for (y = 0; y < 8; y = y + 1) begin
          if (we[y]) begin
            buf_reg[{ld_sel_reg, XL}][y*8+:8] <= wd[y*8+:8];
          end
        end
      end

      assign emit_bytes[x*8+:8] = buf_reg[{~ld_sel_reg, XL}][emit_e*8+:8];
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  reg [WA_W-1:0] poison_word;
  integer p;
  always @* begin
    poison_word = lane_poison_addr[WA_W-1:0];
    for (p = LANES - 1; p >= 0; p = p - 1) begin
      if (lane_poison[p]) begin
        poison_word = lane_poison_addr[p*WA_W+:WA_W];
      end
    end
  end

  assign tbl_rel_valid = rel_valid_reg;
  assign tbl_rel_sel   = rel_sel_reg;
  assign cur_valid     = cur_valid_reg;
  assign poison_valid  = |lane_poison;
  assign poison_addr   = {poison_word, 3'b000};
  assign idle          = ~gq_valid & ~(|lane_pend) & ~(|dl_any);
  assign outstanding   = |dl_any;
  assign progress      = |(req_valid & req_ready);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = (^gq_count) ^ h_len[3];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
