// nh_dma_walk: 3-D walk of one DMA channel's active descriptor. For each
// plane it visits the destination rows (top pad rows, data rows with their
// left and right pads, bottom pad rows), issues one fill per pad and splits
// each data row into AXI bursts that never cross 4 KiB and never exceed
// min(MAX_LEN + 1, MAX_BURST_BEATS) beats, numbered in walk order. Next-row
// and next-plane start addresses are kept in registers: one burst per cycle.
// Keep lists: a keep-list descriptor waits for the slot header; KL_HEADS
// skips masked planes (one cycle each, overlapped with the previous plane's
// rows); GATHER or SCATTER walks the moved list entries (COUNT, or the
// WINDOW's count) as dense rows with memory row addresses from the
// keep-list reader's row FIFO, and a failed entry ends
// the walk before any burst of its row (kl_err, that row's sequence number).
// Latency: start to the first burst in the output register 5 cycles (two
// setup cycles, first row, burst state, burst register), plus the header
// wait of a keep-list descriptor; then one burst per cycle while
// m_bst_ready is high; a pad operation takes one extra cycle.
// Handshakes: start is a pulse with the queue head's fields; m_bst and
// m_fill are valid/ready with flop outputs; stop (first error) or abort_req
// ends the walk and clears both outputs; busy is high until it has ended.
`include "nh_defs.vh"
module nh_dma_walk #(
    parameter integer AXI_DATA_W      = 256,
    parameter integer SPAD_WADDR_W    = 16,
    parameter integer SEQ_W           = 12,
    parameter integer MAX_BURST_BEATS = 256
) (
    // Clock, reset, abort and stop
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               abort_req,
    input  wire                               stop_req,
    // Descriptor at the queue head, taken with start
    input  wire                               start,
    input  wire [                        7:0] h_maxlen,
    input  wire [         `NH_AXI_ADDR_W-1:0] h_mem,
    input  wire [           SPAD_WADDR_W+2:0] h_spad,
    input  wire [                       15:0] h_rb,
    input  wire [                       15:0] h_rows,
    input  wire [                       15:0] h_planes,
    input  wire [                       31:0] h_mrs,
    input  wire [                       31:0] h_mps,
    input  wire [           SPAD_WADDR_W+2:0] h_srs,
    input  wire [           SPAD_WADDR_W+2:0] h_sps,
    input  wire [                       15:0] h_pt,
    input  wire [                       15:0] h_pb,
    input  wire [                       15:0] h_pl,
    input  wire [                       15:0] h_pr,
    input  wire                               h_klhdr,
    input  wire                               h_tokens,
    input  wire                               h_heads,
    output wire                               busy,
    // Keep-list slot header and row addresses (nh_dma_klist)
    input  wire                               kl_hdr_valid,
    input  wire                               kl_hdr_poison,
    input  wire [                       15:0] kl_hdr_count,
    input  wire [                       15:0] kl_hdr_rows,
    input  wire [                       15:0] kl_hdr_mask,
    input  wire                               kl_row_valid,
    output wire                               kl_row_pop,
    input  wire [         `NH_AXI_ADDR_W-1:0] kl_row_addr,
    input  wire                               kl_row_derr,
    input  wire                               kl_row_poison,
    // Keep-list failure: pulse, POISON (else DESC_ERR), sequence number
    output wire                               kl_err_valid,
    output wire                               kl_err_poison,
    output wire [                  SEQ_W-1:0] kl_err_seq,
    // Bursts
    output wire                               m_bst_valid,
    input  wire                               m_bst_ready,
    output wire [         `NH_AXI_ADDR_W-1:0] m_bst_addr,
    output wire [                        7:0] m_bst_len,
    output wire [   $clog2(AXI_DATA_W/8)-1:0] m_bst_first,
    output wire [   $clog2(AXI_DATA_W/8)-1:0] m_bst_last,
    output wire [           SPAD_WADDR_W+2:0] m_bst_sbase,
    output wire [                  SEQ_W-1:0] m_bst_seq,
    // Halo fill operations
    output wire                               m_fill_valid,
    input  wire                               m_fill_ready,
    output wire [           SPAD_WADDR_W+2:0] m_fill_addr,
    output wire [                       17:0] m_fill_bytes
);
  localparam integer BB = AXI_DATA_W / 8;
  localparam integer BB_W = $clog2(BB);
  localparam integer SBA_W = SPAD_WADDR_W + 3;
  localparam integer AW = `NH_AXI_ADDR_W;
  // AXI bursts never cross a 4 KiB page: the byte address splits into the
  // page number (bits AW-1:PAGE_LSB) and the beat within the page.
  localparam integer PAGE_LSB = 12;
  localparam integer PB_W = PAGE_LSB - BB_W;
  localparam integer PAGE_W = AW - PAGE_LSB;
  localparam integer REM_W = 17;
  localparam integer FB_W = 18;
  localparam integer BB_LAST_I = BB - 1;
  localparam [BB_W-1:0] BB_LAST = BB_LAST_I[BB_W-1:0];
  localparam [REM_W-1:0] BB_LAST_R = BB_LAST_I[REM_W-1:0];
  localparam [PB_W:0] PAGE_BEATS = 1 << PB_W;
  localparam [8:0] CAP_BEATS = MAX_BURST_BEATS[8:0];
  // Burst beat counts are 9 bits wide: the remaining beats of a row
  // saturate at the largest 9-bit count, above every burst limit (256).
  localparam [8:0] LEN_SAT = 9'h1FF;
  localparam [REM_W-1:0] LEN_SAT_R = {{(REM_W - 9) {1'b0}}, LEN_SAT};
  // Walk states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_INIT0 = 4'd1;
  localparam [3:0] S_INIT1 = 4'd2;
  localparam [3:0] S_FIRST = 4'd3;
  localparam [3:0] S_PADROW = 4'd4;
  localparam [3:0] S_LPAD = 4'd5;
  localparam [3:0] S_BURST = 4'd6;
  localparam [3:0] S_RPAD = 4'd7;
  localparam [3:0] S_KLHDR = 4'd8;
  localparam [3:0] S_PSKIP = 4'd9;
  // Head masks cover planes 0..15.
  localparam [15:0] HDR_PLANES = 16'd16;
  // Row phases of a destination plane
  localparam [1:0] PH_TOP = 2'd0;
  localparam [1:0] PH_DATA = 2'd1;
  localparam [1:0] PH_BOT = 2'd2;
  localparam [1:0] PH_END = 2'd3;
  generate
    if (AXI_DATA_W < 64 || AXI_DATA_W > 1024 || (AXI_DATA_W & (AXI_DATA_W - 1)) != 0 ||
        SEQ_W < 4 || MAX_BURST_BEATS < 1 || MAX_BURST_BEATS > 256) begin : g_check_params
      $fatal(1, "nh_dma_walk: illegal parameters");
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Active descriptor
  // ---------------------------------------------------------------------------
  reg  [       3:0] state_reg;
  reg  [       3:0] state_next;
  reg               a_tokens_reg;
  reg               a_heads_reg;
  reg  [      15:0] pmask_reg;
  reg  [      15:0] pmask_next;
  reg  [       8:0] a_maxb_reg;
  wire [       8:0] h_maxb;
  reg  [    AW-1:0] a_mem_reg;
  reg  [ SBA_W-1:0] a_spad_reg;
  reg  [      15:0] a_rb_reg;
  reg  [      15:0] a_rows_reg;
  reg  [      15:0] a_planes_reg;
  reg  [      31:0] a_mrs_reg;
  reg  [      31:0] a_mps_reg;
  reg  [ SBA_W-1:0] a_srs_reg;
  reg  [ SBA_W-1:0] a_sps_reg;
  reg  [      15:0] a_pt_reg;
  reg  [      15:0] a_pb_reg;
  reg  [      15:0] a_pl_reg;
  reg  [      15:0] a_pr_reg;
  wire [      31:0] pl_32;
  wire [      31:0] rb_32;
  wire [ SBA_W-1:0] pl_s;
  wire [ SBA_W-1:0] rb_s;
  reg  [  FB_W-1:0] a_lr_reg;
  reg  [  FB_W-1:0] a_full_reg;

  // Burst length limit of the descriptor: MAX_LEN + 1 beats, capped by the
  // configuration's MAX_BURST_BEATS (one compare before the register).
  assign h_maxb = ({1'b0, h_maxlen} < CAP_BEATS) ? ({1'b0, h_maxlen} + 9'd1) : CAP_BEATS;

  assign pl_32 = {16'd0, a_pl_reg};
  assign rb_32 = {16'd0, a_rb_reg};
  assign pl_s  = pl_32[SBA_W-1:0];
  assign rb_s  = rb_32[SBA_W-1:0];

  // Keep-list header: poisoned, COUNT above ROWS (gather, scatter), or
  // nothing to move (no entry moved: COUNT 0 or a window past COUNT; no kept
  // plane below PLANES).
  wire [      15:0] plane_bits;
  wire              hdr_fail;
  wire              hdr_empty;
  wire              hdr_go;

  assign plane_bits = (a_planes_reg >= HDR_PLANES) ? 16'hFFFF :
      ((16'd1 << a_planes_reg[3:0]) - 16'd1);
  assign hdr_fail = kl_hdr_poison || (a_tokens_reg && (kl_hdr_count > a_rows_reg));
  assign hdr_empty = (a_tokens_reg && (kl_hdr_rows == 16'd0)) ||
      (a_heads_reg && ((kl_hdr_mask & plane_bits) == 16'd0));
  assign hdr_go = (state_reg == S_KLHDR) && kl_hdr_valid && !hdr_fail && !hdr_empty &&
      !abort_req && !stop_req;

  always @(posedge clk) begin
    if (start) begin
      a_tokens_reg <= h_tokens;
      a_heads_reg  <= h_heads;
    end
  end

  // With GATHER or SCATTER the rows of a plane are the moved list entries.
  always @(posedge clk) begin
    if (start) begin
      a_rows_reg <= h_rows;
    end else if (hdr_go && a_tokens_reg) begin
      a_rows_reg <= kl_hdr_rows;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      a_maxb_reg   <= h_maxb;
      a_mem_reg    <= h_mem;
      a_spad_reg   <= h_spad;
      a_rb_reg     <= h_rb;
      a_planes_reg <= h_planes;
      a_mrs_reg    <= h_mrs;
      a_mps_reg    <= h_mps;
      a_srs_reg    <= h_srs;
      a_sps_reg    <= h_sps;
      a_pt_reg     <= h_pt;
      a_pb_reg     <= h_pb;
      a_pl_reg     <= h_pl;
      a_pr_reg     <= h_pr;
    end
  end

  // Pad widths: left plus data (INIT0), full row (INIT1).
  always @(posedge clk) begin
    if (state_reg == S_INIT0) begin
      a_lr_reg <= {2'b00, a_pl_reg} + {2'b00, a_rb_reg};
    end
    if (state_reg == S_INIT1) begin
      a_full_reg <= a_lr_reg + {2'b00, a_pr_reg};
    end
  end

  // ---------------------------------------------------------------------------
  // Row walk: registers describe the next row to load and the plane after it
  // ---------------------------------------------------------------------------
  reg  [    AW-1:0] m_nx_reg;
  reg  [    AW-1:0] m_nx_next;
  reg  [    AW-1:0] mplane_nx_reg;
  reg  [    AW-1:0] mplane_nx_next;
  reg  [ SBA_W-1:0] s_nx_reg;
  reg  [ SBA_W-1:0] s_nx_next;
  reg  [ SBA_W-1:0] splane_nx_reg;
  reg  [ SBA_W-1:0] splane_nx_next;
  reg  [       1:0] ph_reg;
  reg  [       1:0] ph_next;
  reg  [      15:0] ph_left_reg;
  reg  [      15:0] ph_left_next;
  reg  [      15:0] planes_left_reg;
  reg  [      15:0] planes_left_next;
  reg  [ SBA_W-1:0] cur_sdat_reg;
  // Burst walk of the current data row
  reg  [PAGE_W-1:0] bw_page_reg;
  reg  [PAGE_W-1:0] bw_page_next;
  reg  [  PB_W-1:0] bw_beat_reg;
  reg  [  PB_W-1:0] bw_beat_next;
  reg  [ REM_W-1:0] bw_rem_reg;
  reg  [ REM_W-1:0] bw_rem_next;
  reg               bw_first_reg;
  reg               bw_first_next;
  reg  [ SBA_W-1:0] bw_sb_reg;
  reg  [ SBA_W-1:0] bw_sb_next;
  reg  [  BB_W-1:0] row_f_reg;
  reg  [  BB_W-1:0] row_f_next;
  reg  [  BB_W-1:0] row_e_reg;
  reg  [  BB_W-1:0] row_e_next;
  reg  [ SEQ_W-1:0] seq_reg;
  reg  [ SEQ_W-1:0] seq_next;

  wire              adv;
  wire              last_data_row;
  wire              last_dest_row;
  wire              ph_last;
  wire [  BB_W-1:0] nx_f;
  wire [  BB_W-1:0] nx_end;
  wire [ REM_W-1:0] nx_beats;
  wire              bst_room;
  wire              fill_room;
  wire              bst_load;
  wire              fill_load;
  wire [       8:0] maxb;
  wire [    PB_W:0] b4k;
  wire [       8:0] lim_a;
  wire [      15:0] b4k_16;
  wire [      15:0] maxb_16;
  wire [      15:0] lim_16;
  wire [      15:0] beat_16;
  wire [       8:0] rem_sat;
  wire              stop;
  wire [       8:0] len_beats;
  wire              row_last_burst;
  wire [      PB_W:0] beat_sum;
  wire [    AW-1:0] m_row;
  wire              row_state;
  wire              need_row;
  wire              row_bad;
  wire              plane_hold;
  wire              skip_bg;
  wire              adv_need;
  wire              hold;
  wire              adv_raw;
  wire              kl_fail;
  wire              pskip;

  assign ph_last       = (ph_left_reg == 16'd1);
  assign last_data_row = (ph_reg == PH_DATA) && ph_last;
  assign last_dest_row = ((ph_reg == PH_DATA) && ph_last && (a_pb_reg == 16'd0)) ||
      ((ph_reg == PH_BOT) && ph_last);

  // Keep lists. The next data row of a gather or scatter takes its memory
  // address from the row FIFO; a row that is not there yet holds the walk,
  // a failed one ends it before any burst of the row. With KL_HEADS the
  // plane after the current one must be a kept plane (or none) before the
  // walk crosses into it: skip_bg steps past masked planes one per cycle
  // while the current plane's rows are walked.
  assign row_state  = (state_reg == S_FIRST) || (state_reg == S_PADROW) ||
      (state_reg == S_LPAD) || (state_reg == S_BURST) || (state_reg == S_RPAD);
  assign need_row   = a_tokens_reg && (ph_reg == PH_DATA);
  assign row_bad    = need_row && kl_row_valid && (kl_row_derr || kl_row_poison);
  assign plane_hold = a_heads_reg && (planes_left_reg != 16'd1) && !pmask_reg[1] &&
      (last_data_row || last_dest_row);
  assign skip_bg    = a_heads_reg && row_state && (planes_left_reg != 16'd1) && !pmask_reg[1];
  assign adv_need   = (state_reg == S_FIRST) || (state_reg == S_PADROW) ||
      (state_reg == S_RPAD) || ((state_reg == S_BURST) && row_last_burst && (a_pr_reg == 16'd0));
  assign hold       = adv_need && ((need_row && !kl_row_valid) || plane_hold);
  assign m_row      = a_tokens_reg ? kl_row_addr : m_nx_reg;
  // A masked first plane is passed before the first row.
  assign pskip      = (state_reg == S_PSKIP) && !pmask_reg[0];

  // Geometry of the next data row: first byte offset, beats, last byte.
  assign nx_f     = m_row[BB_W-1:0];
  assign nx_end   = nx_f + a_rb_reg[BB_W-1:0] - 1'b1;
  assign nx_beats = ({{(REM_W - BB_W) {1'b0}}, nx_f} + {{(REM_W - 16) {1'b0}}, a_rb_reg} +
                     BB_LAST_R) >> BB_W;

  assign bst_room  = ~m_bst_valid | m_bst_ready;
  assign fill_room = ~m_fill_valid | m_fill_ready;
  assign stop      = stop_req | abort_req;

  // Burst length: the first of row end, the descriptor's limit and the 4 KiB
  // page.
  assign maxb           = a_maxb_reg;
  assign b4k            = PAGE_BEATS - {1'b0, bw_beat_reg};
  assign b4k_16         = {{(15 - PB_W) {1'b0}}, b4k};
  assign maxb_16        = {7'd0, maxb};
  assign lim_16         = (b4k_16 < maxb_16) ? b4k_16 : maxb_16;
  assign lim_a          = lim_16[8:0];
  assign rem_sat        = (bw_rem_reg > LEN_SAT_R) ? LEN_SAT : bw_rem_reg[8:0];
  assign row_last_burst = (rem_sat <= lim_a) && (bw_rem_reg <= LEN_SAT_R);
  assign len_beats      = row_last_burst ? rem_sat : lim_a;
  assign beat_16        = {{(16 - PB_W) {1'b0}}, bw_beat_reg} + {7'd0, len_beats};
  assign beat_sum       = beat_16[PB_W:0];

  assign bst_load  = (state_reg == S_BURST) && bst_room && !stop && !hold;
  assign fill_load = ((state_reg == S_PADROW) || (state_reg == S_LPAD) ||
                      (state_reg == S_RPAD)) && fill_room && !stop && !hold;

  // A row is loaded after the first setup, after a pad row, after the last
  // burst of a data row without right pad, and after a right pad.
  assign adv_raw = ((state_reg == S_FIRST) && !hold) ||
      (fill_load && ((state_reg == S_PADROW) || (state_reg == S_RPAD))) ||
      (bst_load && row_last_burst && (a_pr_reg == 16'd0));
  assign kl_fail = adv_raw && row_bad;
  assign adv = adv_raw && !row_bad;

  assign kl_row_pop    = adv && need_row;
  assign kl_err_valid  = kl_fail || ((state_reg == S_KLHDR) && kl_hdr_valid && hdr_fail && !stop);
  assign kl_err_poison = (state_reg == S_KLHDR) ? kl_hdr_poison : kl_row_poison;
  assign kl_err_seq    = seq_reg + {{(SEQ_W - 1) {1'b0}}, bst_load};

  always @* begin
    ph_next          = ph_reg;
    ph_left_next     = ph_left_reg;
    planes_left_next = planes_left_reg;
    if (state_reg == S_INIT0) begin
      ph_next          = (a_pt_reg != 16'd0) ? PH_TOP : PH_DATA;
      ph_left_next     = (a_pt_reg != 16'd0) ? a_pt_reg : a_rows_reg;
      planes_left_next = a_planes_reg;
    end else if (pskip) begin
      planes_left_next = planes_left_reg - 16'd1;
    end else if (adv && (ph_reg != PH_END)) begin
      if (!ph_last) begin
        ph_left_next = ph_left_reg - 16'd1;
      end else if (ph_reg == PH_TOP) begin
        ph_next      = PH_DATA;
        ph_left_next = a_rows_reg;
      end else if ((ph_reg == PH_DATA) && (a_pb_reg != 16'd0)) begin
        ph_next      = PH_BOT;
        ph_left_next = a_pb_reg;
      end else if (planes_left_reg == 16'd1) begin
        ph_next = PH_END;
      end else begin
        planes_left_next = planes_left_reg - 16'd1;
        ph_next          = (a_pt_reg != 16'd0) ? PH_TOP : PH_DATA;
        ph_left_next     = (a_pt_reg != 16'd0) ? a_pt_reg : a_rows_reg;
      end
    end
    // A masked next plane is passed while the current plane is walked; the
    // walk never crosses into the next plane in the same cycle (plane_hold).
    if (skip_bg) begin
      planes_left_next = planes_left_reg - 16'd1;
    end
  end

  // Memory-side walk: only data rows advance it.
  always @* begin
    m_nx_next      = m_nx_reg;
    mplane_nx_next = mplane_nx_reg;
    if (state_reg == S_INIT0) begin
      m_nx_next      = a_mem_reg;
      mplane_nx_next = a_mem_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
    end else if (pskip) begin
      m_nx_next      = mplane_nx_reg;
      mplane_nx_next = mplane_nx_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
    end else if (adv && (ph_reg == PH_DATA)) begin
      if (last_data_row) begin
        m_nx_next      = mplane_nx_reg;
        mplane_nx_next = mplane_nx_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
      end else begin
        m_nx_next = m_nx_reg + {{(AW - 32) {1'b0}}, a_mrs_reg};
      end
    end
    if (skip_bg) begin
      mplane_nx_next = mplane_nx_reg + {{(AW - 32) {1'b0}}, a_mps_reg};
    end
  end

  // Scratchpad-side walk over every destination row (data positions).
  always @* begin
    s_nx_next      = s_nx_reg;
    splane_nx_next = splane_nx_reg;
    if (state_reg == S_INIT0) begin
      s_nx_next = a_spad_reg + pl_s;
    end else if (state_reg == S_INIT1) begin
      splane_nx_next = s_nx_reg + a_sps_reg;
    end else if (pskip) begin
      s_nx_next      = splane_nx_reg;
      splane_nx_next = splane_nx_reg + a_sps_reg;
    end else if (adv && (ph_reg != PH_END)) begin
      if (last_dest_row) begin
        s_nx_next      = splane_nx_reg;
        splane_nx_next = splane_nx_reg + a_sps_reg;
      end else begin
        s_nx_next = s_nx_reg + a_srs_reg;
      end
    end
    if (skip_bg) begin
      splane_nx_next = splane_nx_reg + a_sps_reg;
    end
  end

  // Head mask of the planes from the current one on: bit 0 the current
  // plane, bit 1 the next candidate (all ones without KL_HEADS).
  always @* begin
    pmask_next = pmask_reg;
    if (start) begin
      pmask_next = 16'hFFFF;
    end else if (hdr_go) begin
      pmask_next = a_heads_reg ? kl_hdr_mask : 16'hFFFF;
    end else if (!a_heads_reg) begin
      pmask_next = 16'hFFFF;
    end else if (pskip) begin
      pmask_next = {1'b0, pmask_reg[15:1]};
    end else if (skip_bg) begin
      pmask_next = {1'b0, pmask_reg[15:2], pmask_reg[0]};
    end else if (adv && last_dest_row && (planes_left_reg != 16'd1)) begin
      pmask_next = {1'b0, pmask_reg[15:1]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pmask_reg <= 16'hFFFF;
    end else begin
      pmask_reg <= pmask_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ph_reg <= PH_END;
    end else begin
      ph_reg <= ph_next;
    end
  end

  always @(posedge clk) begin
    ph_left_reg     <= ph_left_next;
    planes_left_reg <= planes_left_next;
    m_nx_reg        <= m_nx_next;
    mplane_nx_reg   <= mplane_nx_next;
    s_nx_reg        <= s_nx_next;
    splane_nx_reg   <= splane_nx_next;
    if (adv) begin
      cur_sdat_reg <= s_nx_reg;
    end
  end

  // Burst walk within a data row.
  always @* begin
    bw_page_next  = bw_page_reg;
    bw_beat_next  = bw_beat_reg;
    bw_rem_next   = bw_rem_reg;
    bw_first_next = bw_first_reg;
    bw_sb_next    = bw_sb_reg;
    row_f_next    = row_f_reg;
    row_e_next    = row_e_reg;
    if (adv && (ph_reg == PH_DATA)) begin
      bw_page_next  = m_row[AW-1:PAGE_LSB];
      bw_beat_next  = m_row[PAGE_LSB-1:BB_W];
      bw_rem_next   = nx_beats;
      bw_first_next = 1'b1;
      bw_sb_next    = s_nx_reg - {{(SBA_W - BB_W) {1'b0}}, nx_f};
      row_f_next    = nx_f;
      row_e_next    = nx_end;
    end else if (bst_load) begin
      bw_beat_next  = beat_sum[PB_W-1:0];
      bw_page_next  = bw_page_reg + {{(PAGE_W - 1) {1'b0}}, beat_sum[PB_W]};
      bw_rem_next   = bw_rem_reg - {{(REM_W - 9) {1'b0}}, len_beats};
      bw_first_next = 1'b0;
      bw_sb_next    = bw_sb_reg + ({{(SBA_W - 9) {1'b0}}, len_beats} << BB_W);
    end
  end

  always @(posedge clk) begin
    bw_page_reg  <= bw_page_next;
    bw_beat_reg  <= bw_beat_next;
    bw_rem_reg   <= bw_rem_next;
    bw_first_reg <= bw_first_next;
    bw_sb_reg    <= bw_sb_next;
    row_f_reg    <= row_f_next;
    row_e_reg    <= row_e_next;
  end

  always @* begin
    seq_next = seq_reg;
    if (start) begin
      seq_next = {SEQ_W{1'b0}};
    end else if (bst_load) begin
      seq_next = seq_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      seq_reg <= {SEQ_W{1'b0}};
    end else begin
      seq_reg <= seq_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Burst and fill output registers
  // ---------------------------------------------------------------------------
  reg               bst_valid_reg;
  reg               bst_valid_next;
  reg  [    AW-1:0] bst_addr_reg;
  reg  [       7:0] bst_len_reg;
  reg  [  BB_W-1:0] bst_first_reg;
  reg  [  BB_W-1:0] bst_last_reg;
  reg  [ SBA_W-1:0] bst_sbase_reg;
  reg  [ SEQ_W-1:0] bst_seq_reg;
  reg               fill_valid_reg;
  reg               fill_valid_next;
  reg  [ SBA_W-1:0] fill_addr_reg;
  reg  [ SBA_W-1:0] fill_addr_next;
  reg  [  FB_W-1:0] fill_bytes_reg;
  reg  [  FB_W-1:0] fill_bytes_next;

  always @* begin
    bst_valid_next = bst_valid_reg;
    if (abort_req) begin
      bst_valid_next = 1'b0;
    end else if (bst_load) begin
      bst_valid_next = 1'b1;
    end else if (m_bst_ready) begin
      bst_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      bst_valid_reg <= 1'b0;
    end else begin
      bst_valid_reg <= bst_valid_next;
    end
  end

  always @(posedge clk) begin
    if (bst_load) begin
      bst_addr_reg  <= {bw_page_reg, bw_beat_reg, {BB_W{1'b0}}};
      bst_len_reg   <= len_beats[7:0] - 8'd1;
      bst_first_reg <= bw_first_reg ? row_f_reg : {BB_W{1'b0}};
      bst_last_reg  <= row_last_burst ? row_e_reg : BB_LAST;
      bst_sbase_reg <= bw_sb_reg;
      bst_seq_reg   <= seq_reg;
    end
  end

  always @* begin
    fill_addr_next  = cur_sdat_reg - pl_s;
    fill_bytes_next = a_full_reg;
    if (state_reg == S_LPAD) begin
      fill_bytes_next = {2'b00, a_pl_reg};
    end else if (state_reg == S_RPAD) begin
      fill_addr_next  = cur_sdat_reg + rb_s;
      fill_bytes_next = {2'b00, a_pr_reg};
    end
  end

  always @* begin
    fill_valid_next = fill_valid_reg;
    if (abort_req) begin
      fill_valid_next = 1'b0;
    end else if (fill_load) begin
      fill_valid_next = 1'b1;
    end else if (m_fill_ready) begin
      fill_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= fill_valid_next;
    end
  end

  always @(posedge clk) begin
    if (fill_load) begin
      fill_addr_reg  <= fill_addr_next;
      fill_bytes_reg <= fill_bytes_next;
    end
  end

  assign m_bst_valid  = bst_valid_reg;
  assign m_bst_addr   = bst_addr_reg;
  assign m_bst_len    = bst_len_reg;
  assign m_bst_first  = bst_first_reg;
  assign m_bst_last   = bst_last_reg;
  assign m_bst_sbase  = bst_sbase_reg;
  assign m_bst_seq    = bst_seq_reg;
  assign m_fill_valid = fill_valid_reg;
  assign m_fill_addr  = fill_addr_reg;
  assign m_fill_bytes = fill_bytes_reg;


  // ---------------------------------------------------------------------------
  // Walk state machine
  // ---------------------------------------------------------------------------
  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start) begin
          state_next = h_klhdr ? S_KLHDR : S_INIT0;
        end
      end
      // The slot header decides: a failure or nothing to move ends the walk.
      S_KLHDR: begin
        if (stop) begin
          state_next = S_IDLE;
        end else if (kl_hdr_valid) begin
          state_next = hdr_go ? S_INIT0 : S_IDLE;
        end
      end
      S_INIT0: state_next = S_INIT1;
      S_INIT1: state_next = (a_heads_reg && !pmask_reg[0]) ? S_PSKIP : S_FIRST;
      S_PSKIP: begin
        if (stop) begin
          state_next = S_IDLE;
        end else if (pmask_reg[0]) begin
          state_next = S_FIRST;
        end
      end
      default: begin
        if (stop || kl_fail) begin
          state_next = S_IDLE;
        end else if (adv) begin
          case (ph_reg)
            PH_TOP, PH_BOT: state_next = S_PADROW;
            PH_DATA: state_next = (a_pl_reg != 16'd0) ? S_LPAD : S_BURST;
            default: state_next = S_IDLE;
          endcase
        end else if (fill_load && (state_reg == S_LPAD)) begin
          state_next = S_BURST;
        end else if (bst_load && row_last_burst) begin
          state_next = S_RPAD;
        end
      end
    endcase
    if (abort_req) begin
      state_next = S_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  assign busy = (state_reg != S_IDLE);

  // Bits above the scratchpad byte address width and above the largest
  // burst are not needed.
  wire unused_ext;
  assign unused_ext = ^{pl_32[31:SBA_W], rb_32[31:SBA_W], lim_16[15:9], beat_16[15:PB_W+1]};
endmodule
