// nh_opseq_pace_chk: concurrent assertions of the slot pacing between the
// operand sides, bound to nh_opseq_operands: paced sides without the B lead
// issue their slots together; with the B lead, a slot of both sides is at
// the same slot index, the A side issues only while B is one group ahead,
// B issues while ahead only together with A, the A group queue holds
// exactly lead_reg groups more than the B queue, and the lead state stays
// 0 or 1 by construction (one register). Cover points: a paired slot with
// the lead, an A group issued alone.
`include "nh_defs.vh"

module nh_opseq_pace_chk #(
    parameter integer SLOT_W = 3,
    parameter integer CNT_W  = 3
) (
    input logic              clk,
    input logic              rst,
    input logic              flush,
    // Command constants
    input logic              pace,
    input logic              lead,
    // Slot issue and slot index of each side
    input logic              a_go,
    input logic              b_go,
    input logic [SLOT_W-1:0] a_slot,
    input logic [SLOT_W-1:0] b_slot,
    // Group queue occupancy of each side
    input logic [ CNT_W-1:0] a_count,
    input logic [ CNT_W-1:0] b_count,
    // Pacing state
    input logic              lead_reg,
    input logic              solo_reg
);

  logic reset_seen;
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen = 1'b0;
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || flush || !reset_seen); a_paced_together :
  assert property (pace && !lead |-> (a_go == b_go));
  a_lead_same_slot :
  assert property (pace && lead && a_go && b_go |-> (a_slot == b_slot));
  a_lead_a_behind :
  assert property (pace && lead && a_go |-> lead_reg);
  a_lead_b_paired :
  assert property (pace && lead && lead_reg && b_go |-> a_go);
  a_lead_queues :
  assert property (pace && lead |-> (a_count == b_count + {{(CNT_W - 1) {1'b0}}, lead_reg}));
  a_lead_solo_alone :
  assert property (pace && lead && solo_reg |-> !b_go);

  c_lead_paired :
  cover property (pace && lead && a_go && b_go);
  c_lead_a_alone :
  cover property (pace && lead && a_go && !b_go);

endmodule
