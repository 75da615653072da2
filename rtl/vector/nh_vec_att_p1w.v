// nh_vec_att_p1w: second entries of ATT_P1's chunks (nh_vec_att_out).
// Function: each chunk's first entry (s = fl(x * SCALE) to the chunk
// maximum) leaves its x and element count here; the chunks' m' arrive in
// chunk order from nh_vec_att_lane; with both at the head the chunk is
// offered again: x, m = SCALE (1.0 for a lane with x = -inf, so s = -inf
// exactly) and a = -m', d = fl(fl(x * m) + (-m')). A first entry is not to
// enter B_GAP cycles after a second one (a_blk): its maximum would meet
// that chunk's sum at the reduction unit's one input.
// Handshakes: a_take only while a_room (the owner offers a first entry only
// then); mp_valid has no ready (a chunk's m' follows its first entry);
// b_valid/b_take, the offer held until taken.
// Latency: a first entry taken in cycle t can be offered again from t + 3;
// a second entry every two cycles at most.
// Abort: the buffer, the m' FIFO and the spacing clear in the first cycle.
`include "nh_defs.vh"

module nh_vec_att_p1w #(
    parameter integer VEC_LANES = 32,
    parameter integer DEPTH     = 16,
    // Derived width (checked at elaboration; not to be overridden)
    parameter integer CW        = $clog2(VEC_LANES + 1)
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command constant: SCALE
    input wire [31:0] k_scale,
    // First entries: room for one, the one taken with its x and count
    output wire a_room,
    input wire a_take,
    input wire [VEC_LANES*32-1:0] a_x,
    input wire [CW-1:0] a_cnt,
    // A first entry may not enter in this cycle
    output wire a_blk,
    // m' of each chunk, in chunk order
    input wire mp_valid,
    input wire [31:0] mp_value,
    // Second entry: its lane operands and element count
    output wire b_valid,
    input wire b_take,
    output wire [VEC_LANES*32-1:0] b_x,
    output reg [VEC_LANES*32-1:0] b_m,
    output wire [31:0] b_a,
    output wire [CW-1:0] b_cnt,
    // Checker: a push refused (none may be); work held
    output wire lost,
    output wire busy
);

  localparam integer VL = VEC_LANES;
  localparam integer W = VL * 32 + CW;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};
  localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
  // A second entry's sum leaves the fnu 2 (8 + NH_FNU_LAT) + NH_FNU_LAT cycles
  // after it, a first entry's maximum register 8 eight cycles after it
  localparam integer B_GAP = 8 + 2 * `NH_FNU_LAT;
  localparam [31:0] FP_NINF = 32'hFF80_0000;
  localparam [31:0] FP_ONE = 32'h3F80_0000;
  localparam [31:0] SIGN = 32'h8000_0000;

  generate
    if (DEPTH < 2 || (1 << PTR_W) != DEPTH || CW != $clog2(VEC_LANES + 1)) begin : g_param_check
      $fatal(1, "nh_vec_att_p1w: DEPTH a power of two of at least 2, CW derived");
    end
  endgenerate

  wire clr = rst || abort_req || eng_start;

  // -------------------------------------------------------------------------
  // Buffer of the first entries: a RAM of DEPTH words, read ahead into the
  // head register (the RAM's output is registered before it is used)
  // -------------------------------------------------------------------------
  reg [PTR_W-1:0] wp_reg;
  reg [PTR_W-1:0] rp_reg;
  reg [CNT_W-1:0] n_reg;
  reg pend_reg;
  reg hv_reg;
  reg [W-1:0] head_reg;
  wire [W-1:0] rd_data;
  wire push = a_take && !abort_req;
  wire rd_go = (n_reg != {CNT_W{1'b0}}) && !pend_reg && (!hv_reg || b_take) && !clr;

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (W)
  ) u_buf (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (push),
      .wr_addr(wp_reg),
      .wr_data({a_cnt, a_x}),
      .rd_en  (rd_go),
      .rd_addr(rp_reg),
      .rd_data(rd_data)
  );

  always @(posedge clk) begin
    if (clr) begin
      wp_reg <= {PTR_W{1'b0}};
      rp_reg <= {PTR_W{1'b0}};
      n_reg <= {CNT_W{1'b0}};
      pend_reg <= 1'b0;
      hv_reg <= 1'b0;
    end else begin
      if (push) begin
        wp_reg <= wp_reg + PTR_ONE;
      end
      if (rd_go) begin
        rp_reg <= rp_reg + PTR_ONE;
      end
      n_reg <= n_reg + (push ? CNT_ONE : {CNT_W{1'b0}}) - (rd_go ? CNT_ONE : {CNT_W{1'b0}});
      pend_reg <= rd_go;
      hv_reg <= pend_reg || (hv_reg && !b_take);
    end
  end

  always @(posedge clk) begin
    if (pend_reg) begin
      head_reg <= rd_data;
    end
  end

  assign a_room = n_reg != CNT_FULL;

  // -------------------------------------------------------------------------
  // -m' of the chunks in chunk order (at most DEPTH: each follows its first
  // entry and leaves with its second)
  // -------------------------------------------------------------------------
  wire mq_ready;
  wire mq_valid;
  wire [31:0] mq_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CNT_W-1:0] mq_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  nh_fifo_flop #(
      .W    (32),
      .DEPTH(DEPTH)
  ) u_mq (
      .clk    (clk),
      .rst    (clr),
      .s_valid(mp_valid && !abort_req),
      .s_ready(mq_ready),
      .s_data (mp_value ^ SIGN),
      .m_valid(mq_valid),
      .m_ready(b_take && !abort_req),
      .m_data (mq_data),
      .count  (mq_cnt)
  );

  // -------------------------------------------------------------------------
  // Second entry at the head
  // -------------------------------------------------------------------------
  assign b_valid = hv_reg && mq_valid;
  assign b_x = head_reg[VL*32-1:0];
  assign b_cnt = head_reg[W-1-:CW];
  assign b_a = mq_data;
  integer e;

  always @* begin
    for (e = 0; e < VL; e = e + 1) begin
      b_m[e*32+:32] = (head_reg[e*32+:32] == FP_NINF) ? FP_ONE : k_scale;
    end
  end

  // Spacing: a first entry waits B_GAP cycles after a second entry
  reg [B_GAP:1] gap_reg;

  always @(posedge clk) begin
    if (clr) begin
      gap_reg <= {B_GAP{1'b0}};
    end else begin
      gap_reg <= {gap_reg[B_GAP-1:1], b_take};
    end
  end

  assign a_blk = gap_reg[B_GAP];
  assign lost = (push && !a_room) || (mp_valid && !mq_ready) || (b_take && !b_valid);
  assign busy = (n_reg != {CNT_W{1'b0}}) || pend_reg || hv_reg || mq_valid;

endmodule
