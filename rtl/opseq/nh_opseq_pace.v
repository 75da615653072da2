// nh_opseq_pace: slot pacing between the A and B operand sides.
// Function: gives each nh_opseq_fetch its slot permission (go_ok). Not
// paced: each side issues on its own. Paced: a slot issues on both sides in
// the same cycle, at the same slot index of the same group. Paced with B
// lead: the B side issues one group ahead of the A side, so that in every
// slot the two sides read different word columns (row strides that are a
// multiple of 512 bytes map all rows of one column to four banks, too few
// for the six reads of a slot). B issues its first group alone; then slot s
// of B's group i+1 issues with slot s of A's group i; A issues the group
// whose successor is not queued yet (a command's last group) alone, and B
// follows with its next group alone again.
// Latency: combinational permissions from registered lead state.
// Handshakes: none of its own; both sides' group queues are pushed in the
// same cycle by the k-step loop, so the A queue holds lead_reg groups more
// than the B queue.
`include "nh_defs.vh"

module nh_opseq_pace (
    // Clock, reset and abort flush
    input  wire clk,
    input  wire rst,
    input  wire flush,
    // Command constants: paced sides, and B one group ahead
    input  wire pace,
    input  wire lead,
    // A side: ready to issue a slot, at the last slot of its group
    input  wire a_self_ok,
    input  wire a_slot_last,
    output wire a_go_ok,
    // B side: ready to issue a slot, holds a group, at its last slot
    input  wire b_self_ok,
    input  wire b_has_grp,
    input  wire b_slot_last,
    output wire b_go_ok
);

  // Lead state: groups B has completed beyond A (0 or 1), and whether A's
  // current group started alone (no B group was queued).
  reg  lead_reg;
  reg  lead_next;
  reg  solo_reg;
  reg  solo_next;
  wire lead_mode;
  wire pair_ok;
  wire a_solo_go;
  wire a_issue;
  wire b_issue;
  wire a_pop;
  wire b_pop;

  assign lead_mode = pace & lead;
  // Paired slot: A at group i, B at group i+1, same slot index.
  assign pair_ok   = lead_reg & ~solo_reg & a_self_ok & b_self_ok;
  // A alone: its group started alone, or B holds no group to pair with.
  assign a_solo_go = lead_reg & (solo_reg | ~b_has_grp);

  assign a_go_ok = ~pace | (lead_mode ? (a_solo_go | pair_ok) : b_self_ok);
  assign b_go_ok = ~pace | (lead_mode ? (~lead_reg | pair_ok) : a_self_ok);

  assign a_issue = a_self_ok & a_go_ok;
  assign b_issue = b_self_ok & b_go_ok;
  assign a_pop   = a_issue & a_slot_last;
  assign b_pop   = b_issue & b_slot_last;

  always @* begin
    lead_next = lead_reg;
    if (b_pop && !a_pop) begin
      lead_next = 1'b1;
    end else if (a_pop && !b_pop) begin
      lead_next = 1'b0;
    end
  end

  always @* begin
    solo_next = solo_reg;
    if (a_pop) begin
      solo_next = 1'b0;
    end else if (a_issue && lead_reg && !solo_reg && !b_has_grp) begin
      solo_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || flush || !lead_mode) begin
      lead_reg <= 1'b0;
      solo_reg <= 1'b0;
    end else begin
      lead_reg <= lead_next;
      solo_reg <= solo_next;
    end
  end

endmodule
