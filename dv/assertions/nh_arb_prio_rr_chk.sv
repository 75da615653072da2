// nh_arb_prio_rr_chk: concurrent assertions for nh_arb_prio_rr, attached
// with bind. The grant is one-hot (or zero), only to a requester, never zero
// while a request is pending, goes to a requester of the highest requested
// priority, and a requester held at the highest requested level sees at
// most N-1 advancing grants to others before its own grant, and before its
// own advancing grant.
module nh_arb_prio_rr_chk #(
    parameter int N  = 4,
    parameter int PW = 2
) (
    input logic            clk,
    input logic            rst,
    input logic [   N-1:0] req,
    input logic [N*PW-1:0] prio,
    input logic [   N-1:0] grant,
    input logic            advance
);

  localparam int WAIT_W = $clog2(N + 1);

  // Highest requested priority and the granted requester's priority.
  logic [PW-1:0] top_prio;
  logic [PW-1:0] grant_prio;

  always_comb begin
    top_prio   = '0;
    grant_prio = '0;
    for (int j = 0; j < N; j++) begin
      if (req[j] && prio[j*PW+:PW] > top_prio) begin
        top_prio = prio[j*PW+:PW];
      end
      if (grant[j]) begin
        grant_prio = prio[j*PW+:PW];
      end
    end
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(grant));
  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (req != '0) |-> (grant != '0));
  a_highest_priority :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (grant != '0) |-> grant_prio == top_prio);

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
    logic top;
    assign top = req[i] && (prio[i*PW+:PW] == top_prio);
    always_ff @(posedge clk) begin
      if (rst || !top || grant[i]) begin
        wait_cnt[i] <= '0;
      end else if (advance && grant != '0) begin
        wait_cnt[i] <= wait_cnt[i] + 1'b1;
      end
    end
    always_ff @(posedge clk) begin
      if (rst || !top || (grant[i] && advance)) begin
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
