// nh_spad_evt_chk: concurrent assertions on the ECC event queues of
// nh_spad_evt (bound to every nh_spad_evt instance).
// Checked: a bank's event push always finds room in its queue (no event is
// lost), at most one queue drains per cycle, and a fault event follows
// every drain one cycle later.
`include "nh_defs.vh"

module nh_spad_evt_chk #(
    parameter integer BANKS = 16
) (
    input wire             clk,
    input wire             rst,
    input wire [BANKS-1:0] bank_ev_valid,
    input wire [BANKS-1:0] evq_push_ready,
    input wire [BANKS-1:0] drain,
    input wire             flt_valid
);

  // The properties hold from the first reset on: before it, the design
  // and this checker's bookkeeping hold random initial values.
  logic reset_seen;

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

  a_push_has_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (bank_ev_valid & ~evq_push_ready) == '0);

  a_one_drain :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(drain));

  a_drain_to_port :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (|drain) |=> flt_valid);

  c_two_events :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) $countones(bank_ev_valid) > 1);

endmodule
