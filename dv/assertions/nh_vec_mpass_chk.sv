// nh_vec_mpass_chk: concurrent assertions for nh_vec_mpass (bound in
// nh_vec_mpass_binds.sv). An item enters only with room in the FIFOs; the
// count follows the writes and the last-pass reads and never passes DEPTH;
// a read takes an entry that was written (the reads of x trail the writes,
// the reads of x' trail those of x for GELU); a FIFO read happens only for a
// multi-pass command; the pass numbers stay within the OP's passes. Row
// passes (SOFTMAX, LAYERNORM): only pass 3 items are written, gamma (x) and
// beta (x') are read together and the scalar FIFO is read only by them.
// ATT_P1, ATT_P2 and ATT_IMP on the lanes: only their pass 0 items are
// written, ATT_P2 and ATT_IMP read only the scalar FIFO (r), ATT_P1 none;
// they end at pass 3 (ATT_P1, ATT_P2) or 2.
module nh_vec_mpass_chk #(
    parameter integer DEPTH = 16,
    parameter integer PS_W  = 3
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic k_silu,
    input logic k_gelu,
    input logic k_smax,
    input logic k_lnorm,
    input logic k_att_p1,
    input logic k_att_p2,
    input logic k_att_imp,
    input logic inj_valid,
    input logic inj_room,
    input logic rd_x,
    input logic rd_xl,
    input logic rd_s,
    input logic [$clog2(DEPTH):0] cnt,
    input logic [PS_W-1:0] re_pass,
    input logic rn_valid
);

  localparam integer CNT_W = $clog2(DEPTH) + 1;

  // State is meaningful only once a reset has been applied (held for three
  // cycles, as the other checkers of the vector unit require).
  logic rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  // Entries written and not yet read by the reads of x (GELU only)
  logic [CNT_W-1:0] x_held;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      x_held <= '0;
    end else begin
      x_held <= x_held + CNT_W'(inj_valid && (k_gelu || k_lnorm)) - CNT_W'(rd_x);
    end
  end

  a_inj_room :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) inj_valid |-> inj_room);

  a_inj_mp :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      inj_valid |-> k_silu || k_gelu || k_smax || k_lnorm || k_att_p1 || k_att_p2 ||
      k_att_imp);

  a_cnt_max :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) cnt <= CNT_W'(DEPTH));

  a_cnt_step :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) !$past(
      abort_req
  ) && !$past(
      rst
  ) |-> cnt == $past(
      cnt
  ) + CNT_W'($past(
      inj_valid
  )) - CNT_W'($past(
      rd_xl
  )));

  a_rd_xl_held :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) rd_xl && !abort_req |-> cnt != '0);

  a_rd_x_held :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      rd_x && !abort_req |-> x_held != '0);

  // For GELU the read of x' of an item comes after its read of x.
  a_rd_order :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      rd_xl && k_gelu && !abort_req |-> cnt > x_held);

  a_rd_mp :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      (rd_x || rd_xl) |-> rn_valid &&
      (k_silu || k_gelu || k_smax || k_lnorm || k_att_p1 || k_att_p2 || k_att_imp));

  // ATT_P2 and ATT_IMP read no x FIFO entry (the count ends at the last pass)
  a_rd_att :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      k_att_p1 || k_att_p2 || k_att_imp |-> !rd_x);
  // ATT_P1 reads no scalar FIFO entry
  a_rd_s_p1 :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) k_att_p1 |-> !rd_s);

  // LAYERNORM reads gamma and beta of an item in one cycle.
  a_rd_gb :
  assert property (@(posedge clk) disable iff (!rst_seen || rst) k_lnorm |-> rd_x == rd_xl);

  a_rd_s :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      rd_s |-> rn_valid && (k_smax || k_lnorm || k_att_p2 || k_att_imp));

  // The re-entry after a read of x' is the OP's last pass.
  a_pass_range :
  assert property (@(posedge clk) disable iff (!rst_seen || rst)
      rd_xl |=> re_pass == (k_gelu ? PS_W'(5) : ((k_att_p1 || k_att_p2) ? PS_W'(3) : PS_W'(2))));

endmodule
