// nh_vec_att_scl: row scalars of the attention VEC operations.
// Function: owns the function evaluation unit's row path for the engine.
// ATT_P1: each chunk record (row, m, m') of nh_vec_att_lane gets its
// rescale argument tm = fl(fl(m + (-m')) * LOG2E) and then exp(tm) from the
// row path; with that and the chunk's sum cs the update l = fl(fl(l *
// rescale) + cs) runs one chunk at a time, l taken from the previous chunk
// of the row or, at a row's first chunk, from the owner (the stored l or
// +0). A chunk whose m' is -inf leaves m and l as they were. Every add and
// multiply runs on nh_vec_rowp's adder and multiplier (x_*), each taking one
// operation per cycle. After a row's last chunk its state (m, l) is given
// out. ATT_P2 and ATT_IMP: the owner's requests (recip of each row's l) pass
// to the row path and their results come back in order on rs_*.
// Handshakes: rec_* and cs_* pushes have no ready (the owner admits at most
// CAP chunks in flight); ext_valid/ext_ready; the row request is held in a
// register until the row path accepts it, also through an abort.
// Latency: tm 7 cycles after its record; an update starts once its three
// inputs are present and ends 8 cycles later; a row request 12 or more.
// Abort: the FIFOs and the update clear; row results still due for requests
// made before the abort are dropped (counted), and busy stays high for them.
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

  localparam integer RECW = RW + 2 + 64;
  localparam integer CNT_W = $clog2(CAP + 2) + 1;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_LOG2E = 32'h3FB8_AA3B;
  localparam [31:0] SIGN = 32'h8000_0000;

  generate
    if (RW < 1 || CAP < 2) begin : g_param_check
      $fatal(1, "nh_vec_att_scl: RW and CAP out of range");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // FIFOs: records waiting for their rescale argument (r), waiting for the
  // update (q), rescale arguments waiting for their request (t), rescale
  // factors (e), chunk sums (c)
  // -------------------------------------------------------------------------
  wire fifo_clr = rst || abort_req;
  wire r_valid;
  wire r_ready;
  wire [RECW-1:0] r_data;
  wire q_in_ready;
  wire q_valid;
  wire [RECW-1:0] q_data;
  wire e_valid;
  wire [31:0] e_data;
  wire c_valid;
  wire [31:0] c_data;
  wire upd_start;
  wire row_acc = row_valid && row_ready;
  // Count outputs of the FIFOs are not used: the owner's credit bounds them
  /* verilator lint_off UNUSEDSIGNAL */
  wire r_s_ready;
  wire e_s_ready;
  wire c_s_ready;
  wire [$clog2(CAP+1)-1:0] r_cnt;
  wire [$clog2(CAP+1)-1:0] q_cnt;
  wire [$clog2(CAP+1)-1:0] e_cnt;
  wire [$clog2(CAP+1)-1:0] c_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
      .W    (RECW),
      .DEPTH(CAP)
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

  nh_fifo_flop #(
      .W    (RECW),
      .DEPTH(CAP)
  ) u_q (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(r_ready),
      .s_ready(q_in_ready),
      .s_data (r_data),
      .m_valid(q_valid),
      .m_ready(upd_start),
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

  nh_fifo_flop #(
      .W    (32),
      .DEPTH(CAP)
  ) u_e (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(res_keep && k_p1 && !abort_req),
      .s_ready(e_s_ready),
      .s_data (row_out_y),
      .m_valid(e_valid),
      .m_ready(upd_start),
      .m_data (e_data),
      .count  (e_cnt)
  );

  nh_fifo_flop #(
      .W    (32),
      .DEPTH(CAP)
  ) u_c (
      .clk    (clk),
      .rst    (fifo_clr),
      .s_valid(cs_valid),
      .s_ready(c_s_ready),
      .s_data (cs_value),
      .m_valid(c_valid),
      .m_ready(upd_start),
      .m_data (c_data),
      .count  (c_cnt)
  );

  // -------------------------------------------------------------------------
  // Update of one chunk: lm = fl(l * rescale) (3 registers), l' = fl(lm +
  // cs) (4 registers); the next chunk starts after the result is taken.
  // -------------------------------------------------------------------------
  reg [7:1] u_reg;
  reg ubusy_reg;
  // Rescale argument: dm = fl(m + (-m')) on the adder (four registers), then
  // tm = fl(dm * LOG2E) on the multiplier (three); an operation enters a
  // unit only in a cycle that the update leaves free (the update's add
  // enters in u_reg[3], its multiply with upd_start, which waits for tm_go)
  reg [4:1] dmv_reg;
  reg [3:1] tmv_reg;
  wire dm_go = r_valid && q_in_ready && !u_reg[3] && !abort_req;
  wire tm_go = dmv_reg[4] && !abort_req;
  assign r_ready = dm_go;
  reg [31:0] lrun_reg;
  reg [31:0] lin_reg;
  reg [31:0] cs_reg;
  // The update uses the row, m, m' and the last-chunk flag of its record
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RECW-1:0] urec_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] q_row = q_data[RECW-1-:RW];
  wire q_cfirst = q_data[RECW-RW-1];
  wire [31:0] l_in = q_cfirst ? lq_l : lrun_reg;
  assign lq_row = q_row;
  assign upd_start = q_valid && e_valid && c_valid && !ubusy_reg && !tm_go && !abort_req;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      dmv_reg <= 4'd0;
      tmv_reg <= 3'd0;
    end else begin
      dmv_reg <= {dmv_reg[3:1], dm_go};
      tmv_reg <= {tmv_reg[2:1], tm_go};
    end
  end

  // Rescale arguments in chunk order (at most CAP chunks in flight)
  /* verilator lint_off UNUSEDSIGNAL */
  wire t_s_ready;
  wire [$clog2(CAP+1)-1:0] t_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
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

  always @(posedge clk) begin
    if (rst || abort_req) begin
      u_reg <= 7'd0;
      ubusy_reg <= 1'b0;
    end else begin
      u_reg <= {u_reg[6:1], upd_start};
      if (upd_start) begin
        ubusy_reg <= 1'b1;
      end else if (u_reg[7]) begin
        ubusy_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (upd_start) begin
      lin_reg <= l_in;
      cs_reg <= c_data;
      urec_reg <= q_data;
    end
  end

  // The shared units: lm = fl(l * rescale) and tm on the multiplier, dm and
  // l' = fl(lm + cs) on the adder
  wire [31:0] lsum = x_s;
  assign xm_en = {u_reg[2] || tmv_reg[2], u_reg[1] || tmv_reg[1], upd_start || tm_go};
  assign xm_a = tm_go ? x_s : l_in;
  assign xm_b = tm_go ? FP_LOG2E : e_data;
  assign xa_en = {
    u_reg[6] || dmv_reg[3], u_reg[5] || dmv_reg[2], u_reg[4] || dmv_reg[1], u_reg[3] || dm_go
  };
  assign xa_a = dm_go ? r_data[63:32] : x_p;
  assign xa_b = dm_go ? (r_data[31:0] ^ SIGN) : cs_reg;

  wire [31:0] u_m = urec_reg[63:32];
  wire [31:0] u_mp = urec_reg[31:0];
  wire u_clast = urec_reg[64];
  wire u_live = u_mp != FP_NINF;
  wire [31:0] l_fin = u_live ? lsum : lin_reg;
  wire [31:0] m_fin = u_live ? u_mp : u_m;
  wire u_done = u_reg[7] && !abort_req;

  always @(posedge clk) begin
    if (u_done) begin
      lrun_reg <= l_fin;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      st_valid <= 1'b0;
      chunk_done <= 1'b0;
    end else begin
      st_valid <= u_done && u_clast;
      chunk_done <= u_done;
    end
  end

  always @(posedge clk) begin
    if (u_done) begin
      st_row <= urec_reg[RECW-1-:RW];
      st_m <= m_fin;
      st_l <= l_fin;
    end
  end

  assign busy = r_valid || q_valid || e_valid || c_valid || ubusy_reg || st_valid ||
      row_valid || (due_reg != {CNT_W{1'b0}}) || (|dmv_reg) || (|tmv_reg) || t_valid;

endmodule
