// nh_spad_bank_chk: concurrent assertions on the RAM port schedule of
// nh_spad_bank (bound to every nh_spad_bank instance).
// Checked: no access during the zero sweep; the cycle after port_busy (a
// partial write in S3) S1 is empty, so its S4 write-back owns the RAM port;
// an S4 write-back never coincides with an S1 access; injection only on a
// RAM write. Covered: forwarding from S4 and from S5, a cancelled
// write-back, and a scrub write-back slot given to a client.
`include "nh_defs.vh"

module nh_spad_bank_chk (
    input wire clk,
    input wire rst,
    input wire init_active,
    input wire gnt_valid,
    input wire s1_valid_reg,
    input wire port_busy,
    input wire s4_wb,
    input wire ram_we,
    input wire inj_used,
    input wire fwd_hit,
    input wire s4_same_row,
    input wire s5_same_row,
    input wire wb_cancel,
    input wire wb_candidate,
    input wire scrub_lost_slot,
    input wire s3_valid_reg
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

  a_no_access_in_sweep :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) init_active |-> !gnt_valid && !s1_valid_reg);

  a_rmw_slot_reserved :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) port_busy |=> !s1_valid_reg);

  a_one_ram_access :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s4_wb |-> !s1_valid_reg && !init_active);

  a_inj_on_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) inj_used |-> ram_we && !init_active);

  c_fwd_s4 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) s3_valid_reg && fwd_hit && s4_same_row);

  c_fwd_s5 :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      s3_valid_reg && fwd_hit && !s4_same_row && s5_same_row);

  // S4 holds the partial write that raised port_busy one cycle earlier.
  c_rmw_wb_cancel :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) $past(port_busy) && wb_cancel);

  c_rmw_wb :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) $past(port_busy) && wb_candidate);

  c_scrub_slot_lost :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) scrub_lost_slot);

endmodule
