// nh_vec_att_scl: row scalars of the attention VEC operations.
// Function: owns the function evaluation unit's row path for the engine.
// ATT_P1: each chunk record (row, m, m') of nh_vec_att_lane gets its
// rescale argument tm = fl(fl(m + (-m')) * LOG2E), then exp(tm) from the row
// path; records, rescale factors and chunk sums cs are joined in chunk order
// (a row's first chunk with the owner's stored l or +0) into the queue of one
// of three update chains, rows taking the chains in turn. A chain runs l =
// fl(fl(l * rescale) + cs) for its chunks in order, one in flight, the next
// starting as the previous result leaves the adder (forwarded); where
// fl(l * 1.0) = l the multiply is skipped. A chunk whose m' is -inf leaves m
// and l as they were. Adds and multiplies run on nh_vec_rowp's adder and
// multiplier (x_*), one entering each per cycle. After a row's last chunk
// its state (m, l) is given out. ATT_P2, ATT_IMP: the owner's recip requests
// pass to the row path, their results come back in order on rs_*.
// Handshakes: rec_* and cs_* pushes have no ready (the owner admits at most
// CAP chunks from admission to the join); ext_valid/ext_ready; the row
// request is held in a register until the row path accepts it.
// Latency: tm 7 cycles after its record; an update 7 cycles (4 without the
// multiply); a row request 12 or more. Abort: FIFOs, chains and the update
// clear; row results still due are dropped (counted), busy high for them.
`include "nh_defs.vh"

module nh_vec_att_scl #(
    parameter integer RW  = 5,
    parameter integer CAP = 8
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire k_p1,
    // Chunk records and sums of nh_vec_att_lane
    input wire rec_valid,
    input wire [RW-1:0] rec_row,
    input wire rec_cfirst,
    input wire rec_clast,
    input wire [31:0] rec_m,
    input wire [31:0] rec_mp,
    input wire cs_valid,
    input wire [31:0] cs_value,
    // l of a row's first chunk, asked for the row of the next update
    output wire [RW-1:0] lq_row,
    input wire [31:0] lq_l,
    // Row state after its last chunk; one pulse per chunk done
    output reg st_valid,
    output reg [RW-1:0] st_row,
    output reg [31:0] st_m,
    output reg [31:0] st_l,
    output reg chunk_done,
    // Owner's row requests (ATT_P2, ATT_IMP) and their results in order
    input wire ext_valid,
    output wire ext_ready,
    input wire [`NH_FNU_FN_W-1:0] ext_fn,
    input wire [31:0] ext_x,
    output wire rs_valid,
    output wire [31:0] rs_y,
    // Function evaluation unit's row path
    output reg row_valid,
    input wire row_ready,
    output reg [`NH_FNU_FN_W-1:0] row_fn,
    output reg [31:0] row_x,
    input wire row_out_valid,
    input wire [31:0] row_out_y,
    // Work in flight or row results still due
    output wire busy,
    // nh_vec_rowp's multiplier and adder: register enables, first operands,
    // results
    output wire [2:0] xm_en,
    output wire [31:0] xm_a,
    output wire [31:0] xm_b,
    output wire [3:0] xa_en,
    output wire [31:0] xa_a,
    output wire [31:0] xa_b,
    input wire [31:0] x_p,
    input wire [31:0] x_s
);

  // Record (row, first and last chunk, m, m'); after dm the record waiting
  // for its join (row, first and last chunk, m' not -inf, the final m);
  // a joined chunk adds its rescale factor, sum and starting l
  localparam integer RECW = RW + 2 + 64;
  localparam integer QW = RW + 2 + 1 + 32;
  localparam integer JW = QW + 2 + 96;
  // Records wait in u_r only while dm finds the adder taken by an update's
  // add (at most three cycles in seven): eight entries never fill (asserted)
  localparam integer RDEPTH = 8;
  // Update chains, each with a queue of JDEPTH joined chunks
  localparam integer NCH = 3;
  localparam integer CH_W = 2;
  localparam integer CH_LAST_I = NCH - 1;
  localparam [CH_W-1:0] CH_LAST = CH_LAST_I[CH_W-1:0];
  localparam [CH_W-1:0] CH_ONE = 1;
  localparam [NCH-1:0] CH1 = 1;
  localparam integer JDEPTH = 4;
  localparam integer JC_W = $clog2(JDEPTH + 1);
  localparam integer CNT_W = $clog2(CAP + 2) + 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_LOG2E = 32'h3FB8_AA3B;
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] FP_QNAN = 32'h7FC0_0000;
  localparam [31:0] SIGN = 32'h8000_0000;

  generate
    if (RW < 1 || CAP < 2 || NCH < 2 || (1 << CH_W) < NCH) begin : g_param_check
      $fatal(1, "nh_vec_att_scl: RW, CAP or the chains out of range");
    end
  endgenerate

  // fl(l * 1.0) is l under the lane's conventions unless l is a subnormal
  // (taken as zero) or a NaN other than the canonical one
  function automatic l_keeps;
    input [31:0] l;
    begin
      if (l[30:23] == 8'd0) begin
        l_keeps = l[22:0] == 23'd0;
      end else if (l[30:23] == 8'hFF) begin
        l_keeps = (l[22:0] == 23'd0) || (l == FP_QNAN);
      end else begin
        l_keeps = 1'b1;
      end
    end
  endfunction

  // -------------------------------------------------------------------------
  // FIFOs: records waiting for their rescale argument (r), waiting for the
  // join (q), rescale arguments waiting for their request (t), rescale
  // factors (e), chunk sums (c)
  // -------------------------------------------------------------------------
  wire fifo_clr = rst || abort_req;
  wire r_valid;
  wire r_ready;
  wire [RECW-1:0] r_data;
  wire q_in_ready;
  wire q_valid;
  wire [QW-1:0] q_data;
  wire e_valid;
  wire [31:0] e_data;
  wire c_valid;
  wire [31:0] c_data;
  wire jn_pop;
  wire row_acc = row_valid && row_ready;
  // Count outputs of the FIFOs are not used: the owner's credit bounds them
  // (push_lost, for the checker, says that one refused a push)
  /* verilator lint_off UNUSEDSIGNAL */
  wire r_s_ready;
  wire e_s_ready;
  wire c_s_ready;
  wire [$clog2(RDEPTH+1)-1:0] r_cnt;
  wire [$clog2(CAP+1)-1:0] q_cnt;
  wire [$clog2(CAP+1)-1:0] e_cnt;
  wire [$clog2(CAP+1)-1:0] c_cnt;
  wire push_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
      .W    (RECW),
      .DEPTH(RDEPTH)
  ) u_r (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(rec_valid),
      .s_ready(r_s_ready),
      .s_data ({rec_row, rec_cfirst, rec_clast, rec_m, rec_mp}),
      .m_valid(r_valid),
      .m_ready(r_ready),
      .m_data (r_data),
      .count  (r_cnt)
  );

  wire [31:0] r_m = r_data[63:32];
  wire [31:0] r_mp = r_data[31:0];
  wire r_live = r_mp != FP_NINF;

  nh_fifo_rf #(
      .W    (QW),
      .DEPTH(CAP)
  ) u_q (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(r_ready),
      .s_ready(q_in_ready),
      .s_data ({r_data[RECW-1-:RW+2], r_live, r_live ? r_mp : r_m}),
      .m_valid(q_valid),
      .m_ready(jn_pop),
      .m_data (q_data),
      .count  (q_cnt)
  );

  // -------------------------------------------------------------------------
  // Row requests: the held request register, results still due and those to
  // drop after an abort
  // -------------------------------------------------------------------------
  reg [CNT_W-1:0] due_reg;
  reg [CNT_W-1:0] skip_reg;
  reg [CNT_W-1:0] due_next;
  wire res_in = row_out_valid;
  wire res_keep = res_in && (skip_reg == {CNT_W{1'b0}});
  // A new request is loaded only while none is held
  wire t_valid;
  wire [31:0] t_data;
  wire p1_load = k_p1 && !row_valid && t_valid && !abort_req;
  wire ext_load = !k_p1 && !row_valid && ext_valid && !abort_req;
  assign ext_ready = !k_p1 && !row_valid && !abort_req;

  always @(posedge clk) begin
    if (rst) begin
      row_valid <= 1'b0;
    end else if (p1_load || ext_load) begin
      row_valid <= 1'b1;
    end else if (row_acc) begin
      row_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (p1_load) begin
      row_fn <= `NH_FNU_EXP;
      row_x <= t_data;
    end else if (ext_load) begin
      row_fn <= ext_fn;
      row_x <= ext_x;
    end
  end

  always @* begin
    due_next = due_reg;
    if (row_acc && !res_in) begin
      due_next = due_reg + CNT_ONE;
    end else if (!row_acc && res_in) begin
      due_next = due_reg - CNT_ONE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      due_reg <= {CNT_W{1'b0}};
      skip_reg <= {CNT_W{1'b0}};
    end else begin
      due_reg <= due_next;
      if (abort_req) begin
        // Every result due, and the one of a request still held, is stale
        skip_reg <= due_next + ((row_valid && !row_acc) ? CNT_ONE : {CNT_W{1'b0}});
      end else if (res_in && (skip_reg != {CNT_W{1'b0}})) begin
        skip_reg <= skip_reg - CNT_ONE;
      end
    end
  end

  assign rs_valid = res_keep && !k_p1 && !abort_req;
  assign rs_y = row_out_y;

  nh_fifo_rf #(
      .W    (32),
      .DEPTH(CAP)
  ) u_e (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(res_keep && k_p1 && !abort_req),
      .s_ready(e_s_ready),
      .s_data (row_out_y),
      .m_valid(e_valid),
      .m_ready(jn_pop),
      .m_data (e_data),
      .count  (e_cnt)
  );

  nh_fifo_rf #(
      .W    (32),
      .DEPTH(CAP)
  ) u_c (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(cs_valid),
      .s_ready(c_s_ready),
      .s_data (cs_value),
      .m_valid(c_valid),
      .m_ready(jn_pop),
      .m_data (c_data),
      .count  (c_cnt)
  );

  // -------------------------------------------------------------------------
  // Rescale argument: dm = fl(m + (-m')) on the adder (four registers), then
  // tm = fl(dm * LOG2E) on the multiplier (three). dm enters the adder only
  // in a cycle that no update's add takes (add_go); tm enters the
  // multiplier before any update start.
  // -------------------------------------------------------------------------
  // Updates in the multiplier (mv_reg) and in the adder (av_reg)
  reg [3:1] mv_reg;
  reg [4:1] av_reg;
  reg [4:1] dmv_reg;
  reg [3:1] tmv_reg;
  wire add_go;
  wire dm_go = r_valid && q_in_ready && !add_go && !abort_req;
  wire tm_go = dmv_reg[4] && !abort_req;
  assign r_ready = dm_go;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      dmv_reg <= 4'd0;
      tmv_reg <= 3'd0;
    end else begin
      dmv_reg <= {dmv_reg[3:1], dm_go};
      tmv_reg <= {tmv_reg[2:1], tm_go};
    end
  end

  // Rescale arguments in chunk order (at most CAP chunks before the join)
  /* verilator lint_off UNUSEDSIGNAL */
  wire t_s_ready;
  wire [$clog2(CAP+1)-1:0] t_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_rf #(
      .W    (32),
      .DEPTH(CAP)
  ) u_t (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(tmv_reg[3] && !abort_req),
      .s_ready(t_s_ready),
      .s_data (x_p),
      .m_valid(t_valid),
      .m_ready(p1_load),
      .m_data (t_data),
      .count  (t_cnt)
  );

  // -------------------------------------------------------------------------
  // Join in chunk order: record, rescale factor and sum into the queue of
  // the row's chain; a row's first chunk takes the chain after the previous
  // row's and carries the row's starting l
  // -------------------------------------------------------------------------
  wire [RW-1:0] q_row = q_data[QW-1-:RW];
  wire q_cfirst = q_data[QW-RW-1];
  reg [CH_W-1:0] jsel_reg;
  wire [CH_W-1:0] jsel_nx = (jsel_reg == CH_LAST) ? {CH_W{1'b0}} : jsel_reg + CH_ONE;
  wire [CH_W-1:0] jsel = q_cfirst ? jsel_nx : jsel_reg;
  wire [NCH-1:0] jq_ready;
  wire [NCH-1:0] jq_valid;
  wire [NCH*JW-1:0] jq_data;
  wire jn_go = q_valid && e_valid && c_valid && jq_ready[jsel] && !abort_req;
  // The factor is exactly 1.0; the starting l is kept by fl(l * 1.0)
  wire [JW-1:0] jn_data = {q_data, e_data == FP_ONE, l_keeps(lq_l), e_data, c_data, lq_l};
  assign lq_row = q_row;
  assign jn_pop = jn_go;
  wire [NCH-1:0] h_go;
  // Fill levels of the chain queues are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NCH*JC_W-1:0] jq_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (rst || abort_req) begin
      jsel_reg <= CH_LAST;
    end else if (jn_go) begin
      jsel_reg <= jsel;
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_chain
      nh_fifo_flop #(
          .W    (JW),
          .DEPTH(JDEPTH)
      ) u_jq (
          .clk    (clk),
          .rst    (fifo_clr),
          .s_valid(jn_go && (jsel == gc)),
          .s_ready(jq_ready[gc]),
          .s_data (jn_data),
          .m_valid(jq_valid[gc]),
          .m_ready(h_go[gc]),
          .m_data (jq_data[gc*JW+:JW]),
          .count  (jq_cnt[gc*JC_W+:JC_W])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Update chains: lm = fl(l * rescale) (3 registers from the start), l' =
  // fl(lm + cs) (4 registers from add_go); one chunk of a chain in flight,
  // its next chunk starting in the cycle the result is in av_reg[4]. A chunk
  // whose factor is 1.0 and whose l is kept by fl(l * 1.0) skips the
  // multiply: its add enters at its start (a bypass start, in a cycle no
  // multiplied update's add takes, with l from the chain's register, not
  // forwarded) and it is done 4 cycles later. Of the chains ready, the
  // lowest-numbered starts (a chain starts at most once in four cycles).
  // -------------------------------------------------------------------------
  reg [NCH-1:0] inf_reg;
  reg [NCH-1:0] lk_reg;
  reg [NCH-1:0] link_reg;
  reg [31:0] lrun_reg[0:NCH-1];
  reg [31:0] lin_reg[0:NCH-1];
  reg [31:0] cs_reg[0:NCH-1];
  reg [QW-1:0] urec_reg[0:NCH-1];
  reg [CH_W-1:0] mch_reg[1:3];
  reg [CH_W-1:0] ach_reg[1:4];
  wire u_done = av_reg[4] && !abort_req;
  wire [CH_W-1:0] dch = ach_reg[4];
  reg [NCH-1:0] done_c;
  reg [NCH-1:0] rdy_b;
  reg [NCH-1:0] rdy_m;
  reg [CH_W-1:0] pick;
  integer ci;

  always @* begin
    for (ci = 0; ci < NCH; ci = ci + 1) begin
      done_c[ci] = u_done && (dch == ci[CH_W-1:0]);
    end
  end

  // Result of the chunk in av_reg[4]: l' unless its m' is -inf (its
  // first-chunk flag is not used); an adder result is always kept by
  // fl(l * 1.0)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QW-1:0] d_rec = urec_reg[dch];
  /* verilator lint_on UNUSEDSIGNAL */
  wire d_live = d_rec[32];
  wire [31:0] l_fin = d_live ? x_s : lin_reg[dch];
  wire d_keeps = d_live || link_reg[dch];
  wire [31:0] m_fin = d_rec[31:0];

  // Each chain's head: a bypass start while the chain is idle and the adder
  // free (its l then in the chain's register), else a multiplied start,
  // with forwarding, unless the head qualifies for a bypass
  always @* begin
    for (ci = 0; ci < NCH; ci = ci + 1) begin
      rdy_b[ci] = jq_valid[ci] && !inf_reg[ci] && !mv_reg[3] && jq_data[ci*JW+97] &&
          (jq_data[ci*JW+JW-RW-1] ? jq_data[ci*JW+96] : lk_reg[ci]);
      rdy_m[ci] = jq_valid[ci] && (!inf_reg[ci] || done_c[ci]) && !tm_go &&
          !(jq_data[ci*JW+97] && (jq_data[ci*JW+JW-RW-1] ? jq_data[ci*JW+96] :
          (done_c[ci] ? d_keeps : lk_reg[ci])));
    end
  end

  wire [NCH-1:0] can = rdy_b | rdy_m;

  always @* begin
    pick = {CH_W{1'b0}};
    for (ci = NCH - 1; ci >= 0; ci = ci - 1) begin
      if (can[ci]) begin
        pick = ci[CH_W-1:0];
      end
    end
  end

  wire upd_start = (can != {NCH{1'b0}}) && !abort_req;
  wire byp_start = upd_start && rdy_b[pick];
  wire mul_start = upd_start && !rdy_b[pick];
  assign add_go = mv_reg[3] || byp_start;
  assign h_go = upd_start ? (CH1 << pick) : {NCH{1'b0}};
  // The head's factor-is-1.0 bit is read per chain (rdy_*)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JW-1:0] h_data = jq_data[pick*JW+:JW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QW-1:0] h_rec = h_data[JW-1-:QW];
  wire h_cfirst = h_rec[QW-RW-1];
  wire h_l0k = h_data[96];
  wire [31:0] h_e = h_data[95:64];
  wire [31:0] h_cs = h_data[63:32];
  wire [31:0] h_l0 = h_data[31:0];
  wire fwd = done_c[pick] && !h_cfirst;
  wire [31:0] l_in = h_cfirst ? h_l0 : (fwd ? l_fin : lrun_reg[pick]);
  wire l_in_k = h_cfirst ? h_l0k : (fwd ? d_keeps : lk_reg[pick]);
  integer us;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      mv_reg <= 3'd0;
      av_reg <= 4'd0;
      inf_reg <= {NCH{1'b0}};
    end else begin
      mv_reg <= {mv_reg[2:1], mul_start};
      av_reg <= {av_reg[3:1], add_go};
      inf_reg <= (inf_reg & ~done_c) | h_go;
    end
  end

  // The chain of each update in flight (read only with its valid bit)
  always @(posedge clk) begin
    mch_reg[1] <= pick;
    mch_reg[2] <= mch_reg[1];
    mch_reg[3] <= mch_reg[2];
    ach_reg[1] <= byp_start ? pick : mch_reg[3];
    for (us = 2; us <= 4; us = us + 1) begin
      ach_reg[us] <= ach_reg[us-1];
    end
  end

  always @(posedge clk) begin
    if (upd_start) begin
      lin_reg[pick] <= l_in;
      link_reg[pick] <= l_in_k;
      cs_reg[pick] <= h_cs;
      urec_reg[pick] <= h_rec;
    end
  end

  always @(posedge clk) begin
    if (u_done) begin
      lrun_reg[dch] <= l_fin;
      lk_reg[dch] <= d_keeps;
    end
  end

  // The shared units: lm = fl(l * rescale) and tm on the multiplier, dm and
  // l' = fl(lm + cs) on the adder
  assign xm_en = {mv_reg[2] || tmv_reg[2], mv_reg[1] || tmv_reg[1], mul_start || tm_go};
  assign xm_a = tm_go ? x_s : l_in;
  assign xm_b = tm_go ? FP_LOG2E : h_e;
  assign xa_en = {
    av_reg[3] || dmv_reg[3], av_reg[2] || dmv_reg[2], av_reg[1] || dmv_reg[1], add_go || dm_go
  };
  assign xa_a = dm_go ? r_data[63:32] : (byp_start ? l_in : x_p);
  assign xa_b = dm_go ? (r_data[31:0] ^ SIGN) : (byp_start ? h_cs : cs_reg[mch_reg[3]]);

  always @(posedge clk) begin
    if (rst || abort_req) begin
      st_valid <= 1'b0;
      chunk_done <= 1'b0;
    end else begin
      st_valid <= u_done && d_rec[33];
      chunk_done <= jn_go;
    end
  end

  always @(posedge clk) begin
    if (u_done) begin
      st_row <= d_rec[QW-1-:RW];
      st_m <= m_fin;
      st_l <= l_fin;
    end
  end

  assign push_lost = (rec_valid && !r_s_ready) || (res_keep && k_p1 && !e_s_ready) ||
      (cs_valid && !c_s_ready) || (tmv_reg[3] && !t_s_ready);

  assign busy = r_valid || q_valid || e_valid || c_valid || (|jq_valid) || (|inf_reg) ||
      (|mv_reg) || (|av_reg) ||
      st_valid || row_valid || (due_reg != {CNT_W{1'b0}}) || (|dmv_reg) || (|tmv_reg) ||
      t_valid;

endmodule
