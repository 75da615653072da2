// nh_vec_store: output slots, store packing and the VEC scratchpad lanes.
// Function: holds pipeline results in SLOTS output slots of one beat each
// (L words, lane j owns word j of a beat). An INT8 vector fills one slot, a
// BF16 vector NB16 and an INT32 or FP32 vector NB32, an ARRAY token one slot
// with no word; a transposed VEC item NBT = 2 NB32 slots, one element per
// word (element k at word base + k * C_STRIDE, byte offset boff); a C_TRANS
// tile's row group (wr_ct) NBC = ARRAY_COLS / L slots of whole column words
// (a VEC row group NBT; nh_vec_ctbuf), each word with its own address.
// Lane j walks the slots with its own pointer, builds word address and byte
// mask (rows and columns past the item's counts or not kept are not
// written; a word with no byte is skipped), issues it through its request.
// While ord_lead, a lane's first LEAD_RD operand reads go first; then parameter
// reads, ACC_C partial reads; table reads (lane 0) and VEC operand reads take
// turns with the output writes. A slot frees when all its writes were granted
// (an IMP_HEAD command's completion also waits for head_idle); a freed slot
// with a completion pulses array_cpl_valid or vec_cpl_valid one cycle later.
// Handshakes: vec_req_valid/vec_req_ready per lane (request registered, held
// until granted); wr_valid has no ready: the owner issues into the pipeline
// only against slot credits (slot_free returns one per cycle).
// Latency: a slot written in cycle t is requested from cycle t + 1.
`include "nh_defs.vh"

module nh_vec_store #(
    parameter integer ARRAY_COLS   = 16,
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    parameter integer SLOTS        = 16,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer COLS_W       = $clog2(ARRAY_COLS + 1),
    parameter integer L            = VEC_SP_LANES,
    parameter integer RPV          = VEC_LANES / ARRAY_COLS,
    parameter integer TC_W         = $clog2(VEC_LANES + 1),
    parameter integer WORD_W       = `NH_SPAD_WORD_W
) (
    input wire clk,
    input wire rst,
    // Abort: the unit's boundary register of abort_req, and abort_req itself,
    // which only masks the grants in the cycle it rises (the request is not
    // presented then, so no read enters a delay line and no write counts)
    input wire abort_req,
    input wire abort_now,
    // Stage 6 results and store information
    input wire wr_valid,
    // Output element size: NH_VSZ_1 (INT8), NH_VSZ_2 (BF16), NH_VSZ_4
    input wire [1:0] wr_sz,
    input wire wr_c_half,
    input wire [VEC_LANES*32-1:0] wr_result,
    input wire [RPV*WADDR_W-1:0] wr_row_word,
    input wire [RPV-1:0] wr_row_en,
    // Columns to write in each row of the item (ARRAY tiles: ti_cols in all)
    input wire [RPV*COLS_W-1:0] wr_cols,
    input wire wr_cpl,
    // The item belongs to a VEC command (its completion is vec_cpl_valid)
    input wire wr_vec,
    // Transposed VEC item: element k at word wr_row_word[0] + k * C_STRIDE
    // (offsets in t_koff), byte offset wr_boff; elements below wr_tcnt
    input wire wr_trans,
    input wire [2:0] wr_boff,
    input wire [TC_W-1:0] wr_tcnt,
    input wire [VEC_LANES*WADDR_W-1:0] t_koff,
    input wire [`NH_ST_W-1:0] wr_status,
    // Transposed tile group end: column words and their addresses, valid
    // rows of the group; kept columns of the item (ARRAY items)
    input wire wr_ct,
    input wire [VEC_LANES*WORD_W-1:0] wr_ct_words,
    input wire [VEC_LANES*WADDR_W-1:0] wr_ct_addr,
    input wire [3:0] wr_ct_vrows,
    input wire [ARRAY_COLS-1:0] wr_cmask,
    // The item's completion waits for the head stream (IMP_HEAD command):
    // its slot is freed only while head_idle
    input wire wr_cplw,
    input wire head_idle,
    // Slot credit return (one slot freed this cycle)
    output wire slot_free,
    // ARRAY command completion
    output reg array_cpl_valid,
    output reg [`NH_ST_W-1:0] array_cpl_status,
    // VEC command completion (its last item's writes all granted)
    output reg vec_cpl_valid,
    output reg [`NH_ST_W-1:0] vec_cpl_status,
    // Parameter read requests from nh_vec_param
    input wire [L-1:0] prd_valid,
    input wire [L*WADDR_W-1:0] prd_addr,
    output wire [L-1:0] prd_take,
    output wire [L-1:0] prd_grant,
    // Function-table image reads of nh_vec_ftab (lane 0 only)
    input wire tbl_valid,
    input wire [WADDR_W-1:0] tbl_addr,
    output wire tbl_take,
    output wire tbl_grant,
    // ACC_C partial reads of nh_vec_acc, per lane (after the parameter
    // reads, ahead of the other kinds: bounded by its FIFO)
    input wire [L-1:0] ard_valid,
    input wire [L*WADDR_W-1:0] ard_addr,
    output wire [L-1:0] ard_take,
    output wire [L-1:0] ard_grant,
    // VEC operand reads of the stream engine, per lane
    input wire [L-1:0] ord_valid,
    input wire [L*WADDR_W-1:0] ord_addr,
    output wire [L-1:0] ord_take,
    output wire [L-1:0] ord_grant,
    // A VEC's first item has not entered: its operand reads lead (level)
    input wire ord_lead,
    // Scratchpad VEC client requests
    output wire [L-1:0] vec_req_valid,
    input wire [L-1:0] vec_req_ready,
    output wire [L-1:0] vec_req_write,
    output wire [L*WADDR_W-1:0] vec_req_addr,
    output wire [L*`NH_SPAD_WORD_W-1:0] vec_req_wdata,
    output wire [L*`NH_SPAD_MASK_W-1:0] vec_req_wmask,
    // Status
    output wire st_busy,
    output wire st_progress
);

  localparam integer MASK_W = `NH_SPAD_MASK_W;
  localparam integer BEAT_DW = L * WORD_W;
  localparam integer SLOT_AW = $clog2(SLOTS);
  localparam integer PTR_W = SLOT_AW + 1;
  // Element sizes of the output (wr_sz)
  localparam [1:0] SZ1 = 2'd0;
  localparam [1:0] SZ2 = 2'd1;
  // Beats of an INT32 or FP32 vector (4 bytes per lane) and of a BF16 vector
  // (2 bytes per lane); an INT8 vector is one beat.
  localparam integer NB32 = (VEC_LANES * 4) / (L * 8);
  localparam integer NB16 = (NB32 > 1) ? NB32 / 2 : 1;
  localparam integer BEAT_W = (NB32 > 1) ? $clog2(NB32) : 1;
  // Beats of a transposed item (one element per word) and their index width
  localparam integer NBT = 2 * NB32;
  localparam integer BEATT_W = $clog2(NBT);
  localparam [PTR_W-1:0] NBT_PTR = NBT[PTR_W-1:0];
  // Beats of a transposed tile group (one column word per lane and beat)
  localparam integer NBC = ARRAY_COLS / L;
  localparam [PTR_W-1:0] NBC_PTR = NBC[PTR_W-1:0];
  // Address words per slot: one per row of a vector, or one per lane for a
  // transposed tile group's beat
  localparam integer NAW = (RPV > L) ? RPV : L;
  localparam integer BEAT16_W_EXP = (NB32 > 2) ? $clog2(NB32 / 2) : 1;
  localparam integer BEAT16_W = (BEAT16_W_EXP < BEAT_W) ? BEAT16_W_EXP : BEAT_W;
  // BF16 tables have a power-of-two size; entries at or above NB16 are unused.
  localparam integer NB16_TAB = 1 << BEAT16_W;
  // Words per output row
  localparam integer WPR8 = (ARRAY_COLS + 7) / 8;
  localparam integer WPR32 = ARRAY_COLS / 2;
  localparam integer WPR16 = ARRAY_COLS / 4;
  localparam integer RO_W = (RPV > 1) ? $clog2(RPV) : 1;
  localparam integer CW_W = (WPR32 > 1) ? $clog2(WPR32) : 1;
  localparam integer CIDX_W = CW_W + 3;
  localparam [PTR_W-1:0] NB32_PTR = NB32[PTR_W-1:0];
  localparam [PTR_W-1:0] NB16_PTR = NB16[PTR_W-1:0];
  localparam [PTR_W-1:0] ONE_PTR = 1;
  // With ARRAY_COLS not a multiple of 8 (then 4 columns, one lane), an INT8
  // tile may start at byte 4 of a word: its row of 4 bytes moves to bytes 4..7.
  localparam HALF_EN = (ARRAY_COLS % 8) != 0;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);
  localparam integer COLS_EXP = $clog2(ARRAY_COLS + 1);
  // Operand reads per lane that lead while a VEC's first item is pending:
  // an FP32 vector of A and one of B
  localparam integer LEAD_RD = 2 * NB32;
  localparam integer LEAD_W = $clog2(LEAD_RD + 1);
  localparam [LEAD_W-1:0] LEAD_MAX = LEAD_RD[LEAD_W-1:0];
  localparam [LEAD_W-1:0] LEAD_ONE = 1;

  generate
    if ((SLOTS & (SLOTS - 1)) != 0 || SLOTS < 2 * NB32 || NB32 < 1 ||
        (NB32 & (NB32 - 1)) != 0 || L * WORD_W < VEC_LANES * 8 ||
        NB32 * L * WORD_W != VEC_LANES * 32 || NB16 * L * WORD_W != VEC_LANES * 16 || RPV * ARRAY_COLS != VEC_LANES ||
        (RPV > 1 && (ARRAY_COLS % 8) != 0) || (ARRAY_COLS % 4) != 0 ||
        L != VEC_SP_LANES || WADDR_W != WADDR_EXP || COLS_W != COLS_EXP ||
        (HALF_EN && (ARRAY_COLS != 4 || L != 1)) || (ARRAY_COLS % L) != 0 || NBC > NBT ||
        WORD_W != `NH_SPAD_WORD_W) begin : g_param_check
      $fatal(1, "nh_vec_store: illegal lane, column or slot parameters");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Slot pointers: write, free (base) and one fetch pointer per lane
  // -------------------------------------------------------------------------
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] base_ptr_reg;
  reg [PTR_W-1:0] base_ptr_next;
  wire [PTR_W-1:0] wr_nb = wr_ct ? (wr_vec ? NBT_PTR : NBC_PTR) : (wr_trans ? NBT_PTR :
      ((wr_sz == SZ1) ? ONE_PTR :
      ((wr_sz == SZ2) ? NB16_PTR : NB32_PTR)));

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    if (wr_valid) begin
      wr_ptr_next = wr_ptr_reg + wr_nb;
    end
    base_ptr_next = base_ptr_reg + {{(PTR_W - 1) {1'b0}}, slot_free};
    if (abort_req) begin
      wr_ptr_next = {PTR_W{1'b0}};
      base_ptr_next = {PTR_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      base_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      base_ptr_reg <= base_ptr_next;
    end
  end

  // -------------------------------------------------------------------------
  // Slot storage (datapath, no reset): beat data and store information
  // -------------------------------------------------------------------------
  reg [BEAT_DW-1:0] slot_data_reg[0:SLOTS-1];
  reg [NAW*WADDR_W-1:0] slot_row_word_reg[0:SLOTS-1];
  reg slot_ct_reg[0:SLOTS-1];
  reg [3:0] slot_ctv_reg[0:SLOTS-1];
  reg [ARRAY_COLS-1:0] slot_cmask_reg[0:SLOTS-1];
  reg [RPV-1:0] slot_row_en_reg[0:SLOTS-1];
  reg [RPV*COLS_W-1:0] slot_cols_reg[0:SLOTS-1];
  reg slot_vec_reg[0:SLOTS-1];
  reg [1:0] slot_sz_reg[0:SLOTS-1];
  reg slot_c_half_reg[0:SLOTS-1];
  reg [BEATT_W-1:0] slot_beat_reg[0:SLOTS-1];
  reg slot_trans_reg[0:SLOTS-1];
  reg [2:0] slot_boff_reg[0:SLOTS-1];
  reg [TC_W-1:0] slot_tcnt_reg[0:SLOTS-1];
  reg slot_cpl_reg[0:SLOTS-1];
  reg slot_cplw_reg[0:SLOTS-1];
  reg [`NH_ST_W-1:0] slot_status_reg[0:SLOTS-1];

  // INT8 beat: byte b is lane b's result; BF16 beat i: lanes 4L*i .. 4L*i+4L-1,
  // two bytes each; INT32 and FP32 beat i: lanes 2L*i .. 2L*i+2L-1.
  wire [BEAT_DW-1:0] beat8;
  wire [BEAT_DW-1:0] beat16[0:NB16_TAB-1];
  wire [BEAT_DW-1:0] beat32[0:NB32-1];
  wire [BEAT_DW-1:0] beatt[0:NBT-1];
  // Transposed tile group: beat i holds the column words i*L .. i*L + L - 1
  wire [BEAT_DW-1:0] beatc[0:NBT-1];
  wire [L*WADDR_W-1:0] addrc[0:NBT-1];

  genvar b;
  genvar i;
  generate
    for (b = 0; b < L * 8; b = b + 1) begin : g_beat8
      if (b < VEC_LANES) begin : g_byte
        assign beat8[b*8+:8] = wr_result[b*32+:8];
      end else begin : g_pad
        assign beat8[b*8+:8] = 8'd0;
      end
    end
    for (i = 0; i < NB32; i = i + 1) begin : g_beat32
      assign beat32[i] = wr_result[i*BEAT_DW+:BEAT_DW];
    end
    // Transposed beat i: word j holds element i*L + j in its low 32 bits
    for (i = 0; i < NBT; i = i + 1) begin : g_beatt
      genvar w;
      for (w = 0; w < L; w = w + 1) begin : g_word
        assign beatt[i][w*WORD_W+:WORD_W] = {32'd0, wr_result[(i*L+w)*32+:32]};
      end
    end
    // Drain tiles use the first NBC beats, VEC groups all NBT
    for (i = 0; i < NBT; i = i + 1) begin : g_beatc
      assign beatc[i] = wr_ct_words[i*BEAT_DW+:BEAT_DW];
      assign addrc[i] = wr_ct_addr[i*L*WADDR_W+:L*WADDR_W];
    end
    for (i = 0; i < NB16_TAB; i = i + 1) begin : g_beat16
      genvar h;
      for (h = 0; h < 4 * L; h = h + 1) begin : g_half
        if (i < NB16) begin : g_used
          assign beat16[i][h*16+:16] = wr_result[(i*4*L+h)*32+:16];
        end else begin : g_unused
          assign beat16[i][h*16+:16] = 16'd0;
        end
      end
    end
  endgenerate

  // The incoming vector's beats and row words in slot order, formed once for
  // every slot: slot s takes entry s - wr_ptr (one NBT-way select per slot).
  wire [BEAT_DW-1:0] wbeat[0:NBT-1];
  wire [NAW*WADDR_W-1:0] wrow[0:NBT-1];

  generate
    for (i = 0; i < NBT; i = i + 1) begin : g_wbeat
      localparam integer I16 = i % NB16_TAB;
      localparam integer I32 = i % NB32;
      assign wbeat[i] = wr_ct ? beatc[i] : (wr_trans ? beatt[i] : ((wr_sz == SZ1) ? beat8 :
          ((wr_sz == SZ2) ? beat16[I16] : beat32[I32])));
      assign wrow[i] = wr_ct ? {{((NAW - L) * WADDR_W) {1'b0}}, addrc[i]} :
          {{((NAW - RPV) * WADDR_W) {1'b0}}, wr_row_word};
    end
  endgenerate

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_AW-1:0] S_IDX = s;
      // Beat of the incoming vector that lands in this slot
      wire [SLOT_AW-1:0] off = S_IDX - wr_ptr_reg[SLOT_AW-1:0];
      wire in_range = {1'b0, off} < wr_nb;
      wire we = wr_valid && in_range;
      wire [BEATT_W-1:0] beat = off[BEATT_W-1:0];
      wire is_last = {1'b0, off} == (wr_nb - ONE_PTR);

      always @(posedge clk) begin
        if (we) begin
          slot_data_reg[s] <= wbeat[beat];
          slot_row_word_reg[s] <= wrow[beat];
          slot_ct_reg[s] <= wr_ct;
          slot_ctv_reg[s] <= wr_ct_vrows;
          slot_cmask_reg[s] <= wr_cmask;
          slot_row_en_reg[s] <= wr_row_en;
          slot_cols_reg[s] <= wr_cols;
          slot_vec_reg[s] <= wr_vec;
          slot_sz_reg[s] <= wr_sz;
          slot_c_half_reg[s] <= wr_c_half;
          slot_beat_reg[s] <= beat;
          slot_trans_reg[s] <= wr_trans;
          slot_boff_reg[s] <= wr_boff;
          slot_tcnt_reg[s] <= wr_tcnt;
          slot_cpl_reg[s] <= wr_cpl && is_last;
          slot_cplw_reg[s] <= wr_cplw;
          slot_status_reg[s] <= wr_status;
        end
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lanes
  // -------------------------------------------------------------------------
  wire [L-1:0] lane_clear;
  wire [L-1:0] store_grant;
  wire [L*PTR_W-1:0] lane_fp;
  // Per lane, for the checker: a lead read is offered, the request register
  // is free to take a request
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] lane_lead;
  wire [L-1:0] lane_rfree;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_lane
      // Row and word-in-row of lane j's word, per format and beat
      localparam integer RO8 = j / WPR8;
      localparam integer CW8 = j % WPR8;
      wire [RO_W-1:0] ro32_tab[0:NB32-1];
      wire [CW_W-1:0] cw32_tab[0:NB32-1];
      wire [RO_W-1:0] ro16_tab[0:NB16_TAB-1];
      wire [CW_W-1:0] cw16_tab[0:NB16_TAB-1];
      genvar t;
      for (t = 0; t < NB32; t = t + 1) begin : g_tab
        localparam integer RO32 = (t * L + j) / WPR32;
        localparam integer CW32 = (t * L + j) % WPR32;
        assign ro32_tab[t] = RO32[RO_W-1:0];
        assign cw32_tab[t] = CW32[CW_W-1:0];
      end
      for (t = 0; t < NB16_TAB; t = t + 1) begin : g_tab16
        localparam integer RO16 = ((t * L + j) / WPR16) % RPV;
        localparam integer CW16 = (t * L + j) % WPR16;
        assign ro16_tab[t] = RO16[RO_W-1:0];
        assign cw16_tab[t] = CW16[CW_W-1:0];
      end

      reg [PTR_W-1:0] fp_reg;
      reg [PTR_W-1:0] fp_next;
      reg r_valid_reg;
      reg r_valid_next;
      reg r_param_reg;
      reg r_tbl_reg;
      reg r_ord_reg;
      reg r_acc_reg;
      // Table reads and output writes take turns on lane 0
      reg tbl_turn_reg;
      reg [PTR_W-1:0] r_slot_reg;
      reg [WADDR_W-1:0] r_addr_reg;
      reg [WORD_W-1:0] r_wdata_reg;
      reg [MASK_W-1:0] r_wmask_reg;

      // Word at the fetch pointer
      wire [SLOT_AW-1:0] cur = fp_reg[SLOT_AW-1:0];
      wire avail = fp_reg != wr_ptr_reg;
      wire [1:0] cur_sz = slot_sz_reg[cur];
      wire cur_half = HALF_EN && (cur_sz == SZ1) && slot_c_half_reg[cur] && !slot_trans_reg[cur];
      wire [BEATT_W-1:0] cur_beatt = slot_beat_reg[cur];
      wire [BEAT_W-1:0] cur_beat = cur_beatt[BEAT_W-1:0];
      wire cur_trans = slot_trans_reg[cur];
      wire [2:0] cur_boff = slot_boff_reg[cur];
      wire [TC_W-1:0] cur_tcnt = slot_tcnt_reg[cur];
      // Transposed: offset of element i*L + j and its enable
      wire [WADDR_W-1:0] kt_tab[0:NBT-1];
      wire [NBT-1:0] kt_on;
      for (t = 0; t < NBT; t = t + 1) begin : g_ktab
        localparam integer K = t * L + j;
        localparam [TC_W:0] K_C = K[TC_W:0];
        assign kt_tab[t] = t_koff[K*WADDR_W+:WADDR_W];
        assign kt_on[t] = K_C < {1'b0, cur_tcnt};
      end
      wire [NAW*WADDR_W-1:0] cur_row_word = slot_row_word_reg[cur];
      // Transposed tile group: column cur_beatt * L + j of the tile, its
      // word address, whether it is written, and the group's valid rows
      wire cur_ct = slot_ct_reg[cur];
      wire [3:0] cur_ctv = slot_ctv_reg[cur];
      wire [ARRAY_COLS-1:0] cur_cmask = slot_cmask_reg[cur];
      wire [WADDR_W-1:0] cur_caddr = cur_row_word[j*WADDR_W+:WADDR_W];
      wire [NBT-1:0] kc_on;
      for (t = 0; t < NBT; t = t + 1) begin : g_ctab
        localparam integer KC = t * L + j;
        localparam [COLS_W:0] KC_C = KC[COLS_W:0];
        // A VEC group's rows are whole vectors: every column is written.
        if (KC < ARRAY_COLS) begin : g_col
          assign kc_on[t] = slot_vec_reg[cur] ||
              (cur_cmask[KC] && (KC_C < {1'b0, slot_cols_reg[cur][COLS_W-1:0]}));
        end else begin : g_none
          assign kc_on[t] = slot_vec_reg[cur];
        end
      end
      wire cur_con = kc_on[cur_beatt];
      // Kept-column bit of each column index of a row-major word
      wire [(1<<CIDX_W)-1:0] cmask_ext = {{((1 << CIDX_W) - ARRAY_COLS) {1'b0}}, cur_cmask};
      wire [RPV-1:0] cur_row_en = slot_row_en_reg[cur];
      wire [WADDR_W-1:0] cur_taddr = cur_row_word[0+:WADDR_W] + kt_tab[cur_beatt];
      wire cur_ton = kt_on[cur_beatt] && cur_row_en[0];
      wire [RPV*COLS_W-1:0] cur_cols_all = slot_cols_reg[cur];
      wire [WORD_W-1:0] cur_word = slot_data_reg[cur][j*WORD_W+:WORD_W];
      wire [RO_W-1:0] cur_ro = (cur_sz == SZ1) ? RO8[RO_W-1:0] :
          ((cur_sz == SZ2) ? ro16_tab[cur_beat[BEAT16_W-1:0]] : ro32_tab[cur_beat]);
      wire [CW_W-1:0] cur_cw = (cur_sz == SZ1) ? CW8[CW_W-1:0] :
          ((cur_sz == SZ2) ? cw16_tab[cur_beat[BEAT16_W-1:0]] : cw32_tab[cur_beat]);
      wire cur_row_on = cur_row_en[cur_ro];
      wire [COLS_W-1:0] cur_cols = cur_cols_all[cur_ro*COLS_W+:COLS_W];
      wire [WADDR_W-1:0] cur_addr = cur_ct ? cur_caddr : cur_trans ? cur_taddr :
          (cur_row_word[cur_ro*WADDR_W+:WADDR_W] + {{(WADDR_W - CW_W) {1'b0}}, cur_cw});
      wire [CIDX_W:0] cols_ext = {{(CIDX_W + 1 - COLS_W) {1'b0}}, cur_cols};
      reg [MASK_W-1:0] cur_mask;
      integer m;

      // Byte m covers column 8*cw + m (INT8), 4*cw + m/2 (BF16) or 2*cw + m/4
      // (INT32, FP32).
      always @* begin
        for (m = 0; m < MASK_W; m = m + 1) begin
          if (cur_ct) begin
            // Row m / size of the group
            cur_mask[m] = cur_con && ({1'b0, m[2:0] >> cur_sz} < cur_ctv);
          end else if (cur_trans) begin
            // size bytes from the byte offset
            if (cur_sz == SZ1) begin
              cur_mask[m] = cur_ton && (m[2:0] == cur_boff);
            end else if (cur_sz == SZ2) begin
              cur_mask[m] = cur_ton && (m[2:1] == cur_boff[2:1]);
            end else begin
              cur_mask[m] = cur_ton && (m[2] == cur_boff[2]);
            end
          end else if (cur_sz == SZ1) begin
            cur_mask[m] = cur_row_on && ({1'b0, cur_cw, m[2:0]} < cols_ext) &&
                cmask_ext[{cur_cw, m[2:0]}];
          end else if (cur_sz == SZ2) begin
            cur_mask[m] = cur_row_on && ({2'b00, cur_cw, m[2:1]} < cols_ext) &&
                cmask_ext[{1'b0, cur_cw, m[2:1]}];
          end else begin
            cur_mask[m] = cur_row_on && ({3'b000, cur_cw, m[2]} < cols_ext) &&
                cmask_ext[{2'b00, cur_cw, m[2]}];
          end
        end
      end

      wire grant = r_valid_reg && vec_req_ready[j] && !abort_req;
      // A request granted in the cycle abort_req rises was not presented: the
      // register frees (the abort drops it), the reader sees no grant.
      wire grant_ext = grant && !abort_now;
      wire r_free = !r_valid_reg || grant;
      wire tbl_want = (j == 0) && tbl_valid;
      // Lead reads of a newly started VEC: ahead of every other kind, at most
      // LEAD_RD per lane and command. A delayed output write only delays the
      // release of its slot (the pipeline issues against slot credits); a
      // delayed parameter or ACC_C read only delays its buffer's load.
      reg [LEAD_W-1:0] lead_cnt_reg;
      wire lead = ord_lead && ord_valid[j] && (lead_cnt_reg != LEAD_MAX);
      wire take_param = r_free && prd_valid[j] && !lead && !abort_req;
      wire take_acc = r_free && !prd_valid[j] && ard_valid[j] && !lead && !abort_req;
      wire pa_valid = (prd_valid[j] || ard_valid[j]) && !lead;
      wire take_tbl = r_free && !pa_valid && tbl_want && !lead && (!avail || !tbl_turn_reg) &&
          !abort_req;
      // A table load and a VEC never run together (one VECTOR command at a
      // time), so operand reads and table reads share the turn flag.
      wire take_ord = r_free && ord_valid[j] && !abort_req && (lead || (!pa_valid && !tbl_want &&
          (!avail || !tbl_turn_reg)));
      wire take_store = r_free && !pa_valid && avail && !take_tbl && !take_ord && !abort_req;

      always @* begin
        r_valid_next = r_valid_reg;
        if (r_free) begin
          r_valid_next = take_param || take_acc || take_tbl || take_ord ||
              (take_store && (|cur_mask));
        end
        if (abort_req) begin
          r_valid_next = 1'b0;
        end
      end

      always @* begin
        fp_next = fp_reg + {{(PTR_W - 1) {1'b0}}, take_store};
        if (abort_req) begin
          fp_next = {PTR_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          fp_reg <= {PTR_W{1'b0}};
          r_valid_reg <= 1'b0;
        end else begin
          fp_reg <= fp_next;
          r_valid_reg <= r_valid_next;
        end
      end

      // The request kind is control (it qualifies vec_req_write): reset.
      always @(posedge clk) begin
        if (rst) begin
          r_param_reg <= 1'b0;
          r_tbl_reg <= 1'b0;
          r_ord_reg <= 1'b0;
          r_acc_reg <= 1'b0;
        end else if (take_param || take_acc || take_tbl || take_ord || take_store) begin
          r_param_reg <= take_param;
          r_tbl_reg <= take_tbl;
          r_ord_reg <= take_ord;
          r_acc_reg <= take_acc;
        end
      end

      // Lead reads taken for the pending first item (control)
      always @(posedge clk) begin
        if (rst || abort_req || !ord_lead) begin
          lead_cnt_reg <= {LEAD_W{1'b0}};
        end else if (take_ord && lead) begin
          lead_cnt_reg <= lead_cnt_reg + LEAD_ONE;
        end
      end

      // After a table read the next turn is the output writes' (control).
      always @(posedge clk) begin
        if (rst || abort_req) begin
          tbl_turn_reg <= 1'b0;
        end else if (take_tbl || take_ord || take_store) begin
          tbl_turn_reg <= take_tbl || take_ord;
        end
      end

      always @(posedge clk) begin
        if (take_param) begin
          r_addr_reg <= prd_addr[j*WADDR_W+:WADDR_W];
        end else if (take_acc) begin
          r_addr_reg <= ard_addr[j*WADDR_W+:WADDR_W];
        end else if (take_tbl) begin
          r_addr_reg <= tbl_addr;
        end else if (take_ord) begin
          r_addr_reg <= ord_addr[j*WADDR_W+:WADDR_W];
        end else if (take_store) begin
          r_slot_reg <= fp_reg;
          r_addr_reg <= cur_addr;
          r_wdata_reg <= cur_trans ? (cur_word << {cur_boff, 3'b000}) :
              (cur_half ? {cur_word[WORD_W/2-1:0], {(WORD_W / 2) {1'b0}}} : cur_word);
          r_wmask_reg <= cur_half ? {cur_mask[MASK_W/2-1:0], {(MASK_W / 2) {1'b0}}} : cur_mask;
        end
      end

      assign lane_lead[j] = lead;
      assign lane_rfree[j] = r_free && !abort_req;
      assign prd_take[j] = take_param;
      assign prd_grant[j] = grant_ext && r_param_reg;
      wire r_read = r_param_reg || r_tbl_reg || r_ord_reg || r_acc_reg;
      assign ard_take[j] = take_acc;
      assign ard_grant[j] = grant_ext && r_acc_reg;
      assign store_grant[j] = grant_ext && !r_read;
      assign ord_take[j] = take_ord;
      assign ord_grant[j] = grant_ext && r_ord_reg;
      if (j == 0) begin : g_tbl
        assign tbl_take = take_tbl;
        assign tbl_grant = grant_ext && r_tbl_reg;
      end
      // Lane j has granted every word of the base slot.
      assign lane_fp[j*PTR_W+:PTR_W] = fp_reg;
      assign lane_clear[j] = (lane_fp[j*PTR_W+:PTR_W] != base_ptr_reg) &&
          !(r_valid_reg && !r_read && (r_slot_reg == base_ptr_reg));

      // The request is dropped in the cycle abort_req rises, so no write is
      // granted once abort is asserted.
      assign vec_req_valid[j] = r_valid_reg && !abort_req;
      assign vec_req_write[j] = !r_read;
      assign vec_req_addr[j*WADDR_W+:WADDR_W] = r_addr_reg;
      assign vec_req_wdata[j*WORD_W+:WORD_W] = r_wdata_reg;
      assign vec_req_wmask[j*MASK_W+:MASK_W] = r_wmask_reg;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Slot free and completion
  // -------------------------------------------------------------------------
  wire base_alloc = base_ptr_reg != wr_ptr_reg;
  // A completion of an IMP_HEAD command waits for its last head beat.
  wire base_wait = slot_cpl_reg[base_ptr_reg[SLOT_AW-1:0]] &&
      slot_cplw_reg[base_ptr_reg[SLOT_AW-1:0]] && !head_idle;
  assign slot_free = base_alloc && (&lane_clear) && !base_wait && !abort_req;

  wire [SLOT_AW-1:0] base_slot = base_ptr_reg[SLOT_AW-1:0];
  wire base_cpl = slot_free && slot_cpl_reg[base_slot];

  always @(posedge clk) begin
    if (rst) begin
      array_cpl_valid <= 1'b0;
      vec_cpl_valid <= 1'b0;
    end else begin
      array_cpl_valid <= base_cpl && !slot_vec_reg[base_slot];
      vec_cpl_valid <= base_cpl && slot_vec_reg[base_slot];
    end
  end

  always @(posedge clk) begin
    if (slot_free) begin
      array_cpl_status <= slot_status_reg[base_slot];
      vec_cpl_status <= slot_status_reg[base_slot];
    end
  end

  assign st_busy = base_alloc;
  assign st_progress = |store_grant;

endmodule
