// nh_arb_rr_chk: concurrent assertions for nh_arb_rr, attached with bind.
// The grant is one-hot (or zero), only to a requester, never zero while a
// request is pending, and a requester held high sees at most N-1 advancing
// grants to others before its own.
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
  assert property (@(posedge clk) disable iff (rst) $onehot0(grant));
  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (rst) (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) disable iff (rst) (req != '0) |-> (grant != '0));

  // Advancing grants to others while requester i waits.
  logic [WAIT_W-1:0] wait_cnt[N];

  for (genvar i = 0; i < N; i++) begin : g_req
    always_ff @(posedge clk) begin
      if (rst || !req[i] || grant[i]) begin
        wait_cnt[i] <= '0;
      end else if (advance && grant != '0) begin
        wait_cnt[i] <= wait_cnt[i] + 1'b1;
      end
    end
    a_no_starvation :
    assert property (@(posedge clk) disable iff (rst) wait_cnt[i] < WAIT_W'(N));
  end

endmodule
