// nh_opseq_kloop_chk: concurrent assertions of the operand sequencer's k-step
// loop, bound to nh_opseq_kloop: a group goes to both operand side queues
// in the same cycle and to the emitter queue with them; a zero group (every
// K group of its tile pruned by the head mask) goes to the emitter queue
// alone, as the tile's first and last group; a group of a pruned head is
// offered to no queue; the groups pushed to the emitter form tiles, the
// first flag on the first push after a last flag (or after reset or abort);
// a GROUPED MATMUL group lies inside one word (sb + len <= 8) and feeds a
// kept column of its tile; an A group that continues its column's k-step
// address (A_GKMAJOR) is a K-major (COL) group of a GROUPED MATMUL, and a
// B BCAST word's first element byte and the group's first byte column stay
// inside one word with the group's length.
// Cover points: a pruned group walked, a zero group pushed, a GROUPED group
// shorter than a word, a pruned GROUPED column, a continued A_GKMAJOR group,
// a B word rotated (B_GSTRIDE element offset differing from sb).
`include "nh_defs.vh"

module nh_opseq_kloop_chk #(
    parameter integer COLS = 16
) (
    input logic clk,
    input logic rst,
    input logic flush,
    // Group queues
    input logic ga_valid,
    input logic ga_ready,
    input logic gb_valid,
    input logic gb_ready,
    input logic ge_valid,
    input logic ge_ready,
    input logic ge_tfirst,
    input logic ge_tlast,
    input logic ge_zero,
    // GROUPED MATMUL: the group's first byte, length, column and the tile's
    // kept columns
    input logic grouped,
    input logic [2:0] ge_sb,
    input logic [3:0] ge_len,
    input logic [$clog2(COLS)-1:0] ge_cb,
    input logic [COLS-1:0] ge_cmask,
    // A side kind and continuation, B group's byte offset and first column
    input logic [1:0] ga_kind,
    input logic ga_cont,
    input logic [2:0] gb_off,
    input logic [2:0] gb_sb,
    input logic [3:0] gb_len,
    // Walk state
    input logic walking,
    input logic cur_kept
);

  logic reset_seen;
  logic [1:0] reset_seen_hist;
  logic expect_first_reg;
  logic ga_push;
  logic gb_push;
  logic ge_push;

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

  assign ga_push = ga_valid && ga_ready;
  assign gb_push = gb_valid && gb_ready;
  assign ge_push = ge_valid && ge_ready;

  // The next group pushed to the emitter starts a tile.
  always_ff @(posedge clk) begin
    if (rst || flush) begin
      expect_first_reg <= 1'b1;
    end else if (ge_push) begin
      expect_first_reg <= ge_tlast;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || flush || !reset_seen); a_sides_together :
  assert property (ga_push == gb_push);
  a_emit_with_sides :
  assert property (ga_push |-> ge_push);
  a_side_with_emit :
  assert property (ge_push && !ge_zero |-> ga_push);
  a_zero_emit_only :
  assert property (ge_valid && ge_zero |-> !ga_valid && !gb_valid);
  a_zero_one_group :
  assert property (ge_push && ge_zero |-> ge_tfirst && ge_tlast);
  a_pruned_not_offered :
  assert property (walking && !cur_kept |-> !ga_valid && !gb_valid && !ge_valid);
  a_tile_first :
  assert property (ge_push |-> (ge_tfirst == expect_first_reg));
  a_grouped_in_word :
  assert property (grouped && ge_push && !ge_zero |-> ({1'b0, ge_sb} + ge_len <= 4'd8));
  a_grouped_kept_col :
  assert property (grouped && ge_push && !ge_zero |-> ge_cmask[ge_cb]);

  // Group kinds of nh_opseq_fetch: COL is 1.
  a_cont_col :
  assert property (ga_push && ga_cont |-> grouped && (ga_kind == 2'd1));
  a_b_off_in_word :
  assert property (grouped && gb_push |-> ({1'b0, gb_off} + gb_len <= 4'd8) &&
                   ({1'b0, gb_sb} + gb_len <= 4'd8));

  c_pruned_walked :
  cover property (walking && !cur_kept);
  c_zero_group :
  cover property (ge_push && ge_zero);
  c_grouped_short :
  cover property (grouped && ge_push && !ge_zero && (ge_len != 4'd8));
  c_grouped_pruned :
  cover property (grouped && walking && !cur_kept);
  c_a_cont :
  cover property (ga_push && ga_cont);
  c_b_rotated :
  cover property (grouped && gb_push && (gb_off != gb_sb));

endmodule
