// nh_topk_hist_chk: concurrent assertions for the mass select of nh_topk
// (bound in nh_select_binds.sv). The histogram passes start from idle and
// only under S_MASS; the histogram and the partition FIFOs never use a
// slice port in the same cycle; no update before the entries are cleared;
// the scans read only after every update has been written; at the end of
// scan 1 the histogram's counts and the special count add up to the
// candidates (no update lost by the read-modify-write); scan 2 finds b*;
// a select that ends with the value threshold writes exactly n* indices;
// done pulses are single.
module nh_topk_hist_chk #(
    parameter integer SL = 1
) (
    input logic          clk,
    input logic          rst,
    input logic          abort_req,
    input logic          start,
    input logic          h_go,
    input logic          h_idle,
    input logic          in_mass,
    input logic          h_rd_req,
    input logic          rd_en,
    input logic [SL-1:0] h_rd_en_a,
    input logic [SL-1:0] h_rd_en_b,
    input logic [SL-1:0] h_wr_en_a,
    input logic [SL-1:0] h_wr_en_b,
    input logic          fifo_rd_a,
    input logic          fifo_rd_b,
    input logic          fifo_wr_a,
    input logic          fifo_wr_b,
    input logic          lane_upd,
    input logic          clr_done,
    input logic          scan_go,
    input logic          lanes_idle,
    input logic          scan1_end,
    input logic [  16:0] cnt_total,
    input logic [  16:0] cand,
    input logic          scan2_end,
    input logic          found,
    input logic          h_done,
    input logic          mass_thr,
    input logic [  16:0] nstar,
    input logic          done,
    input logic [  16:0] kept
);

  logic rst_seen;
  logic [1:0] rst_seen_hist;
  logic thr_sel;
  logic [16:0] nstar_q;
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

  // A select that took the value threshold, and its n*
  always @(posedge clk) begin
    if (rst || start || abort_req) begin
      thr_sel <= 1'b0;
    end else if (mass_thr) begin
      thr_sel <= 1'b1;
      nstar_q <= nstar;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen || abort_req); a_go_idle :
  assert property (h_go |-> h_idle);
  a_rd_req_mass :
  assert property (h_rd_req |-> in_mass);
  a_slice_rd_a :
  assert property ((|h_rd_en_a) |-> !fifo_rd_a);
  a_slice_rd_b :
  assert property ((|h_rd_en_b) |-> !fifo_rd_b);
  a_slice_wr_a :
  assert property ((|h_wr_en_a) |-> !fifo_wr_a);
  a_slice_wr_b :
  assert property ((|h_wr_en_b) |-> !fifo_wr_b);
  a_cleared_first :
  assert property (lane_upd |-> clr_done);
  a_scan_after_writes :
  assert property (scan_go |-> lanes_idle && !rd_en);
  a_counts_total :
  assert property (scan1_end |-> cnt_total == cand);
  a_bstar_found :
  assert property (scan2_end |-> found);
  a_h_done_once :
  assert property (h_done |=> !h_done);
  a_thr_count :
  assert property (done && thr_sel |-> kept == nstar_q);

  c_thr_select :
  cover property (done && thr_sel);
  c_mass_capped :
  cover property (h_done && in_mass && !mass_thr);

endmodule
