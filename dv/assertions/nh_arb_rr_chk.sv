// nh_arb_rr_chk: concurrent assertions for nh_arb_rr, attached with bind.
// The grant is one-hot (or zero), only to a requester, never zero while a
// request is pending, and a requester held high sees at most N-1 advancing
// grants to others before its own grant, and before its own advancing grant.
module nh_arb_rr_chk #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst,
    input logic [N-1:0] req,
    input logic [N-1:0] grant,
    input logic         advance
);

  localparam int WAIT_W = $clog2(N + 1);

  a_onehot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(grant));
  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (req != '0) |-> (grant != '0));

  // Advancing grants to others while requester i waits.
  logic [WAIT_W-1:0] wait_cnt[N];
  // As wait_cnt, but a grant to i ends the wait only when it advances. Its
  // check starts at the first reset, before which serve_cnt is arbitrary.
  logic [WAIT_W-1:0] serve_cnt[N];
  logic              reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk) begin
      if (rst || !req[i] || grant[i]) begin
        wait_cnt[i] <= '0;
      end else if (advance && grant != '0) begin
        wait_cnt[i] <= wait_cnt[i] + 1'b1;
      end
    end
    always_ff @(posedge clk) begin
      if (rst || !req[i] || (grant[i] && advance)) begin
        serve_cnt[i] <= '0;
      end else if (advance && grant != '0) begin
        serve_cnt[i] <= serve_cnt[i] + 1'b1;
      end
    end
    a_no_starvation :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) wait_cnt[i] < WAIT_W'(N));
    a_served_in_n :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) serve_cnt[i] < WAIT_W'(N));
  end

endmodule
