// nh_attn_kvs_chk: concurrent assertions of the streamed MANY scheduler
// (KV_STREAM), bound to nh_attn_kvs. Picks: at most one type, only with
// the P register and the offer empty, with room in the completion FIFO of
// the engine, never after a failing completion, only inside a settled
// pair; a pair starts only when nothing is outstanding; the pair's
// completed counts never pass its issued counts; QK^T after its K chunk,
// each PV after the previous one completed; a row group only on a VEC
// pick; steps done at most the steps of a pass; the end only when quiet.
// Covers: a merged last step, a chunk at the third score offset, a PV with
// ACC_C, a pair start.
`include "nh_defs.vh"

module nh_attn_kvs_chk #(
    parameter integer CW = 8
) (
    input logic          clk,
    input logic          rst,
    input logic          abort_req,
    // Picks and their conditions
    input logic          pick_k,
    input logic          pick_v,
    input logic          pick_qk,
    input logic          pick_pv,
    input logic          pick_vec,
    input logic          p_valid,
    input logic          offer_valid,
    input logic [   3:0] push,
    input logic [   3:0] room,
    input logic          err,
    input logic          any_err,
    input logic          quiet,
    input logic          finish,
    // Pair state
    input logic          pair_go,
    input logic          pair_reg,
    input logic [   2:0] psettle_reg,
    input logic          merge_reg,
    input logic [CW-1:0] nch_reg,
    input logic [CW-1:0] n2_reg,
    input logic [CW-1:0] nsteps,
    input logic [CW-1:0] ku_reg,
    input logic [CW-1:0] qu_reg,
    input logic [CW-1:0] vc_reg,
    input logic [CW-1:0] pc_reg,
    input logic [CW-1:0] sd1_reg,
    input logic [CW-1:0] sd2_reg,
    input logic [CW-1:0] kd,
    input logic [CW-1:0] vd,
    input logic [CW-1:0] qd,
    input logic [CW-1:0] pvd,
    input logic [   1:0] pick_off,
    input logic [   5:0] pick_r0,
    input logic          pick_acc
);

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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen || abort_req);

  wire pick = pick_k | pick_v | pick_qk | pick_pv | pick_vec;
  wire settled = pair_reg && (psettle_reg == 3'd0);

  a_pick_onehot :
  assert property ($onehot0({pick_k, pick_v, pick_qk, pick_pv, pick_vec}));
  a_pick_free :
  assert property (pick |-> !p_valid && !offer_valid);
  a_pick_room :
  assert property ((push & ~room) == 4'd0);
  a_push_pick :
  assert property ((push != 4'd0) |-> pick && $onehot(push));
  a_pick_err :
  assert property (pick |-> !err && !any_err);
  a_pick_pair :
  assert property (pick |-> settled);
  a_go_quiet :
  assert property (pair_go |-> quiet && !pair_reg);
  a_issue_bound :
  assert property (settled |-> ku_reg <= n2_reg && qu_reg <= n2_reg && vc_reg <= nch_reg &&
                   pc_reg <= nch_reg);
  a_cpl_le_issue :
  assert property (settled |-> kd <= ku_reg && qd <= qu_reg && vd <= vc_reg && pvd <= pc_reg);
  a_qk_after_k :
  assert property (pick_qk |-> kd > qu_reg);
  a_pv_chain :
  assert property (pick_pv |-> pvd == pc_reg && vd > pc_reg);
  // Only a VEC operation carries a row group: the PV's B and every other
  // sub-command's addresses start at the block's first query
  a_r0_vec_only :
  assert property (pick && !pick_vec |-> pick_r0 == 6'd0);
  a_steps_bound :
  assert property (settled |-> sd1_reg <= nsteps && sd2_reg <= nsteps);
  a_finish_quiet :
  assert property (finish |-> quiet);

  c_merge :
  cover property (settled && merge_reg);
  c_third_offset :
  cover property (pick_qk && pick_off == 2'd2);
  c_acc :
  cover property (pick_pv && pick_acc);
  c_pair_go :
  cover property (pair_go);

endmodule
