// nh_spad_arb_chk: concurrent assertions on the per-bank arbitration of
// nh_spad_arb (bound to every nh_spad_arb instance).
// Checked per bank: at most one grant (lanes and scrubber together), only
// to a lane that requests this bank, none before init_done, none while
// port_busy, no RAM-read grant while read_busy, the scrubber only in a
// cycle with no lane request on the bank; and the bank is work-conserving:
// an eligible request is never left without a grant on its bank.
`include "nh_defs.vh"

module nh_spad_arb_chk #(
    parameter integer BANKS = 16,
    parameter integer LANES = 15
) (
    input wire                             clk,
    input wire                             rst,
    input wire                             init_done,
    input wire [                LANES-1:0] lane_valid,
    input wire [                LANES-1:0] lane_ready,
    input wire [LANES*$clog2(BANKS)-1:0]   lane_bank,
    input wire [                LANES-1:0] lane_full,
    input wire [          BANKS*LANES-1:0] bank_grant,
    input wire [                BANKS-1:0] gnt_valid,
    input wire [                BANKS-1:0] gnt_scrub,
    input wire [                BANKS-1:0] port_busy,
    input wire [                BANKS-1:0] read_busy,
    input wire                             scrub_req,
    input wire [        $clog2(BANKS)-1:0] scrub_bank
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

  localparam integer BANK_W = $clog2(BANKS);

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (lane_ready & ~lane_valid) == '0);

  genvar b;
  genvar l;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [LANES-1:0] grant = bank_grant[b*LANES+:LANES];
      wire [LANES-1:0] req;
      wire [LANES-1:0] eligible;

      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        assign req[l] = lane_valid[l] && (lane_bank[l*BANK_W+:BANK_W] == b);
        assign eligible[l] = req[l] && init_done && !port_busy[b] &&
            (lane_full[l] || !read_busy[b]);
      end

      a_onehot :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) $onehot0(
          {gnt_scrub[b], grant}
      ));

      a_grant_to_requester :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) (grant & ~req) == '0);

      a_gnt_valid :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) gnt_valid[b] == ((|grant) || gnt_scrub[b]));

      a_no_grant_before_init :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) !init_done |-> !gnt_valid[b]);

      a_no_grant_port_busy :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) port_busy[b] |-> !gnt_valid[b]);

      a_no_read_read_busy :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          read_busy[b] |-> (grant & ~lane_full) == '0 && !gnt_scrub[b]);

      a_scrub_idle_only :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          gnt_scrub[b] |-> req == '0 && scrub_req && scrub_bank == b);

      a_work_conserving :
      assert property (@(posedge clk) disable iff (rst || !reset_seen) (|eligible) |-> (|grant));

      c_conflict :
      cover property (@(posedge clk) disable iff (rst || !reset_seen) $countones(
          req
      ) > 1 && (|grant));

      c_scrub :
      cover property (@(posedge clk) disable iff (rst || !reset_seen) gnt_scrub[b]);
    end
  endgenerate

endmodule
