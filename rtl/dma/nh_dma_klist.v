// nh_dma_klist: keep-list reader of the DMA, shared by the channels (one
// keep-list descriptor at a time). Reads the header word of keep-list slot
// KL_SLOT (COUNT, HEAD_MASK) and, for a gather or scatter, the u16 index
// words of the entries it moves (all COUNT, or with WINDOW the entries
// FIRST .. min(FIRST + NUM, COUNT) - 1; with WINDOW and FIRST > 0 also the
// predecessor entry FIRST - 1, which moves no row and is only compared),
// ahead of the walk: up to WORDS words in flight or buffered. Each moved
// index of each kept plane (the list is read again per plane) is checked
// (at or above ROWS, not above the previous index, poisoned word) and
// turned into plane_base + index * mem_row_stride by a shift-and-add stride
// accumulator (previous row address plus index gap times stride, one gap
// bit per cycle) into a ROWQ-entry row address FIFO.
// Latency: start to the header read request 2, header response to hdr_valid
// 2 cycles; index word response to its row address 3 cycles plus one per gap
// bit above bit 0 (one row per max(1, bit length of the gap) cycles), and one
// cycle more per pass for a predecessor.
// Handshakes: rd_valid/rd_ready (single-word scratchpad reads, returned in
// order as rsp_valid pulses); row_valid/row_pop (FIFO); start is a pulse,
// stop a level (the walk has ended); abort_req or stop clear the FIFOs, and
// the reader is idle when no read is in flight (abort: at once).
`include "nh_defs.vh"
module nh_dma_klist #(
    parameter integer SPAD_WADDR_W = 16,
    parameter integer WORDS        = 4,
    parameter integer ROWQ         = 4
) (
    // Clock, reset and abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      abort_req,
    // Descriptor fields, taken with start; stop ends the reads
    input  wire                      start,
    input  wire                      stop,
    input  wire [               3:0] h_slot,
    input  wire                      h_tokens,
    input  wire                      h_heads,
    input  wire [              15:0] h_rows,
    input  wire [              15:0] h_planes,
    input  wire [`NH_AXI_ADDR_W-1:0] h_mem,
    input  wire [              31:0] h_mrs,
    input  wire [              31:0] h_mps,
    input  wire                      h_window,
    input  wire [              15:0] h_first,
    input  wire [              15:0] h_num,
    // Keep-list slot location (registers KL_BASE, KL_SHIFT)
    input  wire [  SPAD_WADDR_W+2:0] kl_base,
    input  wire [               4:0] kl_shift,
    // Slot header, valid from its response until the next start
    output wire                      hdr_valid,
    output wire                      hdr_poison,
    output wire [              15:0] hdr_count,
    output wire [              15:0] hdr_rows,
    output wire [              15:0] hdr_mask,
    // Row addresses of the list entries in walk order
    output wire                      row_valid,
    input  wire                      row_pop,
    output wire [`NH_AXI_ADDR_W-1:0] row_addr,
    output wire                      row_desc_err,
    output wire                      row_poison,
    // Byte address of the first poisoned slot word of the descriptor
    output wire [  SPAD_WADDR_W+2:0] poison_addr,
    // Scratchpad word reads and their responses
    output wire                      rd_valid,
    input  wire                      rd_ready,
    output wire [  SPAD_WADDR_W-1:0] rd_addr,
    input  wire                      rsp_valid,
    input  wire [              63:0] rsp_data,
    input  wire                      rsp_poison,
    // No read in flight, nothing active
    output wire                      idle
);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer IDX_W = 16;
  localparam integer WCNT_W = $clog2(WORDS + 1);
  localparam integer RCNT_W = $clog2(ROWQ + 1);
  localparam integer WF_W = 64 + 1;
  localparam integer RF_W = AW + 2;
  // Words per list pass: ceil((FIRST mod 4 + rows) / 4) fits in 15 bits.
  localparam integer WPP_W = 15;
  localparam integer HDR_PLANES = 16;
  localparam [WCNT_W-1:0] WORDS_C = WORDS[WCNT_W-1:0];
  localparam [RCNT_W+1:0] ROWQ_C = ROWQ[RCNT_W+1:0];
  // Reader states
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_ADDR = 3'd1;
  localparam [2:0] S_HREQ = 3'd2;
  localparam [2:0] S_HWAIT = 3'd3;
  localparam [2:0] S_SETUP = 3'd4;
  localparam [2:0] S_RUN = 3'd5;
  localparam [2:0] S_FLUSH = 3'd6;
  localparam [2:0] S_HROWS = 3'd7;
  generate
    if (SPAD_WADDR_W < 4 || SBA_W > 32 || WORDS < 2 || ROWQ < 4) begin : g_check_params
      $fatal(1, "nh_dma_klist: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  reg  [         3:0] a_slot_reg;
  reg                 a_tokens_reg;
  reg                 a_heads_reg;
  reg  [        15:0] a_rows_reg;
  reg  [        15:0] a_planes_reg;
  reg  [      AW-1:0] a_mem_reg;
  reg  [        31:0] a_mrs_reg;
  reg  [        31:0] a_mps_reg;
  reg  [   SBA_W-1:0] a_base_reg;
  reg  [         4:0] a_shift_reg;
  reg  [        15:0] a_first_reg;
  reg  [        15:0] a_num_reg;
  reg  [        15:0] a_start_reg;
  reg                 a_pred_reg;
  reg  [   SBA_W-1:0] slot_addr_reg;
  wire [        31:0] slot_off_32;
  wire [        31:0] mps_32;

  always @(posedge clk) begin
    if (start) begin
      a_slot_reg   <= h_slot;
      a_tokens_reg <= h_tokens;
      a_heads_reg  <= h_heads;
      a_rows_reg   <= h_rows;
      a_planes_reg <= h_planes;
      a_mem_reg    <= h_mem;
      a_mrs_reg    <= h_mrs;
      a_mps_reg    <= h_mps;
      a_base_reg   <= kl_base;
      a_shift_reg  <= kl_shift;
      // Without WINDOW the whole list moves: entries 0 .. COUNT - 1.
      a_first_reg  <= h_window ? h_first : 16'd0;
      a_num_reg    <= h_window ? h_num : 16'hFFFF;
      // A window that does not start at entry 0 also reads entry FIRST - 1,
      // its first entry's predecessor for the order check: each list pass
      // then starts at entry FIRST - 1.
      a_pred_reg   <= h_window && (h_first != 16'd0);
      a_start_reg  <= (h_window && (h_first != 16'd0)) ? (h_first - 16'd1) :
          (h_window ? h_first : 16'd0);
    end
  end

  // Slot s starts at KL_BASE + (s << KL_SHIFT), modulo the scratchpad size.
  assign slot_off_32 = {28'd0, a_slot_reg} << a_shift_reg;
  assign mps_32   = a_mps_reg;

  // ---------------------------------------------------------------------------
  // Reader state and reads in flight
  // ---------------------------------------------------------------------------
  reg  [         2:0] state_reg;
  reg  [         2:0] state_next;
  reg  [  WCNT_W-1:0] inflight_reg;
  reg  [  WCNT_W-1:0] inflight_next;
  reg                 hdr_valid_reg;
  reg                 hdr_poison_reg;
  reg  [        15:0] hdr_count_reg;
  reg  [        15:0] hdr_rows_reg;
  reg  [        15:0] hdr_mask_reg;
  wire [        16:0] win_left;
  wire [        15:0] win_rows;
  wire                rd_hs;
  wire                rsp_take;
  wire                clr;
  wire                run;
  wire                list_needed;
  wire [        15:0] plane_bits;
  wire [        15:0] kept_bits;
  wire [         4:0] kept_count;

  assign rd_hs    = rd_valid & rd_ready;
  // A response counts only while a read of this descriptor is in flight;
  // after an abort the late responses find the count at zero.
  assign rsp_take = rsp_valid & (inflight_reg != {WCNT_W{1'b0}});
  assign run      = (state_reg == S_RUN);
  // FIFOs and pipeline are emptied at a start, an abort and a stop.
  assign clr      = start | abort_req | (state_reg == S_FLUSH);

  // Planes that exist (PLANES <= 16 with KL_HEADS) and those the mask keeps.
  assign plane_bits = (a_planes_reg >= HDR_PLANES[15:0]) ? 16'hFFFF :
      ((16'd1 << a_planes_reg[3:0]) - 16'd1);
  assign kept_bits = hdr_mask_reg & plane_bits;

  function automatic [4:0] popcount16;
    input [15:0] v;
    integer k;
    begin
      popcount16 = 5'd0;
      for (k = 0; k < 16; k = k + 1) begin
        popcount16 = popcount16 + {4'd0, v[k]};
      end
    end
  endfunction

  assign kept_count = popcount16(kept_bits);
  // Entries moved per pass: none when FIRST >= COUNT, else min(NUM,
  // COUNT - FIRST) (all COUNT without WINDOW). Registered in S_HROWS, the
  // cycle after the header arrives, so the walk sees it with hdr_valid.
  assign win_left = {1'b0, hdr_count_reg} - {1'b0, a_first_reg};
  assign win_rows = win_left[16] ? 16'd0 :
      ((win_left[15:0] > a_num_reg) ? a_num_reg : win_left[15:0]);
  // Index words are read for a gather or scatter whose header passed.
  assign list_needed = a_tokens_reg && !hdr_poison_reg && (hdr_rows_reg != 16'd0) &&
      (hdr_count_reg <= a_rows_reg) && (!a_heads_reg || (kept_bits != 16'd0));

  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE:  state_next = S_IDLE;
      S_ADDR:  state_next = S_HREQ;
      S_HREQ:  state_next = rd_hs ? S_HWAIT : S_HREQ;
      S_HWAIT: state_next = rsp_take ? S_HROWS : S_HWAIT;
      S_HROWS: state_next = S_SETUP;
      S_SETUP: state_next = list_needed ? S_RUN : S_FLUSH;
      S_RUN:   state_next = S_RUN;
      default: state_next = (inflight_reg == {WCNT_W{1'b0}}) ? S_IDLE : S_FLUSH;
    endcase
    // The walk has ended (its last row, a failure or nothing to move): no
    // further read; wait for those in flight.
    if (stop && (state_reg != S_IDLE) && (state_reg != S_HWAIT) && (state_reg != S_HROWS) &&
        (state_reg != S_FLUSH)) begin
      state_next = S_FLUSH;
    end
    if (start) begin
      state_next = S_ADDR;
    end
    if (abort_req) begin
      state_next = S_IDLE;
    end
  end

  always @* begin
    inflight_next = inflight_reg + {{(WCNT_W - 1) {1'b0}}, rd_hs} -
        {{(WCNT_W - 1) {1'b0}}, rsp_take};
    if (abort_req) begin
      inflight_next = {WCNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= S_IDLE;
      inflight_reg  <= {WCNT_W{1'b0}};
      hdr_valid_reg <= 1'b0;
    end else begin
      state_reg     <= state_next;
      inflight_reg  <= inflight_next;
      if (start || abort_req) begin
        hdr_valid_reg <= 1'b0;
      end else if (state_reg == S_HROWS) begin
        hdr_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_ADDR) begin
      slot_addr_reg <= a_base_reg + slot_off_32[SBA_W-1:0];
    end
    if ((state_reg == S_HWAIT) && rsp_take) begin
      hdr_poison_reg <= rsp_poison;
      hdr_count_reg  <= rsp_data[15:0];
      hdr_mask_reg   <= rsp_data[31:16];
    end
    if (state_reg == S_HROWS) begin
      hdr_rows_reg <= win_rows;
    end
  end

  // ---------------------------------------------------------------------------
  // Read side: words of each list pass, while the look-ahead has room
  // ---------------------------------------------------------------------------
  reg  [    WA_W-1:0] rd_word_reg;
  reg  [   WPP_W-1:0] rd_left_reg;
  reg  [        15:0] rd_pass_reg;
  reg                 rd_more_reg;
  reg  [   WPP_W-1:0] wpp_reg;
  wire [  WCNT_W-1:0] wf_count;
  wire [  WCNT_W:0]   held;
  reg  [    WA_W-1:0] list_word_reg;
  reg  [    WA_W-1:0] first_word_reg;
  wire [        16:0] rows_p3;
  wire [        31:0] first_w_32;

  // The list starts at slot word 1; entry j is in word 1 + j/4. A pass
  // reads the words of entries S .. FIRST + rows - 1 (S = FIRST - 1 with a
  // predecessor, else FIRST): ceil((S mod 4 + pred + rows) / 4) words from
  // the word of entry S.
  assign first_w_32 = {18'd0, a_start_reg[15:2]};
  assign rows_p3    = {1'b0, hdr_rows_reg} + {15'd0, a_start_reg[1:0]} +
      {16'd0, a_pred_reg} + 17'd3;
  assign held       = {1'b0, inflight_reg} + {1'b0, wf_count};

  always @(posedge clk) begin
    if (state_reg == S_HWAIT) begin
      list_word_reg <= slot_addr_reg[SBA_W-1:3] + {{(WA_W - 1) {1'b0}}, 1'b1};
    end
    if (state_reg == S_HROWS) begin
      first_word_reg <= list_word_reg + first_w_32[WA_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_SETUP) begin
      wpp_reg     <= rows_p3[16:2];
      rd_word_reg <= first_word_reg;
      rd_left_reg <= rows_p3[16:2];
      rd_pass_reg <= a_heads_reg ? {11'd0, kept_count} : a_planes_reg;
      rd_more_reg <= list_needed;
    end else if (run && rd_hs) begin
      if (rd_left_reg != {{(WPP_W - 1) {1'b0}}, 1'b1}) begin
        rd_word_reg <= rd_word_reg + {{(WA_W - 1) {1'b0}}, 1'b1};
        rd_left_reg <= rd_left_reg - {{(WPP_W - 1) {1'b0}}, 1'b1};
      end else begin
        // Last word of a pass: the next pass reads the list from entry FIRST.
        rd_word_reg <= first_word_reg;
        rd_left_reg <= wpp_reg;
        rd_pass_reg <= rd_pass_reg - 16'd1;
        if (rd_pass_reg == 16'd1) begin
          rd_more_reg <= 1'b0;
        end
      end
    end
  end

  assign rd_valid = (state_reg == S_HREQ) ||
      (run && rd_more_reg && (held < {1'b0, WORDS_C}));
  assign rd_addr = (state_reg == S_HREQ) ? slot_addr_reg[SBA_W-1:3] : rd_word_reg;

  // ---------------------------------------------------------------------------
  // Word buffer and unpack: one index per cycle in list order
  // ---------------------------------------------------------------------------
  wire                wf_valid;
  wire                wf_pop;
  wire [    WF_W-1:0] wf_data;
  wire                wf_s_ready;
  reg  [        15:0] up_j_reg;
  reg  [         1:0] up_pos_reg;
  reg  [        15:0] up_pass_reg;
  reg  [      AW-1:0] up_pbase_reg;
  reg  [        15:0] up_mask_reg;
  reg                 up_adv_reg;
  reg  [        15:0] up_prev_reg;
  reg  [        15:0] up_left_reg;
  reg                 up_pred_reg;
  reg                 up_ppois_reg;
  reg                 pa_valid_reg;
  reg  [   SBA_W-1:0] pa_reg;
  wire [   IDX_W-1:0] up_idx;
  wire                up_poison;
  wire                up_last;
  wire                emit;
  wire                pred_step;
  reg                 u_valid_reg;
  reg                 g_valid_reg;
  wire                g_fin;
  wire                u_to_g;
  wire                u_free;
  wire [  RCNT_W+1:0] row_credit;
  wire [  RCNT_W-1:0] rf_count;
  wire [        31:0] up_word_32;

  nh_fifo_rf #(
      .W    (WF_W),
      .DEPTH(WORDS)
  ) u_word_fifo (
      .clk    (clk),
      .rst    (rst | clr),
      .s_valid(rsp_take & run),
      .s_ready(wf_s_ready),
      .s_data ({rsp_poison, rsp_data}),
      .m_valid(wf_valid),
      .m_ready(wf_pop),
      .m_data (wf_data),
      .count  (wf_count)
  );

  assign up_idx    = wf_data[up_pos_reg*IDX_W+:IDX_W];
  assign up_poison = wf_data[64];
  assign up_last   = (up_left_reg == 16'd1);
  // Rows in the address stages or the FIFO never exceed the FIFO's depth.
  assign row_credit = {2'b00, rf_count} + {{(RCNT_W + 1) {1'b0}}, u_valid_reg} +
      {{(RCNT_W + 1) {1'b0}}, g_valid_reg};
  assign emit = run && wf_valid && !up_adv_reg && !up_pred_reg &&
      (up_pass_reg != 16'd0) && (row_credit < ROWQ_C) && u_free;
  // The predecessor of a pass is unpacked in one cycle of its own: it only
  // loads the compare register, so it needs no row credit.
  assign pred_step = run && wf_valid && !up_adv_reg && up_pred_reg && (up_pass_reg != 16'd0);
  assign wf_pop = (emit && (up_last || (up_pos_reg == 2'd3))) ||
      (pred_step && (up_pos_reg == 2'd3));

  // Unpack position, pass and plane base. After a pass the base steps by
  // the plane stride, once per plane, until a kept plane (one cycle each).
  // Every pass starts at entry S, with the predecessor step first when the
  // window has one. The plane step and the predecessor step of the next
  // pass are exclusive (the predecessor waits for the step to end).
  always @(posedge clk) begin
    if (state_reg == S_SETUP) begin
      up_left_reg  <= hdr_rows_reg;
      up_j_reg     <= a_start_reg;
      up_pos_reg   <= a_start_reg[1:0];
      up_pred_reg  <= a_pred_reg;
      up_pass_reg  <= a_heads_reg ? {11'd0, kept_count} : a_planes_reg;
      up_pbase_reg <= a_mem_reg;
      up_mask_reg  <= hdr_mask_reg;
      up_adv_reg   <= a_heads_reg && !hdr_mask_reg[0];
    end else if (up_adv_reg) begin
      up_pbase_reg <= up_pbase_reg + {{(AW - 32) {1'b0}}, mps_32};
      up_mask_reg  <= {1'b0, up_mask_reg[15:1]};
      up_adv_reg   <= a_heads_reg && !up_mask_reg[1];
    end else if (pred_step) begin
      up_prev_reg  <= up_idx;
      up_ppois_reg <= up_poison;
      up_pred_reg  <= 1'b0;
      up_j_reg     <= up_j_reg + 16'd1;
      up_pos_reg   <= up_pos_reg + 2'd1;
    end else if (emit) begin
      up_prev_reg <= up_idx;
      if (up_last) begin
        up_left_reg <= hdr_rows_reg;
        up_j_reg    <= a_start_reg;
        up_pos_reg  <= a_start_reg[1:0];
        up_pred_reg <= a_pred_reg;
        up_pass_reg <= up_pass_reg - 16'd1;
        up_adv_reg  <= (up_pass_reg != 16'd1);
      end else begin
        up_left_reg <= up_left_reg - 16'd1;
        up_j_reg    <= up_j_reg + 16'd1;
        up_pos_reg  <= up_pos_reg + 2'd1;
      end
    end
  end

  assign up_word_32 = {18'd0, up_j_reg[15:2]};

  // First poisoned slot word: the header, or the index word of the first
  // poisoned index unpacked (responses and indices keep read order).
  always @(posedge clk) begin
    if (rst || start) begin
      pa_valid_reg <= 1'b0;
    end else if (!pa_valid_reg && (state_reg == S_HWAIT) && rsp_take && rsp_poison) begin
      pa_valid_reg <= 1'b1;
      pa_reg       <= slot_addr_reg;
    end else if (!pa_valid_reg && (emit || pred_step) && up_poison) begin
      pa_valid_reg <= 1'b1;
      pa_reg       <= {list_word_reg + up_word_32[WA_W-1:0], 3'b000};
    end
  end

  // ---------------------------------------------------------------------------
  // Row addresses: index gap, then a shift-and-add stride accumulator
  // ---------------------------------------------------------------------------
  // The indices of a pass are strictly ascending, so the row address of
  // entry j is the previous row's address plus (i_j - i_prev) x
  // mem_row_stride (the plane base and i_prev = 0 for the first moved
  // entry of a pass). Stage U registers the gap and the checks; stage G
  // adds the stride shifted left by k for each set bit k of the gap, one bit
  // per cycle from bit 0, and pushes the address in the cycle of the gap's
  // highest set bit: a row takes max(1, bit length of the gap) cycles. A
  // failed index (at or above ROWS, not ascending, poisoned) takes one
  // cycle and leaves the accumulator as it was; the walk ends at that row.
  reg  [        15:0] u_gap_reg;
  reg                 u_first_reg;
  reg  [      AW-1:0] u_base_reg;
  reg                 u_derr_reg;
  reg                 u_pois_reg;
  reg  [        15:0] g_gap_reg;
  reg  [      AW-1:0] g_str_reg;
  reg  [      AW-1:0] g_acc_reg;
  reg                 g_derr_reg;
  reg                 g_pois_reg;
  wire                up_bad;
  wire                up_first;
  wire                up_rpois;
  wire [        15:0] up_gap;
  wire [      AW-1:0] g_sum;
  wire                g_push;
  wire                rf_s_ready;
  wire [    RF_W-1:0] rf_data;

  // An index at or above ROWS, or not above the previous one of the pass:
  // the previous moved entry, or for the first moved entry the window's
  // predecessor FIRST - 1 (none without it). The first moved entry's row
  // address still starts from the plane base (gap = index), and a poisoned
  // predecessor makes it a poisoned row.
  assign up_first = (up_j_reg == a_first_reg);
  assign up_bad   = (up_idx >= a_rows_reg) ||
      ((!up_first || a_pred_reg) && (up_idx <= up_prev_reg));
  assign up_gap   = up_first ? up_idx : (up_idx - up_prev_reg);
  assign up_rpois = up_poison || (up_first && a_pred_reg && up_ppois_reg);

  assign g_sum  = g_acc_reg + (g_gap_reg[0] ? g_str_reg : {AW{1'b0}});
  assign g_fin  = (g_gap_reg[15:1] == 15'd0);
  assign g_push = g_valid_reg && g_fin;
  assign u_to_g = u_valid_reg && (!g_valid_reg || g_fin);
  assign u_free = !u_valid_reg || u_to_g;

  always @(posedge clk) begin
    if (rst || clr) begin
      u_valid_reg <= 1'b0;
      g_valid_reg <= 1'b0;
    end else begin
      if (emit) begin
        u_valid_reg <= 1'b1;
      end else if (u_to_g) begin
        u_valid_reg <= 1'b0;
      end
      if (u_to_g) begin
        g_valid_reg <= 1'b1;
      end else if (g_push) begin
        g_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      u_gap_reg   <= (up_bad || up_rpois) ? 16'd0 : up_gap;
      u_first_reg <= up_first;
      u_base_reg  <= up_pbase_reg;
      u_derr_reg  <= up_bad;
      u_pois_reg  <= up_rpois;
    end
  end

  // The accumulator keeps the last pushed address between rows; a failed
  // row's gap is zero, so it leaves the accumulator unchanged.
  always @(posedge clk) begin
    if (u_to_g) begin
      g_gap_reg  <= u_gap_reg;
      g_str_reg  <= {{(AW - 32) {1'b0}}, a_mrs_reg};
      g_derr_reg <= u_derr_reg;
      g_pois_reg <= u_pois_reg;
      if (u_first_reg) begin
        g_acc_reg <= u_base_reg;
      end else if (g_valid_reg) begin
        g_acc_reg <= g_sum;
      end
    end else if (g_valid_reg) begin
      g_gap_reg <= {1'b0, g_gap_reg[15:1]};
      g_str_reg <= {g_str_reg[AW-2:0], 1'b0};
      g_acc_reg <= g_sum;
    end
  end

  nh_fifo_rf #(
      .W    (RF_W),
      .DEPTH(ROWQ)
  ) u_row_fifo (
      .clk    (clk),
      .rst    (rst | clr),
      .s_valid(g_push),
      .s_ready(rf_s_ready),
      .s_data ({g_pois_reg, g_derr_reg, g_sum}),
      .m_valid(row_valid),
      .m_ready(row_pop),
      .m_data (rf_data),
      .count  (rf_count)
  );

  assign {row_poison, row_desc_err, row_addr} = rf_data;

  assign hdr_valid   = hdr_valid_reg;
  assign hdr_poison  = hdr_poison_reg;
  assign hdr_count   = hdr_count_reg;
  assign hdr_rows    = hdr_rows_reg;
  assign hdr_mask    = hdr_mask_reg;
  assign poison_addr = pa_reg;
  assign idle        = (state_reg == S_IDLE);

  // The push sides are reserved by the credits (held words, row credit);
  // the ready outputs are observed by the bound FIFO checkers only. Bits of
  // the slot offset above the scratchpad size and the high product bits
  // beyond the 40-bit address wrap away.
  wire unused_ok;
  assign unused_ok = wf_s_ready ^ rf_s_ready ^ (^slot_off_32[31:SBA_W]) ^
      (^up_word_32[31:WA_W]) ^ (^rows_p3[1:0]) ^ (^first_w_32[31:WA_W]) ^ up_mask_reg[0];
endmodule
