// nh_opseq_emit_chk: concurrent assertions of the FP8 beats of the k-step
// emitter, bound to nh_opseq_emit: the second (high byte) beat exists only
// in an FP8 command and follows each low beat in the next emitted step at
// the same k-step; a tile starts on a low beat and ends on a high beat; the
// corner-turn halves are released only on a high beat; an FP8 k-step
// carries the BF16 byte-step flag. Cover points: an FP8 k-step of each
// format, a bubble between the two beats of one k-step.
`include "nh_defs.vh"

module nh_opseq_emit_chk (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       drop,
    // Command constants
    input logic       f8,
    input logic       f8_e5,
    // Emission
    input logic       fire,
    input logic       beat_reg,
    input logic [2:0] j_reg,
    input logic       tile_start,
    input logic       tile_end,
    input logic       release_cur,
    // E1 flags
    input logic       e1_kv_reg,
    input logic       e1_fp_reg,
    input logic       e1_f8_reg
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
  default disable iff (rst || flush || !reset_seen); a_f8_beat_only_f8 :
  assert property (beat_reg |-> f8);
  a_f8_hi_after_lo :
  assert property (fire && f8 && !beat_reg && !drop |=> beat_reg && (j_reg == $past(j_reg)));
  a_f8_hi_then_lo :
  assert property (fire && beat_reg && !drop |=> !beat_reg);
  a_f8_start_lo :
  assert property (tile_start |-> !beat_reg);
  a_f8_end_hi :
  assert property (tile_end && f8 |-> beat_reg);
  a_f8_release_hi :
  assert property (release_cur && f8 |-> beat_reg);
  a_f8_fp_flag :
  assert property (e1_kv_reg && e1_f8_reg |-> e1_fp_reg);

  c_f8_e4m3_kstep :
  cover property (fire && f8 && !f8_e5 && beat_reg);
  c_f8_e5m2_kstep :
  cover property (fire && f8 && f8_e5 && beat_reg);
  c_f8_beat_bubble :
  cover property (beat_reg && !fire);

endmodule
