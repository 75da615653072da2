// nh_vec_src: operand reader of the VEC stream engine (one operand tensor).
// Function: walks ROWS rows of NWR scratchpad words each (row r starts at
// word BASE + r*STRIDE, modulo the scratchpad), each row REP + 1 times in a
// row (passes 2 and 3 of SOFTMAX and LAYERNORM), through the L VEC lanes:
// lane j reads words j, j + L, j + 2L, ... of every row with its own row and
// word counters, so a lane held by a bank conflict does not stop the others.
// Each lane's responses go into a DEPTH-entry FIFO; a lane takes a read only
// while its reads taken and not yet popped are fewer than DEPTH, so a
// response, which cannot be held back, always finds space. The beat walk
// pops, per row, beats of L words (lane j word j of the beat; the row's last
// beat has only the lanes with a word) into the output register. A poisoned
// word ends the walk: its beat is presented with out_poison and out_last,
// nothing after it, and no read is taken after it (the lanes may have read
// up to DEPTH words ahead; that data is dropped).
// Handshakes: start is taken only when idle; srd_valid/srd_take/srd_grant per
// lane as the parameter reads of the store; out_valid/out_ready (one beat per
// cycle). Latency: the first reads are offered in the start cycle; response
// to out_valid one cycle (a response passes an empty FIFO).
// Abort: the walk, the FIFOs and the output register clear in the first
// cycle; the tag delay lines are not cleared, so idle waits for them.
`include "nh_defs.vh"

module nh_vec_src #(
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Response FIFO entries per lane (covers the read latency at full rate)
    parameter integer DEPTH        = 8,
    // 1: row groups (st_seg, st_grp, st_gstride) are built; 0: not built,
    // those inputs are ignored and every walk is row by row
    parameter integer GROUPS       = 1,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer L            = VEC_SP_LANES
) (
    input wire clk,
    input wire rst,
    // Abort (engine issue port)
    input wire abort_req,
    // Walk start: word address of row 0, row stride in words, rows, words
    // per row (1 .. 2^17 - 1: a row of per-column records is 2 COLS words)
    input wire start,
    input wire [WADDR_W-1:0] st_word,
    input wire [WADDR_W-1:0] st_stride,
    input wire [15:0] st_rows,
    input wire [16:0] st_nwr,
    // Reads of each row minus one (0: once; 1: passes 2 and 3 of a row operation)
    input wire [1:0] st_rep,
    // Row groups (a transposed store of whole words; 0: off): segment words
    // (a multiple of L dividing NWR), rows per group, the group stride
    // (rows per group times the row stride)
    input wire [16:0] st_seg,
    input wire [3:0] st_grp,
    input wire [WADDR_W-1:0] st_gstride,
    // No walk, no taken read, no read in flight
    output wire idle,
    // Read requests into the store's request registers, per lane
    output wire [L-1:0] srd_valid,
    output wire [L*WADDR_W-1:0] srd_addr,
    input wire [L-1:0] srd_take,
    input wire [L-1:0] srd_grant,
    // Scratchpad VEC client responses
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [L-1:0] vec_rsp_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // A response to this reader is due in this cycle, per lane
    output wire [L-1:0] rsp_due,
    // Beat output: data, lanes holding a word, row end, last beat, poison and
    // the word address of the beat's lowest poisoned lane
    output reg out_valid,
    input wire out_ready,
    output reg [L*`NH_SPAD_WORD_W-1:0] out_data,
    output reg [L-1:0] out_lanes,
    output reg out_row_end,
    output reg out_last,
    output reg out_poison,
    output reg [WADDR_W-1:0] out_pois_word
);

  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer DL = `NH_SPAD_RD_LAT;
  // Word index within a row, one bit above the 17-bit count so that index
  // plus L never wraps
  localparam integer WIX_W = 18;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  // FIFO entry: poison flag and data. The word address of a lane's first
  // poisoned response is held beside the FIFO (the walk ends at the beat
  // that holds it, so no later poisoned entry of the lane is ever reported).
  localparam integer ENT_W = 1 + WORD_W;
  localparam integer PTR_LAST_I = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_I[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  localparam [WIX_W-1:0] L_WIX = L[WIX_W-1:0];
  localparam [WADDR_W-1:0] L_ADDR = L[WADDR_W-1:0];
  localparam [15:0] ROW_ONE = 16'd1;

  generate
    if (L < 1 || DEPTH < DL + 2 || (GROUPS != 0 && GROUPS != 1) || WADDR_W != $clog2(
            SPAD_KB * 128
        ) || WADDR_W > WIX_W || L != VEC_SP_LANES) begin : g_param_check
      $fatal(1, "nh_vec_src: illegal VEC_SP_LANES, DEPTH or WADDR_W");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Walk state shared by the lanes (fixed for the command)
  // -------------------------------------------------------------------------
  reg act_reg;
  reg act_next;
  reg [WADDR_W-1:0] stride_reg;
  reg [15:0] rows_reg;
  reg [WIX_W-1:0] nwr_reg;
  reg [1:0] rep_reg;
  reg [WIX_W-1:0] seg_reg;
  reg [3:0] grp_reg;
  reg [WADDR_W-1:0] gstride_reg;
  wire go = start && idle && !abort_req;
  wire pop;
  wire pop_end;
  // Walk fields in effect: the start's in the start cycle (the first reads
  // are offered in it), the held ones after it
  wire [15:0] rows_c = go ? st_rows : rows_reg;
  wire [WIX_W-1:0] nwr_c = go ? {1'b0, st_nwr} : nwr_reg;
  wire [1:0] rep_c = go ? st_rep : rep_reg;
  wire [WADDR_W-1:0] stride_c = go ? st_stride : stride_reg;
  wire [WIX_W-1:0] seg_c = go ? {1'b0, st_seg} : seg_reg;
  wire [3:0] grp_c = go ? st_grp : grp_reg;
  wire [WADDR_W-1:0] gstride_c = go ? st_gstride : gstride_reg;
  // Row-group walk: the rows of a group of GRP rows read one segment of
  // SEG words each, then the next segment; then the next group
  wire gmode_c = (GROUPS != 0) && (seg_c != {WIX_W{1'b0}});

  always @* begin
    act_next = act_reg;
    if (go) begin
      act_next = 1'b1;
    end else if (pop && pop_end) begin
      act_next = 1'b0;
    end
    if (abort_req) begin
      act_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      act_reg <= 1'b0;
    end else begin
      act_reg <= act_next;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      stride_reg <= st_stride;
      rows_reg <= st_rows;
      nwr_reg <= {1'b0, st_nwr};
      rep_reg <= st_rep;
      seg_reg <= {1'b0, st_seg};
      grp_reg <= st_grp;
      gstride_reg <= st_gstride;
    end
  end

  // -------------------------------------------------------------------------
  // Beat walk (consumer side): row and first word index of the next beat
  // -------------------------------------------------------------------------
  reg [15:0] crow_reg;
  reg [WIX_W-1:0] cbeat_reg;
  reg [1:0] crep_reg;
  reg [WIX_W-1:0] csidx_reg;
  reg [3:0] cgrow_reg;
  reg [15:0] cg0_reg;
  wire gmode = (GROUPS != 0) && (seg_reg != {WIX_W{1'b0}});
  wire [WIX_W-1:0] cbeat_end = cbeat_reg + L_WIX;
  // Row groups: a segment ends the unpacker's row; the group's last row,
  // the row's last segment
  wire cseg_end = cbeat_end >= csidx_reg + seg_reg;
  wire crow_last = crow_reg == rows_reg - ROW_ONE;
  wire cgrp_last = (cgrow_reg == grp_reg - 4'd1) || crow_last;
  wire cblk_last = csidx_reg + seg_reg >= nwr_reg;
  wire crow_end = gmode ? cseg_end : (cbeat_end >= nwr_reg);
  // The row steps after its last repetition.
  wire crep_last = crep_reg == rep_reg;
  wire clast = gmode ? (cseg_end && cblk_last && crow_last) :
      (crow_end && crep_last && crow_last);

  wire [L-1:0] lane_in_beat;
  wire [L-1:0] fifo_has;
  wire [L-1:0] ent_pois;
  wire [L*WADDR_W-1:0] ent_word;
  wire [L*WORD_W-1:0] ent_data;
  wire beat_ready = &(fifo_has | ~lane_in_beat);
  wire out_free = !out_valid || out_ready;
  assign pop = act_reg && beat_ready && out_free && !abort_req;
  wire beat_pois = |(ent_pois & lane_in_beat);
  assign pop_end = clast || beat_pois;

  always @(posedge clk) begin
    if (rst || go) begin
      crow_reg <= 16'd0;
      cbeat_reg <= {WIX_W{1'b0}};
      crep_reg <= 2'd0;
      csidx_reg <= {WIX_W{1'b0}};
      cgrow_reg <= 4'd0;
      cg0_reg <= 16'd0;
    end else if (pop && gmode) begin
      if (!cseg_end) begin
        cbeat_reg <= cbeat_end;
      end else if (!cgrp_last) begin
        crow_reg <= crow_reg + ROW_ONE;
        cgrow_reg <= cgrow_reg + 4'd1;
        cbeat_reg <= csidx_reg;
      end else if (!cblk_last) begin
        crow_reg <= cg0_reg;
        cgrow_reg <= 4'd0;
        csidx_reg <= csidx_reg + seg_reg;
        cbeat_reg <= csidx_reg + seg_reg;
      end else begin
        crow_reg <= crow_reg + ROW_ONE;
        cg0_reg <= crow_reg + ROW_ONE;
        cgrow_reg <= 4'd0;
        csidx_reg <= {WIX_W{1'b0}};
        cbeat_reg <= {WIX_W{1'b0}};
      end
    end else if (pop) begin
      crow_reg <= (crow_end && crep_last) ? crow_reg + ROW_ONE : crow_reg;
      cbeat_reg <= crow_end ? {WIX_W{1'b0}} : cbeat_end;
      if (crow_end) begin
        crep_reg <= crep_last ? 2'd0 : crep_reg + 2'd1;
      end
    end
  end

  // Lowest poisoned lane of the beat
  reg [WADDR_W-1:0] pois_word;
  integer pj;

  always @* begin
    pois_word = {WADDR_W{1'b0}};
    for (pj = L - 1; pj >= 0; pj = pj - 1) begin
      if (ent_pois[pj] && lane_in_beat[pj]) begin
        pois_word = ent_word[pj*WADDR_W+:WADDR_W];
      end
    end
  end

  // Output register
  always @(posedge clk) begin
    if (rst || abort_req) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      out_data <= ent_data;
      out_lanes <= lane_in_beat;
      out_row_end <= crow_end;
      out_last <= pop_end;
      out_poison <= beat_pois;
      out_pois_word <= pois_word;
    end
  end

  // -------------------------------------------------------------------------
  // Lanes: request walk, taken read, tag delay line, response FIFO
  // -------------------------------------------------------------------------
  wire [L-1:0] lane_infl;
  wire [L-1:0] lane_dl_busy;
  // Per lane, for the checker: response due, FIFO push, FIFO entries and
  // reads taken and not yet popped (read only by the bound checker)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [L-1:0] lane_due;
  wire [L-1:0] lane_push;
  wire [L*CNT_W-1:0] lane_fcnt;
  wire [L*CNT_W-1:0] lane_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_lane
      localparam [WIX_W-1:0] J_WIX = j;
      localparam [WADDR_W-1:0] J_ADDR = j;
      reg [15:0] row_reg;
      reg [1:0] lrep_reg;
      reg [WIX_W-1:0] widx_reg;
      reg [WADDR_W-1:0] rbase_reg;
      reg [WADDR_W-1:0] addr_reg;
      // Row groups: segment start, row in the group, group's first row and
      // base address
      reg [WIX_W-1:0] sidx_reg;
      reg [3:0] grow_reg;
      reg [15:0] g0_reg;
      reg [WADDR_W-1:0] gbase_reg;
      reg [CNT_W-1:0] cnt_reg;
      reg [CNT_W-1:0] cnt_next;
      // Taken read in flight and the tag delay line (tag: the word address)
      wire infl;
      wire due;
      wire [WADDR_W-1:0] due_word;
      wire dl_busy;
      reg [ENT_W-1:0] mem_reg[0:DEPTH-1];
      // Word address of the lane's first poisoned response of the walk
      reg fpw_seen_reg;
      reg [WADDR_W-1:0] fpw_reg;
      reg [PTR_W-1:0] wp_reg;
      reg [PTR_W-1:0] rp_reg;
      reg [CNT_W-1:0] fcnt_reg;
      reg [CNT_W-1:0] fcnt_next;
      // Request walk in effect (the start values in the start cycle)
      wire [15:0] row_c = go ? 16'd0 : row_reg;
      wire [1:0] lrep_c = go ? 2'd0 : lrep_reg;
      wire [WIX_W-1:0] widx_c = go ? J_WIX : widx_reg;
      wire [WADDR_W-1:0] rbase_c = go ? st_word : rbase_reg;
      wire [WADDR_W-1:0] addr_c = go ? st_word + J_ADDR : addr_reg;
      wire [CNT_W-1:0] cnt_c = go ? {CNT_W{1'b0}} : cnt_reg;
      wire [WIX_W-1:0] sidx_c = go ? {WIX_W{1'b0}} : sidx_reg;
      wire [3:0] grow_c = go ? 4'd0 : grow_reg;
      wire [15:0] g0_c = go ? 16'd0 : g0_reg;
      wire [WADDR_W-1:0] gbase_c = go ? st_word : gbase_reg;
      wire [WIX_W-1:0] widx_step = widx_c + L_WIX;
      wire end_row = widx_step >= nwr_c;
      // Row groups: end of the lane's words of the segment, the group's
      // last row, the row's last segment
      wire seg_end = widx_step >= sidx_c + seg_c;
      wire grp_last = (grow_c == grp_c - 4'd1) || (row_c == rows_c - ROW_ONE);
      wire blk_last = sidx_c + seg_c >= nwr_c;
      wire [WIX_W-1:0] sidx_nx = sidx_c + seg_c;
      // The row base steps after the row's last repetition.
      wire lrep_last = lrep_c == rep_c;
      wire step_row = end_row && lrep_last;
      // The lane has words only when the row is longer than its index.
      wire lane_done = (row_c == rows_c) || (J_WIX >= nwr_c);
      wire push = due && act_reg && !abort_req;
      wire lpop = pop && lane_in_beat[j];
      wire fifo_empty = fcnt_reg == {CNT_W{1'b0}};
      // A response that finds the FIFO empty is popped in its own cycle
      // (it is written and read at the same pointer, which both step).
      wire [ENT_W-1:0] ent = fifo_empty ? {vec_rsp_poison[j], vec_rsp_rdata[j*WORD_W+:WORD_W]} :
          mem_reg[rp_reg];

      assign srd_valid[j] = (act_reg || go) && !lane_done && (cnt_c != CNT_FULL);
      assign srd_addr[j*WADDR_W+:WADDR_W] = addr_c;
      assign lane_in_beat[j] = (cbeat_reg + J_WIX) < nwr_reg;
      assign fifo_has[j] = !fifo_empty || push;
      assign ent_pois[j] = ent[ENT_W-1];
      // A poisoned head entry is the lane's first poisoned response: from the
      // register, or from the response itself when it passes an empty FIFO.
      assign ent_word[j*WADDR_W+:WADDR_W] = fifo_empty ? due_word : fpw_reg;
      assign ent_data[j*WORD_W+:WORD_W] = ent[WORD_W-1:0];
      assign lane_infl[j] = infl;
      assign lane_due[j] = due;
      assign lane_push[j] = push;
      assign lane_fcnt[j*CNT_W+:CNT_W] = fcnt_reg;
      assign lane_cnt[j*CNT_W+:CNT_W] = cnt_reg;
      assign lane_dl_busy[j] = dl_busy;

      // Row, word index and address walk, one step per taken read (a read
      // taken in the start cycle steps from the start values).
      always @(posedge clk) begin
        if (rst) begin
          row_reg <= 16'd0;
          lrep_reg <= 2'd0;
          widx_reg <= {WIX_W{1'b0}};
          sidx_reg <= {WIX_W{1'b0}};
          grow_reg <= 4'd0;
          g0_reg <= 16'd0;
        end else if (srd_take[j] && gmode_c) begin
          // A read taken in the start cycle steps from the start values.
          lrep_reg <= 2'd0;
          row_reg <= row_c;
          grow_reg <= grow_c;
          g0_reg <= g0_c;
          sidx_reg <= sidx_c;
          if (!seg_end) begin
            widx_reg <= widx_step;
          end else if (!grp_last) begin
            row_reg <= row_c + ROW_ONE;
            grow_reg <= grow_c + 4'd1;
            widx_reg <= sidx_c + J_WIX;
          end else if (!blk_last) begin
            row_reg <= g0_c;
            grow_reg <= 4'd0;
            sidx_reg <= sidx_nx;
            widx_reg <= sidx_nx + J_WIX;
          end else begin
            row_reg <= row_c + ROW_ONE;
            g0_reg <= row_c + ROW_ONE;
            grow_reg <= 4'd0;
            sidx_reg <= {WIX_W{1'b0}};
            widx_reg <= J_WIX;
          end
        end else if (srd_take[j]) begin
          row_reg <= step_row ? row_c + ROW_ONE : row_c;
          widx_reg <= end_row ? J_WIX : widx_step;
          if (end_row) begin
            lrep_reg <= lrep_last ? 2'd0 : lrep_c + 2'd1;
          end else begin
            lrep_reg <= lrep_c;
          end
        end else if (go) begin
          row_reg <= 16'd0;
          lrep_reg <= 2'd0;
          widx_reg <= J_WIX;
          sidx_reg <= {WIX_W{1'b0}};
          grow_reg <= 4'd0;
          g0_reg <= 16'd0;
        end
      end

      always @(posedge clk) begin
        if (srd_take[j] && gmode_c) begin
          rbase_reg <= rbase_c;
          gbase_reg <= gbase_c;
          if (!seg_end) begin
            addr_reg <= addr_c + L_ADDR;
          end else if (!grp_last) begin
            rbase_reg <= rbase_c + stride_c;
            addr_reg <= rbase_c + stride_c + sidx_c[WADDR_W-1:0] + J_ADDR;
          end else if (!blk_last) begin
            rbase_reg <= gbase_c;
            addr_reg <= gbase_c + sidx_nx[WADDR_W-1:0] + J_ADDR;
          end else begin
            rbase_reg <= gbase_c + gstride_c;
            gbase_reg <= gbase_c + gstride_c;
            addr_reg <= gbase_c + gstride_c + J_ADDR;
          end
        end else if (srd_take[j]) begin
          rbase_reg <= step_row ? rbase_c + stride_c : rbase_c;
          if (step_row) begin
            addr_reg <= rbase_c + stride_c + J_ADDR;
          end else if (end_row) begin
            addr_reg <= rbase_c + J_ADDR;
          end else begin
            addr_reg <= addr_c + L_ADDR;
          end
        end else if (go) begin
          rbase_reg <= st_word;
          gbase_reg <= st_word;
          addr_reg <= st_word + J_ADDR;
        end
      end

      // Reads taken and not yet popped: the FIFO space they reserve (no pop
      // in the start cycle: the walk is not active yet).
      always @* begin
        cnt_next = cnt_c;
        if (srd_take[j] && !lpop) begin
          cnt_next = cnt_c + CNT_ONE;
        end else if (lpop && !srd_take[j]) begin
          cnt_next = cnt_c - CNT_ONE;
        end
        if (abort_req || (pop && pop_end)) begin
          cnt_next = {CNT_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          cnt_reg <= {CNT_W{1'b0}};
        end else begin
          cnt_reg <= cnt_next;
        end
      end

      // A taken read waits in the store's request register until granted;
      // its word address is then due with the response. The delay line is not
      // cleared by abort: it tracks reads still in flight, which idle waits for.
      nh_rd_tag_dl #(
          .TAG_W(WADDR_W),
          .DL   (DL)
      ) u_tag_dl (
          .clk      (clk),
          .rst      (rst),
          .abort_req(abort_req),
          .take     (srd_take[j]),
          .take_tag (addr_c),
          .grant    (srd_grant[j]),
          .infl     (infl),
          .due      (due),
          .due_tag  (due_word),
          .busy     (dl_busy)
      );

      // Response FIFO: cleared by a start, the end of the walk and abort.
      always @* begin
        fcnt_next = fcnt_reg;
        if (push && !lpop) begin
          fcnt_next = fcnt_reg + CNT_ONE;
        end else if (lpop && !push) begin
          fcnt_next = fcnt_reg - CNT_ONE;
        end
        if (abort_req || go || (pop && pop_end)) begin
          fcnt_next = {CNT_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          fcnt_reg <= {CNT_W{1'b0}};
          wp_reg <= {PTR_W{1'b0}};
          rp_reg <= {PTR_W{1'b0}};
        end else begin
          fcnt_reg <= fcnt_next;
          if (abort_req || go || (pop && pop_end)) begin
            wp_reg <= {PTR_W{1'b0}};
            rp_reg <= {PTR_W{1'b0}};
          end else begin
            if (push) begin
              wp_reg <= (wp_reg == PTR_LAST) ? {PTR_W{1'b0}} : wp_reg + PTR_ONE;
            end
            if (lpop) begin
              rp_reg <= (rp_reg == PTR_LAST) ? {PTR_W{1'b0}} : rp_reg + PTR_ONE;
            end
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          mem_reg[wp_reg] <= {vec_rsp_poison[j], vec_rsp_rdata[j*WORD_W+:WORD_W]};
        end
      end

      always @(posedge clk) begin
        if (rst || abort_req || go) begin
          fpw_seen_reg <= 1'b0;
        end else if (push && vec_rsp_poison[j]) begin
          fpw_seen_reg <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (push && vec_rsp_poison[j] && !fpw_seen_reg) begin
          fpw_reg <= due_word;
        end
      end
    end
  endgenerate

  assign rsp_due = lane_due;
  assign idle = !act_reg && !(|lane_infl) && !(|lane_dl_busy);

endmodule
