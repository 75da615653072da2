// nh_vec_imph: head sums of IMP_HEAD tiles and the head stream.
// Function: for each column of a column block (the row tiles of one n0,
// which the operand sequencer sends consecutively), sums |v| of the
// floating-point output path over the rows in ascending order, each add fl
// from +0 (one nh_vec_fpadd per column, one dependent add at a time: a
// vector's RPV rows take 4 * RPV cycles, and the owner spaces the vectors of
// these tiles that far apart). A block's sums move to the send buffer when
// the next block of the command starts (in_flush with its first vector) or
// when the command's last vector has finished its adds (in_end); the send
// buffer then offers each kept column (head, sum) in column order on
// imp_head_*, the head col0 + c or, for a MATMUL without GROUPED (in_one),
// col0 for every column. Invalid rows add +0, leaving every sum unchanged.
// The owner accepts a vector that can cause a move only while the send
// buffer is empty and no such vector is in flight (flush_free), so a move
// never meets a full send buffer; idle is low from an end vector's arrival
// until its last beat is accepted (the command's completion waits for it).
// Handshakes: imp_head_valid/imp_head_ready, the output from flops and held
// until accepted. Latency: a moved sum is offered one cycle later.
`include "nh_defs.vh"

module nh_vec_imph #(
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32,
    parameter integer HI_W       = 4
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Vector of an IMP_HEAD tile with its v (register 8 of the lanes)
    input wire in_valid,
    input wire [VEC_LANES*32-1:0] in_v,
    // Valid rows of the vector
    input wire [VEC_LANES/ARRAY_COLS-1:0] in_rows,
    // First vector of a column block (the sums restart from +0)
    input wire in_start,
    // Move the previous block's sums to the send buffer (not the command's
    // first block)
    input wire in_flush,
    // Last vector of the command: move the sums when its adds are done
    input wire in_end,
    // The block's kept columns (to be sent) and its first head index; with
    // in_one every column's sum goes to head in_col0
    input wire [ARRAY_COLS-1:0] in_kept,
    input wire [HI_W-1:0] in_col0,
    input wire in_one,
    // A vector that can cause a move was accepted (owner) / passes here
    input wire gate_take,
    input wire in_gated,
    output wire flush_free,
    output wire idle,
    // Head stream
    output reg imp_head_valid,
    input wire imp_head_ready,
    output reg [HI_W-1:0] imp_head_index,
    output reg [31:0] imp_head_data
);

  localparam integer RPV = VEC_LANES / ARRAY_COLS;
  localparam integer ADD_LAT = 4;
  localparam [31:0] POS_ZERO = 32'd0;
  localparam integer CI_W = (ARRAY_COLS > 1) ? $clog2(ARRAY_COLS) : 1;

  generate
    if (RPV < 1 || RPV > 2 || HI_W < 1) begin : g_param_check
      $fatal(1, "nh_vec_imph: illegal ARRAY_COLS or VEC_LANES");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Add sequencing, shared by the columns: iss_reg[k] is an add entering
  // adder register k + 1; row 1 (RPV 2) issues when row 0's result is out.
  // -------------------------------------------------------------------------
  reg [ADD_LAT-1:0] iss_reg;
  reg [ADD_LAT-1:0] fin_reg;
  reg [ADD_LAT-1:0] endl_reg;
  reg row1_reg;
  reg row1_on_reg;
  reg row1_end_reg;
  // Row 1's v (the sign bits are not used: |v|)
  /* verilator lint_off UNUSEDSIGNAL */
  reg [VEC_LANES*32-1:0] hold_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg have_reg;
  reg endp_reg;
  reg gate_reg;

  wire res_valid = iss_reg[ADD_LAT-1];
  // Row 1 of an RPV 2 vector issues as row 0's result leaves the adder.
  wire iss1 = (RPV == 2) && row1_reg && res_valid;
  // abort_req resets the control registers below; it stays out of the
  // adders' operand selects and enables (its fan-out is port timing).
  wire iss0 = in_valid;
  wire issue = iss0 || iss1;
  // The issued add is the vector's last (its result ends the chain)
  wire iss_last = iss0 ? (RPV == 1) : 1'b1;
  wire iss_end = iss0 ? (in_end && (RPV == 1)) : row1_end_reg;
  wire chain_end = fin_reg[ADD_LAT-1] && endl_reg[ADD_LAT-1];

  always @(posedge clk) begin
    if (rst || abort_req) begin
      iss_reg <= {ADD_LAT{1'b0}};
      fin_reg <= {ADD_LAT{1'b0}};
      endl_reg <= {ADD_LAT{1'b0}};
      row1_reg <= 1'b0;
    end else begin
      iss_reg <= {iss_reg[ADD_LAT-2:0], issue};
      fin_reg <= {fin_reg[ADD_LAT-2:0], issue && iss_last};
      endl_reg <= {endl_reg[ADD_LAT-2:0], issue && iss_end};
      if (iss0 && (RPV == 2)) begin
        row1_reg <= 1'b1;
      end else if (iss1) begin
        row1_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (iss0) begin
      hold_reg <= in_v;
      row1_on_reg <= in_rows[RPV-1];
      row1_end_reg <= in_end;
    end
  end

  // -------------------------------------------------------------------------
  // Per column: |v| of the issued row (or +0), the running sum, the adder
  // -------------------------------------------------------------------------
  wire [ARRAY_COLS*32-1:0] fwd;
  genvar c;
  generate
    for (c = 0; c < ARRAY_COLS; c = c + 1) begin : g_col
      localparam integer LN1 = (RPV == 2) ? ARRAY_COLS + c : c;
      reg [31:0] sum_reg;
      wire [31:0] s;
      wire [31:0] cur = res_valid ? s : sum_reg;
      wire [31:0] a0 = in_rows[0] ? {1'b0, in_v[c*32+:31]} : POS_ZERO;
      wire [31:0] a1 = row1_on_reg ? {1'b0, hold_reg[LN1*32+:31]} : POS_ZERO;
      wire [31:0] a = iss0 ? a0 : a1;
      wire [31:0] b = (iss0 && in_start) ? POS_ZERO : cur;

      nh_vec_fpadd u_add (
          .clk(clk),
          .en ({iss_reg[2:0], issue}),
          .a  (a),
          .b  (b),
          .cvt(1'b0),
          .s  (s)
      );

      always @(posedge clk) begin
        if (res_valid) begin
          sum_reg <= s;
        end
      end

      assign fwd[c*32+:32] = cur;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Block information, moves and the send buffer
  // -------------------------------------------------------------------------
  reg [ARRAY_COLS-1:0] kept_reg;
  reg [HI_W-1:0] col0_reg;
  reg one_reg;
  reg snd_one_reg;
  reg [ARRAY_COLS-1:0] snd_reg;
  reg [ARRAY_COLS*32-1:0] snd_sum_reg;
  reg [HI_W-1:0] snd_col0_reg;
  wire mv_flush = iss0 && in_flush && have_reg;
  wire mv_end = chain_end;
  wire move = mv_flush || mv_end;
  wire snd_empty = (snd_reg == {ARRAY_COLS{1'b0}}) && !imp_head_valid;

  always @(posedge clk) begin
    if (iss0 && in_start) begin
      kept_reg <= in_kept;
      col0_reg <= in_col0;
      one_reg <= in_one;
    end
  end

  always @(posedge clk) begin
    if (move) begin
      snd_sum_reg <= fwd;
      snd_col0_reg <= col0_reg;
      snd_one_reg <= one_reg;
    end
  end

  // Lowest column still to send
  reg [CI_W-1:0] pick;
  integer k;
  always @* begin
    pick = {CI_W{1'b0}};
    for (k = ARRAY_COLS - 1; k >= 0; k = k - 1) begin
      if (snd_reg[k]) begin
        pick = k[CI_W-1:0];
      end
    end
  end

  wire out_free = !imp_head_valid || imp_head_ready;
  wire send = out_free && (snd_reg != {ARRAY_COLS{1'b0}});
  wire [HI_W-1:0] pick_hi = {{(HI_W > CI_W ? HI_W - CI_W : 0) {1'b0}}, pick};

  always @(posedge clk) begin
    if (rst || abort_req) begin
      snd_reg <= {ARRAY_COLS{1'b0}};
      imp_head_valid <= 1'b0;
      have_reg <= 1'b0;
      endp_reg <= 1'b0;
      gate_reg <= 1'b0;
    end else begin
      if (move) begin
        snd_reg <= kept_reg;
      end else if (send) begin
        snd_reg[pick] <= 1'b0;
      end
      if (send) begin
        imp_head_valid <= 1'b1;
      end else if (imp_head_ready) begin
        imp_head_valid <= 1'b0;
      end
      // A block's sums exist from its first vector until they move
      if (iss0 && in_start) begin
        have_reg <= 1'b1;
      end else if (mv_end) begin
        have_reg <= 1'b0;
      end
      if (iss0 && in_end) begin
        endp_reg <= 1'b1;
      end else if (mv_end) begin
        endp_reg <= 1'b0;
      end
      if (gate_take) begin
        gate_reg <= 1'b1;
      end else if ((iss0 && in_gated && !in_end) || mv_end) begin
        gate_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (send) begin
      imp_head_index <= snd_one_reg ? snd_col0_reg : snd_col0_reg + pick_hi;
      imp_head_data <= snd_sum_reg[pick*32+:32];
    end
  end

  assign flush_free = snd_empty && !gate_reg && !move;
  assign idle = !endp_reg && snd_empty && (snd_reg == {ARRAY_COLS{1'b0}});

endmodule
